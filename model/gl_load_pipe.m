-- L1D load pipes, fills, snoops and store-buffer drain, cycle by cycle

-- sizes and modes
const
  LINES: 3;
  WAYS: 2;
  DWS: 2;
  MSHRS: 2;
  LOADS: 2;
  AGE_LIMIT: 2;
  HOLD: 2;
  STORES: true;
  SNOOPS: true;
  POLL: false;
  LR: false;
  LR_SPIN: false;

type
  Line: scalarset(LINES);
  Way: 0..WAYS-1;
  WayOrNone: 0..WAYS;
  Dw: 0..DWS-1;
  DwOrNone: 0..DWS;
  MshrId: 0..MSHRS-1;
  MshrOrNone: 0..MSHRS;
  Slot: 0..LOADS-1;
  Pipe: 0..1;
  BeatCount: 0..DWS;
  Age: 0..AGE_LIMIT;
  Hold: 0..HOLD;

  LineState: enum { ST_I, ST_S, ST_E, ST_M };

  -- a doubleword as held in a bank: whose line it is and whether a later
  -- write to that line and doubleword has been made elsewhere
  Data: record
    line: Line;
    stale: boolean;
  end;

  Stage: record
    valid: boolean;
    slot: Slot;
    match: array[Way] of boolean;
    data: array[Way] of Data;
    hit: WayOrNone;
    forward: boolean;
    mshr: MshrOrNone;
    raced: boolean;
    victim: WayOrNone;
  end;

  LoadPhase: enum { LD_FREE, LD_PIPE, LD_READY, LD_FILL, LD_LINE, LD_RESOURCE };
  Load: record
    phase: LoadPhase;
    line: Line;
    dw: Dw;
    mshr: MshrId;
  end;

  Issue: record
    valid: boolean;
    line: Line;
    dw: Dw;
  end;

  MshrPhase: enum { MP_FREE, MP_WAIT, MP_DONE };
  Mshr: record
    phase: MshrPhase;
    line: Line;
    way: Way;
    own: boolean;
    upgrade: boolean;
    beats: BeatCount;
    grant: LineState;
  end;

  Allocation: record
    valid: boolean;
    line: Line;
    mshr: MshrId;
  end;

  FillBeat: record
    valid: boolean;
    mshr: MshrId;
    grant_only: boolean;
    beat: Dw;
  end;

  StorePhase: enum { SB_EMPTY, SB_LOOKUP, SB_OWN, SB_OWN_WAIT, SB_WRITE };
  StoreBuffer: record
    phase: StorePhase;
    line: Line;
    pending: array[Dw] of boolean;
    pinned: boolean;
    way: Way;
    upgrade: boolean;
    mshr: MshrId;
    age: Age;
    claim: DwOrNone;
  end;

  WriteBack: record
    busy: boolean;
    line: Line;
  end;

  SnoopIn: record
    valid: boolean;
    line: Line;
  end;

  Machine: record
    tag: array[Way] of Line;
    state: array[Way] of LineState;
    data: array[Way] of array[Dw] of Data;
    mem_stale: array[Line] of array[Dw] of boolean;

    ls1: array[Pipe] of Stage;
    ls2: array[Pipe] of Stage;
    ls3: array[Pipe] of Stage;
    ls4: array[Pipe] of Stage;
    load: array[Slot] of Load;
    issue: array[Pipe] of Issue;

    mshr: array[MshrId] of Mshr;
    last_alloc: Allocation;
    fill_next: FillBeat;
    fill_now: FillBeat;
    wb: WriteBack;
    wb_ack: boolean;

    sb: StoreBuffer;

    snoop: SnoopIn;
    lr_request: boolean;
    lr_line: Line;
    reserved: boolean;
    reserved_line: Line;
    holdoff: Hold;
  end;

var
  st: Machine;

------------------------------------------------------------------------------
-- helpers on the start-of-cycle state

