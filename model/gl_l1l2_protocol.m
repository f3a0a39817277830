-- L1D and L2 message protocol at the smallest size at which requests collide

-- sizes
const
  CREDITS: 1;
  LINES: 2;
  COLOURS: 1;
  FRAMES: 2;
  MSHRS: 2;
  NC_ACCESS: false;
  FAULTS: true;
  PREFETCH: true;
  STORES: true;

type
  Line: scalarset(LINES);
  Colour: scalarset(COLOURS);
  Frame: scalarset(FRAMES);
  MshrId: scalarset(MSHRS);
  Slot: 0..CREDITS-1;
  Count: 0..CREDITS;
  Beat: 0..1;
  BeatCount: 0..2;

  LineState: enum { ST_I, ST_S, ST_E, ST_M };

  -- messages
  RequestKind: enum { READ_SHARED, READ_UNIQUE, UPGRADE, WRITE_BACK,
                      READ_NC, WRITE_NC, GRANT_ACK };
  Request: record
    kind: RequestKind;
    line: Line;
    colour: Colour;
    id: MshrId;
  end;

  ResponseKind: enum { GRANT, GRANT_DATA, WRITE_BACK_ACK, NC_DATA, NC_ACK };
  Response: record
    kind: ResponseKind;
    id: MshrId;
    beat: Beat;
    state: LineState;
    stale: boolean;
    fault: boolean;
  end;

  SnoopKind: enum { SNP_SHARED, SNP_INVALID };
  Snoop: record
    kind: SnoopKind;
    line: Line;
    colour: Colour;
  end;

  WriteBackBeat: record
    beat: Beat;
    stale: boolean;
  end;

  SnoopResponse: record
    line: Line;
    hit: LineState;
    has_data: boolean;
    stale: boolean;
  end;

  -- credited channels, one buffer per credit
  RequestChannel: record q: array[Slot] of Request; n: Count; end;
  ResponseChannel: record q: array[Slot] of Response; n: Count; end;
  SnoopChannel: record q: array[Slot] of Snoop; n: Count; end;
  WriteBackChannel: record q: array[Slot] of WriteBackBeat; n: Count; end;
  SnoopResponseChannel: record q: array[Slot] of SnoopResponse; n: Count; end;

  -- L1 side
  FrameEntry: record
    state: LineState;
    line: Line;
    colour: Colour;
    stale: boolean;
  end;

  MshrPhase: enum { MP_SEND, MP_WAIT, MP_FILL };
  MshrEntry: record
    busy: boolean;
    kind: RequestKind;
    line: Line;
    colour: Colour;
    frame: Frame;
    phase: MshrPhase;
    lost: boolean;
    load: boolean;
    store: boolean;
    prefetch: boolean;
  end;

  StoreBuffer: record
    valid: boolean;
    line: Line;
    colour: Colour;
    pinned: boolean;
    waiting: boolean;
  end;

  WriteBackEntry: record
    busy: boolean;
    line: Line;
    colour: Colour;
    stale: boolean;
    request_sent: boolean;
    beats_sent: BeatCount;
  end;

  PrefetchPhase: enum { PF_IDLE, PF_READ, PF_MISS };
  Prefetch: record
    phase: PrefetchPhase;
    line: Line;
    colour: Colour;
    stale: boolean;
    poisoned: boolean;
  end;

  ValueEntry: record
    valid: boolean;
    line: Line;
    stale: boolean;
    store_bytes: boolean;
  end;

  NcPhase: enum { NC_IDLE, NC_READ_SEND, NC_WRITE_SEND, NC_READ_WAIT, NC_WRITE_WAIT };

  -- L2 side
  DirState: enum { D_I, D_S, D_OWN };
  Directory: record
    l1: DirState;
    colour: Colour;
  end;


  TrackerPhase: enum { T_IDLE, T_SNOOP_L1, T_SNOOP_HART2, T_GRANT, T_WAIT_ACK };
  Tracker: record
    phase: TrackerPhase;
    kind: RequestKind;
    colour: Colour;
    id: MshrId;
    unique: boolean;
    with_data: boolean;
    beat: Beat;
    fault: boolean;
  end;

  L2WriteBackPhase: enum { W_IDLE, W_BEATS, W_ACK };
  L2WriteBack: record
    phase: L2WriteBackPhase;
    line: Line;
    colour: Colour;
    beats: BeatCount;
  end;

  L2NcPhase: enum { L2NC_IDLE, L2NC_DATA, L2NC_ACK };

