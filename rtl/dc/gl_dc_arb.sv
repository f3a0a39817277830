// Bank and tag-port arbitration of the data cache, decided combinationally in
// the cycle the macros are addressed. A fill beat takes its half of the banks,
// and the line engine reads one way where the fill leaves it free. Loads then
// take free banks, pipe 0 first, and always keep their own tag copy, while the
// drain gets what is left unless it is urgent or meets a value prefetch.
module gl_dc_arb
  import gl_pkg::*;
  import gl_dc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Load pipes in LS0
    input dc_ls0_req_t i_ls0_req[LD_PIPES],
    input logic [LD_PIPES-1:0] i_ls0_prefetch,
    output logic [LD_PIPES-1:0] o_load_grant,
    output logic [LD_PIPES-1:0] o_load_tag_grant,

    // Fill beat
    input logic i_fill_data,
    input logic i_fill_beat,
    input dc_way_t i_fill_way,
    input logic i_tag_write,

    // Line engine
    input logic i_op_valid,
    input dc_way_t i_op_way,
    input logic i_op_need_tag,
    input half_mask_t i_op_need_half,
    output logic o_op_tag_grant,
    output half_mask_t o_op_half_grant,

    // Write-side tag lookups
    input  logic i_snp_valid,
    input  logic i_snp_allowed,
    output logic o_snp_ready,
    input  logic i_lookup_valid,
    output logic o_lookup_grant,

    // Store-buffer drain
    input logic i_drain_valid,
    input logic i_drain_urgent,
    input dc_bank_t i_drain_bank,
    output logic o_drain_grant
);

  logic [DC_BANKS-1:0] bank_busy;
  logic [LD_PIPES-1:0] load_req;
  logic [LD_PIPES-1:0] load_free;
  logic drain_urgent;
  logic [LD_PIPES-1:0] drain_first;
  logic write_tag_busy;

  // Line engine, beside the fill
  always_comb begin
    for (int h = 0; h < DC_HALVES; h++) begin
      o_op_half_grant[h] = i_rst_n && i_op_valid && i_op_need_half[h] &&
          !(i_fill_data && i_fill_beat == h[HALF_WIDTH-1:0] && i_fill_way == i_op_way);
    end
  end

  // A snoop lookup goes ahead of the engine's tag read
  assign o_op_tag_grant = i_rst_n && i_op_valid && i_op_need_tag &&
      !(i_tag_write && i_fill_way == i_op_way) && !(i_snp_valid && o_snp_ready);

  // Banks taken by the fill and the line engine
  always_comb begin
    for (int b = 0; b < DC_BANKS; b++) begin
      bank_busy[b] = (i_fill_data && i_fill_beat == b[DC_BANK_WIDTH-1]) ||
          o_op_half_grant[b/HALF_BANKS];
    end
  end

  // Loads
  assign drain_urgent = i_drain_valid && i_drain_urgent;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      load_req[p] = i_ls0_req[p].valid;
      drain_first[p] = drain_urgent || (i_drain_valid && i_ls0_prefetch[p]);
      load_free[p] = i_rst_n && i_ls0_req[p].valid && !bank_busy[i_ls0_req[p].bank] &&
          !i_tag_write && !(drain_first[p] && i_drain_bank == i_ls0_req[p].bank);
    end
  end

  // Each pipe has its own tag copy, so only a tag write takes it away. A load
  // that keeps its tag port without its bank still finds out whether it misses.
  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      o_load_tag_grant[p] = i_rst_n && i_ls0_req[p].valid && !i_tag_write;
    end
  end

  // Pipe 1 shares pipe 0's read when both want the same set and bank. Otherwise pipe 0
  // wins the bank, unless it carries a prefetch and pipe 1 a load.
  logic bank_clash;

  assign bank_clash = i_ls0_req[0].bank == i_ls0_req[1].bank &&
      i_ls0_req[0].set != i_ls0_req[1].set;
  assign o_load_grant[0] = load_free[0] &&
      !(i_ls0_prefetch[0] && !i_ls0_prefetch[1] && load_free[1] && bank_clash);
  assign o_load_grant[1] = load_free[1] && !(o_load_grant[0] && bank_clash);

  // Drain
  always_comb begin
    o_drain_grant = i_rst_n && i_drain_valid && !bank_busy[i_drain_bank];
    if (!i_drain_urgent) begin
      for (int p = 0; p < LD_PIPES; p++) begin
        if (o_load_grant[p] && i_ls0_req[p].bank == i_drain_bank) begin
          o_drain_grant = 1'b0;
        end
      end
    end
  end

  // Write-side tag copy: fill, snoop, engine, drain lookup
  assign o_snp_ready = i_rst_n && i_snp_allowed && !i_tag_write;
  assign write_tag_busy = i_tag_write || (i_snp_valid && o_snp_ready) || o_op_tag_grant;
  assign o_lookup_grant = i_rst_n && i_lookup_valid && !write_tag_busy;

