// Formal environment of gl_dc_state. A drain write comes only under E or M,
// the snoop pipe holds it off the snooped set, an eviction never meets a
// drain write or a fill of its line, and a fill grants S, E or M.
module gl_dc_state_env
  import gl_pkg::*;
  import gl_dc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input dc_set_t i_load_set[LD_PIPES],
    input dc_set_t i_snoop_set,
    input dc_set_t i_lookup_set,
    input dc_set_t i_drain_set,
    input dc_way_t i_drain_way,
    input dc_set_t i_victim_set[VICTIM_REQS],
    input logic [SBUF_LINES-1:0] i_pin_valid,
    input dc_set_t i_pin_set[SBUF_LINES],
    input dc_way_t i_pin_way[SBUF_LINES],
    input logic i_resv_hold,
    input dc_set_t i_resv_set,
    input dc_way_t i_resv_way,
    input line_ref_t i_lookup_hit,
    input logic [MSHR_NUM-1:0] i_mshr_way_valid,
    input dc_set_t i_mshr_way_set[MSHR_NUM],
    input dc_way_t i_mshr_way_way[MSHR_NUM],
    input line_ref_t i_evict,
    input line_ref_t i_snoop_change,
    input logic i_snoop_invalidate,
    input line_ref_t i_drain_dirty,
    input line_ref_t i_fill,
    input line_state_e i_fill_state,
    input dc_tag_t i_fill_tag,
    input logic i_fill_no_data,
    input line_ref_t i_touch[LD_PIPES]
);

  set_state_t load_state[LD_PIPES];
  set_state_t snoop_state;
  set_state_t lookup_state;
  logic drain_owned;
  logic [VICTIM_REQS-1:0] victim_valid;
  dc_way_t victim_way[VICTIM_REQS];
  line_state_e victim_state[VICTIM_REQS];
  line_state_e evict_state;

  gl_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  gl_dc_state u_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load_set(i_load_set),
      .o_load_state(load_state),
      .i_snoop_set(i_snoop_set),
      .o_snoop_state(snoop_state),
      .i_lookup_set(i_lookup_set),
      .o_lookup_state(lookup_state),
      .i_drain_set(i_drain_set),
      .i_drain_way(i_drain_way),
      .o_drain_owned(drain_owned),
      .i_victim_set(i_victim_set),
      .i_pin_valid(i_pin_valid),
      .i_pin_set(i_pin_set),
      .i_pin_way(i_pin_way),
      .i_resv_hold(i_resv_hold),
      .i_resv_set(i_resv_set),
      .i_resv_way(i_resv_way),
      .i_lookup_hit(i_lookup_hit),
      .i_mshr_way_valid(i_mshr_way_valid),
      .i_mshr_way_set(i_mshr_way_set),
      .i_mshr_way_way(i_mshr_way_way),
      .o_victim_valid(victim_valid),
      .o_victim_way(victim_way),
      .o_victim_state(victim_state),
      .i_evict(i_evict),
      .o_evict_state(evict_state),
      .i_snoop_change(i_snoop_change),
      .i_snoop_invalidate(i_snoop_invalidate),
      .i_drain_dirty(i_drain_dirty),
      .i_fill(i_fill),
      .i_fill_state(i_fill_state),
      .i_fill_tag(i_fill_tag),
      .i_fill_no_data(i_fill_no_data),
      .i_touch(i_touch)
  );

  // Set under watch, chosen once by the solver
  dc_set_t watch_set_r;

  always_ff @(posedge i_clk) begin
    watch_set_r <= watch_set_r;
  end

  assign u_state.formal_set = watch_set_r;

  function automatic logic same_line(input line_ref_t first, input line_ref_t second);
    return first.valid && second.valid && (first.set == second.set) && (first.way == second.way);
  endfunction

  always_comb begin
    if (i_rst_n) begin
      f_drain_owned :
      assume (!i_drain_dirty.valid || ((i_drain_set == i_drain_dirty.set) &&
                                       (i_drain_way == i_drain_dirty.way) && drain_owned));
      f_drain_not_snooped : assume (!same_line(i_drain_dirty, i_snoop_change));
      f_drain_not_evicted : assume (!same_line(i_drain_dirty, i_evict));
      f_fill_not_evicted : assume (!same_line(i_fill, i_evict));
      f_fill_granted : assume (!i_fill.valid || (i_fill_state != LINE_I));
    end
  end

endmodule
