// ============================================================================
// cwk_cmul.sv : pipelined complex multiplier, two or three stages
// ============================================================================

module cwk_cmul #(
    parameter int A_W    = 16,
    parameter int B_W    = 16,
    parameter int STAGES = 2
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
  localparam int LOW_W = PROD_W / 2;
  localparam int HIGH_W = PROD_W - LOW_W;

  // Only the first stage is enabled. The later stages follow the held
  // operands, which keeps the enable multiplexer off their adders.
  logic signed [PROD_W-1:0] re_re;
  logic signed [PROD_W-1:0] im_im;
  logic signed [PROD_W-1:0] re_im;
  logic signed [PROD_W-1:0] im_re;
  logic                     low_en;

  if (STAGES == 3) begin : g_split
    // ------------------------------------------------------------------------
    // Stage 0: half products
    // ------------------------------------------------------------------------
    // b is cut into a signed upper and an unsigned lower half, and each half
    // product is registered before the two are put together.
    localparam int B_LOW_W = B_W / 2;
    localparam int B_HIGH_W = B_W - B_LOW_W;
    localparam int HALF_LOW_W = A_W + B_LOW_W + 1;
    localparam int HALF_HIGH_W = A_W + B_HIGH_W;

    logic signed [B_LOW_W:0] b_re_low;
    logic signed [B_LOW_W:0] b_im_low;

    assign b_re_low = {1'b0, b_re[B_LOW_W-1:0]};
    assign b_im_low = {1'b0, b_im[B_LOW_W-1:0]};

    logic signed [ HALF_LOW_W-1:0] re_re_low_s0;
    logic signed [ HALF_LOW_W-1:0] im_im_low_s0;
    logic signed [ HALF_LOW_W-1:0] re_im_low_s0;
    logic signed [ HALF_LOW_W-1:0] im_re_low_s0;
    logic signed [HALF_HIGH_W-1:0] re_re_high_s0;
    logic signed [HALF_HIGH_W-1:0] im_im_high_s0;
    logic signed [HALF_HIGH_W-1:0] re_im_high_s0;
    logic signed [HALF_HIGH_W-1:0] im_re_high_s0;

    always_ff @(posedge clk) begin
      if (en) begin
        re_re_low_s0  <= a_re * b_re_low;
        im_im_low_s0  <= a_im * b_im_low;
        re_im_low_s0  <= a_re * b_im_low;
        im_re_low_s0  <= a_im * b_re_low;
        re_re_high_s0 <= a_re * $signed(b_re[B_W-1:B_LOW_W]);
        im_im_high_s0 <= a_im * $signed(b_im[B_W-1:B_LOW_W]);
        re_im_high_s0 <= a_re * $signed(b_im[B_W-1:B_LOW_W]);
        im_re_high_s0 <= a_im * $signed(b_re[B_W-1:B_LOW_W]);
      end
    end

    assign re_re  = (PROD_W'(re_re_high_s0) <<< B_LOW_W) + PROD_W'(re_re_low_s0);
    assign im_im  = (PROD_W'(im_im_high_s0) <<< B_LOW_W) + PROD_W'(im_im_low_s0);
    assign re_im  = (PROD_W'(re_im_high_s0) <<< B_LOW_W) + PROD_W'(re_im_low_s0);
    assign im_re  = (PROD_W'(im_re_high_s0) <<< B_LOW_W) + PROD_W'(im_re_low_s0);
    assign low_en = 1'b1;
  end else begin : g_whole
    assign re_re  = a_re * b_re;
    assign im_im  = a_im * b_im;
    assign re_im  = a_re * b_im;
    assign im_re  = a_im * b_re;
    assign low_en = en;
  end

  // --------------------------------------------------------------------------
  // Stage 1: products, low halves combined
  // --------------------------------------------------------------------------
  // The low halves of the products settle early, so they are added here with
  // their carry kept. The combine stage then adds only the high halves, which
  // halves its carry chain at no extra latency.
  logic signed [HIGH_W-1:0] re_re_high_s1;
  logic signed [HIGH_W-1:0] im_im_high_s1;
  logic signed [HIGH_W-1:0] re_im_high_s1;
  logic signed [HIGH_W-1:0] im_re_high_s1;
  logic        [   LOW_W:0] re_low_s1;
  logic        [   LOW_W:0] im_low_s1;

  always_ff @(posedge clk) begin
    if (low_en) begin
      re_re_high_s1 <= re_re[PROD_W-1:LOW_W];
      im_im_high_s1 <= im_im[PROD_W-1:LOW_W];
      re_im_high_s1 <= re_im[PROD_W-1:LOW_W];
      im_re_high_s1 <= im_re[PROD_W-1:LOW_W];
      re_low_s1     <= {1'b0, re_re[LOW_W-1:0]} - {1'b0, im_im[LOW_W-1:0]};
      im_low_s1     <= {1'b0, re_im[LOW_W-1:0]} + {1'b0, im_re[LOW_W-1:0]};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: combine
  // --------------------------------------------------------------------------
  // The top bit of a low sum is the borrow of the real part and the carry of
  // the imaginary part.
  logic [HIGH_W:0] re_high;
  logic [HIGH_W:0] im_high;

  assign re_high = (HIGH_W + 1)'(re_re_high_s1) - (HIGH_W + 1)'(im_im_high_s1)
                 - (HIGH_W + 1)'(re_low_s1[LOW_W]);
  assign im_high = (HIGH_W + 1)'(re_im_high_s1) + (HIGH_W + 1)'(im_re_high_s1)
                 + (HIGH_W + 1)'(im_low_s1[LOW_W]);

  always_ff @(posedge clk) begin
    p_re <= {re_high, re_low_s1[LOW_W-1:0]};
    p_im <= {im_high, im_low_s1[LOW_W-1:0]};
  end

endmodule