`ifndef SYNTHESIS
  // Users of every bank. A load reads all ways of its bank and the drain holds
  // its bank, while a fill beat or an engine read takes one way of it.
  logic [DC_BANKS-1:0] fill_bank;
  logic [DC_BANKS-1:0] engine_bank;
  logic [DC_BANKS-1:0] load_bank;
  logic [DC_BANKS-1:0] drain_bank;
  logic [DC_BANKS-1:0] bank_clash_seen;
  logic load_row_clash;
  logic banks_exclusive;

  always_comb begin
    for (int b = 0; b < DC_BANKS; b++) begin
      fill_bank[b]   = i_fill_data && (i_fill_beat == b[DC_BANK_WIDTH-1]);
      engine_bank[b] = o_op_half_grant[b/HALF_BANKS];
      drain_bank[b]  = o_drain_grant && (i_drain_bank == dc_bank_t'(b));
      load_bank[b]   = 1'b0;
      for (int p = 0; p < LD_PIPES; p++) begin
        load_bank[b] |= o_load_grant[p] && (i_ls0_req[p].bank == dc_bank_t'(b));
      end
      bank_clash_seen[b] = (load_bank[b] && (fill_bank[b] || engine_bank[b] || drain_bank[b])) ||
          (drain_bank[b] && (fill_bank[b] || engine_bank[b])) ||
          (fill_bank[b] && engine_bank[b] && (i_fill_way == i_op_way));
    end
    load_row_clash = (o_load_grant == '1) && bank_clash;
  end

  assign banks_exclusive = (bank_clash_seen == '0) && !load_row_clash;

  // The last fill beat takes every tag port but the engine's other ways
  logic tag_write_alone;

  assign tag_write_alone = !i_tag_write ||
      ((o_load_grant == '0) && (o_load_tag_grant == '0) && !o_snp_ready && !o_lookup_grant &&
       !(o_op_tag_grant && (i_op_way == i_fill_way)));

  // An urgent drain gets any bank the fill and engine leave, and a demand
  // load on pipe 0 any bank that they and an urgent drain leave
  logic urgent_drain_served;
  logic load0_served;

  assign urgent_drain_served = !(i_drain_valid && i_drain_urgent) ||
      fill_bank[i_drain_bank] || engine_bank[i_drain_bank] || o_drain_grant;
  assign load0_served = !(i_ls0_req[0].valid && !i_ls0_prefetch[0]) || i_tag_write ||
      fill_bank[i_ls0_req[0].bank] || engine_bank[i_ls0_req[0].bank] ||
      (i_drain_valid && i_drain_urgent && (i_drain_bank == i_ls0_req[0].bank)) ||
      o_load_grant[0];

  // A value prefetch yields its bank to a waiting drain and to a load on the other pipe
  logic prefetch_yields;

  always_comb begin
    prefetch_yields = !(o_load_grant[0] && i_ls0_prefetch[0] && bank_clash &&
        load_free[1] && !i_ls0_prefetch[1]);
    for (int p = 0; p < LD_PIPES; p++) begin
      prefetch_yields &= !(o_load_grant[p] && i_ls0_prefetch[p] && i_drain_valid &&
          (i_ls0_req[p].bank == i_drain_bank));
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      f_banks_exclusive : assert (banks_exclusive);
      f_tag_write_alone : assert (tag_write_alone);
      f_urgent_drain : assert (urgent_drain_served);
      f_load0_served : assert (load0_served);
      f_prefetch_yields : assert (prefetch_yields);
    end
  end
`else
  a_load_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_load_grant & ~load_req) == '0);
  a_load_grant_has_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_load_grant & ~o_load_tag_grant) == '0);
  a_drain_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain_grant |-> i_drain_valid);
  a_lookup_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_grant |-> i_lookup_valid);
  a_engine_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_tag_grant || o_op_half_grant != '0 |-> i_op_valid);
  a_lookup_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lookup_grant |-> !i_tag_write && !o_op_tag_grant && !(i_snp_valid && o_snp_ready));
  a_engine_tag_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_tag_grant |-> !(i_snp_valid && o_snp_ready));
  a_banks_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) banks_exclusive);
  a_tag_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_write_alone);
  a_urgent_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) urgent_drain_served);
  a_load0_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load0_served);
  a_prefetch_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prefetch_yields);
`endif
`endif

endmodule