var
  request: RequestChannel;
  response: ResponseChannel;
  snoop: SnoopChannel;
  write_back_data: WriteBackChannel;
  snoop_response: SnoopResponseChannel;

  frame: array[Frame] of FrameEntry;
  mshr: array[MshrId] of MshrEntry;
  sb: StoreBuffer;
  wb: WriteBackEntry;
  pf: Prefetch;
  vt: ValueEntry;
  nc: NcPhase;
  ack_pending: array[Line] of boolean;

  dir: array[Line] of Directory;
  hart2_shared: array[Line] of boolean;
  mem_stale: array[Line] of boolean;
  tracker: array[Line] of Tracker;
  l2wb: L2WriteBack;
  l2nc: L2NcPhase;

-- Data is tracked as freshness. Every write to a line marks each other copy
-- of that line stale, and no copy ever becomes fresh again.

------------------------------------------------------------------------------
-- channel helpers

procedure send_request(q: Request);
begin
  assert request.n < CREDITS "request sent without a credit";
  request.q[request.n] := q;
  request.n := request.n + 1;
end;

procedure pop_request();
begin
  for i: Slot do
    if i < CREDITS - 1 then request.q[i] := request.q[i + 1]; endif;
  endfor;
  undefine request.q[CREDITS - 1];
  request.n := request.n - 1;
end;

procedure send_response(r: Response);
begin
  assert response.n < CREDITS "response sent without a credit";
  response.q[response.n] := r;
  response.n := response.n + 1;
end;

procedure pop_response();
begin
  for i: Slot do
    if i < CREDITS - 1 then response.q[i] := response.q[i + 1]; endif;
  endfor;
  undefine response.q[CREDITS - 1];
  response.n := response.n - 1;
end;

procedure send_snoop(kind: SnoopKind; line: Line; colour: Colour);
begin
  assert snoop.n < CREDITS "snoop sent without a credit";
  snoop.q[snoop.n].kind := kind;
  snoop.q[snoop.n].line := line;
  snoop.q[snoop.n].colour := colour;
  snoop.n := snoop.n + 1;
end;

procedure pop_snoop();
begin
  for i: Slot do
    if i < CREDITS - 1 then snoop.q[i] := snoop.q[i + 1]; endif;
  endfor;
  undefine snoop.q[CREDITS - 1];
  snoop.n := snoop.n - 1;
end;

procedure send_write_back_beat(b: WriteBackBeat);
begin
  assert write_back_data.n < CREDITS "write-back beat sent without a credit";
  write_back_data.q[write_back_data.n] := b;
  write_back_data.n := write_back_data.n + 1;
end;

procedure pop_write_back_beat();
begin
  for i: Slot do
    if i < CREDITS - 1 then write_back_data.q[i] := write_back_data.q[i + 1]; endif;
  endfor;
  undefine write_back_data.q[CREDITS - 1];
  write_back_data.n := write_back_data.n - 1;
end;

procedure send_snoop_response(s: SnoopResponse);
begin
  -- the L2 never has more snoops out than it has response buffers
  assert snoop_response.n < CREDITS "no reserved buffer for a snoop response";
  snoop_response.q[snoop_response.n] := s;
  snoop_response.n := snoop_response.n + 1;
end;

procedure pop_snoop_response();
begin
  for i: Slot do
    if i < CREDITS - 1 then snoop_response.q[i] := snoop_response.q[i + 1]; endif;
  endfor;
  undefine snoop_response.q[CREDITS - 1];
  snoop_response.n := snoop_response.n - 1;
end;

------------------------------------------------------------------------------
-- L1 helpers

function frame_hit(f: Frame; l: Line; c: Colour): boolean;
begin
  return frame[f].state != ST_I & frame[f].line = l & frame[f].colour = c;
end;

function line_present(l: Line): boolean;
begin
  return exists f: Frame do frame[f].state != ST_I & frame[f].line = l endexists;
end;

function mshr_on_line(l: Line): boolean;
begin
  return exists m: MshrId do mshr[m].busy & mshr[m].line = l endexists;
end;

function mshr_colour(l: Line): Colour;
var c: Colour;
begin
  undefine c;
  for m: MshrId do
    if mshr[m].busy & mshr[m].line = l then c := mshr[m].colour; endif;
  endfor;
  return c;
end;

function mshr_reserves(f: Frame): boolean;
begin
  return exists m: MshrId do mshr[m].busy & mshr[m].frame = f endexists;
end;

function sb_covers(l: Line): boolean;
begin
  return sb.valid & sb.line = l;
end;

function pinned(f: Frame): boolean;
begin
  return sb.valid & sb.pinned & frame_hit(f, sb.line, sb.colour);
end;

-- Frames are fully associative, except that a frame holding the missing line
-- under another colour sits in another set and is never its victim. A dirty
-- line with an MSHR out under another colour is not evicted either, because
-- the L2 will snoop it and a write-back entry could answer a later snoop
-- with data older than the line.
function victim_ok(f: Frame; l: Line): boolean;
begin
  return !mshr_reserves(f) & !pinned(f) & (frame[f].state != ST_M | !wb.busy)
    & !(frame[f].state != ST_I & frame[f].line = l)
    & !(frame[f].state = ST_M & mshr_on_line(frame[f].line));
