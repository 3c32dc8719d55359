// ============================================================================
// cwk_vce_line_ctrl_chk.sv : line controller assertions
// ============================================================================

// Checkers read single fields of the shared records
/* verilator lint_off UNUSEDSIGNAL */

module cwk_vce_line_ctrl_chk
  import cwk_vce_pkg::*;
(
  input logic                     clk,
  input logic                     rst_n,
  input logic                     cfg_feq_en,
  input logic                     reg_lc_cmd_valid,
  input line_cmd_e                reg_lc_cmd_op,
  input line_set_t                reg_lc_cmd_lines,
  input logic                     ing_lc_sym_start,
  input line_set_t                ing_lc_sym_valid,
  input logic      [SYMBOL_W-1:0] ing_lc_sym_index,
  input logic      [         3:0] ing_lc_sym_sync_log2,
  input logic                     mon_lc_counts_final,
  input line_set_t                mon_lc_collapse,
  input line_set_t                active_q,
  input line_set_t                joining_q,
  input line_set_t                clear_q,
  input line_set_t                mask_q,
  input line_set_t                lc_reg_pending,
  input logic                     cmd_refuse,
  input line_set_t                lc_all_effective,
  input line_set_t                lc_all_joining,
  input logic                     lc_all_batch,
  input logic                     lc_reg_scale_lock,
  input logic                     lc_ing_sym_ready,
  input logic                     lc_reg_cmd_error,
  input logic                     lc_reg_leave_disorder,
  input logic                     lc_reg_join_done,
  input logic                     upd_lc_pass_done,
  input line_set_t                upd_lc_cleared,

  // leave fold
  input logic      [2*MAX_LINES-1:0] lc_reg_state,
  input line_set_t                   lc_reg_fold,
  input logic                        lc_upd_fold_start,
  input logic      [     LINE_W-1:0] lc_upd_fold_line,
  input line_set_t                   lc_upd_fold_active,
  input logic                        upd_lc_busy,
  input logic                        ing_lc_pass_seen,
  input logic                        mon_lc_verdict_wait,
  input line_set_t                   folding_q,
  input logic                        fold_wait_q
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

  a_join_needs_feq :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_lc_cmd_valid && reg_lc_cmd_op == CMD_JOIN && !cfg_feq_en |-> cmd_refuse)
  else $error("JOIN accepted with the FEQ disabled");

  a_join_refused_in_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_lc_cmd_valid && (reg_lc_cmd_op == CMD_JOIN || reg_lc_cmd_op == CMD_REJOIN) &&
      joining_q != '0 && mon_lc_collapse == '0 && !ing_lc_sym_start |-> cmd_refuse)
  else $error("JOIN or REJOIN accepted while a batch runs");

  a_join_refused_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_lc_cmd_valid && (reg_lc_cmd_op == CMD_JOIN || reg_lc_cmd_op == CMD_REJOIN) &&
      (reg_lc_cmd_lines & clear_q & BUILT_LINES) != '0 |-> cmd_refuse)
  else $error("JOIN or REJOIN accepted for a line in the clear set");

  a_clear_out_of_service :
  assert property (@(posedge clk) disable iff (!rst_n)
    (clear_q & (active_q | joining_q)) == '0)
  else $error("line in the clear set is ACTIVE or JOINING");

  a_clear_leaves_at_pass_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_lc_pass_done |=> (clear_q & $past(upd_lc_cleared & clear_q)) == '0)
  else $error("cleared line still in the clear set after its pass");

  a_clear_changes_at_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ing_lc_sym_start && mon_lc_collapse == '0 && !upd_lc_pass_done |=> $stable(clear_q))
  else $error("clear set changed without a boundary, collapse or pass end");

  a_join_done_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    lc_reg_join_done |-> $past(ing_lc_sym_start))
  else $error("JOIN_DONE without a boundary");

  a_joining_not_effective :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lc_all_joining & lc_all_effective) == '0 && (lc_all_joining == '0 || lc_all_batch))
  else $error("joining set overlaps the effective set or lacks the batch flag");

  a_collapse_freezes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mon_lc_collapse & active_q & BUILT_LINES) != '0 |=>
      (active_q & $past(mon_lc_collapse & active_q)) == '0 && lc_reg_leave_disorder)
  else $error("collapsed ACTIVE line not frozen or not reported");

  a_scale_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    lc_reg_scale_lock == ((active_q | joining_q) != '0))
  else $error("scale lock differs from the in-service lines");
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Leave fold
  // --------------------------------------------------------------------------
  // A fold noted at a boundary is decided within this many cycles, which
  // the interface specification states for LINE_FOLD.
  localparam int FOLD_WAIT_MAX = 4;

  line_set_t                frozen;
  logic      [SYMBOL_W-1:0] period_offset;
  logic                     fold_boundary;
  logic                     fold_taken;
  line_set_t                fold_line_set;

  assign period_offset = ing_lc_sym_index % (SYMBOL_W'(1) << ing_lc_sym_sync_log2);
  assign fold_boundary = period_offset != '0 && period_offset % 8 == 0;
  assign fold_taken    = fold_wait_q && !mon_lc_verdict_wait && !ing_lc_pass_seen && !upd_lc_busy;
  assign fold_line_set = line_set_t'(1) << lc_upd_fold_line;

  always_comb begin
    for (int i = 0; i < MAX_LINES; i++) begin
      frozen[i] = lc_reg_state[2*i+:2] == LINE_FROZEN;
    end
  end

  // verilog_format: off
  a_fold_set_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lc_reg_fold & ~frozen) == '0)
  else $error("line in the fold set that is not FROZEN");

  a_fold_noted_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(fold_wait_q) |-> $past(ing_lc_sym_start && fold_boundary))
  else $error("fold noted outside a fold boundary");

  a_fold_no_boundary_while_noted :
  assert property (@(posedge clk) disable iff (!rst_n)
    fold_wait_q |-> !ing_lc_sym_start)
  else $error("symbol boundary while a noted fold waits for its decision");

  a_fold_decided_soon :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(fold_wait_q) |-> ##[1:FOLD_WAIT_MAX] !fold_wait_q)
  else $error("noted fold undecided after %0d cycles", FOLD_WAIT_MAX);

  a_fold_start_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
    lc_upd_fold_start |-> $past(fold_taken))
  else $error("fold pass start without a decision free of passes and verdicts");

  a_fold_start_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    lc_upd_fold_start |=> !lc_upd_fold_start)
  else $error("two fold pass starts in a row");

  // L is the lowest line of the fold set that the boundary leaves
  a_fold_lowest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    fold_wait_q && $past(ing_lc_sym_start) |->
      (lc_reg_fold & ((line_set_t'(2) << lc_upd_fold_line) - line_set_t'(1))) == fold_line_set &&
      !lc_upd_fold_active[lc_upd_fold_line])
  else $error("fold of line %0d noted while a lower line waits", lc_upd_fold_line);

  a_fold_active_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    lc_upd_fold_start |-> (lc_upd_fold_active & ~(active_q | frozen)) == '0 &&
                          $countones(lc_upd_fold_active) >= 2)
  else $error("fold pass set holds a line out of service or fewer than two lines");

  a_fold_leaves_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    !fold_taken |=> ($past(lc_reg_fold) & ~lc_reg_fold) == '0)
  else $error("line left the fold set without a fold decision that took it");

  a_fold_leaves_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    fold_taken |=> ($past(lc_reg_fold) & ~lc_reg_fold) == $past(fold_line_set))
  else $error("fold decision took another line than the noted one");

  a_fold_line_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lc_upd_fold_start |-> folding_q == (line_set_t'(1) << lc_upd_fold_line))
  else $error("line of the fold pass not held for the command check");

  a_join_refused_in_fold :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_lc_cmd_valid && (reg_lc_cmd_op == CMD_JOIN || reg_lc_cmd_op == CMD_REJOIN) &&
      !ing_lc_sym_start && (reg_lc_cmd_lines & (lc_reg_fold | folding_q) & BUILT_LINES) != '0
      |-> cmd_refuse)
  else $error("JOIN or REJOIN accepted for a line in the fold set or being folded");

  // In a boundary cycle the command is checked against the fold set and the
  // folded line that the boundary leaves, which show in the next cycle.
  a_join_refused_in_fold_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_lc_cmd_valid && (reg_lc_cmd_op == CMD_JOIN || reg_lc_cmd_op == CMD_REJOIN) &&
      ing_lc_sym_start && !cmd_refuse
      |=> ($past(reg_lc_cmd_lines) & (lc_reg_fold | folding_q | $past(folding_q)) &
           BUILT_LINES) == '0)
  else $error("JOIN or REJOIN accepted in a boundary for a line that the boundary leaves folded");
  // verilog_format: on

  if (!JOIN_EN) begin : g_no_batch
    // verilog_format: off
    a_no_batch :
    assert property (@(posedge clk) disable iff (!rst_n)
      joining_q == '0 && lc_all_joining == '0 && !lc_all_batch)
    else $error("join batch without a joining estimator");
    // verilog_format: on
  end

