// ============================================================================
// cwk_vce_upd_lms.sv : update datapath, four coefficients a cycle
// ============================================================================

module cwk_vce_upd_lms
  import cwk_vce_pkg::*;
#(
    parameter int SHIFT_W = 8,
    parameter int CLIP_W  = 15
) (
    input logic clk,
    input logic rst_n,

    // pass parameters
    input logic                                      ctl_lms_start,
    input line_set_t                                 ctl_lms_row_en,
    input line_set_t                                 ctl_lms_col_en,
    input line_set_t                                 ctl_lms_walsh_neg,
    input logic         [MAX_LINES-1:0][SHIFT_W-1:0] ctl_lms_base_shift,
    input logic         [   CLIP_W+1:0]              ctl_lms_clip_pos,
    input logic         [   CLIP_W+1:0]              ctl_lms_clip_neg,
    input logic         [          3:0]              ctl_lms_leak_shift,
    input line_set_t                                 ctl_lms_clear,
    input line_set_t                                 ctl_lms_joining,
    input line_set_t                                 ctl_lms_batch,
    input line_set_t                                 ctl_lms_join_contrib,
    input line_set_t                                 ctl_lms_join_final,
    input line_set_t                                 ctl_lms_join_empty,
    input line_set_t                                 ctl_lms_join_zero,
    input logic         [  SHIFT_W-1:0]              ctl_lms_join_base,
    input scale_table_t                              scales,

    // read data
    input logic              store_upd_coef_rd_valid,
    input logic [DATA_W-1:0] ram_upd_coef,
    input logic              store_upd_tap_rd_valid,
    input logic [DATA_W-1:0] ram_upd_tap,

    // results
    output logic                          lms_cmt_valid,
    output logic                          lms_cmt_slot,
    output logic       [LANE_CYCLE_W-1:0] lms_cmt_word_index,
    output logic                          lms_cmt_last,
    output coef_word_t                    lms_cmt_word,

    // tone start and errors for FEQ tracking
    output logic                             lms_feq_start,
    output logic                             lms_feq_slot,
    output error_word_t [1:0][NUM_BEATS-1:0] lms_feq_error
);

  localparam int CYCLE_W = (PAIRS_PER_BEAT > 1) ? $clog2(PAIRS_PER_BEAT) : 1;
  localparam int PAIR_W = 4;
  localparam int ERR_GROUP_W = (NUM_BEATS > 1) ? $clog2(NUM_BEATS) : 1;
  localparam int STEP_DEPTH = 4;

  localparam line_set_t BUILT_LINES = line_set_t'((1 << NUM_LINES) - 1);

  localparam logic [LANE_CYCLE_W-1:0] LAST_WORD = LANE_CYCLE_W'(COEF_WORDS - 1);
  localparam logic [ERR_GROUP_W-1:0] LAST_ERR_GROUP = ERR_GROUP_W'(NUM_BEATS - 1);

  typedef struct packed {
    logic                    slot;
    logic [LANE_CYCLE_W-1:0] word_index;
    logic                    last;
  } word_meta_t;

  // ==========================================================================
  // Error buffer
  // ==========================================================================
  // Two tones of error words. The slot of a tone is its parity.
  error_word_t                   error_q     [2][NUM_BEATS];
  logic                          err_slot_q;
  logic        [ERR_GROUP_W-1:0] err_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_slot_q  <= 1'b0;
      err_group_q <= '0;
    end else if (ctl_lms_start) begin
      err_slot_q  <= 1'b0;
      err_group_q <= '0;
    end else if (store_upd_tap_rd_valid) begin
      if (err_group_q == LAST_ERR_GROUP) begin
        err_group_q <= '0;
        err_slot_q  <= !err_slot_q;
      end else begin
        err_group_q <= err_group_q + ERR_GROUP_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_upd_tap_rd_valid) begin
      error_q[err_slot_q][err_group_q] <= ram_upd_tap;
    end
  end

  // ==========================================================================
  // Stage 0: coefficient word capture
  // ==========================================================================
  // The read valid only loads the word. The counters that name the word in
  // stage 0 advance on the registered valid, to keep the input's fanout off
  // the counter logic.
  logic                          valid_s0;
  coef_word_t                    coef_s0;
  word_meta_t                    meta_s0;
  logic       [     GROUP_W-1:0] beat_s0;
  logic       [     CYCLE_W-1:0] cycle_s0;
  scale_t                        scale_s0;

  logic                          rx_slot_q;
  logic                          rx_sweep_unused;
  logic       [LANE_CYCLE_W-1:0] rx_word_q;
  logic       [     GROUP_W-1:0] rx_beat_q;
  logic       [     CYCLE_W-1:0] rx_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= store_upd_coef_rd_valid && !ctl_lms_start;
    end
  end

  always_ff @(posedge clk) begin
    if (store_upd_coef_rd_valid) begin
      coef_s0 <= ram_upd_coef;
    end
  end

  cwk_vce_upd_word_pos #(
      .SWEEPS (1),
      .CYCLE_W(CYCLE_W)
  ) u_position (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (ctl_lms_start),
      .advance(valid_s0),
      .scales (scales),
      .slot   (rx_slot_q),
      .word   (rx_word_q),
      .sweep  (rx_sweep_unused),
      .beat   (rx_beat_q),
      .cycle  (rx_cycle_q),
      .scale  (scale_s0)
  );

  assign meta_s0.slot       = rx_slot_q;
  assign meta_s0.word_index = rx_word_q;
  assign meta_s0.last       = rx_word_q == LAST_WORD;
  assign beat_s0            = rx_beat_q;
  assign cycle_s0           = rx_cycle_q;

  // ==========================================================================
  // FEQ tracking taps
  // ==========================================================================
  // A tone's first word in stage 0 starts its tap update. Its error slot
  // holds until the tone's last coefficient read has been issued.
  assign lms_feq_start      = valid_s0 && (rx_word_q == '0);
  assign lms_feq_slot       = rx_slot_q;

  for (genvar slot = 0; slot < 2; slot++) begin : g_feq_slot
    for (genvar group = 0; group < NUM_BEATS; group++) begin : g_feq_group
      assign lms_feq_error[slot][group] = error_q[slot][group];
    end
  end

  // ==========================================================================
  // Stage 1: pair of each lane, error and shift select
  // ==========================================================================
  logic                                    valid_s1;
  word_meta_t                              meta_s1;
  coef_word_t                              coef_s1;
  scale_t                                  scale_s1;
  upd_op_e    [NUM_LANES-1:0]              op_s1;
  logic       [NUM_LANES-1:0]              empty_s1;
  logic       [NUM_LANES-1:0]              negate_s1;
  logic       [NUM_LANES-1:0][SHIFT_W-1:0] base_s1;
  sample_t    [NUM_LANES-1:0]              error_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      meta_s1  <= meta_s0;
      coef_s1  <= coef_s0;
      scale_s1 <= scale_s0;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_pair
    logic    [PAIR_W-1:0] pair;
    logic    [PAIR_W-1:0] out_line;
    logic    [PAIR_W-1:0] in_line;
    logic    [       1:0] err_group;
    sample_t              error_sel;
    logic                 pair_built;
    logic                 join_hit;
    logic                 batch_hit;
    upd_op_e              op;

    assign pair      = PAIR_W'(pair_index(32'(beat_s0), lane, 32'(cycle_s0)));
    assign out_line  = {pair[3:2], 2'(lane)};
    assign in_line   = {beat_s0, pair[1:0]};
    assign err_group = pair[3:2];

    always_comb begin
      error_sel = '0;
      for (int group = 0; group < NUM_BEATS; group++) begin
        if (err_group == 2'(group)) begin
          error_sel = error_q[meta_s0.slot][group][lane];
        end
      end
    end

    // A clear wins over every other change. An entry of a line still JOINING
    // at the end of the sync symbol is zeroed when the batch completes with
    // its row's record short, even if the row contributes in that pass. An
    // entry of the symbol's joining set otherwise takes the estimator's step
    // when its row contributes. Slots of lines outside the build leave as
    // read.
    assign pair_built = BUILT_LINES[out_line] && BUILT_LINES[in_line];
    assign join_hit   = ctl_lms_joining[out_line] || ctl_lms_joining[in_line];
    assign batch_hit  = ctl_lms_batch[out_line] || ctl_lms_batch[in_line];

    always_comb begin
      op = UPD_KEEP;
      if (!pair_built) begin
        op = UPD_KEEP;
      end else if (ctl_lms_clear[out_line] || ctl_lms_clear[in_line]) begin
        op = UPD_ZERO;
      end else if (ctl_lms_row_en[out_line] && ctl_lms_col_en[in_line]) begin
        op = UPD_TRACK;
      end else if (batch_hit && ctl_lms_join_zero[out_line]) begin
        op = UPD_ZERO;
      end else if (join_hit && ctl_lms_join_contrib[out_line]) begin
        op = ctl_lms_join_final[out_line] ? UPD_FINAL : UPD_ACCUM;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s0) begin
        op_s1[lane]     <= op;
        empty_s1[lane]  <= ctl_lms_join_empty[out_line];
        negate_s1[lane] <= ctl_lms_walsh_neg[in_line];
        base_s1[lane]   <= join_hit ? ctl_lms_join_base : ctl_lms_base_shift[out_line];
        error_s1[lane]  <= error_sel;
      end
    end
  end

  // ==========================================================================
  // Stages 2 to 5: step arithmetic
  // ==========================================================================
  logic       [STEP_DEPTH:1] valid_step;
  word_meta_t                meta_step  [STEP_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_step <= '0;
    end else begin
      valid_step <= {valid_step[STEP_DEPTH-1:1], valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      meta_step[0] <= meta_s1;
    end
    for (int stage = 1; stage < STEP_DEPTH; stage++) begin
      if (valid_step[stage]) begin
        meta_step[stage] <= meta_step[stage-1];
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    cwk_vce_upd_step #(
        .SHIFT_W(SHIFT_W),
        .CLIP_W (CLIP_W)
    ) u_step_re (
        .clk                (clk),
        .lms_step_en        ({valid_step[STEP_DEPTH-1:1], valid_s1}),
        .lms_step_op        (op_s1[lane]),
        .lms_step_empty     (empty_s1[lane]),
        .lms_step_negate    (negate_s1[lane]),
        .lms_step_base      (base_s1[lane]),
        .lms_step_scale     (scale_s1),
        .lms_step_error     (error_s1[lane].re),
        .lms_step_coef      (coef_s1[lane].re),
        .lms_step_clip_pos  (ctl_lms_clip_pos),
        .lms_step_clip_neg  (ctl_lms_clip_neg),
        .lms_step_leak_shift(ctl_lms_leak_shift),
        .step_lms_result    (lms_cmt_word[lane].re)
    );

    cwk_vce_upd_step #(
        .SHIFT_W(SHIFT_W),
        .CLIP_W (CLIP_W)
    ) u_step_im (
        .clk                (clk),
        .lms_step_en        ({valid_step[STEP_DEPTH-1:1], valid_s1}),
        .lms_step_op        (op_s1[lane]),
        .lms_step_empty     (empty_s1[lane]),
        .lms_step_negate    (negate_s1[lane]),
        .lms_step_base      (base_s1[lane]),
        .lms_step_scale     (scale_s1),
        .lms_step_error     (error_s1[lane].im),
        .lms_step_coef      (coef_s1[lane].im),
        .lms_step_clip_pos  (ctl_lms_clip_pos),
        .lms_step_clip_neg  (ctl_lms_clip_neg),
        .lms_step_leak_shift(ctl_lms_leak_shift),
        .step_lms_result    (lms_cmt_word[lane].im)
    );
  end

  assign lms_cmt_valid      = valid_step[STEP_DEPTH];
  assign lms_cmt_slot       = meta_step[STEP_DEPTH-1].slot;
  assign lms_cmt_word_index = meta_step[STEP_DEPTH-1].word_index;
  assign lms_cmt_last       = meta_step[STEP_DEPTH-1].last;

endmodule