end;

-- a miss may allocate only when no MSHR and no write-back holds its line
function miss_can_allocate(l: Line): boolean;
begin
  return !mshr_on_line(l) & !(wb.busy & wb.line = l);
end;

-- a write to a line leaves every other copy of it stale
procedure line_written(l: Line);
begin
  for f: Frame do
    if frame[f].state != ST_I & frame[f].line = l then frame[f].stale := true; endif;
  endfor;
  if vt.valid & vt.line = l then vt.stale := true; endif;
  if pf.phase = PF_READ & pf.line = l then pf.stale := true; endif;
  if wb.busy & wb.line = l then
    wb.stale := true;
    for i: Slot do
      if i < write_back_data.n & write_back_data.q[i].beat = 1 then
        write_back_data.q[i].stale := true;
      endif;
    endfor;
  endif;
  for i: Slot do
    if i < response.n & response.q[i].kind = GRANT_DATA & response.q[i].beat = 1 then
      if mshr[response.q[i].id].line = l then response.q[i].stale := true; endif;
    endif;
    if i < snoop_response.n & snoop_response.q[i].has_data
       & snoop_response.q[i].line = l then
      snoop_response.q[i].stale := true;
    endif;
  endfor;
  mem_stale[l] := true;
end;

procedure line_leaves(l: Line);
begin
  if vt.valid & vt.line = l then undefine vt; vt.valid := false; endif;
  if pf.phase = PF_READ & pf.line = l then pf.poisoned := true; endif;
end;

procedure evict(f: Frame);
begin
  if frame[f].state != ST_I then
    line_leaves(frame[f].line);
    if frame[f].state = ST_M then
      wb.busy := true;
      wb.line := frame[f].line;
      wb.colour := frame[f].colour;
      wb.stale := frame[f].stale;
      wb.request_sent := false;
      wb.beats_sent := 0;
    endif;
    undefine frame[f];
    frame[f].state := ST_I;
  endif;
end;

procedure allocate(m: MshrId; f: Frame; kind: RequestKind; l: Line; c: Colour);
begin
  assert !mshr[m].busy "allocating a busy MSHR";
  if kind != UPGRADE then evict(f); endif;
  mshr[m].busy := true;
  mshr[m].kind := kind;
  mshr[m].line := l;
  mshr[m].colour := c;
  mshr[m].frame := f;
  mshr[m].phase := MP_SEND;
  mshr[m].lost := false;
  mshr[m].load := false;
  mshr[m].store := false;
  mshr[m].prefetch := false;
end;

procedure free_mshr(m: MshrId);
begin
  undefine mshr[m];
  mshr[m].busy := false;
end;

-- ownership refused for a committed store
procedure discard_store();
begin
  if vt.valid & vt.line = sb.line then undefine vt; vt.valid := false; endif;
  undefine sb;
  sb.valid := false;
end;

------------------------------------------------------------------------------
-- core side of the L1

-- load: hit, merge into the MSHR of its line and colour, or allocate
ruleset l: Line; c: Colour do
  rule "load hit"
    !sb_covers(l) & exists f: Frame do frame_hit(f, l, c) endexists
  ==>
  begin
    for f: Frame do
      if frame_hit(f, l, c) then
        assert !frame[f].stale "load returns stale data";
      endif;
    endfor;
  end;

  ruleset m: MshrId do
    rule "load merge"
      !sb_covers(l) & !(exists f: Frame do frame_hit(f, l, c) endexists)
      & mshr[m].busy & mshr[m].line = l & mshr[m].colour = c & !mshr[m].load
    ==>
    begin
      mshr[m].load := true;
    end;
  end;

  ruleset m: MshrId; f: Frame do
    rule "load miss"
      !sb_covers(l) & !(exists g: Frame do frame_hit(g, l, c) endexists)
      & !mshr[m].busy & miss_can_allocate(l) & victim_ok(f, l)
    ==>
    begin
      allocate(m, f, READ_SHARED, l, c);
      mshr[m].load := true;
    end;
  end;
end;

-- store commit into the one-line store buffer, coalescing on its line
ruleset l: Line; c: Colour do
  rule "store commit"
    STORES & (!sb.valid | (sb.line = l & sb.colour = c))
  ==>
  begin
    if !sb.valid then
      sb.valid := true;
      sb.line := l;
      sb.colour := c;
      sb.pinned := false;
      sb.waiting := false;
    endif;
    cover "committed store updates a value entry" vt.valid & vt.line = l;
    if vt.valid & vt.line = l then vt.store_bytes := true; endif;
    if pf.phase = PF_READ & pf.line = l then pf.poisoned := true; endif;
  end;