function way_of(o: Machine; l: Line): WayOrNone;
var r: WayOrNone;
begin
  r := WAYS;
  for w: Way do
    if o.state[w] != ST_I & o.tag[w] = l then r := w; endif;
  endfor;
  return r;
end;

function held_owned(o: Machine; l: Line): boolean;
var w: WayOrNone;
begin
  w := way_of(o, l);
  return w != WAYS & (o.state[w] = ST_E | o.state[w] = ST_M);
end;

function mshr_on(o: Machine; l: Line): MshrOrNone;
var r: MshrOrNone;
begin
  r := MSHRS;
  for m: MshrId do
    if o.mshr[m].phase != MP_FREE & o.mshr[m].line = l then r := m; endif;
  endfor;
  return r;
end;

function sb_holds(o: Machine; l: Line; d: Dw): boolean;
begin
  return o.sb.phase != SB_EMPTY & o.sb.line = l & o.sb.pending[d];
end;

function sb_pending_count(o: Machine): 0..DWS;
var n: 0..DWS;
begin
  n := 0;
  if o.sb.phase != SB_EMPTY then
    for d: Dw do
      if o.sb.pending[d] then n := n + 1; endif;
    endfor;
  endif;
  return n;
end;

function ready_count(o: Machine): 0..LOADS;
var n: 0..LOADS;
begin
  n := 0;
  for i: Slot do
    if o.load[i].phase = LD_READY then n := n + 1; endif;
  endfor;
  return n;
end;

function issue_count(o: Machine): 0..2;
var n: 0..2;
begin
  n := 0;
  for p: Pipe do
    if o.issue[p].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function free_count(o: Machine): 0..LOADS;
var n: 0..LOADS;
begin
  n := 0;
  for i: Slot do
    if o.load[i].phase = LD_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

-- A victim is never pinned by the drain, nor the target of an MSHR. The pin
-- counts from the cycle of the drain lookup that sets it.
function victim_ok(o: Machine; w: Way; pinning: WayOrNone): boolean;
begin
  return w != pinning
    & !(o.sb.phase != SB_EMPTY & o.sb.pinned & o.sb.way = w)
    & !(exists m: MshrId do o.mshr[m].phase != MP_FREE & o.mshr[m].way = w endexists)
    & (o.state[w] != ST_M | !o.wb.busy);
end;

-- invalid ways first, then the lowest eligible way
function pick_victim(o: Machine; pinning: WayOrNone): WayOrNone;
var r: WayOrNone;
begin
  r := WAYS;
  for w: Way do
    if r = WAYS & o.state[w] = ST_I & victim_ok(o, w, pinning) then r := w; endif;
  endfor;
  for w: Way do
    if r = WAYS & victim_ok(o, w, pinning) then r := w; endif;
  endfor;
  return r;
end;

-- a last beat announced or written, or its MSHR waiting to be freed
function last_beat_seen(o: Machine): boolean;
begin
  return exists n: MshrId do
    o.mshr[n].phase = MP_DONE | (o.mshr[n].phase = MP_WAIT & o.mshr[n].beats = DWS)
  endexists;
end;

-- something whose end wakes a load parked for resources; the victim proposal
-- of LS3 can name no way while the reservations and pins it saw are gone
function resource_busy(o: Machine): boolean;
begin
  return o.wb.busy | o.sb.phase != SB_EMPTY
    | exists n: MshrId do o.mshr[n].phase != MP_FREE endexists;
end;

function free_mshr(o: Machine): MshrOrNone;
var r: MshrOrNone;
begin
  r := MSHRS;
  for m: MshrId do
    if r = MSHRS & o.mshr[m].phase = MP_FREE then r := m; endif;
  endfor;
  return r;
end;

------------------------------------------------------------------------------
-- updates of the next state

procedure clear_stage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

