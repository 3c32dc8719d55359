// ============================================================================
// cwk_vce_updater.sv : update pass over all tones
// ============================================================================

module cwk_vce_updater
  import cwk_vce_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // configuration
  input cfg_t         cfg,
  input scale_table_t scales,

  // verdict
  input logic     mon_upd_valid,
  input verdict_t mon_upd_verdict,

  // join batches and row clears
  input  logic      lc_upd_batch_start,
  input  logic      store_upd_fill_busy,
  output line_set_t upd_lc_cleared,
  output logic      upd_lc_batch_done,

  // leave fold
  input  logic                       lc_upd_fold_start,
  input  logic      [    LINE_W-1:0] lc_upd_fold_line,
  input  line_set_t                  lc_upd_fold_active,
  input  logic      [TONE_CNT_W-1:0] lc_upd_fold_tone_count,
  output logic                       upd_lc_busy,

  // coefficient reads
  output logic                   upd_store_coef_rd_req,
  output logic [COEF_ADDR_W-1:0] upd_store_coef_rd_addr,
  input  logic                   store_upd_coef_rd_gnt,
  input  logic                   store_upd_coef_rd_valid,
  input  logic [     DATA_W-1:0] ram_upd_coef,

  // error and tap reads
  output logic                  upd_store_tap_rd_req,
  output logic [TAP_ADDR_W-1:0] upd_store_tap_rd_addr,
  input  logic                  store_upd_tap_rd_gnt,
  input  logic                  store_upd_tap_rd_valid,
  input  logic [    DATA_W-1:0] ram_upd_tap,

  // commit
  output logic                   upd_store_commit_req,
  output logic [     TONE_W-1:0] upd_store_commit_tone,
  input  logic                   store_upd_commit_gnt,
  output logic                   upd_store_coef_wr_en,
  output logic [COEF_ADDR_W-1:0] upd_store_coef_wr_addr,
  output logic [     DATA_W-1:0] upd_store_coef_wr_data,
  output logic                   upd_store_tap_wr_en,
  output logic [ TAP_ADDR_W-1:0] upd_store_tap_wr_addr,
  output logic [     DATA_W-1:0] upd_store_tap_wr_data,

  // progress
  output logic                  upd_all_pass_active,
  output logic [TONE_CNT_W-1:0] upd_store_read_below,
  output logic [TONE_CNT_W-1:0] upd_store_commit_below,
  output logic                  upd_store_pass_done
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int POWER_W = STAT_W;
  localparam int LEAD_W = $clog2(POWER_W);
  localparam int SHIFT_W = 8;
  localparam int CLIP_W = $bits(cfg.clip_track);
  localparam int FEQ_SHIFT_W = 5;

  localparam line_set_t LINE_MASK = line_set_t'((1 << NUM_LINES) - 1);

  // ==========================================================================
  // Pass control
  // ==========================================================================
  logic                       capture;
  logic                       capture_q;
  logic                       pass_start;
  logic                       fold_start;
  logic                       any_start;
  logic                       fold_q;
  logic      [    LINE_W-1:0] fold_line_q;
  line_set_t                  fold_active_q;
  logic                       pass_end;
  logic                       active_q;
  logic                       setup_q;
  logic                       run_q;
  logic                       done_q;
  line_set_t                  accepted_q;
  line_set_t                  effective_q;
  line_set_t                  joining_q;
  line_set_t                  batch_lines_q;
  logic      [           3:0] walsh_q;
  logic      [TONE_CNT_W-1:0] tone_count_q;
  logic      [    LEAD_W-1:0] lead_q        [MAX_LINES];
  logic      [STEP_EXP_W-1:0] step_exp_q    [MAX_LINES];
  logic      [           3:0] batch_shift_q;
  logic      [           3:0] leak_shift_q;
  logic      [    CLIP_W-1:0] clip_track_q;
  line_set_t                  clear_q;
  logic                       malformed_q;
  logic                       live_q;
  logic      [   SHIFT_W-1:0] join_base_q;

  // The verdict is captured first and the pass starts in the next cycle, so
  // no input reaches the clears of the pass counters. A verdict that arrives
  // during a pass is ignored here and flagged by the checker. A verdict with
  // lines to clear starts a pass without accepted rows.
  assign capture     = mon_upd_valid && !active_q && !capture_q;
  assign pass_start  = capture_q && (accepted_q != '0 || clear_q != '0);

  // The line controller starts a fold pass only while no pass runs or is
  // about to start, so the two starts never meet.
  assign fold_start  = lc_upd_fold_start && !active_q && !capture_q;
  assign any_start   = pass_start || fold_start;
  assign upd_lc_busy = active_q || pass_start;

  function automatic logic [LEAD_W-1:0] lead_position(input logic [POWER_W-1:0] value);
    lead_position = '0;
    for (int bit_index = 0; bit_index < POWER_W; bit_index++) begin
      if (value[bit_index]) begin
        lead_position = LEAD_W'(bit_index);
      end
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
      active_q  <= 1'b0;
      setup_q   <= 1'b0;
      run_q     <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      capture_q <= capture;
      done_q    <= pass_end;
      if (any_start) begin
        active_q <= 1'b1;
        setup_q  <= 1'b1;
      end else if (pass_end) begin
        active_q <= 1'b0;
        run_q    <= 1'b0;
      end else if (setup_q) begin
        setup_q <= 1'b0;
        run_q   <= 1'b1;
      end
    end
  end

  // verdict and settings of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q    <= '0;
      effective_q   <= '0;
      joining_q     <= '0;
      batch_lines_q <= '0;
      walsh_q       <= '0;
      tone_count_q  <= '0;
      batch_shift_q <= '0;
      leak_shift_q  <= '0;
      clip_track_q  <= '0;
      clear_q       <= '0;
      malformed_q   <= 1'b0;
      live_q        <= 1'b0;
      join_base_q   <= '0;
      for (int line = 0; line < MAX_LINES; line++) begin
        lead_q[line]     <= '0;
        step_exp_q[line] <= '0;
      end
    end else if (fold_start) begin
      tone_count_q <= lc_upd_fold_tone_count;
    end else if (capture) begin
      accepted_q    <= mon_upd_verdict.accepted & LINE_MASK;
      effective_q   <= mon_upd_verdict.effective & LINE_MASK;
      joining_q     <= mon_upd_verdict.joining & LINE_MASK;
      walsh_q       <= mon_upd_verdict.walsh;
      tone_count_q  <= mon_upd_verdict.tone_count;
      batch_shift_q <= mon_upd_verdict.batch ? cfg.batch_shift : 4'd0;
      leak_shift_q  <= cfg.leak_shift;
      clip_track_q  <= cfg.clip_track;
      clear_q       <= mon_upd_verdict.clear & LINE_MASK;
      malformed_q   <= mon_upd_verdict.malformed;
      batch_lines_q <= mon_upd_verdict.batch_lines & LINE_MASK;
      live_q        <= (mon_upd_verdict.batch_lines & LINE_MASK) != '0;
      // n = 10 + s - PILOT_SHIFT of a join estimate, without s
      join_base_q   <= SHIFT_W'(10) - SHIFT_W'(cfg.pilot_shift);
      for (int line = 0; line < MAX_LINES; line++) begin
        lead_q[line]     <= lead_position(mon_upd_verdict.power_est[line*POWER_W+:POWER_W]);
        step_exp_q[line] <= cfg.step_exp[line*STEP_EXP_W+:STEP_EXP_W];
      end
    end
  end

  // fold settings, and the kind of the running pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_q        <= 1'b0;
      fold_line_q   <= '0;
      fold_active_q <= '0;
    end else if (fold_start) begin
      fold_q        <= 1'b1;
      fold_line_q   <= lc_upd_fold_line;
      fold_active_q <= lc_upd_fold_active & LINE_MASK;
    end else if (pass_start) begin
      fold_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Per-line step parameters
  // ==========================================================================
  // The shift without the group scale is formed once per pass, in the setup
  // cycle, so the datapath only adds s.
  line_set_t                              row_en_q;
  line_set_t                              col_en_q;
  line_set_t                              walsh_neg_q;
  logic      [MAX_LINES-1:0][SHIFT_W-1:0] base_shift_q;
  logic      [   CLIP_W+1:0]              clip_pos_q;
  logic      [   CLIP_W+1:0]              clip_neg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_en_q     <= '0;
      col_en_q     <= '0;
      walsh_neg_q  <= '0;
      base_shift_q <= '0;
      clip_pos_q   <= '0;
      clip_neg_q   <= '0;
    end else if (setup_q) begin
      row_en_q   <= accepted_q & effective_q & ~joining_q;
      col_en_q   <= effective_q & ~joining_q;
      clip_pos_q <= {2'b00, clip_track_q};
      clip_neg_q <= -{2'b00, clip_track_q};
      for (int line = 0; line < MAX_LINES; line++) begin
        walsh_neg_q[line] <= walsh_negative(4'(line), walsh_q);
        base_shift_q[line] <= SHIFT_W'(16)
                            - SHIFT_W'(step_exp_q[line])
                            - SHIFT_W'(lead_q[line][LEAD_W-1:1])
                            - SHIFT_W'(batch_shift_q);
      end
    end
  end

  // ==========================================================================
  // Joining estimator
  // ==========================================================================
  line_set_t join_lms_contrib;
  line_set_t join_lms_final;
  line_set_t join_lms_empty;
  line_set_t join_lms_zero;
  logic      join_ctl_batch_done;

  if (JOIN_EN) begin : g_join
    cwk_vce_upd_join u_join (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_join_capture   (capture),
      .ctl_join_busy      (capture_q || active_q),
      .ctl_join_setup     (setup_q && !fold_q),
      .ctl_join_accepted  (accepted_q),
      .ctl_join_effective (effective_q),
      .ctl_join_joining   (joining_q),
      .ctl_join_batch     (batch_lines_q),
      .ctl_join_walsh     (walsh_q),
      .ctl_join_malformed (malformed_q),
      .ctl_join_live      (live_q),
      .ctl_join_tone_count(tone_count_q),
      .store_upd_fill_busy(store_upd_fill_busy),
      .lc_upd_batch_start (lc_upd_batch_start),
      .join_lms_contrib   (join_lms_contrib),
      .join_lms_final     (join_lms_final),
      .join_lms_empty     (join_lms_empty),
      .join_lms_zero      (join_lms_zero),
      .join_ctl_batch_done(join_ctl_batch_done)
    );
  end else begin : g_no_join
    assign join_lms_contrib    = '0;
    assign join_lms_final      = '0;
    assign join_lms_empty      = '0;
    assign join_lms_zero       = '0;
    assign join_ctl_batch_done = 1'b0;

    logic unused_join;
    assign unused_join = ^{lc_upd_batch_start, store_upd_fill_busy, malformed_q, live_q, join_base_q};
  end

  // A clearing pass reports its lines, and a completing pass its batch, with
  // the done pulse.
  assign upd_lc_cleared    = fold_q ? '0 : clear_q;
  assign upd_lc_batch_done = done_q && !fold_q && join_ctl_batch_done;

  // ==========================================================================
  // Read issue
  // ==========================================================================
  logic [TONE_CNT_W-1:0] cmt_seq_granted;

  cwk_vce_upd_seq u_seq (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctl_seq_start         (any_start),
    .ctl_seq_run           (run_q),
    .ctl_seq_fold          (fold_q),
    .ctl_seq_tone_count    (tone_count_q),
    .cmt_seq_granted       (cmt_seq_granted),
    .upd_store_coef_rd_req (upd_store_coef_rd_req),
    .upd_store_coef_rd_addr(upd_store_coef_rd_addr),
    .store_upd_coef_rd_gnt (store_upd_coef_rd_gnt),
    .upd_store_tap_rd_req  (upd_store_tap_rd_req),
    .upd_store_tap_rd_addr (upd_store_tap_rd_addr),
    .store_upd_tap_rd_gnt  (store_upd_tap_rd_gnt),
    .upd_store_read_below  (upd_store_read_below)
  );

  // ==========================================================================
  // Datapath
  // ==========================================================================
  logic                                          lms_cmt_valid;
  logic                                          lms_cmt_slot;
  logic        [LANE_CYCLE_W-1:0]                lms_cmt_word_index;
  logic                                          lms_cmt_last;
  coef_word_t                                    lms_cmt_word;
  logic                                          lms_feq_start;
  logic                                          lms_feq_slot;
  error_word_t [             1:0][NUM_BEATS-1:0] lms_feq_error;
  logic                                          feq_lms_error_valid;

  cwk_vce_upd_lms #(
    .SHIFT_W(SHIFT_W),
    .CLIP_W (CLIP_W)
  ) u_lms (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctl_lms_start          (pass_start),
    .ctl_lms_row_en         (row_en_q),
    .ctl_lms_col_en         (col_en_q),
    .ctl_lms_walsh_neg      (walsh_neg_q),
    .ctl_lms_base_shift     (base_shift_q),
    .ctl_lms_clip_pos       (clip_pos_q),
    .ctl_lms_clip_neg       (clip_neg_q),
    .ctl_lms_leak_shift     (leak_shift_q),
    .ctl_lms_clear          (clear_q),
    .ctl_lms_joining        (joining_q),
    .ctl_lms_batch          (batch_lines_q),
    .ctl_lms_join_contrib   (join_lms_contrib),
    .ctl_lms_join_final     (join_lms_final),
    .ctl_lms_join_empty     (join_lms_empty),
    .ctl_lms_join_zero      (join_lms_zero),
    .ctl_lms_join_base      (join_base_q),
    .scales                 (scales),
    .store_upd_coef_rd_valid(store_upd_coef_rd_valid && !fold_q),
    .ram_upd_coef           (ram_upd_coef),
    .store_upd_tap_rd_valid (feq_lms_error_valid),
    .ram_upd_tap            (ram_upd_tap),
    .lms_cmt_valid          (lms_cmt_valid),
    .lms_cmt_slot           (lms_cmt_slot),
    .lms_cmt_word_index     (lms_cmt_word_index),
    .lms_cmt_last           (lms_cmt_last),
    .lms_cmt_word           (lms_cmt_word),
    .lms_feq_start          (lms_feq_start),
    .lms_feq_slot           (lms_feq_slot),
    .lms_feq_error          (lms_feq_error)
  );

  // ==========================================================================
  // Leave fold
  // ==========================================================================
  logic                          fold_cmt_valid;
  logic                          fold_cmt_slot;
  logic       [LANE_CYCLE_W-1:0] fold_cmt_word_index;
  logic                          fold_cmt_last;
  coef_word_t                    fold_cmt_word;

  cwk_vce_upd_fold u_fold (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctl_fold_start         (fold_start),
    .ctl_fold_line          (fold_line_q),
    .ctl_fold_active        (fold_active_q),
    .scales                 (scales),
    .store_upd_coef_rd_valid(store_upd_coef_rd_valid && fold_q),
    .ram_upd_coef           (ram_upd_coef),
    .fold_cmt_valid         (fold_cmt_valid),
    .fold_cmt_slot          (fold_cmt_slot),
    .fold_cmt_word_index    (fold_cmt_word_index),
    .fold_cmt_last          (fold_cmt_last),
    .fold_cmt_word          (fold_cmt_word)
  );

  // ==========================================================================
  // Commit
  // ==========================================================================
  logic                          cmt_valid;
  logic                          cmt_slot;
  logic       [LANE_CYCLE_W-1:0] cmt_word_index;
  logic                          cmt_last;
  coef_word_t                    cmt_word;

  assign cmt_valid      = fold_q ? fold_cmt_valid : lms_cmt_valid;
  assign cmt_slot       = fold_q ? fold_cmt_slot : lms_cmt_slot;
  assign cmt_word_index = fold_q ? fold_cmt_word_index : lms_cmt_word_index;
  assign cmt_last       = fold_q ? fold_cmt_last : lms_cmt_last;
  assign cmt_word       = fold_q ? fold_cmt_word : lms_cmt_word;

  cwk_vce_upd_commit u_commit (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctl_cmt_start         (any_start),
    .ctl_cmt_tone_count    (tone_count_q),
    .lms_cmt_valid         (cmt_valid),
    .lms_cmt_slot          (cmt_slot),
    .lms_cmt_word_index    (cmt_word_index),
    .lms_cmt_last          (cmt_last),
    .lms_cmt_word          (cmt_word),
    .upd_store_commit_req  (upd_store_commit_req),
    .upd_store_commit_tone (upd_store_commit_tone),
    .store_upd_commit_gnt  (store_upd_commit_gnt),
    .upd_store_coef_wr_en  (upd_store_coef_wr_en),
    .upd_store_coef_wr_addr(upd_store_coef_wr_addr),
    .upd_store_coef_wr_data(upd_store_coef_wr_data),
    .upd_store_commit_below(upd_store_commit_below),
    .cmt_seq_granted       (cmt_seq_granted),
    .cmt_ctl_pass_end      (pass_end)
  );

  // ==========================================================================
  // FEQ tracking
  // ==========================================================================
  if (FEQ_TRACK_EN) begin : g_feq
    logic [FEQ_SHIFT_W-1:0] shift_q;

    // round(m u, PILOT_SHIFT + 1 + FEQ_MU_SHIFT), sampled with the verdict
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shift_q <= '0;
      end else if (capture) begin
        shift_q <= FEQ_SHIFT_W'(cfg.pilot_shift) + FEQ_SHIFT_W'(1) + FEQ_SHIFT_W'(cfg.feq_mu_shift);
      end
    end

    cwk_vce_upd_feq #(
      .SHIFT_W(FEQ_SHIFT_W)
    ) u_feq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_feq_start         (pass_start),
      .ctl_feq_line_en       (row_en_q),
      .ctl_feq_walsh_neg     (walsh_neg_q),
      .ctl_feq_shift         (shift_q),
      .store_upd_tap_rd_valid(store_upd_tap_rd_valid),
      .ram_upd_tap           (ram_upd_tap),
      .feq_lms_error_valid   (feq_lms_error_valid),
      .lms_feq_start         (lms_feq_start),
      .lms_feq_slot          (lms_feq_slot),
      .lms_feq_error         (lms_feq_error),
      .upd_store_commit_req  (upd_store_commit_req),
      .upd_store_commit_tone (upd_store_commit_tone),
      .store_upd_commit_gnt  (store_upd_commit_gnt && !fold_q),
      .upd_store_tap_wr_en   (upd_store_tap_wr_en),
      .upd_store_tap_wr_addr (upd_store_tap_wr_addr),
      .upd_store_tap_wr_data (upd_store_tap_wr_data)
    );
  end else begin : g_no_feq
    assign feq_lms_error_valid   = store_upd_tap_rd_valid;
    assign upd_store_tap_wr_en   = 1'b0;
    assign upd_store_tap_wr_addr = '0;
    assign upd_store_tap_wr_data = '0;

    logic unused_feq;
    assign unused_feq = ^{lms_feq_start, lms_feq_slot, lms_feq_error, cfg.pilot_shift,
                          cfg.feq_mu_shift};
  end

  // ==========================================================================
  // Progress
  // ==========================================================================
  assign upd_all_pass_active = active_q;
  assign upd_store_pass_done = done_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    cfg.feq_en,
    cfg.tone_count,
    cfg.sync_log2,
    cfg.pilot_seed,
    cfg.clip_join,
    cfg.gate_margin,
    cfg.gate_persist,
    cfg.collapse_thresh
  };

endmodule