end;

-- drain: write under E or M, otherwise ask for ownership
rule "drain write"
  sb.valid & !sb.waiting
  & exists f: Frame do frame_hit(f, sb.line, sb.colour)
                     & (frame[f].state = ST_E | frame[f].state = ST_M) endexists
==>
begin
  for f: Frame do
    if frame_hit(f, sb.line, sb.colour) then
      assert !frame[f].stale "drain merges into stale data";
      line_written(sb.line);
      frame[f].stale := false;
      frame[f].state := ST_M;
    endif;
  endfor;
  -- the VT took these bytes at commit
  if vt.valid & vt.line = sb.line then
    vt.stale := false;
    vt.store_bytes := false;
  endif;
  undefine sb;
  sb.valid := false;
end;

ruleset m: MshrId do
  rule "drain upgrade"
    sb.valid & !sb.waiting & !mshr[m].busy & miss_can_allocate(sb.line)
    & exists f: Frame do frame_hit(f, sb.line, sb.colour) & frame[f].state = ST_S endexists
  ==>
  begin
    for f: Frame do
      if frame_hit(f, sb.line, sb.colour) then
        allocate(m, f, UPGRADE, sb.line, sb.colour);
      endif;
    endfor;
    mshr[m].store := true;
    sb.pinned := true;
    sb.waiting := true;
  end;

  ruleset f: Frame do
    rule "drain read unique"
      sb.valid & !sb.waiting & !mshr[m].busy & miss_can_allocate(sb.line)
      & !(exists g: Frame do frame_hit(g, sb.line, sb.colour) endexists)
      & victim_ok(f, sb.line)
    ==>
    begin
      allocate(m, f, READ_UNIQUE, sb.line, sb.colour);
      mshr[m].store := true;
      sb.pinned := true;
      sb.waiting := true;
    end;
  end;

  -- the store buffer waits behind any MSHR on its line
  rule "drain wait"
    sb.valid & !sb.waiting & mshr[m].busy & mshr[m].line = sb.line
    & !(exists f: Frame do frame_hit(f, sb.line, sb.colour)
                         & (frame[f].state = ST_E | frame[f].state = ST_M) endexists)
  ==>
  begin
    mshr[m].store := true;
    sb.pinned := true;
    sb.waiting := true;
  end;
end;

-- AMO or successful SC, executed with the line held E or M
ruleset l: Line; c: Colour do
  rule "amo"
    !sb.valid
    & exists f: Frame do frame_hit(f, l, c)
                       & (frame[f].state = ST_E | frame[f].state = ST_M) endexists
  ==>
  begin
    for f: Frame do
      if frame_hit(f, l, c) then
        line_written(l);
        frame[f].stale := false;
        frame[f].state := ST_M;
      endif;
    endfor;
    cover "amo updates a value entry" vt.valid & vt.line = l;
    if vt.valid & vt.line = l then vt.stale := false; endif;
    if pf.phase = PF_READ & pf.line = l then pf.poisoned := true; endif;
  end;
end;

-- value prefetch
procedure prefetch_read(l: Line; c: Colour);
begin
  if sb_covers(l) then
    undefine pf;
    pf.phase := PF_IDLE;
  else
    for f: Frame do
      if frame_hit(f, l, c) then
        pf.phase := PF_READ;
        pf.line := l;
        pf.colour := c;
        pf.stale := frame[f].stale;
        pf.poisoned := false;
      endif;
    endfor;
  endif;
end;

ruleset l: Line; c: Colour do
  rule "prefetch hit"
    PREFETCH & pf.phase = PF_IDLE & !sb_covers(l) & exists f: Frame do frame_hit(f, l, c) endexists
  ==>
  begin
    prefetch_read(l, c);
  end;

  ruleset m: MshrId do
    rule "prefetch merge"
      PREFETCH & pf.phase = PF_IDLE & !sb_covers(l)
      & !(exists g: Frame do frame_hit(g, l, c) endexists)
      & mshr[m].busy & mshr[m].line = l & mshr[m].colour = c & !mshr[m].prefetch
    ==>
    begin
      mshr[m].prefetch := true;
      pf.phase := PF_MISS;
      pf.line := l;
      pf.colour := c;
    end;
  end;

  ruleset m: MshrId; f: Frame do
    rule "prefetch miss"
      PREFETCH & pf.phase = PF_IDLE & !sb_covers(l)
      & !(exists g: Frame do frame_hit(g, l, c) endexists)
      & !mshr[m].busy & miss_can_allocate(l) & victim_ok(f, l)
    ==>
    begin
      allocate(m, f, READ_SHARED, l, c);
      mshr[m].prefetch := true;
      pf.phase := PF_MISS;
      pf.line := l;
      pf.colour := c;
    end;
  end;