-- a write of one doubleword leaves every other copy stale
procedure written(l: Line; d: Dw; w: WayOrNone);
begin
  for v: Way do
    if v != w & !isundefined(st.data[v][d].line) & st.data[v][d].line = l then
      st.data[v][d].stale := true;
    endif;
  endfor;
  st.mem_stale[l][d] := true;
end;

-- The victim's data is dropped, because no load can hit the way before its
-- fill writes it again.
procedure evict(o: Machine; w: Way);
var l: Line;
begin
  assert !(o.sb.phase != SB_EMPTY & o.sb.pinned & o.sb.way = w) "pinned line evicted";
  if o.state[w] != ST_I then
    l := o.tag[w];
    if o.state[w] = ST_M then
      assert !o.wb.busy "dirty victim without a write-back entry";
      st.wb.busy := true;
      st.wb.line := l;
      for d: Dw do st.mem_stale[l][d] := o.data[w][d].stale; endfor;
    endif;
    st.state[w] := ST_I;
    undefine st.data[w];
    if o.reserved & o.reserved_line = l then
      st.reserved := false;
      undefine st.reserved_line;
      st.holdoff := 0;
    endif;
  endif;
end;

procedure wake(i: Slot);
begin
  st.load[i].phase := LD_READY;
  undefine st.load[i].mshr;
end;

------------------------------------------------------------------------------
-- one clock cycle

rule "clock"
  true
==>
var
  o: Machine;
  tag_write: boolean;
  fill_line: Line;
  snooped: boolean;
  snoop_line: Line;
  allocated: Allocation;
  pinning: WayOrNone;
  bank_busy: array[Dw] of boolean;
  tags_busy: boolean;
  aged: boolean;
  x: Stage;
  l: Line;
  d: Dw;
  w: WayOrNone;
  m: MshrOrNone;
  target: MshrOrNone;
  next_ready: 0..2;
  p_slot: Slot;
  claimed: boolean;
  restart: boolean;
