// ============================================================================
// cwk_vce_line_ctrl.sv : line states, commands and effective set
// ============================================================================

module cwk_vce_line_ctrl
  import cwk_vce_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic cfg_feq_en,

  // commands from the register unit
  input logic      reg_lc_cmd_valid,
  input line_cmd_e reg_lc_cmd_op,
  input line_set_t reg_lc_cmd_lines,

  // symbol boundary
  input logic                       ing_lc_sym_start,
  input line_set_t                  ing_lc_sym_valid,
  input logic      [TONE_CNT_W-1:0] ing_lc_sym_tone_count,
  input logic      [  SYMBOL_W-1:0] ing_lc_sym_index,
  input logic      [           3:0] ing_lc_sym_sync_log2,
  input logic      [    EPOCH_W-1:0] ing_lc_sym_epoch,
  input logic      [    EPOCH_W-1:0] store_lc_epoch,

  // monitor and updater
  input logic      mon_lc_counts_final,
  input logic      mon_lc_verdict_wait,
  input line_set_t mon_lc_collapse,
  input logic      upd_lc_pass_done,
  input line_set_t upd_lc_cleared,
  input logic      upd_lc_batch_done,
  input logic      upd_lc_busy,
  input logic      ing_lc_pass_seen,

  // line view for the register unit
  output logic      [2*MAX_LINES-1:0] lc_reg_state,
  output line_set_t                   lc_reg_mask,
  output line_set_t                   lc_reg_pending,
  output line_set_t                   lc_reg_fold,

  // per-symbol sets
  output line_set_t lc_all_effective,
  output line_set_t lc_all_joining,
  output logic      lc_all_batch,
  output logic      lc_reg_scale_lock,
  output logic      lc_ing_sym_ready,

  // join batches and row clears
  output line_set_t lc_mon_clear,
  output line_set_t lc_mon_batch_lines,
  output logic      lc_upd_batch_start,

  // leave fold
  output logic                       lc_upd_fold_start,
  output logic      [    LINE_W-1:0] lc_upd_fold_line,
  output line_set_t                  lc_upd_fold_active,
  output logic      [TONE_CNT_W-1:0] lc_upd_fold_tone_count,

  // events
  output logic lc_reg_cmd_error,
  output logic lc_reg_leave_disorder,
  output logic lc_reg_join_done
);

  // ==========================================================================
  // Per-line records
  // ==========================================================================
  // A pending JOIN is held as target JOINING in both builds.
  typedef struct packed {
    logic        state_pending;
    line_state_e state_target;
    logic        mask_pending;
    logic        mask_target;
  } line_pending_t;

  // Lines of the build, the others never leave IDLE
  localparam line_set_t BUILT_LINES = line_set_t'((32'd1 << NUM_LINES) - 32'd1);

  line_state_e   [MAX_LINES-1:0] state_q;
  line_state_e   [MAX_LINES-1:0] state_stay;
  line_state_e   [MAX_LINES-1:0] state_moved;
  line_state_e   [MAX_LINES-1:0] state_d;
  line_set_t                     mask_q;
  line_set_t                     mask_moved;
  line_set_t                     mask_d;
  line_pending_t [MAX_LINES-1:0] pending_q;
  line_pending_t [MAX_LINES-1:0] pending_d;

  // clear set, lines cleared and waiting for their boundary, finished batch
  line_set_t                     clear_q;
  line_set_t                     clear_d;
  line_set_t                     activate_q;
  line_set_t                     activate_d;
  logic                          batch_done_q;
  logic                          batch_done_d;
  logic          [  EPOCH_W-1:0] done_epoch_q;
  logic                          done_seen;

  line_set_t                     collapsed;
  line_set_t                     cmd_lines;
  line_set_t                     joining_q;
  line_set_t                     join_acting;
  line_set_t                     clear_stay;
  line_set_t                     clear_moved;
  line_set_t                     activated;
  logic                          cmd_accept;
  logic                          cmd_refuse;

  assign collapsed = mon_lc_collapse & BUILT_LINES;

  // A finished batch or a cleared line acts only at a symbol whose first beat
  // was accepted after the pass's last commit write. The beat's epoch from
  // the port has then stepped past the one held here, while a beat taken
  // earlier and held at the ingress still shows it.
  assign done_seen = ing_lc_sym_epoch != done_epoch_q;
  assign cmd_lines = reg_lc_cmd_lines & BUILT_LINES;

  // ==========================================================================
  // Outcome of this cycle with and without a boundary
  // ==========================================================================
  // At a boundary the pending operations act first, then a finished batch,
  // or without the estimator a cleared line, becomes ACTIVE. A collapse
  // freezes an ACTIVE line and drops a JOINING line to IDLE at once, ahead of
  // everything else. Both outcomes are formed ahead and the late boundary
  // pulse only selects one.
  always_comb begin
    for (int i = 0; i < MAX_LINES; i++) begin
      joining_q[i]   = state_q[i] == LINE_JOINING;
      join_acting[i] = pending_q[i].state_pending && pending_q[i].state_target == LINE_JOINING;

      state_stay[i]  = state_q[i];
      state_moved[i] = state_q[i];
      mask_moved[i]  = pending_q[i].mask_pending ? pending_q[i].mask_target : mask_q[i];

      if (pending_q[i].state_pending && (JOIN_EN || !join_acting[i])) begin
        state_moved[i] = pending_q[i].state_target;
      end
      if (JOIN_EN && batch_done_q && done_seen && joining_q[i]
          && state_moved[i] == LINE_JOINING) begin
        state_moved[i] = LINE_ACTIVE;
      end
      if (!JOIN_EN && activate_q[i] && done_seen) begin
        state_moved[i] = LINE_ACTIVE;
      end

      if (collapsed[i] && state_q[i] == LINE_ACTIVE) begin
        state_stay[i]  = LINE_FROZEN;
        state_moved[i] = LINE_FROZEN;
      end
      if (collapsed[i] && joining_q[i]) begin
        state_stay[i]  = LINE_IDLE;
        state_moved[i] = LINE_IDLE;
      end

      activated[i] = state_moved[i] == LINE_ACTIVE && done_seen &&
                     (JOIN_EN ? (batch_done_q && joining_q[i]) : activate_q[i]);
    end
  end

  // A JOINING line that drops to IDLE enters the clear set. Without the
  // estimator a JOIN enters it at its boundary.
  always_comb begin
    for (int i = 0; i < MAX_LINES; i++) begin
      clear_stay[i] = clear_q[i] || (joining_q[i] && state_stay[i] == LINE_IDLE);
      clear_moved[i] = clear_q[i] || (joining_q[i] && state_moved[i] == LINE_IDLE) ||
                       (!JOIN_EN && join_acting[i]);
    end
  end

  // ==========================================================================
  // Fold set
  // ==========================================================================
  // A line enters the set when it goes from ACTIVE to FROZEN, by LEAVE at a
  // boundary or by a collapse, and leaves it only when its fold is taken
  // after a fold boundary. A taken line with fewer than two other lines to
  // fold over leaves without a pass.
  line_set_t                fold_q;
  line_set_t                folding_q;
  logic                     fold_start_q;
  logic                     fold_wait_q;
  logic                     fold_pair_q;
  logic      [  LINE_W-1:0] fold_line_q;
  line_set_t                fold_stay;
  line_set_t                fold_entered;
  line_set_t                fold_lowest;
  line_set_t                fold_taken;
  line_set_t                fold_others;
  logic      [SYMBOL_W-1:0] period_mask;
  logic      [SYMBOL_W-1:0] period_offset;
  logic                     fold_boundary;
  logic                     fold_note;
  logic                     fold_decide;
  logic                     fold_take;
  logic                     fold_pair;
  logic                     fold_go;
  logic      [  LINE_W-1:0] fold_line;

  always_comb begin
    for (int i = 0; i < MAX_LINES; i++) begin
      fold_stay[i]    = fold_q[i] || (state_q[i] == LINE_ACTIVE && state_stay[i] == LINE_FROZEN);
      fold_entered[i] = fold_q[i] || (state_q[i] == LINE_ACTIVE && state_moved[i] == LINE_FROZEN);
      fold_others[i]  = state_moved[i] == LINE_ACTIVE || state_moved[i] == LINE_FROZEN;
    end
    fold_stay    = fold_stay & BUILT_LINES;
    fold_entered = fold_entered & BUILT_LINES;
    fold_lowest  = fold_entered & (~fold_entered + line_set_t'(1));
    fold_others  = fold_others & BUILT_LINES & ~fold_lowest;
  end

  function automatic logic [LINE_W-1:0] line_index(input line_set_t lines);
    line_index = '0;
    for (int i = 0; i < MAX_LINES; i++) begin
      if (lines[i]) begin
        line_index = LINE_W'(i);
      end
    end
  endfunction

  // fold boundary: symbol index modulo the sync period a nonzero multiple of 8
  assign period_mask   = SYMBOL_W'((32'd1 << ing_lc_sym_sync_log2) - 32'd1);
  assign period_offset = ing_lc_sym_index & period_mask;
  assign fold_boundary = period_offset[2:0] == '0 && period_offset != '0;

  assign fold_note     = ing_lc_sym_start && fold_boundary && fold_entered != '0;
  assign fold_pair     = (fold_others & (fold_others - line_set_t'(1))) != '0;
  assign fold_line     = line_index(fold_lowest);

  // The fold is noted at the boundary and decided once no verdict is on its
  // way, because a sync symbol just before the boundary may still start a
  // pass. Any pass seen since the boundary's first beat reached the port, or
  // running now, defers the fold to a later fold boundary.
  assign fold_decide   = fold_wait_q && !mon_lc_verdict_wait;
  assign fold_take     = fold_decide && !ing_lc_pass_seen && !upd_lc_busy;
  assign fold_go       = fold_take && fold_pair_q;

  // A taken line that starts a pass stays refused through folding_q
  assign fold_taken    = fold_take ? (line_set_t'(1) << fold_line_q) : '0;

  // ==========================================================================
  // Command check
  // ==========================================================================
  // A command is checked against the state that this cycle's boundary and
  // collapses leave, so it always acts at a later boundary. The end of a
  // clearing or fold pass in this cycle is not yet seen.
  logic      batch_stay;
  logic      batch_moved;
  line_set_t illegal_stay;
  line_set_t illegal_moved;

  function automatic logic cmd_illegal(input line_cmd_e op, input line_state_e state,
                                       input logic state_pending, input logic mask_pending,
                                       input logic blocked);
    case (op)
      CMD_JOIN, CMD_REJOIN: begin
        return state_pending || blocked || !(state == LINE_IDLE || state == LINE_FROZEN);
      end
      CMD_LEAVE: begin
        return state_pending || !(state == LINE_ACTIVE || state == LINE_JOINING);
      end
      CMD_MASK, CMD_UNMASK: return mask_pending;
      default:              return 1'b1;
    endcase
  endfunction

  always_comb begin
    batch_stay  = 1'b0;
    batch_moved = 1'b0;
    for (int i = 0; i < MAX_LINES; i++) begin
      batch_stay |= state_stay[i] == LINE_JOINING;
      batch_moved |= state_moved[i] == LINE_JOINING;
      illegal_stay[i] = cmd_illegal(
        reg_lc_cmd_op,
        state_stay[i],
        pending_q[i].state_pending,
        pending_q[i].mask_pending,
        clear_stay[i] || activate_q[i] || fold_stay[i] || folding_q[i]
      );
      illegal_moved[i] = cmd_illegal(reg_lc_cmd_op, state_moved[i], 1'b0, 1'b0,
                                     clear_moved[i] || fold_entered[i] || folding_q[i]);
    end
  end

  // JOIN needs the FEQ, and JOIN and REJOIN wait for a running batch
  logic cmd_whole_refused;
  logic refuse_stay;
  logic refuse_moved;

  assign cmd_whole_refused = reg_lc_cmd_op == CMD_JOIN && !cfg_feq_en;

  assign refuse_stay = cmd_whole_refused || (cmd_lines & illegal_stay) != '0 ||
                       (batch_stay && (reg_lc_cmd_op == CMD_JOIN || reg_lc_cmd_op == CMD_REJOIN));
  assign refuse_moved = cmd_whole_refused || (cmd_lines & illegal_moved) != '0 ||
                        (batch_moved && (reg_lc_cmd_op == CMD_JOIN || reg_lc_cmd_op == CMD_REJOIN));
  assign cmd_refuse = reg_lc_cmd_valid && (ing_lc_sym_start ? refuse_moved : refuse_stay);
  assign cmd_accept = reg_lc_cmd_valid && !cmd_refuse;

  // ==========================================================================
  // Next state
  // ==========================================================================
  always_comb begin
    state_d   = ing_lc_sym_start ? state_moved : state_stay;
    mask_d    = ing_lc_sym_start ? mask_moved : mask_q;
    pending_d = pending_q;
    if (ing_lc_sym_start) begin
      pending_d = '0;
    end

    if (cmd_accept) begin
      for (int i = 0; i < MAX_LINES; i++) begin
        if (cmd_lines[i]) begin
          case (reg_lc_cmd_op)
            CMD_JOIN: begin
              pending_d[i].state_pending = 1'b1;
              pending_d[i].state_target  = LINE_JOINING;
            end
            CMD_REJOIN: begin
              pending_d[i].state_pending = 1'b1;
              pending_d[i].state_target  = LINE_ACTIVE;
            end
            CMD_LEAVE: begin
              pending_d[i].state_pending = 1'b1;
              pending_d[i].state_target  = (state_d[i] == LINE_JOINING) ? LINE_IDLE : LINE_FROZEN;
            end
            CMD_MASK: begin
              pending_d[i].mask_pending = 1'b1;
              pending_d[i].mask_target  = 1'b1;
            end
            CMD_UNMASK: begin
              pending_d[i].mask_pending = 1'b1;
              pending_d[i].mask_target  = 1'b0;
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // ==========================================================================
  // Clear set and activation
  // ==========================================================================
  // A clearing pass takes its lines out of the clear set when it ends. A new
  // entry in the same cycle is kept.
  line_set_t cleared;

  assign cleared = upd_lc_pass_done ? (upd_lc_cleared & clear_q) : '0;

  always_comb begin
    clear_d = (ing_lc_sym_start ? clear_moved : clear_stay);
    clear_d = (clear_d & ~cleared) | (clear_d & ~clear_q);
  end

  if (JOIN_EN) begin : g_join
    logic batch_done_now;

    assign batch_done_now = upd_lc_pass_done && upd_lc_batch_done;
    assign activate_d     = '0;
    assign batch_done_d   = (batch_done_q && !(ing_lc_sym_start && done_seen)) || batch_done_now;
  end else begin : g_no_join
    assign activate_d   = ((ing_lc_sym_start && done_seen) ? '0 : activate_q) | cleared;
    assign batch_done_d = 1'b0;

    logic unused_batch_done;
    assign unused_batch_done = upd_lc_batch_done;
  end

  // ==========================================================================
  // Line registers
  // ==========================================================================
  logic line_update;

  assign line_update = ing_lc_sym_start || cmd_accept || collapsed != '0 || upd_lc_pass_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= '{default: LINE_IDLE};
      mask_q       <= '0;
      pending_q    <= '0;
      clear_q      <= '0;
      activate_q   <= '0;
      batch_done_q <= 1'b0;
    end else if (line_update) begin
      state_q      <= state_d;
      mask_q       <= mask_d;
      pending_q    <= pending_d;
      clear_q      <= clear_d & BUILT_LINES;
      activate_q   <= activate_d & BUILT_LINES;
      batch_done_q <= batch_done_d;
    end
  end

  // epoch before the end of the pass that finished a batch or cleared lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_epoch_q <= '0;
    end else if (upd_lc_pass_done && (JOIN_EN ? upd_lc_batch_done : (cleared != '0))) begin
      done_epoch_q <= store_lc_epoch;
    end
  end

  // ==========================================================================
  // Per-symbol sets
  // ==========================================================================
  // Formed from the state after the boundary's own operations and held for
  // the whole symbol. The batch flag of a symbol sets its error clip and step
  // shift.
  line_set_t active_q;
  line_set_t active_moved;
  line_set_t joining_moved;
  line_set_t effective_q;
  line_set_t joining_set_q;
  logic      batch_q;

  always_comb begin
    for (int i = 0; i < MAX_LINES; i++) begin
      active_q[i]      = state_q[i] == LINE_ACTIVE;
      active_moved[i]  = state_moved[i] == LINE_ACTIVE;
      joining_moved[i] = state_moved[i] == LINE_JOINING;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      effective_q   <= '0;
      joining_set_q <= '0;
      batch_q       <= 1'b0;
    end else if (ing_lc_sym_start) begin
      effective_q   <= active_moved & ~mask_moved & ing_lc_sym_valid & BUILT_LINES;
      joining_set_q <= joining_moved & ing_lc_sym_valid & BUILT_LINES;
      batch_q       <= (joining_moved & BUILT_LINES) != '0;
    end
  end

  // ==========================================================================
  // Scale lock, batch start and events
  // ==========================================================================
  logic scale_lock_q;
  logic cmd_error_q;
  logic leave_disorder_q;
  logic join_done_q;
  logic batch_start_q;
  logic in_service_d;

  always_comb begin
    in_service_d = 1'b0;
    for (int i = 0; i < MAX_LINES; i++) begin
      in_service_d |= state_d[i] == LINE_ACTIVE || state_d[i] == LINE_JOINING;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_lock_q     <= 1'b0;
      cmd_error_q      <= 1'b0;
      leave_disorder_q <= 1'b0;
      join_done_q      <= 1'b0;
      batch_start_q    <= 1'b0;
    end else begin
      scale_lock_q     <= in_service_d;
      cmd_error_q      <= cmd_refuse;
      leave_disorder_q <= |(collapsed & active_q);
      join_done_q      <= ing_lc_sym_start && (activated & BUILT_LINES) != '0;
      batch_start_q    <= JOIN_EN && ing_lc_sym_start && (join_acting & BUILT_LINES) != '0;
    end
  end

  // ==========================================================================
  // Fold pass request
  // ==========================================================================
  // L, A and the tone count are taken at the boundary and go to the updater
  // with the start pulse of the decision.
  line_set_t                  fold_active_q;
  logic      [TONE_CNT_W-1:0] fold_tones_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_q <= '0;
    end else if (line_update || fold_take) begin
      fold_q <= (ing_lc_sym_start ? fold_entered : fold_stay) & ~fold_taken;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      folding_q <= '0;
    end else if (fold_go || upd_lc_pass_done) begin
      folding_q <= fold_go ? fold_taken : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_wait_q <= 1'b0;
    end else if (fold_note || fold_decide) begin
      fold_wait_q <= fold_note;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_start_q <= 1'b0;
    end else begin
      fold_start_q <= fold_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_pair_q   <= 1'b0;
      fold_line_q   <= '0;
      fold_active_q <= '0;
      fold_tones_q  <= '0;
    end else if (fold_note) begin
      fold_pair_q   <= fold_pair;
      fold_line_q   <= fold_line;
      fold_active_q <= fold_others;
      fold_tones_q  <= ing_lc_sym_tone_count;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    for (int i = 0; i < MAX_LINES; i++) begin
      lc_reg_state[2*i+:2] = state_q[i];
      lc_reg_pending[i]    = pending_q[i].state_pending || pending_q[i].mask_pending;
    end
  end

  assign lc_reg_mask            = mask_q;
  assign lc_all_effective       = effective_q;
  assign lc_all_joining         = joining_set_q;
  assign lc_all_batch           = batch_q;
  assign lc_reg_scale_lock      = scale_lock_q;
  assign lc_reg_cmd_error       = cmd_error_q;
  assign lc_reg_leave_disorder  = leave_disorder_q;
  assign lc_reg_join_done       = join_done_q;
  assign lc_mon_clear           = clear_q;
  assign lc_mon_batch_lines     = joining_q & BUILT_LINES;
  assign lc_upd_batch_start     = batch_start_q;
  assign lc_reg_fold            = fold_q;
  assign lc_upd_fold_start      = fold_start_q;
  assign lc_upd_fold_line       = fold_line_q;
  assign lc_upd_fold_active     = fold_active_q;
  assign lc_upd_fold_tone_count = fold_tones_q;

  // A symbol starts only when the previous one's collapse counts are final. A
  // collapse in the cycle of the boundary already counts in its effective set,
  // so no line update is ever left pending here.
  assign lc_ing_sym_ready       = mon_lc_counts_final;

endmodule
