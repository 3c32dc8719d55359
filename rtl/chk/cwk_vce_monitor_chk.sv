// ============================================================================
// cwk_vce_monitor_chk.sv : monitor assertions
// ============================================================================

// Checkers read single fields of the shared records
/* verilator lint_off UNUSEDSIGNAL */

module cwk_vce_monitor_chk
  import cwk_vce_pkg::*;
#(
  parameter int SHIFT_W     = 4,
  parameter int PENDING_W   = 2,
  parameter int SUMMARY_LAT = 4
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic                          ing_mon_sym_start,
  input logic                          canc_mon_res_valid,
  input result_t                       canc_mon_res,
  input logic                          ef_mon_valid,
  input sync_summary_t                 ef_mon_summary,
  input logic                          mon_upd_valid,
  input verdict_t                      mon_upd_verdict,
  input logic                          mon_lc_counts_final,
  input logic                          mon_lc_verdict_wait,
  input line_set_t                     mon_lc_collapse,
  input logic                          coll_mon_sym_end,
  input logic          [  SHIFT_W-1:0] mean_shift_v0,
  input logic          [PENDING_W-1:0] pending_q
);

  // --------------------------------------------------------------------------
  // Symbol-end accounting
  // --------------------------------------------------------------------------
  logic res_sym_end;

  assign res_sym_end = canc_mon_res_valid && canc_mon_res.sym_end;

  // End records delayed by the summary latency that the batch delay assumes
  logic [SUMMARY_LAT-1:0] end_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_delay_q <= '0;
    end else begin
      end_delay_q <= {end_delay_q[SUMMARY_LAT-2:0], res_sym_end};
    end
  end

  // verilog_format: off
  a_start_when_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_mon_sym_start |-> mon_lc_counts_final)
  else $error("symbol started before the previous counts were final");
  // verilog_format: on

  // verilog_format: off
  a_end_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    coll_mon_sym_end |-> (pending_q != '0))
  else $error("symbol closed without a started symbol");
  // verilog_format: on

  // verilog_format: off
  a_close_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    coll_mon_sym_end |-> $past(res_sym_end, 2))
  else $error("symbol closed without its end record two cycles before");
  // verilog_format: on

  // verilog_format: off
  a_record_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_sym_end |-> ##2 coll_mon_sym_end)
  else $error("end record did not close its symbol");
  // verilog_format: on

  // verilog_format: off
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_q <= PENDING_W'(1))
  else $error("more than one symbol awaiting its end record");
  // verilog_format: on

  // verilog_format: off
  a_final_follows_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_lc_counts_final == (pending_q == '0))
  else $error("counts_final disagrees with the pending count");
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Collapse pulses
  // --------------------------------------------------------------------------
  localparam line_set_t LinesBuilt = line_set_t'((1 << NUM_LINES) - 1);

  line_set_t pulsed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulsed_q <= '0;
    end else begin
      pulsed_q <= coll_mon_sym_end ? '0 : (pulsed_q | mon_lc_collapse);
    end
  end

  // verilog_format: off
  a_collapse_while_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mon_lc_collapse != '0) |-> !mon_lc_counts_final)
  else $error("collapse pulse after the counts were final");
  // verilog_format: on

  // verilog_format: off
  a_collapse_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mon_lc_collapse & pulsed_q) == '0)
  else $error("line collapsed twice in one symbol");
  // verilog_format: on

  // verilog_format: off
  a_collapse_built :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mon_lc_collapse & ~LinesBuilt) == '0)
  else $error("collapse of a line outside the build");
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Verdicts
  // --------------------------------------------------------------------------
  // verilog_format: off
  a_summary_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    ef_mon_valid |-> end_delay_q[SUMMARY_LAT-1])
  else $error("summary does not follow its end record by the batch delay");
  // verilog_format: on

  // The line controller's fold decision relies on this window
  // verilog_format: off
  a_verdict_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_upd_valid |-> $past(res_sym_end, SUMMARY_LAT + 2) && mon_lc_verdict_wait)
  else $error("verdict outside the window of its end record");
  // verilog_format: on

  // verilog_format: off
  a_accepted_members :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_upd_valid |->
      ((mon_upd_verdict.accepted & ~(mon_upd_verdict.effective | mon_upd_verdict.joining)) == '0))
  else $error("accepted row of a line neither effective nor joining");
  // verilog_format: on

  // verilog_format: off
  a_verdict_follows_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_upd_valid |-> $past(ef_mon_valid, 2) && !$past(ef_mon_summary.overrun, 2) &&
                      (!$past(ef_mon_summary.malformed, 2) || mon_upd_verdict.clear != '0))
  else $error("verdict without a well-formed summary or rows to clear");
  // verilog_format: on

  // verilog_format: off
  a_malformed_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_upd_valid |-> mon_upd_verdict.malformed == $past(ef_mon_summary.malformed, 2) &&
                      (!mon_upd_verdict.malformed || mon_upd_verdict.accepted == '0))
  else $error("malformed verdict flag wrong or with accepted rows");
  // verilog_format: on

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_mean
    // verilog_format: off
    a_mean_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
      ef_mon_valid && !ef_mon_summary.malformed |->
        (ef_mon_summary.power[line*ENERGY_W+:ENERGY_W] >> mean_shift_v0) < (48'd1 << STAT_W))
    else $error("mean power of line %0d above 32 bits", line);
    // verilog_format: on
  end

endmodule

bind cwk_vce_monitor cwk_vce_monitor_chk #(
  .SHIFT_W    (SHIFT_W),
  .PENDING_W  (PENDING_W),
  .SUMMARY_LAT(SUMMARY_LAT)
) u_monitor_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .ing_mon_sym_start  (ing_mon_sym_start),
  .canc_mon_res_valid (canc_mon_res_valid),
  .canc_mon_res       (canc_mon_res),
  .ef_mon_valid       (ef_mon_valid),
  .ef_mon_summary     (ef_mon_summary),
  .mon_upd_valid      (mon_upd_valid),
  .mon_upd_verdict    (mon_upd_verdict),
  .mon_lc_counts_final(mon_lc_counts_final),
  .mon_lc_verdict_wait(mon_lc_verdict_wait),
  .mon_lc_collapse    (mon_lc_collapse),
  .coll_mon_sym_end   (coll_mon_sym_end),
  .mean_shift_v0      (mean_shift_v0),
  .pending_q          (pending_q)
);

/* verilator lint_on UNUSEDSIGNAL */
