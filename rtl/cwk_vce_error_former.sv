// ============================================================================
// cwk_vce_error_former.sv : sync-symbol errors, energy and power sums
// ============================================================================

module cwk_vce_error_former
  import cwk_vce_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,
  input  cfg_t                           cfg,
  input  logic                 [     3:0] ing_ef_sync_log2,
  input  line_set_t                      lc_ef_effective,
  input  line_set_t                      lc_ef_joining,
  input  logic                           lc_ef_batch,
  input  logic                           upd_ef_pass_active,
  input  logic                           ing_ef_pass_seen,
  input  logic                           canc_ef_res_valid,
  input  result_t                        canc_ef_res,
  output logic                           ef_store_wr_en,
  output logic          [TAP_ADDR_W-1:0] ef_store_wr_addr,
  output logic          [    DATA_W-1:0] ef_store_wr_data,
  output logic                           ef_mon_valid,
  output sync_summary_t                  ef_mon_summary,
  output logic                           ef_reg_overrun
);

  // ==========================================================================
  // Sizes and records
  // ==========================================================================
  // verilog_format: off
  localparam int WALSH_W    = 4;
  localparam int CLIP_W     = 15;
  localparam int ROT_W      = Z_W + 1;
  localparam int ERR_SQ_W   = 2 * Z_W - 1;
  localparam int ERR_SUM_W  = ERR_SQ_W + 1;
  localparam int OUT_SQ_W   = 2 * SAMPLE_W - 1;
  localparam int OUT_SUM_W  = OUT_SQ_W + 1;
  localparam int LINE_LANES = (NUM_LINES < NUM_LANES) ? NUM_LINES : NUM_LANES;
  // verilog_format: on

  typedef struct packed {
    logic                  malformed;
    logic                  overrun;
    logic                  sync;
    logic [WALSH_W-1:0]    walsh;
    logic [TONE_CNT_W-1:0] tone_count;
    line_set_t             effective;
    line_set_t             joining;
  } header_t;

  typedef struct packed {
    logic               beat;
    logic               first;
    logic               sym_end;
    logic [GROUP_W-1:0] group;
  } stage_ctrl_t;

  typedef logic signed [ROT_W-1:0] rot_t;

  function automatic logic signed [SAMPLE_W-1:0] clip(input rot_t value,
                                                      input logic [CLIP_W-1:0] level);
    rot_t high;
    rot_t low;
    high = rot_t'({1'b0, level});
    low  = -high;
    if (value > high) begin
      return SAMPLE_W'(high);
    end else if (value < low) begin
      return SAMPLE_W'(low);
    end
    return SAMPLE_W'(value);
  endfunction

  // ==========================================================================
  // Stage 0: symbol tracking
  // ==========================================================================
  logic                  in_symbol_q;
  logic                  sym_sync_q;
  logic                  sym_overrun_q;
  logic [   WALSH_W-1:0] sym_walsh_q;
  logic [TONE_CNT_W-1:0] sym_tones_q;

  logic                  first_s0;
  logic                  sync_s0;
  logic                  overrun_s0;
  logic                  pass_busy;
  logic [   WALSH_W-1:0] walsh_s0;
  logic [TONE_CNT_W-1:0] tones_s0;
  logic                  beat_s0;
  logic                  end_s0;
  logic                  store_s0;

  assign first_s0   = canc_ef_res_valid && !in_symbol_q;
  assign sync_s0    = first_s0 ? canc_ef_res.sync : sym_sync_q;
  assign walsh_s0   = first_s0 ? WALSH_W'(canc_ef_res.symbol >> ing_ef_sync_log2) : sym_walsh_q;
  assign pass_busy  = upd_ef_pass_active || ing_ef_pass_seen;
  assign overrun_s0 = first_s0 ? (canc_ef_res.sync && pass_busy) : sym_overrun_q;
  assign beat_s0    = canc_ef_res_valid && canc_ef_res.has_beat && sync_s0;
  assign end_s0     = canc_ef_res_valid && canc_ef_res.sym_end;
  assign store_s0   = beat_s0 && !overrun_s0;
  assign tones_s0   = (first_s0 ? '0 : sym_tones_q) + TONE_CNT_W'(beat_s0 && canc_ef_res.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_symbol_q   <= 1'b0;
      sym_sync_q    <= 1'b0;
      sym_overrun_q <= 1'b0;
      sym_walsh_q   <= '0;
      sym_tones_q   <= '0;
    end else if (canc_ef_res_valid) begin
      in_symbol_q   <= !canc_ef_res.sym_end;
      sym_sync_q    <= sync_s0;
      sym_overrun_q <= overrun_s0;
      sym_walsh_q   <= walsh_s0;
      sym_tones_q   <= tones_s0;
    end
  end

  // Overrun event, once at the first record of the symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ef_reg_overrun <= 1'b0;
    end else begin
      ef_reg_overrun <= first_s0 && canc_ef_res.sync && pass_busy;
    end
  end

  // ==========================================================================
  // Stage 0: pilots
  // ==========================================================================
  logic                 q_re_negative;
  logic                 q_im_negative;
  logic [NUM_LANES-1:0] walsh_negative_lane;

  cwk_vce_ef_pilot u_pilot (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_pilot_seed     (cfg.pilot_seed),
    .beat_valid         (beat_s0),
    .beat_last          (canc_ef_res.last),
    .beat_tone          (canc_ef_res.tone),
    .beat_group         (canc_ef_res.group),
    .walsh_index        (walsh_s0),
    .q_re_negative      (q_re_negative),
    .q_im_negative      (q_im_negative),
    .walsh_negative_lane(walsh_negative_lane)
  );

  logic signed [   Z_W-1:0] amplitude;
  logic        [CLIP_W-1:0] clip_level;

  assign amplitude  = Z_W'(1) << cfg.pilot_shift;
  assign clip_level = lc_ef_batch ? cfg.clip_join : cfg.clip_track;

  // ==========================================================================
  // Pipeline control
  // ==========================================================================
  stage_ctrl_t ctrl_s0;
  stage_ctrl_t ctrl_s1;
  stage_ctrl_t ctrl_s2;
  stage_ctrl_t ctrl_s3;
  header_t     header_s0;
  header_t     header_s1;
  header_t     header_s2;
  header_t     header_s3;
  header_t     header_s4;

  assign ctrl_s0.beat         = beat_s0;
  assign ctrl_s0.first        = first_s0;
  assign ctrl_s0.sym_end      = end_s0;
  assign ctrl_s0.group        = canc_ef_res.group;

  assign header_s0.malformed  = canc_ef_res.malformed;
  assign header_s0.overrun    = overrun_s0;
  assign header_s0.sync       = sync_s0;
  assign header_s0.walsh      = walsh_s0;
  assign header_s0.tone_count = tones_s0;
  assign header_s0.effective  = lc_ef_effective;
  assign header_s0.joining    = lc_ef_joining;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s1 <= '0;
      ctrl_s2 <= '0;
      ctrl_s3 <= '0;
    end else begin
      ctrl_s1 <= ctrl_s0;
      ctrl_s2 <= ctrl_s1;
      ctrl_s3 <= ctrl_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_s0.sym_end) begin
      header_s1 <= header_s0;
    end
    if (ctrl_s1.sym_end) begin
      header_s2 <= header_s1;
    end
    if (ctrl_s2.sym_end) begin
      header_s3 <= header_s2;
    end
    if (ctrl_s3.sym_end) begin
      header_s4 <= header_s3;
    end
  end

  // ==========================================================================
  // Stages 0 to 3: errors, squares and their sums
  // ==========================================================================
  error_word_t                                 residual_s0;
  logic        [LINE_LANES-1:0][ERR_SUM_W-1:0] error_energy_s3;
  logic        [LINE_LANES-1:0][OUT_SUM_W-1:0] out_power_s3;

  for (genvar k = 0; k < LINE_LANES; k++) begin : g_lane
    logic                       pilot_re_negative;
    logic                       pilot_im_negative;
    logic signed [     Z_W-1:0] out_re;
    logic signed [     Z_W-1:0] out_im;
    zsample_t                   error_s0;
    rot_t                       error_re;
    rot_t                       error_im;
    rot_t                       rot_re;
    rot_t                       rot_im;
    zsample_t                   error_s1;
    sample_t                    out_s1;
    logic        [ERR_SQ_W-1:0] error_re_sq_s2;
    logic        [ERR_SQ_W-1:0] error_im_sq_s2;
    logic        [OUT_SQ_W-1:0] out_re_sq_s2;
    logic        [OUT_SQ_W-1:0] out_im_sq_s2;

    assign pilot_re_negative = walsh_negative_lane[k] ^ q_re_negative;
    assign pilot_im_negative = walsh_negative_lane[k] ^ q_im_negative;

    // e = y - p
    assign out_re = Z_W'(canc_ef_res.y[k].re);
    assign out_im = Z_W'(canc_ef_res.y[k].im);
    assign error_s0.re = pilot_re_negative ? out_re + amplitude : out_re - amplitude;
    assign error_s0.im = pilot_im_negative ? out_im + amplitude : out_im - amplitude;

    // e conj(q), then the clip
    assign error_re = ROT_W'(error_s0.re);
    assign error_im = ROT_W'(error_s0.im);
    assign rot_re = (q_re_negative ? -error_re : error_re) + (q_im_negative ? -error_im : error_im);
    assign rot_im = (q_re_negative ? -error_im : error_im) - (q_im_negative ? -error_re : error_re);
    assign residual_s0[k].re = clip(rot_re, clip_level);
    assign residual_s0[k].im = clip(rot_im, clip_level);

    // squares, then their sums
    always_ff @(posedge clk) begin
      if (beat_s0) begin
        error_s1 <= error_s0;
        out_s1   <= canc_ef_res.y[k];
      end
    end

    always_ff @(posedge clk) begin
      if (ctrl_s1.beat) begin
        error_re_sq_s2 <= ERR_SQ_W'(error_s1.re * error_s1.re);
        error_im_sq_s2 <= ERR_SQ_W'(error_s1.im * error_s1.im);
        out_re_sq_s2   <= OUT_SQ_W'(out_s1.re * out_s1.re);
        out_im_sq_s2   <= OUT_SQ_W'(out_s1.im * out_s1.im);
      end
    end

    always_ff @(posedge clk) begin
      if (ctrl_s2.beat) begin
        error_energy_s3[k] <= ERR_SUM_W'(error_re_sq_s2) + ERR_SUM_W'(error_im_sq_s2);
        out_power_s3[k]    <= OUT_SUM_W'(out_re_sq_s2) + OUT_SUM_W'(out_im_sq_s2);
      end
    end
  end

  // Sample positions of missing lines with fewer than four lines
  for (genvar k = LINE_LANES; k < NUM_LANES; k++) begin : g_no_lane
    assign residual_s0[k] = '0;
  end

  // ==========================================================================
  // Stage 1: error buffer write
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ef_store_wr_en <= 1'b0;
    end else begin
      ef_store_wr_en <= store_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (store_s0) begin
      ef_store_wr_addr <= {1'b1, canc_ef_res.tone, canc_ef_res.group};
      ef_store_wr_data <= residual_s0;
    end
  end

  // ==========================================================================
  // Stage 4: per-line sums
  // ==========================================================================
  logic [ENERGY_W-1:0] energy_q     [ NUM_LINES];
  logic [ENERGY_W-1:0] power_q      [ NUM_LINES];
  logic [ENERGY_W-1:0] energy_sum_s3[LINE_LANES];
  logic [ENERGY_W-1:0] power_sum_s3 [LINE_LANES];

  // One adder per lane, fed with the running sum of the beat's line. The
  // first record of a symbol restarts every line from zero.
  for (genvar k = 0; k < LINE_LANES; k++) begin : g_lane_sum
    logic [ENERGY_W-1:0] energy_base;
    logic [ENERGY_W-1:0] power_base;

    always_comb begin
      energy_base = '0;
      power_base  = '0;
      if (!ctrl_s3.first) begin
        for (int b = 0; b < NUM_BEATS; b++) begin
          if (ctrl_s3.group == GROUP_W'(b)) begin
            energy_base = energy_q[b*NUM_LANES+k];
            power_base  = power_q[b*NUM_LANES+k];
          end
        end
      end
    end

    assign energy_sum_s3[k] = energy_base + ENERGY_W'(error_energy_s3[k]);
    assign power_sum_s3[k]  = power_base + ENERGY_W'(out_power_s3[k]);
  end

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_sum
    localparam int Lane = line % NUM_LANES;
    localparam int Beat = line / NUM_LANES;

    logic hit;

    assign hit = ctrl_s3.beat && (ctrl_s3.group == GROUP_W'(Beat));

    always_ff @(posedge clk) begin
      if (hit) begin
        energy_q[line] <= energy_sum_s3[Lane];
        power_q[line]  <= power_sum_s3[Lane];
      end else if (ctrl_s3.first) begin
        energy_q[line] <= '0;
        power_q[line]  <= '0;
      end
    end
  end

  // ==========================================================================
  // Summary
  // ==========================================================================
  // The sums are read straight from the line registers, so the summary is
  // valid only in the cycle of ef_mon_valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ef_mon_valid <= 1'b0;
    end else begin
      ef_mon_valid <= ctrl_s3.sym_end && header_s3.sync;
    end
  end

  always_comb begin
    ef_mon_summary            = '0;
    ef_mon_summary.malformed  = header_s4.malformed;
    ef_mon_summary.overrun    = header_s4.overrun;
    ef_mon_summary.effective  = header_s4.effective;
    ef_mon_summary.joining    = header_s4.joining;
    ef_mon_summary.walsh      = header_s4.walsh;
    ef_mon_summary.tone_count = header_s4.tone_count;
    for (int line = 0; line < NUM_LINES; line++) begin
      ef_mon_summary.energy[line*ENERGY_W+:ENERGY_W] = energy_q[line];
      ef_mon_summary.power[line*ENERGY_W+:ENERGY_W]  = power_q[line];
    end
  end

  // ==========================================================================
  // Fields used by other units
  // ==========================================================================
  logic unused_inputs;

  assign unused_inputs = ^{cfg, canc_ef_res.aborted, header_s4.sync, walsh_negative_lane};

endmodule
