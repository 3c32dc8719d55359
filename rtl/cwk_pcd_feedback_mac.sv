// ============================================================================
// cwk_pcd_feedback_mac.sv : feedback MAC lanes, adder tree and row sums
// ============================================================================

module cwk_pcd_feedback_mac
  import cwk_pcd_pkg::*;
#(
    localparam int CTX_W = $clog2(FB_CONTEXTS)
) (
    input logic clk,
    input logic rst_n,

    // word taken by the lanes, operands already selected
    input logic                       issue_valid,
    input logic       [    CTX_W-1:0] issue_ctx,
    input logic                       issue_first,
    input logic                       issue_last,
    input logic       [   LINE_W-1:0] issue_line,
    input coef_word_t                 issue_coef,
    input vbeat_t                     issue_v,
    input logic       [NUM_LANES-1:0] issue_lane_en,

    // finished row sum
    output logic                     sum_valid_q,
    output logic        [ CTX_W-1:0] sum_ctx_q,
    output logic        [LINE_W-1:0] sum_line_q,
    output logic signed [ ACC_W-1:0] sum_re_q,
    output logic signed [ ACC_W-1:0] sum_im_q,

    // row whose sum forms in this cycle, for the lookups of the row stage
    output logic              row_lookup_valid,
    output logic [ CTX_W-1:0] row_lookup_ctx,
    output logic [LINE_W-1:0] row_lookup_line,

    output logic [FB_CONTEXTS-1:0] mac_ctx_busy
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int PROD_W = COEF_W + V_W + 1;
  localparam int TREE_W = PROD_W + 2;

  // word tag carried down the lanes
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic              first;
    logic              last;
    logic [LINE_W-1:0] line;
  } mac_tag_t;

  // ==========================================================================
  // Stage 1: operand registers
  // ==========================================================================
  logic                     valid_s1;
  mac_tag_t                 tag_s1;
  coef_t    [NUM_LANES-1:0] coef_s1;
  vsample_t [NUM_LANES-1:0] v_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= issue_valid;
    end
  end

  // an ignored lane slot multiplies zero by zero
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      tag_s1 <= '{ctx: issue_ctx, first: issue_first, last: issue_last, line: issue_line};
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        coef_s1[lane] <= issue_lane_en[lane] ? issue_coef[lane] : '0;
        v_s1[lane]    <= issue_lane_en[lane] ? issue_v[lane] : '0;
      end
    end
  end

  // ==========================================================================
  // Stages 2 and 3: complex multipliers
  // ==========================================================================
  logic                     valid_s2;
  logic                     valid_s3;
  mac_tag_t                 tag_s2;
  mac_tag_t                 tag_s3;
  logic signed [PROD_W-1:0] prod_re_s3[NUM_LANES];
  logic signed [PROD_W-1:0] prod_im_s3[NUM_LANES];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    cwk_pcd_cmul #(
        .A_W(COEF_W),
        .B_W(V_W)
    ) u_cmul (
        .clk (clk),
        .en  (valid_s1),
        .a_re(coef_s1[lane].re),
        .a_im(coef_s1[lane].im),
        .b_re(v_s1[lane].re),
        .b_im(v_s1[lane].im),
        .c_re(1'sb0),
        .c_im(1'sb0),
        .p_re(prod_re_s3[lane]),
        .p_im(prod_im_s3[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tag_s2 <= tag_s1;
    end
    if (valid_s2) begin
      tag_s3 <= tag_s2;
    end
  end

  // ==========================================================================
  // Stage 4: tree sum
  // ==========================================================================
  // The four products meet in a carry-save tree ahead of one carry-propagate
  // adder, which keeps the tree to one stage of the row chain.
  logic                     valid_s4;
  mac_tag_t                 tag_s4;
  logic signed [TREE_W-1:0] tree_re_s4;
  logic signed [TREE_W-1:0] tree_im_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      tag_s4 <= tag_s3;
      tree_re_s4 <= TREE_W'(prod_re_s3[0]) + TREE_W'(prod_re_s3[1]) + TREE_W'(prod_re_s3[2])
                  + TREE_W'(prod_re_s3[3]);
      tree_im_s4 <= TREE_W'(prod_im_s3[0]) + TREE_W'(prod_im_s3[1]) + TREE_W'(prod_im_s3[2])
                  + TREE_W'(prod_im_s3[3]);
    end
  end

  // ==========================================================================
  // Stage 5: row accumulators, one per context
  // ==========================================================================
  // Words of one context reach this stage in row order, so the first word of
  // a row reloads the context's accumulator and the last one hands the sum on.
  logic signed [ACC_W-1:0] acc_re_q[FB_CONTEXTS];
  logic signed [ACC_W-1:0] acc_im_q[FB_CONTEXTS];
  logic signed [ACC_W-1:0] acc_re_base;
  logic signed [ACC_W-1:0] acc_im_base;
  logic signed [ACC_W-1:0] acc_re_sum;
  logic signed [ACC_W-1:0] acc_im_sum;

  assign acc_re_base = tag_s4.first ? '0 : acc_re_q[tag_s4.ctx];
  assign acc_im_base = tag_s4.first ? '0 : acc_im_q[tag_s4.ctx];
  assign acc_re_sum  = acc_re_base + ACC_W'(tree_re_s4);
  assign acc_im_sum  = acc_im_base + ACC_W'(tree_im_s4);

  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
      if (valid_s4 && (tag_s4.ctx == CTX_W'(ctx))) begin
        acc_re_q[ctx] <= acc_re_sum;
        acc_im_q[ctx] <= acc_im_sum;
      end
    end
  end

  assign row_lookup_valid = valid_s4 && tag_s4.last;
  assign row_lookup_ctx   = tag_s4.ctx;
  assign row_lookup_line  = tag_s4.line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= valid_s4 && tag_s4.last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4 && tag_s4.last) begin
      sum_ctx_q  <= tag_s4.ctx;
      sum_line_q <= tag_s4.line;
      sum_re_q   <= acc_re_sum;
      sum_im_q   <= acc_im_sum;
    end
  end

  // ==========================================================================
  // Contexts with a word in the lanes
  // ==========================================================================
  always_comb begin
    for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
      mac_ctx_busy[ctx] = (valid_s1 && (tag_s1.ctx == CTX_W'(ctx)))
                       || (valid_s2 && (tag_s2.ctx == CTX_W'(ctx)))
                       || (valid_s3 && (tag_s3.ctx == CTX_W'(ctx)))
                       || (valid_s4 && (tag_s4.ctx == CTX_W'(ctx)))
                       || (sum_valid_q && (sum_ctx_q == CTX_W'(ctx)));
    end
  end

endmodule