begin
  o := st;
  tag_write := false;
  undefine fill_line;
  snooped := false;
  undefine snoop_line;
  allocated.valid := false;
  undefine allocated.line;
  undefine allocated.mshr;

  -- fill beat or grant that arrived last cycle
  if o.fill_now.valid then
    m := o.fill_now.mshr;
    w := o.mshr[m].way;
    l := o.mshr[m].line;
    if o.fill_now.grant_only then
      st.state[w] := ST_M;
      st.mshr[m].phase := MP_DONE;
    else
      d := o.fill_now.beat;
      st.data[w][d].line := l;
      st.data[w][d].stale := o.mem_stale[l][d];
      if d = DWS - 1 then
        st.tag[w] := l;
        st.state[w] := o.mshr[m].grant;
        st.mshr[m].phase := MP_DONE;
        tag_write := true;
        fill_line := l;
      endif;
    endif;
  endif;

  -- loads refused an MSHR wake with the notice of a last beat
  if o.fill_next.valid & (o.fill_next.grant_only | o.fill_next.beat = DWS - 1) then
    for i: Slot do
      if o.load[i].phase = LD_RESOURCE then wake(i); endif;
    endfor;
  endif;

  -- an MSHR is freed the cycle after its last beat and wakes its waiters
  for n: MshrId do
    if o.mshr[n].phase = MP_DONE then
      for i: Slot do
        if o.load[i].phase = LD_FILL & o.load[i].mshr = n then wake(i); endif;
      endfor;
      if o.sb.phase = SB_OWN_WAIT & o.sb.mshr = n then
        st.sb.phase := SB_LOOKUP;
        undefine st.sb.mshr;
      endif;
      undefine st.mshr[n];
      st.mshr[n].phase := MP_FREE;
    endif;
  endfor;

  -- WriteBackAck
  if o.wb_ack then
    for i: Slot do
      if o.load[i].phase = LD_LINE | o.load[i].phase = LD_RESOURCE then wake(i); endif;
    endfor;
    undefine st.wb;
    st.wb.busy := false;
    st.wb_ack := false;
  endif;

  -- snoop on the write-side tag copy, unless a fill writes the tags or the
  -- reserved line is held off
  if o.snoop.valid & !tag_write
     & !(o.holdoff > 0 & o.reserved & o.reserved_line = o.snoop.line) then
    l := o.snoop.line;
    snooped := true;
    snoop_line := l;
    w := way_of(o, l);
    if w != WAYS then
      if o.state[w] = ST_M then
        for e: Dw do st.mem_stale[l][e] := o.data[w][e].stale; endfor;
      endif;
      st.state[w] := ST_I;
    endif;
    if o.reserved & o.reserved_line = l then
      st.reserved := false;
      undefine st.reserved_line;
      st.holdoff := 0;
    endif;
    -- The second hart then writes some bytes of every doubleword. Copies in
    -- the L1 go stale, and the L2 still lacks any L1 write it never got.
    for v: Way do
      for e: Dw do
        if !isundefined(st.data[v][e].line) & st.data[v][e].line = l then
          st.data[v][e].stale := true;
        endif;
      endfor;
    endfor;
    undefine st.snoop;
    st.snoop.valid := false;
  endif;

  pinning := WAYS;
  if o.sb.phase = SB_LOOKUP & !tag_write & !snooped then
    pinning := way_of(o, o.sb.line);
  endif;

  -- LS4: a miss merges into the MSHR it matched in LS3 while that MSHR has
  -- taken no beat, into the previous cycle's allocation or the other pipe's
  -- allocation, or allocates with the victim proposed in LS3 if that way is
  -- still allowed now
  for p: Pipe do
    x := o.ls4[p];
    if x.valid then
      l := o.load[x.slot].line;
      target := MSHRS;
      restart := false;
      if x.mshr != MSHRS then
        if o.mshr[x.mshr].phase = MP_WAIT & o.mshr[x.mshr].beats = 0 then
          assert o.mshr[x.mshr].line = l "LS3 match names another line";
          target := x.mshr;
        else
          cover "merge refused after the first beat" true;
          restart := true;
        endif;
      elsif o.last_alloc.valid & o.last_alloc.line = l then
        cover "miss merges into last cycle's allocation" true;
        target := o.last_alloc.mshr;
      elsif allocated.valid & allocated.line = l then
        cover "miss merges into the other pipe's allocation" true;
        target := allocated.mshr;
      endif;

      -- a wake that has come or is coming in this cycle is not waited for, so a
      -- miss whose event comes now replays instead
      if restart then
        wake(x.slot);
      elsif target != MSHRS then
        st.load[x.slot].phase := LD_FILL;
        st.load[x.slot].mshr := target;
      elsif o.wb.busy & o.wb.line = l & o.wb_ack then
        cover "miss replays as its write-back completes" true;
        wake(x.slot);
      elsif o.wb.busy & o.wb.line = l then
        cover "miss waits for a write-back" true;
        st.load[x.slot].phase := LD_LINE;
      elsif allocated.valid then
        -- one allocation per cycle
        wake(x.slot);
      else
        m := free_mshr(o);
        w := x.victim;
        if m != MSHRS & w != WAYS & victim_ok(o, w, pinning) then
          assert !(exists n: MshrId do o.mshr[n].phase != MP_FREE & o.mshr[n].way = w endexists)
            "two MSHRs fill one way";
          evict(o, w);
          st.mshr[m].phase := MP_WAIT;
          st.mshr[m].line := l;
          st.mshr[m].way := w;
          st.mshr[m].own := false;
          st.mshr[m].upgrade := false;
          st.mshr[m].beats := 0;
          allocated.valid := true;
          allocated.line := l;
          allocated.mshr := m;
          st.load[x.slot].phase := LD_FILL;
          st.load[x.slot].mshr := m;
        elsif m != MSHRS & w != WAYS then
          cover "proposed victim refused in LS4" true;
          wake(x.slot);
        elsif o.wb_ack | last_beat_seen(o) | !resource_busy(o) then
          cover "miss replays as a resource frees" true;
          wake(x.slot);
        else
          cover "miss waits for an MSHR or a victim" true;
          st.load[x.slot].phase := LD_RESOURCE;
        endif;
      endif;
    endif;
  endfor;

  -- LS3: complete or replay; a miss matches the MSHRs and gets a victim
  -- proposal for LS4
  for p: Pipe do
    x := o.ls3[p];
    clear_stage(st.ls4[p]);
    if x.valid then
      l := o.load[x.slot].line;
      d := o.load[x.slot].dw;
      if x.raced then
        -- fill race: the tags changed under this load after its LS1 read
        cover "load replays after a fill race" true;
        wake(x.slot);
      elsif x.forward | x.hit != WAYS then
        if !x.forward then
          assert x.data[x.hit].line = l "load returns another line's data";
          assert !x.data[x.hit].stale "load returns stale data";
        endif;
        undefine st.load[x.slot];
        st.load[x.slot].phase := LD_FREE;
      else
        undefine x.data;
        undefine x.hit;
        undefine x.forward;
        undefine x.raced;
        x.mshr := mshr_on(o, l);
        x.victim := pick_victim(o, pinning);
        st.ls4[p] := x;
      endif;
    endif;
  endfor;

  -- LS2: tag compare against the line state now, MSHR match, forwarding
  for p: Pipe do
    x := o.ls2[p];
    if x.valid then
      l := o.load[x.slot].line;
      d := o.load[x.slot].dw;
      x.hit := WAYS;
      for v: Way do
        if x.match[v] & o.state[v] != ST_I then x.hit := v; endif;
      endfor;
      for v: Way do
        if v != x.hit then undefine x.data[v]; endif;
      endfor;
      undefine x.match;
      x.forward := sb_holds(o, l, d);
    endif;
    st.ls3[p] := x;
  endfor;

  -- LS1: tag copy and data bank read
  for p: Pipe do
    x := o.ls1[p];
    if x.valid then
      l := o.load[x.slot].line;
      d := o.load[x.slot].dw;
      for v: Way do
        x.match[v] := !isundefined(o.tag[v]) & o.tag[v] = l;
        if x.match[v] then x.data[v] := o.data[v][d]; endif;
      endfor;
      x.raced := false;
    endif;
    st.ls2[p] := x;
  endfor;

  -- loads whose line had its tags written since their LS1 read
  if tag_write then
    for p: Pipe do
      if st.ls2[p].valid & o.load[st.ls2[p].slot].line = fill_line then
        st.ls2[p].raced := true;
      endif;
      if st.ls3[p].valid & o.load[st.ls3[p].slot].line = fill_line then
        st.ls3[p].raced := true;
      endif;
    endfor;
  endif;

  -- store-buffer drain
  switch o.sb.phase
  case SB_LOOKUP:
    if !tag_write & !snooped then
      l := o.sb.line;
      w := way_of(o, l);
      if w != WAYS & (o.state[w] = ST_E | o.state[w] = ST_M) then
        st.sb.phase := SB_WRITE;
        st.sb.pinned := true;
        st.sb.way := w;
      elsif w != WAYS then
        st.sb.phase := SB_OWN;
        st.sb.pinned := true;
        st.sb.way := w;
        st.sb.upgrade := true;
      else
        st.sb.phase := SB_OWN;
        st.sb.pinned := false;
        undefine st.sb.way;
        st.sb.upgrade := false;
      endif;
    endif;

  case SB_OWN:
    l := o.sb.line;
    m := mshr_on(o, l);
    if m = MSHRS & o.last_alloc.valid & o.last_alloc.line = l then
      m := o.last_alloc.mshr;
    endif;
    if m = MSHRS & allocated.valid & allocated.line = l then
      m := allocated.mshr;
    endif;
    if m != MSHRS then
      st.sb.phase := SB_OWN_WAIT;
      st.sb.mshr := m;
    elsif !allocated.valid & !(o.wb.busy & o.wb.line = l) then
      m := free_mshr(o);
      if o.sb.upgrade then
        w := o.sb.way;
      else
        w := pick_victim(o, WAYS);
      endif;
      if m != MSHRS & w != WAYS then
        assert !(exists n: MshrId do o.mshr[n].phase != MP_FREE & o.mshr[n].way = w endexists)
          "two MSHRs fill one way";
        if !o.sb.upgrade then evict(o, w); endif;
        st.mshr[m].phase := MP_WAIT;
        st.mshr[m].line := l;
        st.mshr[m].way := w;
        st.mshr[m].own := true;
        st.mshr[m].upgrade := o.sb.upgrade;
        st.mshr[m].beats := 0;
        allocated.valid := true;
        allocated.line := l;
        allocated.mshr := m;
        st.sb.phase := SB_OWN_WAIT;
        st.sb.mshr := m;
      endif;
    endif;

  case SB_WRITE:
    -- each write re-checks the line state; the bytes stay if the line left
    if o.sb.claim != DWS then
      d := o.sb.claim;
      l := o.sb.line;
      w := o.sb.way;
      if (o.state[w] = ST_E | o.state[w] = ST_M) & o.tag[w] = l
         & !(snooped & snoop_line = l) then
        st.data[w][d].line := l;
        st.data[w][d].stale := false;
        written(l, d, w);
        st.state[w] := ST_M;
        st.sb.pending[d] := false;
      else
        cover "drain asks for ownership again" true;
        st.sb.phase := SB_LOOKUP;
        st.sb.pinned := false;
        undefine st.sb.way;
      endif;
    endif;
  else
  endswitch;

  if st.sb.phase != SB_EMPTY
     & !(exists e: Dw do st.sb.pending[e] endexists) then
    undefine st.sb;
    st.sb.phase := SB_EMPTY;
    st.sb.age := 0;
    for i: Slot do
      if st.load[i].phase = LD_RESOURCE then wake(i); endif;
    endfor;
  endif;
  if st.sb.phase != SB_EMPTY & o.sb.phase != SB_EMPTY & o.sb.age < AGE_LIMIT then
    st.sb.age := o.sb.age + 1;
  endif;

  -- LS0: bank and tag-port arbitration for next cycle
  for e: Dw do bank_busy[e] := false; endfor;
  tags_busy := false;
  if o.fill_next.valid & !o.fill_next.grant_only then
    bank_busy[o.fill_next.beat] := true;
    if o.fill_next.beat = DWS - 1 then tags_busy := true; endif;
  endif;

  -- a store-buffer line that has waited AGE_LIMIT cycles goes ahead of loads
  st.sb.claim := DWS;
  aged := st.sb.phase = SB_WRITE & st.sb.age = AGE_LIMIT;
  if aged then
    claimed := false;
    for e: Dw do
      if !claimed & st.sb.pending[e] & !bank_busy[e] then
        cover "aged drain takes a bank from loads" true;
        st.sb.claim := e;
        bank_busy[e] := true;
        claimed := true;
      endif;
    endfor;
  endif;

  -- replays first, then new issue
  next_ready := 0;
  for p: Pipe do
    x := st.ls1[p];
    clear_stage(x);
    if POLL then
      -- polling loads ask every cycle for a bank the drain still needs
      claimed := false;
      for e: Dw do
        if !claimed & !bank_busy[e] & !tags_busy
           & (sb_pending_count(st) = 0 | st.sb.pending[e]) then
          bank_busy[e] := true;
          claimed := true;
        endif;
      endfor;
    else
      p_slot := 0;
      claimed := false;
      for i: Slot do
        if !claimed & o.load[i].phase = LD_READY then
          if next_ready = p then
            p_slot := i;
            claimed := true;
          endif;
        endif;
      endfor;
      if claimed then
        next_ready := next_ready + 1;
      elsif o.issue[p].valid then
        claimed := false;
        for i: Slot do
          if !claimed & st.load[i].phase = LD_FREE & o.load[i].phase = LD_FREE then
            p_slot := i;
            claimed := true;
          endif;
        endfor;
        assert claimed "issue without a free load slot";
        st.load[p_slot].phase := LD_READY;
        st.load[p_slot].line := o.issue[p].line;
        st.load[p_slot].dw := o.issue[p].dw;
      endif;
      if claimed then
        d := st.load[p_slot].dw;
        if !tags_busy & !bank_busy[d] then
          bank_busy[d] := true;
          x.valid := true;
          x.slot := p_slot;
          st.load[p_slot].phase := LD_PIPE;
        endif;
      endif;
    endif;
    st.ls1[p] := x;
  endfor;

  if !aged & st.sb.phase = SB_WRITE then
    claimed := false;
    for e: Dw do
      if !claimed & st.sb.pending[e] & !bank_busy[e] then
        st.sb.claim := e;
        bank_busy[e] := true;
        claimed := true;
      endif;
    endfor;
  endif;

  -- LR: reservation and snoop hold-off
  restart := false;
  if o.lr_request | (LR_SPIN & o.reserved) then
    if o.lr_request then l := o.lr_line; else l := o.reserved_line; endif;
    if held_owned(o, l) then
      st.reserved := true;
      st.reserved_line := l;
      -- no hold-off start while a snoop to the line waits
      if !(o.snoop.valid & o.snoop.line = l) then
        restart := true;
      else
        cover "LR does not restart the hold-off" true;
      endif;
    endif;
  endif;
  if restart then
    st.holdoff := HOLD;
  elsif st.holdoff > 0 then
    st.holdoff := st.holdoff - 1;
  endif;
  st.lr_request := false;
  undefine st.lr_line;

  -- hand-over to next cycle
  st.fill_now := o.fill_next;
  undefine st.fill_next;
  st.fill_next.valid := false;
  for p: Pipe do
    undefine st.issue[p];
    st.issue[p].valid := false;
  endfor;
  st.last_alloc := allocated;
