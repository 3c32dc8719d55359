// ============================================================================
// cwk_vce_monitor.sv : verdicts, power estimates and line statistics
// ============================================================================

module cwk_vce_monitor
  import cwk_vce_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,
  input  cfg_t                           cfg,
  input  line_set_t                      lc_mon_effective,
  input  line_set_t                      lc_mon_joining,
  input  logic                           lc_mon_batch,
  input  line_set_t                      lc_mon_clear,
  input  line_set_t                      lc_mon_batch_lines,
  input  logic                           ing_mon_sym_start,
  input  logic          [TONE_CNT_W-1:0] ing_mon_tone_count,
  input  logic                           canc_mon_res_valid,
  input  result_t                        canc_mon_res,
  input  logic                           ef_mon_valid,
  input  sync_summary_t                  ef_mon_summary,
  output logic                           mon_upd_valid,
  output verdict_t                       mon_upd_verdict,
  output logic                           mon_lc_counts_final,
  output logic                           mon_lc_verdict_wait,
  output line_set_t                      mon_lc_collapse,
  output line_stats_t   [ MAX_LINES-1:0] mon_reg_stats
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam int PENDING_W   = 2;
  localparam int SUMMARY_LAT = 4;
  localparam int VERDICT_LAT = SUMMARY_LAT + 2;
  localparam int SHIFT_W     = $clog2(TONE_CNT_W + 1);
  localparam int BLEND_W     = STAT_W + 4;
  localparam int AVG_LOG2    = 3;
  localparam int WALSH_W     = 4;
  localparam int LAST_LSB    = ENERGY_W - STAT_W;
  // verilog_format: on

  // n = ceil(log2 N), the position above the highest set bit of N - 1
  function automatic logic [SHIFT_W-1:0] ceil_log2(input logic [TONE_CNT_W-1:0] count);
    logic [TONE_CNT_W-1:0] below;
    below     = count - 1'b1;
    ceil_log2 = '0;
    for (int b = 0; b < TONE_CNT_W; b++) begin
      if (below[b]) begin
        ceil_log2 = SHIFT_W'(b + 1);
      end
    end
  endfunction

  // ==========================================================================
  // Collapse detection
  // ==========================================================================
  line_set_t                             coll_mon_collapse;
  logic                                  coll_mon_sym_end;
  logic      [MAX_LINES-1:0][STAT_W-1:0] coll_mon_count;

  cwk_vce_mon_collapse u_collapse (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_collapse_thresh(cfg.collapse_thresh),
    .mon_coll_effective (lc_mon_effective),
    .mon_coll_joining   (lc_mon_joining),
    .mon_coll_sym_start (ing_mon_sym_start),
    .mon_coll_tone_count(ing_mon_tone_count),
    .mon_coll_res_valid (canc_mon_res_valid),
    .mon_coll_res       (canc_mon_res),
    .coll_mon_collapse  (coll_mon_collapse),
    .coll_mon_sym_end   (coll_mon_sym_end),
    .coll_mon_count     (coll_mon_count)
  );

  assign mon_lc_collapse = coll_mon_collapse;

  // ==========================================================================
  // Symbol-end accounting
  // ==========================================================================
  // A symbol is closed once its end record has left the collapse counts,
  // one cycle after its last collapse pulse at the latest, so the line
  // controller has taken every collapse before it forms the next set.
  logic [PENDING_W-1:0] pending_q;
  logic [PENDING_W-1:0] pending_d;

  assign pending_d = pending_q + PENDING_W'(ing_mon_sym_start) - PENDING_W'(coll_mon_sym_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q           <= '0;
      mon_lc_counts_final <= 1'b1;
    end else if (ing_mon_sym_start || coll_mon_sym_end) begin
      pending_q           <= pending_d;
      mon_lc_counts_final <= (pending_d == '0);
    end
  end

  // The batch flag is taken at the symbol-end record, because the line
  // controller may open the next symbol before the summary arrives. It is
  // delayed to meet the summary, which follows its end record by SUMMARY_LAT.
  logic [SUMMARY_LAT-1:0] batch_delay_q;
  logic                   batch_v0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_delay_q <= '0;
    end else begin
      batch_delay_q <= {batch_delay_q[SUMMARY_LAT-2:0], lc_mon_batch};
    end
  end

  assign batch_v0 = batch_delay_q[SUMMARY_LAT-1];

  // The clear set and the batch lines are taken at the end of the sync
  // symbol: at the summary, or at the next boundary if that comes first, so
  // a collapse found on the symbol's last tones is included and the next
  // boundary's operations are not. The tone count latched for the symbol is
  // held from its end record for a malformed symbol's clearing pass.
  logic                       res_end;
  logic                       end_hold_q;
  line_set_t                  clear_hold_q;
  line_set_t                  lines_hold_q;
  logic      [TONE_CNT_W-1:0] end_tone_count_q;
  line_set_t                  clear_v0;
  line_set_t                  lines_v0;

  assign res_end = canc_mon_res_valid && canc_mon_res.sym_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_hold_q <= 1'b0;
    end else if (res_end) begin
      end_hold_q <= 1'b0;
    end else if (ing_mon_sym_start) begin
      end_hold_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ing_mon_sym_start && !end_hold_q) begin
      clear_hold_q <= lc_mon_clear;
      lines_hold_q <= lc_mon_batch_lines;
    end
    if (res_end) begin
      end_tone_count_q <= ing_mon_tone_count;
    end
  end

  assign clear_v0 = (end_hold_q ? clear_hold_q : lc_mon_clear) & line_set_t'((1 << NUM_LINES) - 1);
  assign lines_v0 = (end_hold_q ? lines_hold_q : lc_mon_batch_lines)
                    & line_set_t'((1 << NUM_LINES) - 1);

  // A verdict leaves VERDICT_LAT cycles after its end record. The line
  // controller holds a fold decision while an end record is in this window,
  // so a fold never starts ahead of a verdict that starts a pass.
  logic [VERDICT_LAT-1:0] verdict_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_delay_q <= '0;
    end else begin
      verdict_delay_q <= {verdict_delay_q[VERDICT_LAT-2:0], res_end};
    end
  end

  assign mon_lc_verdict_wait = verdict_delay_q != '0;

  // ==========================================================================
  // Stage 1: verdict and mean power
  // ==========================================================================
  logic                 well_formed_v0;
  logic                 send_v0;
  logic [NUM_LINES-1:0] member_v0;
  logic [  SHIFT_W-1:0] mean_shift_v0;

  assign well_formed_v0 = !ef_mon_summary.malformed;
  assign send_v0        = !ef_mon_summary.overrun && (well_formed_v0 || clear_v0 != '0);
  assign member_v0      = NUM_LINES'(ef_mon_summary.effective | ef_mon_summary.joining);
  assign mean_shift_v0  = ceil_log2(ef_mon_summary.tone_count);

  // ==========================================================================
  // Impulse gate
  // ==========================================================================
  line_set_t                             gate_mon_accepted_v1;
  logic      [MAX_LINES-1:0][STAT_W-1:0] gate_mon_energy_avg;
  logic      [MAX_LINES-1:0][STAT_W-1:0] gate_mon_gated_count;
  logic      [MAX_LINES-1:0][STAT_W-1:0] gate_mon_accepted_count;

  cwk_vce_mon_gate u_gate (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg_gate_margin        (cfg.gate_margin),
    .cfg_gate_persist       (cfg.gate_persist),
    .mon_gate_valid         (ef_mon_valid),
    .mon_gate_well_formed   (well_formed_v0),
    .mon_gate_overrun       (ef_mon_summary.overrun),
    .mon_gate_effective     (ef_mon_summary.effective),
    .mon_gate_joining       (ef_mon_summary.joining),
    .mon_gate_energy        (ef_mon_summary.energy),
    .gate_mon_accepted_v1   (gate_mon_accepted_v1),
    .gate_mon_energy_avg    (gate_mon_energy_avg),
    .gate_mon_gated_count   (gate_mon_gated_count),
    .gate_mon_accepted_count(gate_mon_accepted_count)
  );

  logic                       valid_v1;
  logic                       send_v1;
  logic      [ NUM_LINES-1:0] update_v1;
  line_set_t                  effective_v1;
  line_set_t                  joining_v1;
  logic                       batch_v1;
  logic      [   WALSH_W-1:0] walsh_v1;
  logic      [TONE_CNT_W-1:0] tone_count_v1;
  logic                       well_formed_v1;
  line_set_t                  clear_v1;
  line_set_t                  lines_v1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_v1 <= 1'b0;
    end else begin
      valid_v1 <= ef_mon_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ef_mon_valid) begin
      send_v1        <= send_v0;
      update_v1      <= well_formed_v0 ? member_v0 : '0;
      effective_v1   <= ef_mon_summary.effective;
      joining_v1     <= ef_mon_summary.joining;
      batch_v1       <= batch_v0;
      walsh_v1       <= ef_mon_summary.walsh;
      tone_count_v1  <= well_formed_v0 ? ef_mon_summary.tone_count : end_tone_count_q;
      well_formed_v1 <= well_formed_v0;
      clear_v1       <= clear_v0;
      lines_v1       <= lines_v0;
    end
  end

  // ==========================================================================
  // Stage 2: verdict out
  // ==========================================================================
  logic [MAX_LINES-1:0][STAT_W-1:0] power_est;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_upd_valid <= 1'b0;
    end else begin
      mon_upd_valid <= valid_v1 && send_v1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_v1 && send_v1) begin
      mon_upd_verdict.accepted    <= well_formed_v1 ? gate_mon_accepted_v1 : '0;
      mon_upd_verdict.clear       <= clear_v1;
      mon_upd_verdict.malformed   <= !well_formed_v1;
      mon_upd_verdict.batch_lines <= lines_v1;
      mon_upd_verdict.effective   <= effective_v1;
      mon_upd_verdict.joining     <= joining_v1;
      mon_upd_verdict.batch       <= batch_v1;
      mon_upd_verdict.walsh       <= walsh_v1;
      mon_upd_verdict.tone_count  <= tone_count_v1;
    end
  end

  assign mon_upd_verdict.power_est = power_est;

  // ==========================================================================
  // Per-line power estimate and statistics
  // ==========================================================================
  for (genvar line = 0; line < MAX_LINES; line++) begin : g_line
    if (line < NUM_LINES) begin : g_used
      logic [ENERGY_W-1:0] power_sum_v0;
      logic [  STAT_W-1:0] mean_v0;
      logic [  STAT_W-1:0] mean_v1;
      logic [  STAT_W-1:0] estimate_q;
      logic [  STAT_W-1:0] estimate_out;
      logic                seen_q;
      logic [ BLEND_W-1:0] blend;
      logic [  STAT_W-1:0] estimate_next;
      logic [  STAT_W-1:0] energy_last_q;

      assign power_sum_v0 = ef_mon_summary.power[line*ENERGY_W+:ENERGY_W];
      assign mean_v0      = STAT_W'(power_sum_v0 >> mean_shift_v0);

      // M is at most 2^31, since no tone adds more than 2^31 to the sum
      always_ff @(posedge clk) begin
        if (ef_mon_valid) begin
          mean_v1 <= mean_v0;
        end
      end

      // P + floor((M - P) / 8) as one sum, floor((M + 8P - P) / 8)
      assign blend = BLEND_W'(mean_v1) + {1'b0, estimate_q, AVG_LOG2'(0)} - BLEND_W'(estimate_q);
      assign estimate_next = seen_q ? STAT_W'(blend >> AVG_LOG2) : mean_v1;

      // The estimate register has no reset, because the slower clock-to-output
      // of a resettable flop cost the blend loop its margin. Until the first
      // update it is never read and its outputs are held at zero.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seen_q <= 1'b0;
        end else if (valid_v1 && update_v1[line]) begin
          seen_q <= 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (valid_v1 && update_v1[line]) begin
          estimate_q <= estimate_next;
        end
      end

      assign estimate_out = seen_q ? estimate_q : '0;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          energy_last_q <= '0;
        end else if (ef_mon_valid && well_formed_v0) begin
          energy_last_q <= ef_mon_summary.energy[line*ENERGY_W+LAST_LSB+:STAT_W];
        end
      end

      assign power_est[line]                 = estimate_out;
      assign mon_reg_stats[line].power_est   = estimate_out;
      assign mon_reg_stats[line].energy_last = energy_last_q;
    end else begin : g_unused
      assign power_est[line]                 = '0;
      assign mon_reg_stats[line].power_est   = '0;
      assign mon_reg_stats[line].energy_last = '0;
    end

    assign mon_reg_stats[line].energy_avg     = gate_mon_energy_avg[line];
    assign mon_reg_stats[line].gated_count    = gate_mon_gated_count[line];
    assign mon_reg_stats[line].accepted_count = gate_mon_accepted_count[line];
    assign mon_reg_stats[line].collapse_count = coll_mon_count[line];
  end

  // ==========================================================================
  // Settings used by other units
  // ==========================================================================
  logic unused_cfg;

  assign unused_cfg = ^cfg;

endmodule
