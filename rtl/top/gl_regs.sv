// Register block: run-time enables, the imprecise-error log and event counters
module gl_regs
  import gl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input logic i_reg_valid,
    input logic i_reg_write,
    input logic [REG_ADDR_WIDTH-1:0] i_reg_addr,
    input xlen_t i_reg_wdata,
    output logic o_reg_ready,
    output logic o_reg_rvalid,
    output xlen_t o_reg_rdata,

    // Run-time enables
    output logic o_vp_enable,
    output logic o_vpf_enable,
    output logic o_mdp_enable,

    // Error sources
    input logic i_err_valid,
    input paddr_t i_err_addr,
    input logic [ERR_SOURCE_WIDTH-1:0] i_err_source,
    input logic i_protocol_err,
    output logic o_err_irq,

    // Events, each a count for this cycle
    input logic [EVENT_COUNT_WIDTH-1:0] i_event[EVENTS]
);

  // Register words and fields
  localparam int WORD_OFFSET_WIDTH = DW_OFFSET_WIDTH;
  localparam int WORD_WIDTH = REG_ADDR_WIDTH - WORD_OFFSET_WIDTH;
  localparam int COUNTER_INDEX_WIDTH = $clog2(EVENTS);
  localparam int CTRL_WIDTH = 3;
  localparam int CTRL_VP = 0;
  localparam int CTRL_VPF = 1;
  localparam int CTRL_MDP = 2;
  localparam int ERR_STATUS_VALID = 0;
  localparam int ERR_STATUS_PROTOCOL = 1;

  logic [CTRL_WIDTH-1:0] ctrl_r;
  logic err_valid_r;
  logic err_protocol_r;
  paddr_t err_addr_r;
  logic [ERR_SOURCE_WIDTH-1:0] err_source_r;
  xlen_t counter_r[EVENTS];
  logic rvalid_r;
  xlen_t rdata_r;
  xlen_t rdata_nxt;
  logic take;
  logic write;
  logic err_clear;
  logic [WORD_WIDTH-1:0] word;
  logic [WORD_WIDTH-1:0] counter_word;

  // Ready from the first cycle after reset, because no state here needs longer to settle
  assign o_reg_ready = i_rst_n;
  assign take = i_reg_valid && o_reg_ready;
  assign write = take && i_reg_write;
  assign err_clear = write && (i_reg_addr == REG_ERR_STATUS) && i_reg_wdata[ERR_STATUS_VALID];
  assign word = i_reg_addr[REG_ADDR_WIDTH-1:WORD_OFFSET_WIDTH];
  assign counter_word = word - REG_COUNTER_BASE[REG_ADDR_WIDTH-1:WORD_OFFSET_WIDTH];

  // Control and error log
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '1;
      err_valid_r <= 1'b0;
      err_protocol_r <= 1'b0;
      err_addr_r <= '0;
      err_source_r <= '0;
    end else begin
      if (write && (i_reg_addr == REG_CTRL)) begin
        ctrl_r <= i_reg_wdata[CTRL_WIDTH-1:0];
      end

      if (err_clear) begin
        err_valid_r <= 1'b0;
      end
      if (write && (i_reg_addr == REG_ERR_STATUS) && i_reg_wdata[ERR_STATUS_PROTOCOL]) begin
        err_protocol_r <= 1'b0;
      end

      // First error until cleared, including one in the clearing cycle
      if (i_err_valid && (!err_valid_r || err_clear)) begin
        err_valid_r  <= 1'b1;
        err_addr_r   <= i_err_addr;
        err_source_r <= i_err_source;
      end
      if (i_protocol_err) begin
        err_protocol_r <= 1'b1;
      end
    end
  end

  // Counters. The events are registered before the add, because several of them come late in
  // the cycle from the allocator and the prefetch engine.
  function automatic bit counter_built(input event_e counter);
    case (counter)
      EVT_PRED_MADE, EVT_PRED_USED, EVT_PRED_WRONG, EVT_VT_HITS: return VP_EN;
      EVT_PF_ISSUED, EVT_PF_DROPPED, EVT_PF_FILLED: return VPF_EN;
      default: return 1'b1;
    endcase
  endfunction

  for (genvar event_index = 0; event_index < EVENTS; event_index++) begin : g_counter
    if (counter_built(event_e'(event_index))) begin : g_built
      logic [EVENT_COUNT_WIDTH-1:0] event_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          event_r <= '0;
        end else begin
          event_r <= i_event[event_index];
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          counter_r[event_index] <= '0;
        end else if (write && (i_reg_addr >= REG_COUNTER_BASE) &&
                     (counter_word == WORD_WIDTH'(event_index))) begin
          counter_r[event_index] <= i_reg_wdata;
        end else begin
          counter_r[event_index] <= counter_r[event_index] + XLEN'(event_r);
        end
      end
    end else begin : g_absent
      // A feature left out of the build keeps no counter, which reads 0 and ignores writes
      logic unused_event;

      assign unused_event = ^i_event[event_index];
      assign counter_r[event_index] = '0;
    end
  end

  // Read port
  always_comb begin
    rdata_nxt = '0;
    case (i_reg_addr)
      REG_CTRL: rdata_nxt = XLEN'(ctrl_r);
      REG_ERR_STATUS: rdata_nxt = XLEN'({err_protocol_r, err_valid_r});
      REG_ERR_ADDR: rdata_nxt = XLEN'(err_addr_r);
      REG_ERR_INFO: rdata_nxt = XLEN'(err_source_r);
      REG_BUILD: rdata_nxt = XLEN'({MDP_EN, VPF_EN, VP_EN});
      default: begin
        if ((i_reg_addr >= REG_COUNTER_BASE) && (counter_word < WORD_WIDTH'(EVENTS))) begin
          rdata_nxt = counter_r[counter_word[COUNTER_INDEX_WIDTH-1:0]];
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      rdata_r  <= '0;
    end else begin
      rvalid_r <= take && !i_reg_write;
      rdata_r  <= rdata_nxt;
    end
  end

  assign o_reg_rvalid = rvalid_r;
  assign o_reg_rdata = rdata_r;
  assign o_vp_enable = ctrl_r[CTRL_VP] && VP_EN;
  assign o_vpf_enable = ctrl_r[CTRL_VPF] && VPF_EN;
  assign o_mdp_enable = ctrl_r[CTRL_MDP] && MDP_EN;
  assign o_err_irq = err_valid_r || err_protocol_r;

`ifndef SYNTHESIS
  a_aligned_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_reg_valid |-> i_reg_addr[WORD_OFFSET_WIDTH-1:0] == '0);

  // Reset and read handshake
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_reg_ready);
  a_ready_out_of_reset :
  assert property (@(posedge i_clk) i_rst_n |-> o_reg_ready);
  a_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_reg_valid && o_reg_ready && !i_reg_write |=> o_reg_rvalid);
  a_rvalid_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rvalid |-> $past(
      i_rst_n && i_reg_valid && o_reg_ready && !i_reg_write
  ));
  a_no_rvalid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_reg_rvalid);
`endif

endmodule