end;

------------------------------------------------------------------------------
-- environment: core, second hart and L2, latched for the next clock

ruleset p: Pipe; l: Line; d: Dw do
  rule "issue load"
    !POLL & !st.issue[p].valid & ready_count(st) <= p
    & free_count(st) > issue_count(st)
  ==>
  begin
    st.issue[p].valid := true;
    st.issue[p].line := l;
    st.issue[p].dw := d;
  end;
end;

ruleset l: Line; d: Dw do
  rule "store commit"
    STORES & (st.sb.phase = SB_EMPTY | (st.sb.line = l & !st.sb.pending[d]))
  ==>
  begin
    if st.sb.phase = SB_EMPTY then
      st.sb.phase := SB_LOOKUP;
      st.sb.line := l;
      for e: Dw do st.sb.pending[e] := false; endfor;
      st.sb.pinned := false;
      st.sb.age := 0;
      st.sb.claim := DWS;
    endif;
    st.sb.pending[d] := true;
  end;
end;

-- no snoop for a line between its first beat and its GrantAck
ruleset l: Line do
  rule "snoop arrives"
    SNOOPS & !st.snoop.valid
    & !(exists m: MshrId do st.mshr[m].phase != MP_FREE & st.mshr[m].line = l
                          & (st.mshr[m].beats > 0 | st.mshr[m].phase = MP_DONE) endexists)
  ==>
  begin
    st.snoop.valid := true;
    st.snoop.line := l;
  end;
