// Cover points of the test plan in the register block

module gl_regs_cover #(
    parameter int ADDR_WIDTH = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_reg_valid,
    input logic i_reg_write,
    input logic [ADDR_WIDTH-1:0] i_reg_addr,
    input logic o_reg_ready,
    input logic i_err_valid,
    input logic i_protocol_err,
    input logic o_err_irq,
    input logic o_vp_enable,
    input logic o_vpf_enable,
    input logic o_mdp_enable
);

  // Register map of gl_pkg
  localparam logic [ADDR_WIDTH-1:0] REG_CTRL = 12'h000;
  localparam logic [ADDR_WIDTH-1:0] REG_ERR_STATUS = 12'h008;
  localparam logic [ADDR_WIDTH-1:0] REG_COUNTER_BASE = 12'h100;

  default clocking @(posedge i_clk);
  endclocking

  logic write;
  logic read;
  assign write = i_reg_valid && o_reg_ready && i_reg_write;
  assign read = i_reg_valid && o_reg_ready && !i_reg_write;

  c_ctrl_write: cover property (disable iff (!i_rst_n) write && i_reg_addr == REG_CTRL);
  c_err_status_write: cover property (disable iff (!i_rst_n) write && i_reg_addr == REG_ERR_STATUS && o_err_irq);
  c_counter_read: cover property (disable iff (!i_rst_n) read && i_reg_addr >= REG_COUNTER_BASE);
  c_counter_write: cover property (disable iff (!i_rst_n) write && i_reg_addr >= REG_COUNTER_BASE);
  c_error_while_logged: cover property (disable iff (!i_rst_n) i_err_valid && o_err_irq);
  c_protocol_error_logged: cover property (disable iff (!i_rst_n) i_protocol_err);
  c_predictors_disabled: cover property (disable iff (!i_rst_n) !o_vp_enable && !o_vpf_enable && !o_mdp_enable);

endmodule

bind gl_regs gl_regs_cover #(.ADDR_WIDTH(REG_ADDR_WIDTH)) u_cover (.*);