endmodule

bind cwk_vce_line_ctrl cwk_vce_line_ctrl_chk u_line_ctrl_chk (
  .clk                  (clk),
  .rst_n                (rst_n),
  .cfg_feq_en           (cfg_feq_en),
  .reg_lc_cmd_valid     (reg_lc_cmd_valid),
  .reg_lc_cmd_op        (reg_lc_cmd_op),
  .reg_lc_cmd_lines     (reg_lc_cmd_lines),
  .ing_lc_sym_start     (ing_lc_sym_start),
  .ing_lc_sym_valid     (ing_lc_sym_valid),
  .ing_lc_sym_index     (ing_lc_sym_index),
  .ing_lc_sym_sync_log2 (ing_lc_sym_sync_log2),
  .mon_lc_counts_final  (mon_lc_counts_final),
  .mon_lc_collapse      (mon_lc_collapse),
  .active_q             (active_q),
  .joining_q            (joining_q),
  .clear_q              (clear_q),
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
  .lc_reg_join_done     (lc_reg_join_done),
  .upd_lc_pass_done     (upd_lc_pass_done),
  .upd_lc_cleared       (upd_lc_cleared),
  .lc_reg_state         (lc_reg_state),
  .lc_reg_fold          (lc_reg_fold),
  .lc_upd_fold_start    (lc_upd_fold_start),
  .lc_upd_fold_line     (lc_upd_fold_line),
  .lc_upd_fold_active   (lc_upd_fold_active),
  .upd_lc_busy          (upd_lc_busy),
  .ing_lc_pass_seen     (ing_lc_pass_seen),
  .mon_lc_verdict_wait  (mon_lc_verdict_wait),
  .folding_q            (folding_q),
  .fold_wait_q          (fold_wait_q)
);

/* verilator lint_on UNUSEDSIGNAL */
