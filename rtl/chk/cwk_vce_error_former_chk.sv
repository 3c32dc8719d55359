// ============================================================================
// cwk_vce_error_former_chk.sv : error former assertions
// ============================================================================

// Checkers read single fields of the shared records
/* verilator lint_off UNUSEDSIGNAL */

module cwk_vce_error_former_chk
  import cwk_vce_pkg::*;
(
  input logic                           clk,
  input logic                           rst_n,
  input cfg_t                           cfg,
  input logic                           lc_ef_batch,
  input logic                           upd_ef_pass_active,
  input logic                           ing_ef_pass_seen,
  input logic                           canc_ef_res_valid,
  input result_t                        canc_ef_res,
  input logic                           ef_store_wr_en,
  input logic          [TAP_ADDR_W-1:0] ef_store_wr_addr,
  input logic          [    DATA_W-1:0] ef_store_wr_data,
  input logic                           ef_mon_valid,
  input sync_summary_t                  ef_mon_summary,
  input logic                           ef_reg_overrun
);

  // --------------------------------------------------------------------------
  // Result stream order
  // --------------------------------------------------------------------------
  logic                  res_beat;
  logic [TONE_CNT_W-1:0] expect_tone_q;
  logic [   GROUP_W-1:0] expect_group_q;
  logic                  closed_q;

  assign res_beat = canc_ef_res_valid && canc_ef_res.has_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_tone_q  <= '0;
      expect_group_q <= '0;
      closed_q       <= 1'b0;
    end else if (canc_ef_res_valid) begin
      if (canc_ef_res.sym_end) begin
        expect_tone_q  <= '0;
        expect_group_q <= '0;
        closed_q       <= 1'b0;
      end else if (canc_ef_res.aborted) begin
        closed_q <= 1'b1;
      end else if (res_beat) begin
        expect_tone_q  <= expect_tone_q + TONE_CNT_W'(canc_ef_res.last);
        expect_group_q <= canc_ef_res.last ? '0 : expect_group_q + 1'b1;
      end
    end
  end

  // verilog_format: off
  a_beat_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    canc_ef_res_valid |-> !(canc_ef_res.has_beat && canc_ef_res.aborted))
  else $error("result record is both a beat and an abort");
  // verilog_format: on

  // verilog_format: off
  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_beat |-> !closed_q && (TONE_CNT_W'(canc_ef_res.tone) == expect_tone_q) &&
                 (canc_ef_res.group == expect_group_q))
  else $error("result beat out of order: tone %0d group %0d", canc_ef_res.tone, canc_ef_res.group);
  // verilog_format: on

  // verilog_format: off
  a_last_on_final_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_beat |-> (canc_ef_res.last == (canc_ef_res.group == GROUP_W'(NUM_BEATS - 1))))
  else $error("result beat last flag does not match its group");
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Error buffer writes
  // --------------------------------------------------------------------------
  logic [14:0] clip_level;

  assign clip_level = lc_ef_batch ? cfg.clip_join : cfg.clip_track;

  // verilog_format: off
  a_write_follows_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    ef_store_wr_en |-> $past(res_beat) &&
                       (ef_store_wr_addr[TONE_W+GROUP_W-1:0] ==
                        $past({canc_ef_res.tone, canc_ef_res.group})))
  else $error("error write without a result beat");
  // verilog_format: on

  // verilog_format: off
  a_write_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    ef_store_wr_en |-> ef_store_wr_addr[TAP_ADDR_W-1])
  else $error("error write outside the error buffer");
  // verilog_format: on

  for (genvar k = 0; k < 2 * NUM_LANES; k++) begin : g_clip
    // verilog_format: off
    a_write_clipped :
    assert property (@(posedge clk) disable iff (!rst_n)
      ef_store_wr_en |->
        ($signed(ef_store_wr_data[16*k+:16]) <= $signed({1'b0, $past(clip_level)})) &&
        ($signed(ef_store_wr_data[16*k+:16]) >= -$signed({1'b0, $past(clip_level)})))
    else $error("error sample %0d outside the clip level", k);
    // verilog_format: on
  end

  // --------------------------------------------------------------------------
  // Summary and overrun
  // --------------------------------------------------------------------------
  // verilog_format: off
  a_summary_tones :
  assert property (@(posedge clk) disable iff (!rst_n)
    ef_mon_valid |-> ef_mon_summary.tone_count <= TONE_CNT_W'(MAX_TONES))
  else $error("summary tone count above MAX_TONES");
  // verilog_format: on

  // verilog_format: off
  a_overrun_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    ef_reg_overrun |-> $past((upd_ef_pass_active || ing_ef_pass_seen) && canc_ef_res_valid &&
                             canc_ef_res.sync))
  else $error("overrun without a pass since the first beat");
  // verilog_format: on

  for (genvar line = NUM_LINES; line < MAX_LINES; line++) begin : g_absent
    // verilog_format: off
    a_absent_line_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      ef_mon_valid |-> (ef_mon_summary.energy[line*ENERGY_W+:ENERGY_W] == '0) &&
                       (ef_mon_summary.power[line*ENERGY_W+:ENERGY_W] == '0))
    else $error("summary of absent line %0d not zero", line);
    // verilog_format: on
  end

endmodule

bind cwk_vce_error_former cwk_vce_error_former_chk u_error_former_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .cfg               (cfg),
  .lc_ef_batch       (lc_ef_batch),
  .upd_ef_pass_active(upd_ef_pass_active),
  .ing_ef_pass_seen  (ing_ef_pass_seen),
  .canc_ef_res_valid (canc_ef_res_valid),
  .canc_ef_res       (canc_ef_res),
  .ef_store_wr_en    (ef_store_wr_en),
  .ef_store_wr_addr  (ef_store_wr_addr),
  .ef_store_wr_data  (ef_store_wr_data),
  .ef_mon_valid      (ef_mon_valid),
  .ef_mon_summary    (ef_mon_summary),
  .ef_reg_overrun    (ef_reg_overrun)
);

/* verilator lint_on UNUSEDSIGNAL */
