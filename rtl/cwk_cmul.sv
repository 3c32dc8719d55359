// ============================================================================
// cwk_cmul.sv : two-stage pipelined complex multiplier
// ============================================================================

module cwk_cmul #(
    parameter int A_W = 16,
    parameter int B_W = 16
) (
    input  logic                    clk,
    input  logic                    en,
    input  logic signed [  A_W-1:0] a_re,
    input  logic signed [  A_W-1:0] a_im,
    input  logic signed [  B_W-1:0] b_re,
    input  logic signed [  B_W-1:0] b_im,
    output logic signed [A_W+B_W:0] p_re,
    output logic signed [A_W+B_W:0] p_im
);

  localparam int PROD_W = A_W + B_W;
  localparam int SUM_W = A_W + B_W + 1;

  // --------------------------------------------------------------------------
  // Stage 1: partial products
  // --------------------------------------------------------------------------
  logic signed [PROD_W-1:0] re_re_s1;
  logic signed [PROD_W-1:0] im_im_s1;
  logic signed [PROD_W-1:0] re_im_s1;
  logic signed [PROD_W-1:0] im_re_s1;

  always_ff @(posedge clk) begin
    if (en) begin
      re_re_s1 <= a_re * b_re;
      im_im_s1 <= a_im * b_im;
      re_im_s1 <= a_re * b_im;
      im_re_s1 <= a_im * b_re;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: combine
  // --------------------------------------------------------------------------
  // The sums carry no enable. They follow the held products one cycle later,
  // which keeps the enable multiplexer off the adder's critical path.
  always_ff @(posedge clk) begin
    p_re <= SUM_W'(re_re_s1) - SUM_W'(im_im_s1);
    p_im <= SUM_W'(re_im_s1) + SUM_W'(im_re_s1);
  end

endmodule