end;

rule "prefetch return"
  pf.phase = PF_READ
==>
begin
  cover "prefetch return dropped" pf.poisoned;
  if !pf.poisoned then
    vt.valid := true;
    vt.line := pf.line;
    vt.stale := pf.stale;
    vt.store_bytes := false;
  endif;
  undefine pf;
  pf.phase := PF_IDLE;
end;

-- uncached access, one at a time
rule "nc read" NC_ACCESS & nc = NC_IDLE ==> begin nc := NC_READ_SEND; end;
rule "nc write" NC_ACCESS & nc = NC_IDLE ==> begin nc := NC_WRITE_SEND; end;

------------------------------------------------------------------------------
-- L1 request and data channel senders

-- A GrantAck goes ahead of every other request. The L2 holds a request for
-- a line until that line's GrantAck, so a request sent first can block it.
function ack_waiting(): boolean;
begin
  return exists l: Line do ack_pending[l] endexists;
end;

ruleset l: Line do
  rule "send grant ack"
    ack_pending[l] & request.n < CREDITS
  ==>
  var q: Request;
  begin
    undefine q;
    q.kind := GRANT_ACK;
    q.line := l;
    send_request(q);
    ack_pending[l] := false;
  end;
end;

ruleset m: MshrId do
  rule "send mshr request"
    mshr[m].busy & mshr[m].phase = MP_SEND & request.n < CREDITS & !ack_waiting()
  ==>
  var q: Request;
  begin
    q.kind := mshr[m].kind;
    q.line := mshr[m].line;
    q.colour := mshr[m].colour;
    q.id := m;
    send_request(q);
    mshr[m].phase := MP_WAIT;
  end;
end;

rule "send write back"
  wb.busy & !wb.request_sent & request.n < CREDITS & !ack_waiting()
==>
var q: Request;
begin
  undefine q;
  q.kind := WRITE_BACK;
  q.line := wb.line;
  q.colour := wb.colour;
  send_request(q);
  wb.request_sent := true;
end;

rule "send write back beat"
  wb.busy & wb.request_sent & wb.beats_sent < 2 & write_back_data.n < CREDITS
==>
var b: WriteBackBeat;
begin
  undefine b;
  if wb.beats_sent = 0 then
    b.beat := 0;
  else
    b.beat := 1;
    b.stale := wb.stale;
  endif;
  send_write_back_beat(b);
  wb.beats_sent := wb.beats_sent + 1;
end;

rule "send nc"
  (nc = NC_READ_SEND | nc = NC_WRITE_SEND) & request.n < CREDITS & !ack_waiting()
==>
var q: Request;
begin
  undefine q;
  if nc = NC_READ_SEND then
    q.kind := READ_NC;
    nc := NC_READ_WAIT;
  else
    q.kind := WRITE_NC;
    nc := NC_WRITE_WAIT;
  endif;
  send_request(q);
end;

------------------------------------------------------------------------------
-- L1 snoop handling, never behind requests

rule "l1 snoop"
  snoop.n > 0
==>
var s: Snoop; answer: SnoopResponse;
begin
  s := snoop.q[0];
  pop_snoop();
  undefine answer;
  answer.line := s.line;
  answer.hit := ST_I;
  answer.has_data := false;

  for f: Frame do
    if frame_hit(f, s.line, s.colour) then
      answer.hit := frame[f].state;
      if frame[f].state = ST_M then
        answer.has_data := true;
        answer.stale := frame[f].stale;
      endif;
      if s.kind = SNP_INVALID then
        line_leaves(s.line);
        for m: MshrId do
          if mshr[m].busy & mshr[m].frame = f then
            assert mshr[m].kind = UPGRADE "snoop meets a filling frame";
            cover "snoop takes the copy of an upgrade" true;
            mshr[m].lost := true;
          endif;
        endfor;
        undefine frame[f];
        frame[f].state := ST_I;
      else
        frame[f].state := ST_S;
      endif;
    endif;
  endfor;

  -- a victim waiting in the write-back buffer answers as a miss with data
  if wb.busy & wb.line = s.line then
    assert answer.hit = ST_I "line both in a frame and in the write-back buffer";
    cover "snoop answered from the write-back buffer" true;
    answer.has_data := true;
    answer.stale := wb.stale;
  endif;

  send_snoop_response(answer);
end;

------------------------------------------------------------------------------
-- L1 response handling, every response is taken in the cycle it arrives

