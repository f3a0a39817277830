// Formal environment of gl_mshr_wbb. The MSHRs allocate only free entries,
// the cache sends victim data only to an entry that waits for it, and the L2
// acknowledges only a WriteBack whose request and beats it has taken.
module gl_mshr_wbb_env
  import gl_pkg::*;
  import gl_mshr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input wbb_new_t i_new,
    input logic i_victim_data_valid,
    input wbb_id_t i_victim_data_wbb_id,
    input dc_tag_t i_victim_data_tag,
    input line_data_t i_victim_data,
    input logic i_req_taken,
    input logic i_beat_taken,
    input logic i_ack_valid,
    input wbb_id_t i_ack_id,
    input logic i_ack_error,
    input logic i_install_valid,
    input line_addr_t i_install_line,
    input line_addr_t i_snoop_line,
    input dc_set_t i_snoop_set,
    input logic i_snoop_taken,
    input logic i_track_pick
);

  logic [WBB_NUM-1:0] valid;
  logic [WBB_NUM-1:0] known;
  line_addr_t line[WBB_NUM];
  dc_set_t set[WBB_NUM];
  logic req_valid;
  wbb_id_t req_id;
  line_addr_t req_line;
  colour_t req_colour;
  logic beat_valid;
  wbb_id_t beat_id;
  logic beat;
  beat_data_t beat_data;
  logic ack_unexpected;
  logic freed;
  logic err_valid;
  paddr_t err_addr;
  logic snoop_hit;
  logic snoop_pending;
  line_data_t snoop_data;

  gl_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  gl_mshr_wbb u_wbb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_new(i_new),
      .i_victim_data_valid(i_victim_data_valid),
      .i_victim_data_wbb_id(i_victim_data_wbb_id),
      .i_victim_data_tag(i_victim_data_tag),
      .i_victim_data(i_victim_data),
      .o_valid(valid),
      .o_known(known),
      .o_line(line),
      .o_set(set),
      .o_req_valid(req_valid),
      .o_req_id(req_id),
      .o_req_line(req_line),
      .o_req_colour(req_colour),
      .i_req_taken(i_req_taken),
      .o_beat_valid(beat_valid),
      .o_beat_id(beat_id),
      .o_beat(beat),
      .o_beat_data(beat_data),
      .i_beat_taken(i_beat_taken),
      .i_ack_valid(i_ack_valid),
      .i_ack_id(i_ack_id),
      .i_ack_error(i_ack_error),
      .o_ack_unexpected(ack_unexpected),
      .o_freed(freed),
      .o_err_valid(err_valid),
      .o_err_addr(err_addr),
      .i_install_valid(i_install_valid),
      .i_install_line(i_install_line),
      .i_snoop_line(i_snoop_line),
      .i_snoop_set(i_snoop_set),
      .o_snoop_hit(snoop_hit),
      .o_snoop_pending(snoop_pending),
      .o_snoop_data(snoop_data),
      .i_snoop_taken(i_snoop_taken)
  );

  assign u_wbb.track_pick = i_track_pick;

  always_comb begin
    if (i_rst_n) begin
      f_new_free : assume (!(i_new.valid && valid[i_new.id]));
      f_data_awaited :
      assume (!i_victim_data_valid || (valid[i_victim_data_wbb_id] && !known[i_victim_data_wbb_id]));
      f_ack_expected : assume (!ack_unexpected);
    end
  end

endmodule
