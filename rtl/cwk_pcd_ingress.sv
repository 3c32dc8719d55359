// ============================================================================
// cwk_pcd_ingress.sv : stream slave, framing checks and tone admission
// ============================================================================

module cwk_pcd_ingress
  import cwk_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // data stream slave
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [    DATA_W-1:0] s_axis_tdata,
    input  logic [TUSER_IN_W-1:0] s_axis_tuser,
    input  logic                  s_axis_tlast,

    // configuration and coefficient store
    input cfg_t         reg_ing_cfg,
    input logic         store_all_fill_busy,
    input pending_set_t store_ing_pending,

    // resource returns
    input logic            fb_ing_ctx_release,
    input logic            ff_ing_slot_release,
    input logic [SLOT_W:0] ff_ing_waiting,
    input logic            egr_ing_pop,

    // tones to the feedback, store and egress
    output logic        ing_all_start_valid,
    output tone_start_t ing_all_start,
    output logic        ing_fb_beat_valid,
    output tone_beat_t  ing_fb_beat,
    output logic        ing_all_abort_valid,
    output tone_abort_t ing_all_abort,
    output logic        ing_egr_push,
    output egr_entry_t  ing_egr_entry,

    // symbol state to the registers
    output logic                       ing_reg_symbol,
    output logic                       ing_reg_malformed,
    output line_set_t                  ing_reg_effective,
    output logic      [TONE_CNT_W-1:0] ing_reg_tone_count
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_BEATS - 1);
  localparam int CREDIT_W = EGR_CNT_W + 2;
  localparam int CTX_W = $clog2(FB_CONTEXTS + 1);
  localparam int SLOT_CNT_W = $clog2(TONE_SLOTS + 1);

  function automatic line_set_t built_lines();
    line_set_t lines;
    for (int line = 0; line < MAX_LINES; line++) begin
      lines[line] = line < NUM_LINES;
    end
    return lines;
  endfunction

  localparam line_set_t BUILT_LINES = built_lines();

  // ==========================================================================
  // Port beat
  // ==========================================================================
  tuser_in_t port_user;
  logic      accept;
  logic      peek;
  logic      ready_q;
  logic      start_gate_q;
  logic      start_hold;

  assign port_user     = tuser_in_t'(s_axis_tuser);
  assign s_axis_tready = ready_q && !start_hold;
  assign accept        = s_axis_tvalid && s_axis_tready;
  assign peek          = s_axis_tvalid && !s_axis_tready;

  // ==========================================================================
  // Framing state
  // ==========================================================================
  logic                         frame_open_q;
  logic                         frame_error_q;
  logic                         tone_open_q;
  logic      [    SYMBOL_W-1:0] frame_symbol_q;
  logic                         frame_sync_q;
  line_set_t                    frame_valid_q;
  logic      [TUSER_TONE_W-1:0] exp_tone_q;
  logic      [     GROUP_W-1:0] exp_group_q;
  logic      [TUSER_TONE_W-1:0] last_tone_q;

  // ==========================================================================
  // Classification
  // ==========================================================================
  logic                         zero_pos;
  logic                         new_index;
  logic                         cut_seen;
  logic                         starts;
  logic                         at_last_start;
  logic                         at_last_open;
  logic                         pos_bad;
  logic                         fields_bad;
  logic                         error_start;
  logic                         error_open;
  logic                         bypass;
  logic                         tone_first;
  logic                         abort_beat;
  logic                         first_error;
  logic      [TUSER_TONE_W-1:0] cfg_last_tone;

  assign cfg_last_tone = TUSER_TONE_W'(reg_ing_cfg.tone_count - TONE_CNT_W'(1));

  // symbol boundary
  assign zero_pos = (port_user.base.tone == '0) && (port_user.base.group == '0);
  assign new_index = port_user.base.symbol != frame_symbol_q;
  assign cut_seen = frame_open_q && zero_pos && new_index;
  assign starts = !frame_open_q;

  // per-beat checks
  assign at_last_start = (reg_ing_cfg.tone_count == TONE_CNT_W'(1)) && (LAST_GROUP == '0);
  assign at_last_open  = (port_user.base.tone == last_tone_q) && (port_user.base.group == LAST_GROUP);
  assign pos_bad = (port_user.base.tone != exp_tone_q) || (port_user.base.group != exp_group_q);
  assign fields_bad    = new_index || (port_user.base.sync != frame_sync_q)
                         || (port_user.base.line_valid != frame_valid_q);
  assign error_start = !zero_pos || (s_axis_tlast != at_last_start);
  assign error_open = pos_bad || fields_bad || (s_axis_tlast != at_last_open);

  assign bypass = starts ? error_start : (frame_error_q || error_open);
  assign tone_first = !bypass && (port_user.base.group == '0);
  assign abort_beat = !starts && tone_open_q && error_open;
  assign first_error = starts ? error_start : (!frame_error_q && error_open);

  // expected position after this beat
  logic [TUSER_TONE_W-1:0] base_tone;
  logic [     GROUP_W-1:0] base_group;
  logic [TUSER_TONE_W-1:0] exp_tone_d;
  logic [     GROUP_W-1:0] exp_group_d;

  assign base_tone  = starts ? '0 : exp_tone_q;
  assign base_group = starts ? '0 : exp_group_q;

  always_comb begin
    if (base_group == LAST_GROUP) begin
      exp_tone_d  = base_tone + TUSER_TONE_W'(1);
      exp_group_d = '0;
    end else begin
      exp_tone_d  = base_tone;
      exp_group_d = base_group + GROUP_W'(1);
    end
  end

  // ==========================================================================
  // Symbol cut
  // ==========================================================================
  // A new symbol that starts while the current one is open is taken in two
  // steps. The cycle that sees it closes the old symbol and aborts its open
  // tone, and the beat is accepted as a symbol start in a later cycle, so a
  // start and an abort never share a cycle.
  logic cut_now;

  assign cut_now = peek && cut_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q   <= 1'b0;
      frame_error_q  <= 1'b0;
      tone_open_q    <= 1'b0;
      frame_symbol_q <= '0;
      frame_sync_q   <= 1'b0;
      frame_valid_q  <= '0;
      exp_tone_q     <= '0;
      exp_group_q    <= '0;
      last_tone_q    <= '0;
    end else if (accept) begin
      frame_open_q  <= !s_axis_tlast;
      frame_error_q <= bypass;
      tone_open_q   <= !bypass && (port_user.base.group != LAST_GROUP);
      exp_tone_q    <= exp_tone_d;
      exp_group_q   <= exp_group_d;
      if (starts) begin
        frame_symbol_q <= port_user.base.symbol;
        frame_sync_q   <= port_user.base.sync;
        frame_valid_q  <= port_user.base.line_valid;
        last_tone_q    <= cfg_last_tone;
      end
    end else if (cut_now) begin
      frame_open_q <= 1'b0;
      tone_open_q  <= 1'b0;
    end
  end

  // ==========================================================================
  // Symbol latch
  // ==========================================================================
  logic                       sym_start;
  line_set_t                  port_effective;
  logic                       port_linear;
  line_set_t                  sym_effective_q;
  logic                       sym_linear_q;
  logic      [TONE_CNT_W-1:0] sym_tone_count_q;

  assign sym_start      = accept && starts;
  assign port_effective = reg_ing_cfg.line_enable & port_user.base.line_valid & BUILT_LINES;
  assign port_linear    = reg_ing_cfg.linear || port_user.base.sync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_effective_q  <= '0;
      sym_linear_q     <= 1'b0;
      sym_tone_count_q <= TONE_CNT_W'(MAX_TONES);
    end else if (sym_start) begin
      sym_effective_q  <= port_effective;
      sym_linear_q     <= port_linear;
      sym_tone_count_q <= reg_ing_cfg.tone_count;
    end
  end

  assign ing_reg_effective  = sym_effective_q;
  assign ing_reg_tone_count = sym_tone_count_q;

  // ==========================================================================
  // Tone resources
  // ==========================================================================
  logic                  tone_start;
  logic [     CTX_W-1:0] ctx_used_q;
  logic [SLOT_CNT_W-1:0] slot_used_q;
  logic [    SLOT_W-1:0] next_slot_q;
  logic [    SLOT_W-1:0] cur_slot_q;

  assign tone_start = accept && tone_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_used_q <= '0;
    end else if (tone_start != fb_ing_ctx_release) begin
      ctx_used_q <= tone_start ? ctx_used_q + CTX_W'(1) : ctx_used_q - CTX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q <= '0;
    end else if (tone_start != ff_ing_slot_release) begin
      slot_used_q <= tone_start ? slot_used_q + SLOT_CNT_W'(1) : slot_used_q - SLOT_CNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot_q <= '0;
      cur_slot_q  <= '0;
    end else if (tone_start) begin
      next_slot_q <= next_slot_q + SLOT_W'(1);
      cur_slot_q  <= next_slot_q;
    end
  end

  // ==========================================================================
  // Egress credits
  // ==========================================================================
  // A tone reserves the order entries of all its beats at its first beat.
  // Later beats of an open tone use the reservation, including the beat that
  // aborts it, and an abort returns what is left.
  logic [CREDIT_W-1:0] credit_q;
  logic [CREDIT_W-1:0] credit_take;
  logic [CREDIT_W-1:0] credit_back;
  logic [CREDIT_W-1:0] credit_d;
  logic [CREDIT_W-1:0] tone_unused;

  assign tone_unused = CREDIT_W'(NUM_BEATS) - CREDIT_W'(exp_group_q);

  always_comb begin
    credit_take = '0;
    credit_back = CREDIT_W'(egr_ing_pop);
    if (accept) begin
      if (tone_first) begin
        credit_take = CREDIT_W'(NUM_BEATS);
      end else if (!tone_open_q) begin
        credit_take = CREDIT_W'(1);
      end else if (abort_beat) begin
        credit_back = credit_back + tone_unused - CREDIT_W'(1);
      end
    end else if (cut_now && tone_open_q) begin
      credit_back = credit_back + tone_unused;
    end
  end

  assign credit_d = credit_q + credit_back - credit_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(EGR_DEPTH);
    end else begin
      credit_q <= credit_d;
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  // Ready is a flop. A beat is looked at in a cycle in which it waits, and
  // ready rises in the next cycle if its resources are free then, which the
  // stream protocol makes safe because the beat is held until accepted.
  // Resources only come back while a beat waits, apart from the pending
  // commits and the feedforward backlog, which are checked again in the cycle
  // of acceptance from registered inputs.
  logic              may_start;
  logic              start_free;
  logic              ready_d;
  logic [TONE_W-1:0] gate_tone_q;
  logic              pending_hit;
  logic              backlog_full;

  // a superset of tone_first that ignores the TLAST check
  assign may_start = (port_user.base.group == '0)
                     && (starts ? zero_pos : (!frame_error_q && !pos_bad && !fields_bad));

  assign start_free = (ctx_used_q != CTX_W'(FB_CONTEXTS))
                      && (slot_used_q != SLOT_CNT_W'(TONE_SLOTS))
                      && (credit_q >= CREDIT_W'(NUM_BEATS));

  always_comb begin
    ready_d = peek && !cut_seen && !store_all_fill_busy;
    if (may_start) begin
      ready_d = ready_d && start_free;
    end else if (!tone_open_q) begin
      ready_d = ready_d && (credit_q != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      start_gate_q <= 1'b0;
    end else begin
      ready_q      <= ready_d;
      start_gate_q <= ready_d && may_start;
    end
  end

  always_ff @(posedge clk) begin
    if (peek) begin
      gate_tone_q <= port_user.base.tone[TONE_W-1:0];
    end
  end

  always_comb begin
    pending_hit = 1'b0;
    for (int entry = 0; entry < STAGE_PKTS; entry++) begin
      if (store_ing_pending[entry].valid && (store_ing_pending[entry].tone == gate_tone_q)) begin
        pending_hit = 1'b1;
      end
    end
  end

  assign backlog_full = ff_ing_waiting > (SLOT_W + 1)'(FF_BACKLOG);
  assign start_hold   = start_gate_q && (pending_hit || backlog_full);

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_all_start_valid <= 1'b0;
      ing_fb_beat_valid   <= 1'b0;
      ing_all_abort_valid <= 1'b0;
      ing_egr_push        <= 1'b0;
      ing_reg_symbol      <= 1'b0;
      ing_reg_malformed   <= 1'b0;
    end else begin
      ing_all_start_valid <= tone_start;
      ing_fb_beat_valid   <= accept && !bypass;
      ing_all_abort_valid <= (accept && abort_beat) || (cut_now && tone_open_q);
      ing_egr_push        <= accept;
      ing_reg_symbol      <= sym_start;
      ing_reg_malformed   <= (accept && first_error) || (cut_now && !frame_error_q);
    end
  end

  // tone start
  always_ff @(posedge clk) begin
    if (tone_start) begin
      ing_all_start.slot      <= next_slot_q;
      ing_all_start.tone      <= port_user.base.tone[TONE_W-1:0];
      ing_all_start.effective <= starts ? port_effective : sym_effective_q;
      ing_all_start.linear    <= starts ? port_linear : sym_linear_q;
    end
  end

  // beat to the feedback
  always_ff @(posedge clk) begin
    if (accept && !bypass) begin
      ing_fb_beat.slot  <= tone_first ? next_slot_q : cur_slot_q;
      ing_fb_beat.beat  <= port_user.base.group[BEAT_W-1:0];
      ing_fb_beat.codes <= port_user.codes;
      ing_fb_beat.data  <= beat_t'(s_axis_tdata);
    end
  end

  // abort of the open tone
  always_ff @(posedge clk) begin
    if ((accept && abort_beat) || cut_now) begin
      ing_all_abort.slot  <= cur_slot_q;
      ing_all_abort.beats <= BEAT_CNT_W'(exp_group_q);
    end
  end

  // order entry
  always_ff @(posedge clk) begin
    if (accept) begin
      ing_egr_entry.bypass <= bypass;
      ing_egr_entry.last   <= s_axis_tlast;
      ing_egr_entry.user   <= port_user.base;
      ing_egr_entry.data   <= s_axis_tdata;
    end
  end

endmodule