procedure fill_done(m: MshrId; fault: boolean);
var l: Line;
begin
  l := mshr[m].line;
  if mshr[m].load & !fault & !sb_covers(l) then
    for f: Frame do
      if frame_hit(f, l, mshr[m].colour) then
        assert !frame[f].stale "waiting load gets stale fill data";
      endif;
    endfor;
  endif;
  if mshr[m].store then
    if fault & (mshr[m].kind = READ_UNIQUE | mshr[m].kind = UPGRADE) then
      cover "store discarded after an ownership error" true;
      discard_store();
    else
      sb.waiting := false;
    endif;
  endif;
  -- a prefetch reads the line again once it is filled
  if mshr[m].prefetch then
    if fault then
      undefine pf;
      pf.phase := PF_IDLE;
    else
      prefetch_read(l, mshr[m].colour);
    endif;
  endif;
  assert !ack_pending[l] "second grant before the first grant ack";
  ack_pending[l] := true;
  free_mshr(m);
end;

rule "l1 response"
  response.n > 0
==>
var r: Response; m: MshrId; f: Frame;
begin
  r := response.q[0];
  pop_response();

  switch r.kind
  case GRANT:
    m := r.id;
    if !(mshr[m].busy & mshr[m].phase = MP_WAIT & mshr[m].kind = UPGRADE & !mshr[m].lost) then
      error "unexpected Grant";
    endif;
    f := mshr[m].frame;
    if !r.fault then
      frame[f].state := r.state;
    endif;
    fill_done(m, r.fault);

  case GRANT_DATA:
    m := r.id;
    if r.beat = 0 then
      if !(mshr[m].busy & mshr[m].phase = MP_WAIT) then
        error "unexpected GrantData beat 0";
      endif;
      mshr[m].phase := MP_FILL;
    else
      if !(mshr[m].busy & mshr[m].phase = MP_FILL) then
        error "unexpected GrantData beat 1";
      endif;
      f := mshr[m].frame;
      cover "upgrade answered with data" mshr[m].kind = UPGRADE;
      cover "fill with error" r.fault;
      if !r.fault then
        frame[f].state := r.state;
        frame[f].line := mshr[m].line;
        frame[f].colour := mshr[m].colour;
        frame[f].stale := r.stale;
      else
        undefine frame[f];
        frame[f].state := ST_I;
      endif;
      fill_done(m, r.fault);
    endif;

  case WRITE_BACK_ACK:
    if !(wb.busy & wb.request_sent & wb.beats_sent = 2) then
      error "unexpected WriteBackAck";
    endif;
    undefine wb;
    wb.busy := false;

  case NC_DATA:
    if nc != NC_READ_WAIT then error "unexpected NC data"; endif;
    nc := NC_IDLE;

  case NC_ACK:
    if nc != NC_WRITE_WAIT then error "unexpected NC ack"; endif;
    nc := NC_IDLE;
  endswitch;
end;

------------------------------------------------------------------------------
-- L2

function snoops_out(): Count;
begin
  return snoop.n + snoop_response.n;
end;

-- The second hart reads the line when it gets it. With the line unique it
-- writes at once and gives it up, with the line shared it keeps a copy.
procedure hart2_take(l: Line; unique: boolean);
begin
  assert !mem_stale[l] "second hart reads stale data";
  if unique then
    assert !line_present(l) "second hart writes beside an L1 copy";
    line_written(l);
    mem_stale[l] := false;
    hart2_shared[l] := false;
  else
    hart2_shared[l] := true;
  endif;
end;

-- the line is free of other L1 colours: decide the grant
procedure start_grant(l: Line);
var t: Tracker;
begin
  t := tracker[l];
  if t.kind != READ_SHARED then hart2_shared[l] := false; endif;
  t.phase := T_GRANT;
  t.beat := 0;
  t.with_data := !(t.kind = UPGRADE & dir[l].l1 = D_S & dir[l].colour = t.colour);
  tracker[l] := t;
end;

ruleset l: Line do
  rule "l2 accept read"
    request.n > 0
    & (request.q[0].kind = READ_SHARED | request.q[0].kind = READ_UNIQUE
       | request.q[0].kind = UPGRADE)
    & request.q[0].line = l & tracker[l].phase = T_IDLE
    & (dir[l].l1 = D_I | dir[l].colour = request.q[0].colour | snoops_out() < CREDITS)
  ==>
  var q: Request;
  begin
    q := request.q[0];
    pop_request();
    tracker[l].kind := q.kind;
    tracker[l].colour := q.colour;
    tracker[l].id := q.id;
    if q.kind = UPGRADE then
      assert dir[l].l1 != D_OWN "Upgrade from an owner";
    endif;
    if dir[l].l1 != D_I & dir[l].colour != q.colour then
      -- the L1 holds the line under another colour
      send_snoop(SNP_INVALID, l, dir[l].colour);
      tracker[l].phase := T_SNOOP_L1;
    else
      start_grant(l);
    endif;
  end;
