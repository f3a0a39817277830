// Reset of the synthesized gl_lsu from unknown state, in Icarus with the ASAP7 cell models
`timescale 1ns / 1ps

module gl_lsu_reset_tb;

  localparam int PERIOD = 10;
  localparam int AFTER_RESET_CYCLES = 200;
  localparam int RSP_CREDITS = 4;
  localparam int SNP_CREDITS = 2;

  logic clk;
  logic rst_n;
  int   reset_cycles;
  int   cycle;
  int   failures;
  int   rsp_credits;
  int   snp_credits;
  bit   in_reset;

  // Idle inputs
  // Every input is held at its idle value from time zero, so only the flops and macros start unknown.
  gl_lsu u_lsu (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_dec_ld_valid('0),
      .i_dec_ld_pc('0),
      .i_dec_ld_size('0),
      .i_dec_ld_signed('0),
      .i_dec_ld_tag('0),
      .i_dec_st_valid('0),
      .i_dec_st_pc('0),
      .i_dec_st_tag('0),
      .i_disp_ld_valid('0),
      .i_disp_ld_rob_id('0),
      .i_disp_ld_has_dest('0),
      .i_disp_ld_ptag('0),
      .i_disp_ld_size('0),
      .i_disp_ld_signed('0),
      .i_disp_ld_atomic('0),
      .i_disp_ld_amo_op('0),
      .i_disp_ld_aq('0),
      .i_disp_ld_rl('0),
      .i_disp_ld_pc('0),
      .i_disp_ld_dec_tag('0),
      .i_disp_ld_pred_used('0),
      .i_disp_ld_pred_value('0),
      .i_disp_st_valid('0),
      .i_disp_st_older('0),
      .i_disp_st_rob_id('0),
      .i_disp_st_size('0),
      .i_disp_st_atomic('0),
      .i_disp_st_amo_op('0),
      .i_disp_st_aq('0),
      .i_disp_st_rl('0),
      .i_disp_st_pc('0),
      .i_disp_st_dec_tag('0),
      .i_ld_issue_valid('0),
      .i_ld_issue_ldq_idx('0),
      .i_ld_issue_base('0),
      .i_ld_issue_imm('0),
      .i_ld_issue_size('0),
      .i_st_issue_valid('0),
      .i_st_issue_stq_idx('0),
      .i_st_issue_base('0),
      .i_st_issue_imm('0),
      .i_st_issue_size('0),
      .i_st_data_valid('0),
      .i_st_data_stq_idx('0),
      .i_st_data('0),
      .i_flush_valid('0),
      .i_flush_rob_id('0),
      .i_flush_inclusive('0),
      .i_commit_ld_valid('0),
      .i_commit_st_valid('0),
      .i_rob_head('0),
      .i_satp('0),
      .i_priv(2'd3),
      .i_sum('0),
      .i_mxr('0),
      .i_sfence_valid('0),
      .i_sfence_rs1_valid('0),
      .i_sfence_vaddr('0),
      .i_sfence_rs2_valid('0),
      .i_sfence_asid('0),
      .i_reg_valid('0),
      .i_reg_write('0),
      .i_reg_addr('0),
      .i_reg_wdata('0),
      .i_ptw_req_ready(1'b1),
      .i_ptw_rsp_valid('0),
      .i_ptw_rsp_id('0),
      .i_ptw_rsp_page_fault('0),
      .i_ptw_rsp_access_fault('0),
      .i_ptw_rsp_ppn('0),
      .i_ptw_rsp_level('0),
      .i_ptw_rsp_perm('0),
      .i_l2_req_credit('0),
      .i_l2_rsp_valid('0),
      .i_l2_rsp_op('0),
      .i_l2_rsp_id('0),
      .i_l2_rsp_state('0),
      .i_l2_rsp_error('0),
      .i_l2_rsp_beat('0),
      .i_l2_rsp_data('0),
      .i_l2_snp_valid('0),
      .i_l2_snp_op('0),
      .i_l2_snp_id('0),
      .i_l2_snp_line('0),
      .i_l2_snp_colour('0),
      .i_l2_dat_wb_credit('0),
      .i_l2_dat_snp_credit('0)
  );

  task automatic fail(input string name, input string what, input logic [7:0] value);
    failures++;
    if (failures <= 50) begin
      if (in_reset) begin
        $display("gls-reset: cycle %0d in reset, %s %s: %0b", cycle, name, what, value);
      end else begin
        $display("gls-reset: cycle %0d after reset, %s %s: %0b", cycle, name, what, value);
      end
    end
  endtask

  // A control output must be known after the first reset edge, and one that the interface holds low
  // in reset must be 0 while i_rst_n is low
  task automatic control(input string name, input logic [7:0] value, input bit low_in_reset);
    if ($isunknown(value)) begin
      fail(name, "unknown", value);
    end else if (in_reset && low_in_reset && value != '0) begin
      fail(name, "high", value);
    end
  endtask

  task automatic check_outputs();
    control("o_pred_valid", 8'(u_lsu.o_pred_valid), 1);
    control("o_disp_ld_ready", 8'(u_lsu.o_disp_ld_ready), 1);
    control("o_disp_st_ready", 8'(u_lsu.o_disp_st_ready), 1);
    control("o_ld_issue_ready", 8'(u_lsu.o_ld_issue_ready), 1);
    control("o_st_issue_ready", 8'(u_lsu.o_st_issue_ready), 1);
    control("o_st_data_ready", 8'(u_lsu.o_st_data_ready), 1);
    control("o_wakeup_valid", 8'(u_lsu.o_wakeup_valid), 1);
    control("o_wb_valid", 8'(u_lsu.o_wb_valid), 1);
    control("o_wb_cancel", 8'(u_lsu.o_wb_cancel), 1);
    control("o_ld_cmpl_valid", 8'(u_lsu.o_ld_cmpl_valid), 1);
    control("o_ld_cmpl_flush_younger", 8'(u_lsu.o_ld_cmpl_flush_younger), 0);
    control("o_st_cmpl_valid", 8'(u_lsu.o_st_cmpl_valid), 1);
    control("o_head_cmpl_valid", 8'(u_lsu.o_head_cmpl_valid), 1);
    control("o_head_started", 8'(u_lsu.o_head_started), 1);
    control("o_flush_req_valid", 8'(u_lsu.o_flush_req_valid), 1);
    control("o_commit_st_ready", 8'(u_lsu.o_commit_st_ready), 1);
    control("o_reg_ready", 8'(u_lsu.o_reg_ready), 1);
    control("o_reg_rvalid", 8'(u_lsu.o_reg_rvalid), 1);
    control("o_store_path_empty", 8'(u_lsu.o_store_path_empty), 0);
    control("o_err_irq", 8'(u_lsu.o_err_irq), 0);
    control("o_ptw_req_valid", 8'(u_lsu.o_ptw_req_valid), 1);
    control("o_l2_req_valid", 8'(u_lsu.o_l2_req_valid), 1);
    control("o_l2_rsp_credit", 8'(u_lsu.o_l2_rsp_credit), 1);
    control("o_l2_snp_credit", 8'(u_lsu.o_l2_snp_credit), 1);
    control("o_l2_dat_valid", 8'(u_lsu.o_l2_dat_valid), 1);

    // Register port ready in every cycle out of reset
    if (!in_reset && u_lsu.o_reg_ready !== 1'b1) begin
      fail("o_reg_ready", "not high", 8'(u_lsu.o_reg_ready));
    end

    // Credits returned after reset
    if (!in_reset) begin
      rsp_credits += int'(u_lsu.o_l2_rsp_credit === 1'b1);
      snp_credits += int'(u_lsu.o_l2_snp_credit === 1'b1);
    end
  endtask

  initial begin
    string vcd;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) begin
      reset_cycles = 8;
    end
    if ($value$plusargs("vcd=%s", vcd)) begin
      $dumpfile(vcd);
      $dumpvars(0, gl_lsu_reset_tb);
    end
    $display("gls-reset: reset held for %0d cycles, then %0d idle cycles", reset_cycles,
             AFTER_RESET_CYCLES);

    // Clock and reset
    // Inputs change 1 ns after the rising edge and outputs are checked at the falling edge, so the
    // first check sees the outputs of the first reset edge.
    clk = 1'b0;
    rst_n = reset_cycles == 0;
    failures = 0;
    rsp_credits = 0;
    snp_credits = 0;
    for (cycle = 0; cycle < reset_cycles + AFTER_RESET_CYCLES; cycle++) begin
      #(PERIOD / 2) clk = 1'b1;
      #1 rst_n = cycle + 1 >= reset_cycles;
      in_reset = !rst_n;
      #(PERIOD / 2 - 1) clk = 1'b0;
      check_outputs();
    end

    if (rsp_credits != RSP_CREDITS || snp_credits != SNP_CREDITS) begin
      $display(
          "gls-reset: %0d response and %0d snoop credits returned after reset, expected %0d and %0d",
          rsp_credits, snp_credits, RSP_CREDITS, SNP_CREDITS);
      failures++;
    end
    if (failures == 0) begin
      $display("gls-reset: PASS");
    end else begin
      $display("gls-reset: FAIL, %0d failures", failures);
    end
    $finish;
  end

endmodule
