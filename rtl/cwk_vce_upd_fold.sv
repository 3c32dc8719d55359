// ============================================================================
// cwk_vce_upd_fold.sv : leave fold datapath, rank-one downdate
// ============================================================================

module cwk_vce_upd_fold
  import cwk_vce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // pass parameters
    input logic                      ctl_fold_start,
    input logic         [LINE_W-1:0] ctl_fold_line,
    input line_set_t                 ctl_fold_active,
    input scale_table_t              scales,

    // read data
    input logic              store_upd_coef_rd_valid,
    input logic [DATA_W-1:0] ram_upd_coef,

    // results
    output logic                          fold_cmt_valid,
    output logic                          fold_cmt_slot,
    output logic       [LANE_CYCLE_W-1:0] fold_cmt_word_index,
    output logic                          fold_cmt_last,
    output coef_word_t                    fold_cmt_word
);

  localparam int CYCLE_W = (PAIRS_PER_BEAT > 1) ? $clog2(PAIRS_PER_BEAT) : 1;
  localparam int NEG_W = COEF_W + 1;
  localparam int PROD_W = COEF_W + NEG_W + 1;
  localparam int SHIFT_W = 5;
  localparam int BASE_SHIFT = 15;
  localparam int MUL_DEPTH = 3;
  localparam int INDEX_W = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1;

  localparam line_set_t BUILT_LINES = line_set_t'((1 << NUM_LINES) - 1);

  localparam logic [LANE_CYCLE_W-1:0] LAST_WORD = LANE_CYCLE_W'(COEF_WORDS - 1);

  typedef struct packed {
    logic                    slot;
    logic [LANE_CYCLE_W-1:0] word_index;
    logic                    last;
  } word_meta_t;

  // ==========================================================================
  // Stage 0: word capture and position
  // ==========================================================================
  // Each tone arrives twice, the capture sweep first.
  logic                          valid_s0;
  coef_word_t                    coef_s0;
  scale_t                        scale_s0;

  logic                          rx_slot_q;
  logic       [LANE_CYCLE_W-1:0] rx_word_q;
  logic                          rx_sweep_q;
  logic       [     GROUP_W-1:0] rx_beat_q;
  logic       [     CYCLE_W-1:0] rx_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= store_upd_coef_rd_valid && !ctl_fold_start;
    end
  end

  always_ff @(posedge clk) begin
    if (store_upd_coef_rd_valid) begin
      coef_s0 <= ram_upd_coef;
    end
  end

  cwk_vce_upd_word_pos #(
      .SWEEPS (2),
      .CYCLE_W(CYCLE_W)
  ) u_position (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (ctl_fold_start),
      .advance(valid_s0),
      .scales (scales),
      .slot   (rx_slot_q),
      .word   (rx_word_q),
      .sweep  (rx_sweep_q),
      .beat   (rx_beat_q),
      .cycle  (rx_cycle_q),
      .scale  (scale_s0)
  );

  // ==========================================================================
  // Stage 1: pair of each lane
  // ==========================================================================
  logic                                   valid_s1;
  logic                                   sweep_s1;
  word_meta_t                             meta_s1;
  coef_word_t                             coef_s1;
  scale_t                                 scale_s1;
  logic       [NUM_LANES-1:0][LINE_W-1:0] out_line_s1;
  logic       [NUM_LANES-1:0][LINE_W-1:0] in_line_s1;
  logic       [NUM_LANES-1:0]             column_hit_s1;
  logic       [NUM_LANES-1:0]             row_hit_s1;
  logic       [NUM_LANES-1:0]             fold_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      sweep_s1           <= rx_sweep_q;
      meta_s1.slot       <= rx_slot_q;
      meta_s1.word_index <= rx_word_q;
      meta_s1.last       <= rx_word_q == LAST_WORD;
      coef_s1            <= coef_s0;
      scale_s1           <= scale_s0;
    end
  end

  // Lane cycle c of beat b skips the lane's diagonal pair 4b+k. Slots of lines
  // outside the build are neither captured nor folded.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_pair
    logic [LINE_W-1:0] pair;
    logic [LINE_W-1:0] out_line;
    logic [LINE_W-1:0] in_line;
    logic              pair_built;

    assign pair       = LINE_W'(pair_index(32'(rx_beat_q), lane, 32'(rx_cycle_q)));
    assign out_line   = {pair[3:2], 2'(lane)};
    assign in_line    = {rx_beat_q, pair[1:0]};
    assign pair_built = BUILT_LINES[out_line] && BUILT_LINES[in_line];

    always_ff @(posedge clk) begin
      if (valid_s0) begin
        out_line_s1[lane]   <= out_line;
        in_line_s1[lane]    <= in_line;
        column_hit_s1[lane] <= pair_built && in_line == ctl_fold_line;
        row_hit_s1[lane]    <= pair_built && out_line == ctl_fold_line;
        fold_s1[lane]       <= pair_built && ctl_fold_active[out_line] && ctl_fold_active[in_line];
      end
    end
  end

  // ==========================================================================
  // Row and column of L
  // ==========================================================================
  // The capture sweep loads C_iL and C_Lj for the tone. The compute sweep of
  // the same tone follows in read order and the next capture sweep after it,
  // so one set of registers is enough.
  coef_t column_q[NUM_LINES];
  coef_t row_q   [NUM_LINES];

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_capture
    always_ff @(posedge clk) begin
      if (valid_s1 && !sweep_s1) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (column_hit_s1[lane] && out_line_s1[lane] == LINE_W'(line)) begin
            column_q[line] <= coef_s1[lane];
          end
          if (row_hit_s1[lane] && in_line_s1[lane] == LINE_W'(line)) begin
            row_q[line] <= coef_s1[lane];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stage 2: operand select
  // ==========================================================================
  logic                       valid_s2;
  word_meta_t                 meta_s2;
  coef_word_t                 coef_s2;
  scale_t                     scale_s2;
  logic       [NUM_LANES-1:0] fold_s2;
  coef_word_t                 column_s2;
  coef_word_t                 row_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && sweep_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1 && sweep_s1) begin
      meta_s2  <= meta_s1;
      coef_s2  <= coef_s1;
      scale_s2 <= scale_s1;
      fold_s2  <= fold_s1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        column_s2[lane] <= column_q[out_line_s1[lane][INDEX_W-1:0]];
        row_s2[lane]    <= row_q[in_line_s1[lane][INDEX_W-1:0]];
      end
    end
  end

  // ==========================================================================
  // Stage 3: negated row entry
  // ==========================================================================
  // C - round(P) is formed as round(-P) + C, which convergent rounding
  // allows because it is symmetric about zero. -P is C_iL x (-C_Lj), so the
  // negation is a 17-bit adder here and not a 34-bit one after the product.
  logic                                        valid_s3;
  word_meta_t                                  meta_s3;
  coef_word_t                                  coef_s3;
  scale_t                                      scale_s3;
  logic        [NUM_LANES-1:0]                 fold_s3;
  coef_word_t                                  column_s3;
  logic signed [NUM_LANES-1:0][1:0][NEG_W-1:0] row_neg_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      meta_s3   <= meta_s2;
      coef_s3   <= coef_s2;
      scale_s3  <= scale_s2;
      fold_s3   <= fold_s2;
      column_s3 <= column_s2;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        row_neg_s3[lane][0] <= -NEG_W'(row_s2[lane].re);
        row_neg_s3[lane][1] <= -NEG_W'(row_s2[lane].im);
      end
    end
  end

  // ==========================================================================
  // Stages 4 to 6: complex product
  // ==========================================================================
  // The product takes three stages, so that the half products are registered
  // before they are put together. The pass has no latency limit on this path.
  logic       [  MUL_DEPTH:1] valid_mul;
  word_meta_t                 meta_mul  [MUL_DEPTH];
  coef_word_t                 coef_mul  [MUL_DEPTH];
  scale_t                     scale_mul [MUL_DEPTH];
  logic       [NUM_LANES-1:0] fold_mul  [MUL_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_mul <= '0;
    end else begin
      valid_mul <= {valid_mul[MUL_DEPTH-1:1], valid_s3};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      meta_mul[0]  <= meta_s3;
      coef_mul[0]  <= coef_s3;
      scale_mul[0] <= scale_s3;
      fold_mul[0]  <= fold_s3;
    end
    for (int stage = 1; stage < MUL_DEPTH; stage++) begin
      if (valid_mul[stage]) begin
        meta_mul[stage]  <= meta_mul[stage-1];
        coef_mul[stage]  <= coef_mul[stage-1];
        scale_mul[stage] <= scale_mul[stage-1];
        fold_mul[stage]  <= fold_mul[stage-1];
      end
    end
  end

  logic signed [NUM_LANES-1:0][PROD_W-1:0] product_re;
  logic signed [NUM_LANES-1:0][PROD_W-1:0] product_im;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_mul
    cwk_cmul #(
        .A_W   (COEF_W),
        .B_W   (NEG_W),
        .STAGES(MUL_DEPTH)
    ) u_cmul (
        .clk (clk),
        .en  (valid_s3),
        .a_re(column_s3[lane].re),
        .a_im(column_s3[lane].im),
        .b_re(row_neg_s3[lane][0]),
        .b_im(row_neg_s3[lane][1]),
        .p_re(product_re[lane]),
        .p_im(product_im[lane])
    );
  end

  // ==========================================================================
  // Stage 7: rounding, add and saturation
  // ==========================================================================
  logic       [SHIFT_W-1:0] shift;
  logic                     valid_s7;
  word_meta_t               meta_s7;

  assign shift = SHIFT_W'(BASE_SHIFT) + SHIFT_W'(scale_mul[MUL_DEPTH-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_mul[MUL_DEPTH];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_mul[MUL_DEPTH]) begin
      meta_s7 <= meta_mul[MUL_DEPTH-1];
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_round
    logic signed [COEF_W-1:0] folded_re;
    logic signed [COEF_W-1:0] folded_im;
    logic                     saturated_re;
    logic                     saturated_im;

    cwk_round_sat #(
        .IN_W   (PROD_W),
        .SHIFT_W(SHIFT_W),
        .ADD_W  (COEF_W),
        .OUT_W  (COEF_W)
    ) u_round_re (
        .value    (product_re[lane]),
        .shift    (shift),
        .addend   (coef_mul[MUL_DEPTH-1][lane].re),
        .result   (folded_re),
        .saturated(saturated_re)
    );

    cwk_round_sat #(
        .IN_W   (PROD_W),
        .SHIFT_W(SHIFT_W),
        .ADD_W  (COEF_W),
        .OUT_W  (COEF_W)
    ) u_round_im (
        .value    (product_im[lane]),
        .shift    (shift),
        .addend   (coef_mul[MUL_DEPTH-1][lane].im),
        .result   (folded_im),
        .saturated(saturated_im)
    );

    always_ff @(posedge clk) begin
      if (valid_mul[MUL_DEPTH]) begin
        if (fold_mul[MUL_DEPTH-1][lane]) begin
          fold_cmt_word[lane] <= {folded_im, folded_re};
        end else begin
          fold_cmt_word[lane] <= coef_mul[MUL_DEPTH-1][lane];
        end
      end
    end

    logic unused_saturated;
    assign unused_saturated = saturated_re ^ saturated_im;
  end

  assign fold_cmt_valid      = valid_s7;
  assign fold_cmt_slot       = meta_s7.slot;
  assign fold_cmt_word_index = meta_s7.word_index;
  assign fold_cmt_last       = meta_s7.last;

endmodule
