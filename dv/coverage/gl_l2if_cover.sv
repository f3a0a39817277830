// Cover points of the test plan on the L2 link

module gl_l2if_cover #(
    parameter int CREDIT_WIDTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_req_valid,
    input logic o_req_ready,
    input logic i_dat_valid,
    input logic o_dat_ready,
    input logic o_l2_req_valid,
    input logic [CREDIT_WIDTH-1:0] req_credit_r,
    input logic [CREDIT_WIDTH-1:0] wb_credit_r,
    input logic [CREDIT_WIDTH-1:0] snp_dat_credit_r,
    input logic o_l2_dat_valid,
    input logic i_l2_snp_valid,
    input logic o_snp_valid,
    input logic i_snp_ready
);

  default clocking @(posedge i_clk);
  endclocking

  // Credits
  c_request_last_credit: cover property (disable iff (!i_rst_n) o_l2_req_valid && req_credit_r == CREDIT_WIDTH'(1));
  c_request_without_credit: cover property (disable iff (!i_rst_n) i_req_valid && !o_req_ready);
  c_data_without_credit: cover property (disable iff (!i_rst_n) i_dat_valid && !o_dat_ready);
  c_writeback_last_credit: cover property (disable iff (!i_rst_n) o_l2_dat_valid && wb_credit_r == CREDIT_WIDTH'(1));
  c_snoop_data_last_credit: cover property (disable iff (!i_rst_n)
      o_l2_dat_valid && snp_dat_credit_r == CREDIT_WIDTH'(1));

  // Snoops
  c_snoop_arrives: cover property (disable iff (!i_rst_n) i_l2_snp_valid);
  c_snoop_waits_for_cache: cover property (disable iff (!i_rst_n) o_snp_valid && !i_snp_ready);

endmodule

bind gl_l2if gl_l2if_cover #(.CREDIT_WIDTH(CREDIT_WIDTH)) u_cover (.*);