end;

rule "l2 accept grant ack"
  request.n > 0 & request.q[0].kind = GRANT_ACK
==>
var l: Line;
begin
  l := request.q[0].line;
  pop_request();
  if tracker[l].phase != T_WAIT_ACK then error "unexpected GrantAck"; endif;
  undefine tracker[l];
  tracker[l].phase := T_IDLE;
end;

rule "l2 accept write back"
  request.n > 0 & request.q[0].kind = WRITE_BACK
==>
begin
  if l2wb.phase != W_IDLE then error "WriteBack while one is open"; endif;
  l2wb.phase := W_BEATS;
  l2wb.line := request.q[0].line;
  l2wb.colour := request.q[0].colour;
  l2wb.beats := 0;
  pop_request();
end;

rule "l2 accept nc"
  request.n > 0 & (request.q[0].kind = READ_NC | request.q[0].kind = WRITE_NC)
==>
begin
  if l2nc != L2NC_IDLE then error "NC request while one is open"; endif;
  if request.q[0].kind = READ_NC then l2nc := L2NC_DATA; else l2nc := L2NC_ACK; endif;
  pop_request();
end;

-- beats are taken only once their WriteBack request has been accepted
rule "l2 write back beat"
  write_back_data.n > 0 & l2wb.phase = W_BEATS
==>
var b: WriteBackBeat;
begin
  b := write_back_data.q[0];
  pop_write_back_beat();
  if l2wb.phase != W_BEATS | b.beat != l2wb.beats then error "unexpected write-back beat"; endif;
  l2wb.beats := l2wb.beats + 1;
  if b.beat = 1 then
    -- keep the data only while the directory still shows the L1 as owner
    if dir[l2wb.line].l1 = D_OWN & dir[l2wb.line].colour = l2wb.colour then
      cover "write-back taken while its line is snooped"
        tracker[l2wb.line].phase = T_SNOOP_HART2 | tracker[l2wb.line].phase = T_SNOOP_L1;
      assert !b.stale "write-back overwrites newer data";
      mem_stale[l2wb.line] := false;
      dir[l2wb.line].l1 := D_I;
      undefine dir[l2wb.line].colour;
    else
      cover "write-back dropped" true;
    endif;
    l2wb.phase := W_ACK;
  endif;
end;

rule "l2 write back ack"
  l2wb.phase = W_ACK & response.n < CREDITS
==>
var r: Response;
begin
  undefine r;
  r.kind := WRITE_BACK_ACK;
  r.fault := false;
  send_response(r);
  undefine l2wb;
  l2wb.phase := W_IDLE;
end;

ruleset fault: boolean do
  rule "l2 nc response"
    l2nc != L2NC_IDLE & response.n < CREDITS & (FAULTS | !fault)
  ==>
  var r: Response;
  begin
    undefine r;
    if l2nc = L2NC_DATA then r.kind := NC_DATA; else r.kind := NC_ACK; endif;
    r.fault := fault;
    send_response(r);
    l2nc := L2NC_IDLE;
  end;
end;

-- grant beats; the error flag is carried on both beats of one GrantData
ruleset l: Line; fault: boolean do
  rule "l2 grant"
    tracker[l].phase = T_GRANT & response.n < CREDITS & (FAULTS | !fault)
    & (tracker[l].beat = 0 | tracker[l].fault = fault)
  ==>
  var r: Response; t: Tracker;
  begin
    t := tracker[l];
    undefine r;
    r.id := t.id;
    r.fault := fault;
    if t.kind = READ_SHARED then
      if hart2_shared[l] then r.state := ST_S; else r.state := ST_E; endif;
    else
      r.state := ST_M;
    endif;

    if !t.with_data then
      r.kind := GRANT;
    else
      r.kind := GRANT_DATA;
      r.beat := t.beat;
      if t.beat = 1 then
        assert !mem_stale[l] "L2 grants stale data";
        r.stale := mem_stale[l];
      endif;
    endif;
    send_response(r);

    if t.with_data & t.beat = 0 then
      tracker[l].beat := 1;
      tracker[l].fault := fault;
    else
      if !fault then
        if r.state = ST_S then dir[l].l1 := D_S; else dir[l].l1 := D_OWN; endif;
        dir[l].colour := t.colour;
      endif;
      undefine tracker[l];
      tracker[l].phase := T_WAIT_ACK;
    endif;
  end;
end;

rule "l2 snoop response"
  snoop_response.n > 0
