// ============================================================================
// cwk_vce_canc_lane_chk.sv : MAC lane accumulator range assertions
// ============================================================================

module cwk_vce_canc_lane_chk
  import cwk_vce_pkg::*;
#(
    parameter int PROD_W = COEF_W + Z_W + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     sum_valid_q,
    input logic signed [ ACC_W-1:0] acc_re_base,
    input logic signed [ ACC_W-1:0] acc_im_base,
    input logic signed [PROD_W-1:0] prod_re,
    input logic signed [PROD_W-1:0] prod_im
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Exact sums
  // ==========================================================================
  logic signed [ACC_W:0] wide_re;
  logic signed [ACC_W:0] wide_im;

  assign wide_re = (ACC_W + 1)'(acc_re_base) + (ACC_W + 1)'(prod_re);
  assign wide_im = (ACC_W + 1)'(acc_im_base) + (ACC_W + 1)'(prod_im);

  // ==========================================================================
  // Range
  // ==========================================================================
  a_acc_re_range :
  assert property (sum_valid_q |-> wide_re[ACC_W] == wide_re[ACC_W-1]);

  a_acc_im_range :
  assert property (sum_valid_q |-> wide_im[ACC_W] == wide_im[ACC_W-1]);

  a_prod_known :
  assert property (sum_valid_q |-> !$isunknown({prod_re, prod_im}));

endmodule

bind cwk_vce_canc_lane cwk_vce_canc_lane_chk u_canc_lane_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sum_valid_q(sum_valid_q),
    .acc_re_base(acc_re_base),
    .acc_im_base(acc_im_base),
    .prod_re    (prod_re),
    .prod_im    (prod_im)
);