end;

-- The L2 answers an MSHR once no snoop to its line is pending. It answers an
-- Upgrade with a Grant only while the L1 still holds the line, which its
-- directory knows because the snoop response comes first.
ruleset m: MshrId; shared: boolean do
  rule "l2 beat"
    !st.fill_next.valid & st.mshr[m].phase = MP_WAIT & st.mshr[m].beats < DWS
    & (st.mshr[m].beats > 0 | !(st.snoop.valid & st.snoop.line = st.mshr[m].line))
    & (!shared | (st.mshr[m].beats = 0 & !st.mshr[m].own))
  ==>
  begin
    st.fill_next.valid := true;
    st.fill_next.mshr := m;
    if st.mshr[m].beats = 0 then
      if st.mshr[m].own then
        st.mshr[m].grant := ST_M;
      elsif shared then
        st.mshr[m].grant := ST_S;
      else
        st.mshr[m].grant := ST_E;
      endif;
    endif;
    if st.mshr[m].upgrade & st.state[st.mshr[m].way] = ST_S
       & st.tag[st.mshr[m].way] = st.mshr[m].line then
      st.fill_next.grant_only := true;
      st.mshr[m].beats := DWS;
    else
      cover "upgrade answered with data" st.mshr[m].upgrade;
      st.fill_next.grant_only := false;
      st.fill_next.beat := st.mshr[m].beats;
      st.mshr[m].beats := st.mshr[m].beats + 1;
    endif;
  end;
