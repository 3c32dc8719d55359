// ============================================================================
// cwk_pcd_cmul.sv : two-stage complex multiplier with split products
// ============================================================================

module cwk_pcd_cmul #(
    parameter int A_W   = 16,
    parameter int B_W   = 18,
    parameter int PARTS = 2,
    parameter int C_W   = 1,
    parameter int P_W   = A_W + B_W + 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic signed [A_W-1:0] a_re,
    input  logic signed [A_W-1:0] a_im,
    input  logic signed [B_W-1:0] b_re,
    input  logic signed [B_W-1:0] b_im,
    input  logic signed [C_W-1:0] c_re,
    input  logic signed [C_W-1:0] c_im,
    output logic signed [P_W-1:0] p_re,
    output logic signed [P_W-1:0] p_im
);

  // ==========================================================================
  // Operand slices
  // ==========================================================================
  // A full 16x18 product does not fit one stage at the slow corner, so b is
  // cut into PARTS slices and each slice product gets its own register. The
  // slices below the top one are unsigned and get a zero sign bit.
  localparam int PART_W = (B_W + PARTS - 1) / PARTS;
  localparam int TOP_W = B_W - (PARTS - 1) * PART_W;
  localparam int SLICE_W = PART_W + 1;
  localparam int PART_PROD_W = A_W + SLICE_W;

  logic signed [SLICE_W-1:0] b_re_slice[PARTS];
  logic signed [SLICE_W-1:0] b_im_slice[PARTS];

  for (genvar part = 0; part < PARTS; part++) begin : g_slice
    if (part == PARTS - 1) begin : g_top
      assign b_re_slice[part] = SLICE_W'($signed(b_re[B_W-1-:TOP_W]));
      assign b_im_slice[part] = SLICE_W'($signed(b_im[B_W-1-:TOP_W]));
    end else begin : g_low
      assign b_re_slice[part] = {1'b0, b_re[part*PART_W+:PART_W]};
      assign b_im_slice[part] = {1'b0, b_im[part*PART_W+:PART_W]};
    end
  end

  // ==========================================================================
  // Stage 1: slice products
  // ==========================================================================
  logic signed [PART_PROD_W-1:0] re_re_s1[PARTS];
  logic signed [PART_PROD_W-1:0] im_im_s1[PARTS];
  logic signed [PART_PROD_W-1:0] re_im_s1[PARTS];
  logic signed [PART_PROD_W-1:0] im_re_s1[PARTS];

  always_ff @(posedge clk) begin
    if (en) begin
      for (int part = 0; part < PARTS; part++) begin
        re_re_s1[part] <= a_re * b_re_slice[part];
        im_im_s1[part] <= a_im * b_im_slice[part];
        re_im_s1[part] <= a_re * b_im_slice[part];
        im_re_s1[part] <= a_im * b_re_slice[part];
      end
    end
  end

  // ==========================================================================
  // Stage 2: combine and addend
  // ==========================================================================
  // The addend is taken one cycle after a and b, beside the slice products.
  // The sum wraps at P_W bits, so the user sizes P_W for product and addend.
  // As in the shared multiplier, the sums carry no enable.
  logic signed [P_W-1:0] sum_re;
  logic signed [P_W-1:0] sum_im;

  always_comb begin
    sum_re = P_W'(c_re);
    sum_im = P_W'(c_im);
    for (int part = 0; part < PARTS; part++) begin
      sum_re += (P_W'(re_re_s1[part]) - P_W'(im_im_s1[part])) <<< (part * PART_W);
      sum_im += (P_W'(re_im_s1[part]) + P_W'(im_re_s1[part])) <<< (part * PART_W);
    end
  end

  always_ff @(posedge clk) begin
    p_re <= sum_re;
    p_im <= sum_im;
  end

endmodule
