// ============================================================================
// cwk_vce_line_ctrl_chk.sv : line controller assertions
// ============================================================================

// Checkers read single fields of the shared records
/* verilator lint_off UNUSEDSIGNAL */

module cwk_vce_line_ctrl_chk
  import cwk_vce_pkg::*;
(
  input logic      clk,
  input logic      rst_n,
  input logic      reg_lc_cmd_valid,
  input line_cmd_e reg_lc_cmd_op,
  input logic      ing_lc_sym_start,
  input line_set_t ing_lc_sym_valid,
  input logic      mon_lc_counts_final,
  input line_set_t mon_lc_collapse,
  input line_set_t active_q,
  input line_set_t mask_q,
  input line_set_t lc_reg_pending,
  input logic      cmd_refuse,
  input line_set_t lc_all_effective,
  input line_set_t lc_all_joining,
  input logic      lc_all_batch,
  input logic      lc_reg_scale_lock,
  input logic      lc_ing_sym_ready,
  input logic      lc_reg_cmd_error,
  input logic      lc_reg_leave_disorder,
  input logic      lc_reg_join_done
);

  localparam line_set_t BUILT_LINES = line_set_t'((32'd1 << NUM_LINES) - 32'd1);

  // verilog_format: off
  // --------------------------------------------------------------------------
  // Symbol boundary
  // --------------------------------------------------------------------------
  a_start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_lc_sym_start |-> lc_ing_sym_ready)
  else $error("symbol started while the line controller was not ready");

  a_ready_needs_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    !mon_lc_counts_final |-> !lc_ing_sym_ready)
  else $error("ready while the collapse counts are open");

  // --------------------------------------------------------------------------
  // Effective set
  // --------------------------------------------------------------------------
  a_effective_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_lc_sym_start |=>
      lc_all_effective == (active_q & ~mask_q & $past(ing_lc_sym_valid) & BUILT_LINES))
  else $error("effective set differs from ACTIVE, unmasked and valid lines");

  a_collapsed_not_effective :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_lc_sym_start |=> (lc_all_effective & $past(mon_lc_collapse & active_q)) == '0)
  else $error("line collapsed at the boundary is effective");

  a_effective_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ing_lc_sym_start |=> $stable(lc_all_effective))
  else $error("effective set changed inside a symbol");

  a_effective_built :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lc_all_effective & ~BUILT_LINES) == '0)
  else $error("line outside the build is effective");

  // --------------------------------------------------------------------------
  // Line states
  // --------------------------------------------------------------------------
  a_state_changes_at_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ing_lc_sym_start && mon_lc_collapse == '0 |=> $stable(active_q) && $stable(mask_q))
  else $error("line state or mask changed without a boundary or collapse");

  a_refused_no_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_refuse && !ing_lc_sym_start |=> $stable(lc_reg_pending))
  else $error("refused command changed the pending set");

  a_refused_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_refuse |=> lc_reg_cmd_error)
  else $error("refused command without CMD_ERROR");

  a_join_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_lc_cmd_valid && reg_lc_cmd_op == CMD_JOIN |-> cmd_refuse)
  else $error("JOIN accepted without a joining estimator");

  a_collapse_freezes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mon_lc_collapse & active_q & BUILT_LINES) != '0 |=>
      (active_q & $past(mon_lc_collapse & active_q)) == '0 && lc_reg_leave_disorder)
  else $error("collapsed ACTIVE line not frozen or not reported");

  a_scale_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    lc_reg_scale_lock == (active_q != '0))
  else $error("scale lock differs from the in-service lines");

  a_no_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
    lc_all_joining == '0 && !lc_all_batch && !lc_reg_join_done)
  else $error("join batch without a joining estimator");
  // verilog_format: on

endmodule

bind cwk_vce_line_ctrl cwk_vce_line_ctrl_chk u_line_ctrl_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .reg_lc_cmd_valid     (reg_lc_cmd_valid),
  .reg_lc_cmd_op        (reg_lc_cmd_op),
  .ing_lc_sym_start     (ing_lc_sym_start),
  .ing_lc_sym_valid     (ing_lc_sym_valid),
  .mon_lc_counts_final  (mon_lc_counts_final),
  .mon_lc_collapse      (mon_lc_collapse),
  .active_q             (active_q),
  .mask_q               (mask_q),
  .lc_reg_pending       (lc_reg_pending),
  .cmd_refuse           (cmd_refuse),
  .lc_all_effective     (lc_all_effective),
  .lc_all_joining       (lc_all_joining),
  .lc_all_batch         (lc_all_batch),
  .lc_reg_scale_lock    (lc_reg_scale_lock),
  .lc_ing_sym_ready     (lc_ing_sym_ready),
  .lc_reg_cmd_error     (lc_reg_cmd_error),
  .lc_reg_leave_disorder(lc_reg_leave_disorder),
  .lc_reg_join_done     (lc_reg_join_done)
);

/* verilator lint_on UNUSEDSIGNAL */