==>
var s: SnoopResponse; l: Line; unique: boolean;
begin
  s := snoop_response.q[0];
  pop_snoop_response();
  l := s.line;
  if s.has_data then
    assert !s.stale "snoop data older than the line";
    mem_stale[l] := false;
  endif;

  switch tracker[l].phase
  case T_SNOOP_L1:
    undefine dir[l];
    dir[l].l1 := D_I;
    start_grant(l);
  case T_SNOOP_HART2:
    unique := tracker[l].unique;
    if unique | s.hit = ST_I then
      undefine dir[l];
      dir[l].l1 := D_I;
    else
      dir[l].l1 := D_S;
    endif;
    hart2_take(l, unique);
    undefine tracker[l];
    tracker[l].phase := T_IDLE;
  else
    error "unexpected snoop response";
  endswitch;
end;

-- second hart inside the L2
ruleset l: Line; unique: boolean do
  rule "hart2 acquire"
    tracker[l].phase = T_IDLE & (unique | !hart2_shared[l])
    & (dir[l].l1 = D_I | (!unique & dir[l].l1 = D_S) | snoops_out() < CREDITS)
  ==>
  begin
    if dir[l].l1 = D_I | (!unique & dir[l].l1 = D_S) then
      hart2_take(l, unique);
    else
      if unique then
        send_snoop(SNP_INVALID, l, dir[l].colour);
      else
        send_snoop(SNP_SHARED, l, dir[l].colour);
      endif;
      tracker[l].phase := T_SNOOP_HART2;
      tracker[l].unique := unique;
    endif;
  end;
end;

ruleset l: Line do
  rule "hart2 release"
    hart2_shared[l]
  ==>
  begin
    hart2_shared[l] := false;
  end;
end;

------------------------------------------------------------------------------

startstate
begin
  undefine request;
  undefine response;
  undefine snoop;
  undefine write_back_data;
  undefine snoop_response;
  request.n := 0;
  response.n := 0;
  snoop.n := 0;
  write_back_data.n := 0;
  snoop_response.n := 0;

  for f: Frame do
    undefine frame[f];
    frame[f].state := ST_I;
  endfor;
  for m: MshrId do
    undefine mshr[m];
    mshr[m].busy := false;
  endfor;
  undefine sb;
  sb.valid := false;
  undefine wb;
  wb.busy := false;
  undefine pf;
  pf.phase := PF_IDLE;
  undefine vt;
  vt.valid := false;
  nc := NC_IDLE;

  for l: Line do
    ack_pending[l] := false;
    undefine dir[l];
    dir[l].l1 := D_I;
    hart2_shared[l] := false;
    mem_stale[l] := false;
    undefine tracker[l];
    tracker[l].phase := T_IDLE;
  endfor;
  undefine l2wb;
  l2wb.phase := W_IDLE;
  l2nc := L2NC_IDLE;
end;

------------------------------------------------------------------------------
-- properties

-- ownership
ruleset l: Line do
  invariant "one frame per line"
    forall f: Frame do forall g: Frame do
      (f != g & frame[f].state != ST_I & frame[f].line = l)
      -> !(frame[g].state != ST_I & frame[g].line = l)
    endforall endforall;

  invariant "single writer"
    (exists f: Frame do (frame[f].state = ST_E | frame[f].state = ST_M)
       & frame[f].line = l endexists)
    -> !hart2_shared[l];
end;

-- data
ruleset f: Frame do
  invariant "frame holds the newest data"
    frame[f].state != ST_I -> !frame[f].stale;
end;

invariant "write-back entry is the only copy of its line"
  wb.busy -> (!line_present(wb.line) & !mshr_on_line(wb.line));

invariant "value entry only for a present line"
  vt.valid -> line_present(vt.line);

invariant "value entry holds the newest data"
  vt.valid -> (!vt.stale & vt.store_bytes = sb_covers(vt.line));

-- progress: from every state all outstanding work can finish
function quiet(): boolean;
begin
  return request.n = 0 & response.n = 0 & snoop.n = 0
    & write_back_data.n = 0 & snoop_response.n = 0
    & (forall m: MshrId do !mshr[m].busy endforall)
    & !sb.valid & !wb.busy & pf.phase = PF_IDLE & nc = NC_IDLE
    & (forall l: Line do !ack_pending[l] & tracker[l].phase = T_IDLE endforall)
    & l2wb.phase = W_IDLE & l2nc = L2NC_IDLE;
end;

liveness "outstanding work completes" quiet();

-- reachability of the races
cover "grant ack waits for a request credit" ack_waiting() & request.n = CREDITS;
cover "L2 snoops out another colour"
  COLOURS = 1 | exists l: Line do tracker[l].phase = T_SNOOP_L1 endexists;
cover "uncached access" !NC_ACCESS | nc != NC_IDLE;
cover "dirty victim held back for an MSHR under another colour"
  COLOURS = 1 | exists f: Frame do frame[f].state = ST_M & mshr_on_line(frame[f].line)
                                  & frame[f].colour != mshr_colour(frame[f].line) endexists;
