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
  // Port beat and replay entry
  // ==========================================================================
  // A beat that starts a new symbol while the current one is open is taken
  // into the replay entry. The cycle that takes it closes the old symbol and
  // aborts its open tone, and the beat starts the new symbol from the entry
  // in a later cycle, so a start and an abort never share a cycle.
  typedef struct packed {
    logic [DATA_W-1:0] data;
    tuser_in_t         user;
    logic              last;
  } in_beat_t;

  in_beat_t port_beat;
  in_beat_t replay_q;
  in_beat_t in_beat;
  logic     replay_valid_q;
  logic     port_accept;
  logic     ready_q;
  logic     start_gate;
  logic     start_hold;

  assign port_beat.data = s_axis_tdata;
  assign port_beat.user = tuser_in_t'(s_axis_tuser);
  assign port_beat.last = s_axis_tlast;

  assign s_axis_tready  = ready_q && !start_hold;
  assign port_accept    = s_axis_tvalid && s_axis_tready;
  assign in_beat        = replay_valid_q ? replay_q : port_beat;

  // Registers that only carry data load with every beat taken, admitted or
  // not, so the admission decision drives the valid flops alone.
  logic beat_take;

  assign beat_take = port_accept || replay_valid_q;

  // ==========================================================================
  // Framing state
  // ==========================================================================
  logic                           frame_open_q;
  logic                           frame_error_q;
  logic                           tone_open_q;
  logic        [    SYMBOL_W-1:0] frame_symbol_q;
  logic                           frame_sync_q;
  line_set_t                      frame_valid_q;
  logic        [TUSER_TONE_W-1:0] exp_tone_q;
  logic        [     GROUP_W-1:0] exp_group_q;
  logic        [TUSER_TONE_W-1:0] last_tone_q;

  // ==========================================================================
  // Classification
  // ==========================================================================
  tuser_base_t                    in_user;
  logic                           zero_pos;
  logic                           new_index;
  logic                           cut_seen;
  logic                           starts;
  logic                           at_last_start;
  logic                           at_last_open;
  logic                           pos_bad;
  logic                           fields_bad;
  logic                           error_start;
  logic                           error_open;
  logic                           bypass;
  logic                           tone_first;
  logic                           abort_beat;
  logic                           first_error;
  logic        [TUSER_TONE_W-1:0] cfg_last_tone;

  assign in_user = in_beat.user.base;
  assign cfg_last_tone = TUSER_TONE_W'(reg_ing_cfg.tone_count - TONE_CNT_W'(1));

  // symbol boundary
  assign zero_pos = (in_user.tone == '0) && (in_user.group == '0);
  assign new_index = in_user.symbol != frame_symbol_q;
  assign cut_seen = frame_open_q && zero_pos && new_index;
  assign starts = !frame_open_q;

  // per-beat checks
  assign at_last_start = (reg_ing_cfg.tone_count == TONE_CNT_W'(1)) && (LAST_GROUP == '0);
  assign at_last_open = (in_user.tone == last_tone_q) && (in_user.group == LAST_GROUP);
  assign pos_bad = (in_user.tone != exp_tone_q) || (in_user.group != exp_group_q);
  assign fields_bad    = new_index || (in_user.sync != frame_sync_q)
                         || (in_user.line_valid != frame_valid_q);
  assign error_start = !zero_pos || (in_beat.last != at_last_start);
  assign error_open = pos_bad || fields_bad || (in_beat.last != at_last_open);

  assign bypass = starts ? error_start : (frame_error_q || error_open);
  assign tone_first = !bypass && (in_user.group == '0);
  assign abort_beat = !starts && tone_open_q && error_open;
  assign first_error = starts ? error_start : (!frame_error_q && error_open);

  // expected position after this beat
  logic [TUSER_TONE_W-1:0] base_tone;
  logic [     GROUP_W-1:0] base_group;
  logic [TUSER_TONE_W-1:0] exp_tone_next;
  logic [     GROUP_W-1:0] exp_group_next;

  assign base_tone  = starts ? '0 : exp_tone_q;
  assign base_group = starts ? '0 : exp_group_q;

  always_comb begin
    if (base_group == LAST_GROUP) begin
      exp_tone_next  = base_tone + TUSER_TONE_W'(1);
      exp_group_next = '0;
    end else begin
      exp_tone_next  = base_tone;
      exp_group_next = base_group + GROUP_W'(1);
    end
  end

  // ==========================================================================
  // Tone resources
  // ==========================================================================
  logic                  admit;
  logic                  tone_start;
  logic [     CTX_W-1:0] ctx_used_q;
  logic [     CTX_W-1:0] ctx_used_d;
  logic [SLOT_CNT_W-1:0] slot_used_q;
  logic [SLOT_CNT_W-1:0] slot_used_d;
  logic [    SLOT_W-1:0] next_slot_q;
  logic [    SLOT_W-1:0] cur_slot_q;

  // Both counts are formed with and without a start, and the start, which
  // comes late from the port, only selects.
  logic [     CTX_W-1:0] ctx_used_kept;
  logic [     CTX_W-1:0] ctx_used_more;
  logic [SLOT_CNT_W-1:0] slot_used_kept;
  logic [SLOT_CNT_W-1:0] slot_used_more;

  assign tone_start     = admit && tone_first;
  assign ctx_used_kept  = ctx_used_q - CTX_W'(fb_ing_ctx_release);
  assign ctx_used_more  = ctx_used_q + CTX_W'(1) - CTX_W'(fb_ing_ctx_release);
  assign slot_used_kept = slot_used_q - SLOT_CNT_W'(ff_ing_slot_release);
  assign slot_used_more = slot_used_q + SLOT_CNT_W'(1) - SLOT_CNT_W'(ff_ing_slot_release);
  assign ctx_used_d     = tone_start ? ctx_used_more : ctx_used_kept;
  assign slot_used_d    = tone_start ? slot_used_more : slot_used_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_used_q  <= '0;
      slot_used_q <= '0;
    end else begin
      ctx_used_q  <= ctx_used_d;
      slot_used_q <= slot_used_d;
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
  // Every outcome is summed from registers and selected by the
  // classification last, which keeps the adders off the port path.
  logic                cut_take;
  logic [CREDIT_W-1:0] credit_q;
  logic [CREDIT_W-1:0] credit_kept;
  logic [CREDIT_W-1:0] credit_one;
  logic [CREDIT_W-1:0] credit_tone;
  logic [CREDIT_W-1:0] credit_abort;
  logic [CREDIT_W-1:0] credit_cut;
  logic [CREDIT_W-1:0] credit_d;
  logic [CREDIT_W-1:0] tone_unused;

  assign tone_unused  = CREDIT_W'(NUM_BEATS) - CREDIT_W'(exp_group_q);
  assign credit_kept  = credit_q + CREDIT_W'(egr_ing_pop);
  assign credit_one   = credit_kept - CREDIT_W'(1);
  assign credit_tone  = credit_kept - CREDIT_W'(NUM_BEATS);
  assign credit_abort = credit_kept + tone_unused - CREDIT_W'(1);
  assign credit_cut   = credit_kept + tone_unused;

  always_comb begin
    credit_d = credit_kept;
    if (admit) begin
      if (tone_first) begin
        credit_d = credit_tone;
      end else if (!tone_open_q) begin
        credit_d = credit_one;
      end else if (abort_beat) begin
        credit_d = credit_abort;
      end
    end else if (cut_take && tone_open_q) begin
      credit_d = credit_cut;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(EGR_DEPTH);
    end else begin
      credit_q <= credit_d;
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================
  logic start_free;
  logic pending_hit;
  logic backlog_full;
  logic replay_ok;

  assign start_free   = (ctx_used_q != CTX_W'(FB_CONTEXTS))
                        && (slot_used_q != SLOT_CNT_W'(TONE_SLOTS))
                        && (credit_q >= CREDIT_W'(NUM_BEATS));
  assign backlog_full = ff_ing_waiting > (SLOT_W + 1)'(FF_BACKLOG);

  // The one tone that the next port beat can start is known from the state,
  // so its pending check uses registered inputs only. A replayed beat is a
  // symbol start at tone 0.
  always_comb begin
    logic [TONE_W-1:0] tone;
    tone        = frame_open_q ? exp_tone_q[TONE_W-1:0] : '0;
    pending_hit = 1'b0;
    for (int entry = 0; entry < STAGE_PKTS; entry++) begin
      if (store_ing_pending[entry].valid && (store_ing_pending[entry].tone == tone)) begin
        pending_hit = 1'b1;
      end
    end
  end

  // Between tones and between symbols the port beat can start only the tone
  // the state expects.
  assign start_gate = !replay_valid_q && !tone_open_q && !(frame_open_q && frame_error_q);
  assign start_hold = start_gate && (pending_hit || backlog_full);
  // A replayed beat is a symbol start at tone 0, so it starts a tone exactly
  // when its last flag is the one expected there. Its admission is decided
  // from the entry alone, which keeps the port off the path.
  logic replay_first;

  assign replay_first = replay_q.last == at_last_start;
  assign replay_ok    = replay_first ? (start_free && !pending_hit && !backlog_full)
                                     : (credit_q != '0);

  assign cut_take   = port_accept && cut_seen;
  assign admit      = (port_accept && !cut_seen) || (replay_valid_q && replay_ok);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
    end else if (cut_take || admit) begin
      replay_valid_q <= cut_take;
    end
  end

  always_ff @(posedge clk) begin
    if (cut_take) begin
      replay_q <= port_beat;
    end
  end

  // framing state after this cycle
  logic frame_open_d;
  logic frame_error_d;
  logic tone_open_d;

  always_comb begin
    frame_open_d  = frame_open_q;
    frame_error_d = frame_error_q;
    tone_open_d   = tone_open_q;
    if (admit) begin
      frame_open_d  = !in_beat.last;
      frame_error_d = bypass;
      tone_open_d   = !bypass && (in_user.group != LAST_GROUP);
    end else if (cut_take) begin
      frame_open_d = 1'b0;
      tone_open_d  = 1'b0;
    end
  end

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
    end else begin
      frame_open_q  <= frame_open_d;
      frame_error_q <= frame_error_d;
      tone_open_q   <= tone_open_d;
      // A cut beat also moves the expected position, which the symbol start
      // that follows sets again.
      if (beat_take) begin
        exp_tone_q  <= exp_tone_next;
        exp_group_q <= exp_group_next;
      end
      if (beat_take && starts) begin
        frame_symbol_q <= in_user.symbol;
        frame_sync_q   <= in_user.sync;
        frame_valid_q  <= in_user.line_valid;
        last_tone_q    <= cfg_last_tone;
      end
    end
  end

  // ==========================================================================
  // Ready
  // ==========================================================================
  // Ready is a flop, set for any beat the next cycle may bring. Inside a tone
  // the next beat needs nothing, because its order entry is reserved. Between
  // tones and between symbols the next beat can start only the expected tone
  // (tone 0 at a symbol start), so the tone's resources are asked for ahead,
  // and its pending commit and the feedforward backlog are checked in the
  // cycle of acceptance. After a framing error a beat needs one entry.
  //
  // The resources of the next cycle are bounded without this cycle's
  // classification: a beat taken now may use one order entry, and it starts a
  // tone and still leaves none open only in a one-beat build.
  localparam int CTX_NEXT_W = CTX_W + 1;
  localparam int SLOT_NEXT_W = SLOT_CNT_W + 1;

  logic                   ready_d;
  logic                   start_free_d;
  logic                   take_starts;
  logic [ CTX_NEXT_W-1:0] ctx_next_max;
  logic [SLOT_NEXT_W-1:0] slot_next_max;
  logic [   CREDIT_W-1:0] credit_avail;
  logic [   CREDIT_W-1:0] credit_need;

  assign take_starts = (NUM_BEATS == 1) && beat_take;
  assign ctx_next_max    = CTX_NEXT_W'(ctx_used_q) + CTX_NEXT_W'(take_starts)
                           - CTX_NEXT_W'(fb_ing_ctx_release);
  assign slot_next_max   = SLOT_NEXT_W'(slot_used_q) + SLOT_NEXT_W'(take_starts)
                           - SLOT_NEXT_W'(ff_ing_slot_release);
  assign credit_avail = credit_q + CREDIT_W'(egr_ing_pop);
  assign credit_need = CREDIT_W'(NUM_BEATS) + CREDIT_W'(beat_take);
  assign start_free_d    = (ctx_next_max < CTX_NEXT_W'(FB_CONTEXTS))
                           && (slot_next_max < SLOT_NEXT_W'(TONE_SLOTS))
                           && (credit_avail >= credit_need);

  always_comb begin
    ready_d = 1'b0;
    if (store_all_fill_busy || (replay_valid_q ? !admit : cut_take)) begin
      ready_d = 1'b0;
    end else if (tone_open_d) begin
      ready_d = 1'b1;
    end else if (frame_open_d && frame_error_d) begin
      ready_d = credit_avail > CREDIT_W'(beat_take);
    end else begin
      ready_d = start_free_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
    end
  end

  // ==========================================================================
  // Symbol latch
  // ==========================================================================
  logic                       sym_start;
  line_set_t                  in_effective;
  logic                       in_linear;
  line_set_t                  sym_effective_q;
  logic                       sym_linear_q;
  logic      [TONE_CNT_W-1:0] sym_tone_count_q;

  // A cut beat never meets a closed symbol, so a start is any beat taken
  // from the port, or an admitted replay, while the symbol is closed.
  assign sym_start    = starts && (port_accept || (replay_valid_q && replay_ok));
  assign in_effective = reg_ing_cfg.line_enable & in_user.line_valid & BUILT_LINES;
  assign in_linear    = reg_ing_cfg.linear || in_user.sync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_effective_q  <= '0;
      sym_linear_q     <= 1'b0;
      sym_tone_count_q <= TONE_CNT_W'(MAX_TONES);
    end else if (sym_start) begin
      sym_effective_q  <= in_effective;
      sym_linear_q     <= in_linear;
      sym_tone_count_q <= reg_ing_cfg.tone_count;
    end
  end

  assign ing_reg_effective  = sym_effective_q;
  assign ing_reg_tone_count = sym_tone_count_q;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  logic abort_now;

  assign abort_now = (admit && abort_beat) || (cut_take && tone_open_q);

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
      ing_fb_beat_valid   <= admit && !bypass;
      ing_all_abort_valid <= abort_now;
      ing_egr_push        <= admit;
      ing_reg_symbol      <= sym_start;
      ing_reg_malformed   <= (admit && first_error) || (cut_take && !frame_error_q);
    end
  end

  // tone start
  always_ff @(posedge clk) begin
    if (beat_take) begin
      ing_all_start.slot      <= next_slot_q;
      ing_all_start.tone      <= in_user.tone[TONE_W-1:0];
      ing_all_start.effective <= starts ? in_effective : sym_effective_q;
      ing_all_start.linear    <= starts ? in_linear : sym_linear_q;
    end
  end

  // beat to the feedback
  always_ff @(posedge clk) begin
    if (beat_take) begin
      ing_fb_beat.slot  <= tone_first ? next_slot_q : cur_slot_q;
      ing_fb_beat.beat  <= in_user.group[BEAT_W-1:0];
      ing_fb_beat.codes <= in_beat.user.codes;
      ing_fb_beat.data  <= beat_t'(in_beat.data);
    end
  end

  // abort of the open tone
  always_ff @(posedge clk) begin
    if (abort_now) begin
      ing_all_abort.slot  <= cur_slot_q;
      ing_all_abort.beats <= BEAT_CNT_W'(exp_group_q);
    end
  end

  // order entry
  always_ff @(posedge clk) begin
    if (beat_take) begin
      ing_egr_entry.bypass <= bypass;
      ing_egr_entry.last   <= in_beat.last;
      ing_egr_entry.user   <= in_user;
      ing_egr_entry.data   <= in_beat.data;
    end
  end

endmodule