end;

rule "write-back ack"
  st.wb.busy & !st.wb_ack
==>
begin
  st.wb_ack := true;
end;

ruleset l: Line do
  rule "lr"
    LR & !st.lr_request & (!LR_SPIN | !st.reserved)
  ==>
  begin
    st.lr_request := true;
    st.lr_line := l;
  end;
end;

------------------------------------------------------------------------------

startstate
begin
  undefine st;
  for w: Way do st.state[w] := ST_I; endfor;
  for l: Line do
    for d: Dw do st.mem_stale[l][d] := false; endfor;
  endfor;
  for p: Pipe do
    clear_stage(st.ls1[p]);
    clear_stage(st.ls2[p]);
    clear_stage(st.ls3[p]);
    clear_stage(st.ls4[p]);
    st.issue[p].valid := false;
  endfor;
  for i: Slot do st.load[i].phase := LD_FREE; endfor;
  for m: MshrId do st.mshr[m].phase := MP_FREE; endfor;
  st.last_alloc.valid := false;
  st.fill_next.valid := false;
  st.fill_now.valid := false;
  st.wb.busy := false;
  st.wb_ack := false;
  st.sb.phase := SB_EMPTY;
  st.sb.age := 0;
  st.snoop.valid := false;
  st.lr_request := false;
  st.reserved := false;
  st.holdoff := 0;
