// ============================================================================
// cwk_vce_line_ctrl.sv : line states, commands and effective set
// ============================================================================

module cwk_vce_line_ctrl
  import cwk_vce_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // The FEQ enable and the end of a pass only matter to join batches, which
  // wait for the joining estimator.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic cfg_feq_en,
  /* verilator lint_on UNUSEDSIGNAL */

  // commands from the register unit
  input logic      reg_lc_cmd_valid,
  input line_cmd_e reg_lc_cmd_op,
  input line_set_t reg_lc_cmd_lines,

  // symbol boundary
  input logic      ing_lc_sym_start,
  input line_set_t ing_lc_sym_valid,

  // monitor and updater
  input logic      mon_lc_counts_final,
  input line_set_t mon_lc_collapse,
  /* verilator lint_off UNUSEDSIGNAL */
  input logic      upd_lc_pass_done,
  /* verilator lint_on UNUSEDSIGNAL */

  // line view for the register unit
  output logic      [2*MAX_LINES-1:0] lc_reg_state,
  output line_set_t                   lc_reg_mask,
  output line_set_t                   lc_reg_pending,

  // per-symbol sets
  output line_set_t lc_all_effective,
  output line_set_t lc_all_joining,
  output logic      lc_all_batch,
  output logic      lc_reg_scale_lock,
  output logic      lc_ing_sym_ready,

  // events
  output logic lc_reg_cmd_error,
  output logic lc_reg_leave_disorder,
  output logic lc_reg_join_done
);

  // ==========================================================================
  // Per-line records
  // ==========================================================================
  typedef struct packed {
    logic        state_pending;
    line_state_e state_target;
    logic        mask_pending;
    logic        mask_target;
  } line_pending_t;

  // Lines of the build, the others never leave IDLE
  localparam line_set_t BUILT_LINES = line_set_t'((32'd1 << NUM_LINES) - 32'd1);

  line_state_e   [MAX_LINES-1:0] state_q;
  line_state_e   [MAX_LINES-1:0] state_base;
  line_state_e   [MAX_LINES-1:0] state_d;
  line_set_t                     mask_q;
  line_set_t                     mask_base;
  line_set_t                     mask_d;
  line_pending_t [MAX_LINES-1:0] pending_q;
  line_pending_t [MAX_LINES-1:0] pending_base;
  line_pending_t [MAX_LINES-1:0] pending_d;

  line_set_t                     collapsed;
  line_set_t                     cmd_lines;
  logic                          cmd_accept;
  logic                          cmd_refuse;

  assign collapsed = mon_lc_collapse & BUILT_LINES;
  assign cmd_lines = reg_lc_cmd_lines & BUILT_LINES;

  // ==========================================================================
  // Boundary and collapse
  // ==========================================================================
  // Pending operations act at the boundary. A collapse takes an ACTIVE line
  // to FROZEN at once and keeps its mask bit.
  always_comb begin
    for (int i = 0; i < MAX_LINES; i++) begin
      state_base[i]   = state_q[i];
      mask_base[i]    = mask_q[i];
      pending_base[i] = pending_q[i];

      if (ing_lc_sym_start) begin
        if (pending_q[i].state_pending) begin
          state_base[i] = pending_q[i].state_target;
        end
        if (pending_q[i].mask_pending) begin
          mask_base[i] = pending_q[i].mask_target;
        end
        pending_base[i] = '{
            state_pending: 1'b0,
            state_target: LINE_IDLE,
            mask_pending: 1'b0,
            mask_target: 1'b0
        };
      end

      if (collapsed[i] && state_q[i] == LINE_ACTIVE) begin
        state_base[i] = LINE_FROZEN;
      end
    end
  end

  // ==========================================================================
  // Command check
  // ==========================================================================
  // A command is checked against the state that this cycle's boundary and
  // collapses leave, so it always acts at a later boundary. Both outcomes,
  // with and without a boundary, are formed ahead and the boundary only
  // selects one, which keeps the late boundary pulse off the long path. The
  // joining estimator is not built, so every JOIN is refused.
  line_state_e [MAX_LINES-1:0] state_stay;
  line_state_e [MAX_LINES-1:0] state_moved;
  line_set_t                   illegal_stay;
  line_set_t                   illegal_moved;

  function automatic logic cmd_illegal(input line_cmd_e op, input line_state_e state,
                                       input logic state_pending, input logic mask_pending);
    case (op)
      CMD_REJOIN:           return state_pending || !(state == LINE_IDLE || state == LINE_FROZEN);
      CMD_LEAVE:            return state_pending || state != LINE_ACTIVE;
      CMD_MASK, CMD_UNMASK: return mask_pending;
      default:              return 1'b1;
    endcase
  endfunction

  always_comb begin
    for (int i = 0; i < MAX_LINES; i++) begin
      state_stay[i]  = state_q[i];
      state_moved[i] = pending_q[i].state_pending ? pending_q[i].state_target : state_q[i];
      if (collapsed[i] && state_q[i] == LINE_ACTIVE) begin
        state_stay[i]  = LINE_FROZEN;
        state_moved[i] = LINE_FROZEN;
      end
      illegal_stay[i] = cmd_illegal(reg_lc_cmd_op, state_stay[i], pending_q[i].state_pending,
                                    pending_q[i].mask_pending);
      illegal_moved[i] = cmd_illegal(reg_lc_cmd_op, state_moved[i], 1'b0, 1'b0);
    end
  end

  logic refuse_stay;
  logic refuse_moved;

  assign refuse_stay  = reg_lc_cmd_op == CMD_JOIN || (cmd_lines & illegal_stay) != '0;
  assign refuse_moved = reg_lc_cmd_op == CMD_JOIN || (cmd_lines & illegal_moved) != '0;
  assign cmd_refuse   = reg_lc_cmd_valid && (ing_lc_sym_start ? refuse_moved : refuse_stay);
  assign cmd_accept   = reg_lc_cmd_valid && !cmd_refuse;

  // ==========================================================================
  // Next state
  // ==========================================================================
  always_comb begin
    state_d   = state_base;
    mask_d    = mask_base;
    pending_d = pending_base;

    if (cmd_accept) begin
      for (int i = 0; i < MAX_LINES; i++) begin
        if (cmd_lines[i]) begin
          case (reg_lc_cmd_op)
            CMD_REJOIN: begin
              pending_d[i].state_pending = 1'b1;
              pending_d[i].state_target  = LINE_ACTIVE;
            end
            CMD_LEAVE: begin
              pending_d[i].state_pending = 1'b1;
              pending_d[i].state_target  = LINE_FROZEN;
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
  // Line registers
  // ==========================================================================
  logic line_update;

  assign line_update = ing_lc_sym_start || cmd_accept || collapsed != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= '{default: LINE_IDLE};
      mask_q    <= '0;
      pending_q <= '0;
    end else if (line_update) begin
      state_q   <= state_d;
      mask_q    <= mask_d;
      pending_q <= pending_d;
    end
  end

  // ==========================================================================
  // Effective set
  // ==========================================================================
  // Formed from the state after the boundary's own operations and held for
  // the whole symbol.
  line_set_t active_q;
  line_set_t active_base;
  line_set_t effective_q;

  always_comb begin
    for (int i = 0; i < MAX_LINES; i++) begin
      active_q[i]    = state_q[i] == LINE_ACTIVE;
      active_base[i] = state_base[i] == LINE_ACTIVE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      effective_q <= '0;
    end else if (ing_lc_sym_start) begin
      effective_q <= active_base & ~mask_base & ing_lc_sym_valid & BUILT_LINES;
    end
  end

  // ==========================================================================
  // Scale lock and events
  // ==========================================================================
  logic scale_lock_q;
  logic cmd_error_q;
  logic leave_disorder_q;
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
    end else begin
      scale_lock_q     <= in_service_d;
      cmd_error_q      <= cmd_refuse;
      leave_disorder_q <= |(collapsed & active_q);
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

  assign lc_reg_mask           = mask_q;
  assign lc_all_effective      = effective_q;
  assign lc_reg_scale_lock     = scale_lock_q;
  assign lc_reg_cmd_error      = cmd_error_q;
  assign lc_reg_leave_disorder = leave_disorder_q;

  // A symbol starts only when the previous one's collapse counts are final. A
  // collapse in the cycle of the boundary already counts in its effective set,
  // so no line update is ever left pending here.
  assign lc_ing_sym_ready      = mon_lc_counts_final;

  // No join batch exists until the joining estimator is built
  assign lc_all_joining        = '0;
  assign lc_all_batch          = 1'b0;
  assign lc_reg_join_done      = 1'b0;

endmodule