end;

------------------------------------------------------------------------------
-- properties

ruleset l: Line do
  invariant "no two valid ways hold one line"
    forall v: Way do forall w: Way do
      (v != w & st.state[v] != ST_I & st.state[w] != ST_I & st.tag[v] = l)
      -> st.tag[w] != l
    endforall endforall;
end;

-- no lost wakeup: every parked load and the store buffer wait for an event
-- that is still to come
ruleset i: Slot do
  invariant "a load waits on a busy MSHR"
    st.load[i].phase = LD_FILL -> st.mshr[st.load[i].mshr].phase != MP_FREE;

  invariant "a load waits on a busy write-back entry"
    st.load[i].phase = LD_LINE -> st.wb.busy;

  invariant "a load waits on a busy resource"
    st.load[i].phase = LD_RESOURCE
    -> (st.wb.busy | st.sb.phase != SB_EMPTY
        | exists m: MshrId do st.mshr[m].phase != MP_FREE endexists);

  liveness "every load completes" st.load[i].phase = LD_FREE;
end;

invariant "the store buffer waits on a busy MSHR"
  st.sb.phase = SB_OWN_WAIT -> st.mshr[st.sb.mshr].phase != MP_FREE;

liveness "store buffer drains" st.sb.phase = SB_EMPTY;

liveness "every snoop is served" !st.snoop.valid;
