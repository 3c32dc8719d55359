// ============================================================================
// cwk_vce_ingress.sv : stream slave, framing checks and tone admission
// ============================================================================

module cwk_vce_ingress
  import cwk_vce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ingress stream
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [    DATA_W-1:0] s_axis_tdata,
    input  logic [TUSER_IN_W-1:0] s_axis_tuser,
    input  logic                  s_axis_tlast,

    // configuration
    input logic       cfg_feq_en,
    input logic [3:0] cfg_sync_log2,

    // coefficient store
    input logic [TONE_CNT_W-1:0] store_ing_tone_count,
    input logic                  store_ing_commit_pending,
    input logic [    TONE_W-1:0] store_ing_commit_tone,
    input logic                  upd_ing_commit_req,
    input logic [    TONE_W-1:0] upd_ing_commit_tone,
    input logic [   EPOCH_W-1:0] store_ing_epoch,
    input logic                  store_ing_pass_active,
    input logic [TONE_CNT_W-1:0] store_ing_committed_below,

    // admission credits
    input logic                 canc_ing_lanes_free,
    input logic [EGR_CNT_W-1:0] egr_ing_free,
    input logic                 lc_ing_sym_ready,

    // tap read and slot
    output logic                        ing_store_rd_en,
    output logic       [TAP_ADDR_W-1:0] ing_store_rd_addr,
    output logic                        ing_feq_valid,
    output slot_meta_t                  ing_feq_meta,
    output beat_t                       ing_feq_beat,

    // flight, order and symbol events
    output logic                        ing_store_flight_start,
    output logic       [    TONE_W-1:0] ing_store_flight_tone,
    output logic                        ing_store_commit_hold,
    output logic                        ing_egr_push,
    output egr_entry_t                  ing_egr_entry,
    output logic                        ing_lc_sym_start,
    output line_set_t                   ing_lc_sym_valid,
    output logic       [   EPOCH_W-1:0] ing_lc_sym_epoch,
    output logic       [TONE_CNT_W-1:0] ing_all_sym_tone_count,
    output logic       [TONE_CNT_W-1:0] ing_store_sym_tone_count,
    output logic       [           3:0] ing_all_sym_sync_log2,
    output logic                        ing_reg_symbol,
    output logic                        ing_reg_malformed,
    output logic                        ing_ef_pass_seen
);

  // ==========================================================================
  // Local types and constants
  // ==========================================================================
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_BEATS - 1);
  localparam int SLOT_DELAY = RAM_RD_LAT;

  // SYNC_LOG2 and the pass state are taken with every beat at the port, so
  // the period of a symbol and its overrun follow from the cycle its first
  // beat is accepted.
  typedef struct packed {
    logic [DATA_W-1:0]  data;
    tuser_in_t          user;
    logic               last;
    logic [3:0]         sync_log2;
    logic               pass_busy;
    logic [EPOCH_W-1:0] pass_epoch;
  } port_beat_t;

  // Beat after classification, waiting for admission
  typedef struct packed {
    port_beat_t            beat;
    logic                  lanes;
    logic                  tone_first;
    logic                  sym_first;
    logic                  cut;
    logic                  cut_abort;
    logic                  cut_count;
    logic                  abort_tone;
    logic                  first_error;
    logic                  start_fault;
    logic [SYMBOL_W-1:0]   sym_symbol;
    logic                  sym_sync;
    logic [SYMBOL_W-1:0]   cut_symbol;
    logic                  cut_sync;
    logic [TONE_CNT_W-1:0] tone_count;
    logic [3:0]            sync_log2;
  } class_beat_t;

  typedef struct packed {
    slot_meta_t meta;
    beat_t      beat;
  } slot_t;

  // ==========================================================================
  // Port with skid entry
  // ==========================================================================
  // A beat is classified as it enters the admission register, from the port
  // or from the skid entry. Ready is a flop that drops once the skid entry is
  // taken, so it never depends on the stream inputs in the same cycle.
  port_beat_t port_beat;
  port_beat_t skid_beat_q;
  port_beat_t in_beat;
  logic       skid_valid_q;
  logic       ready_q;
  logic       port_accept;
  logic       in_valid;
  logic       admit_free;
  logic       skid_load;
  logic       skid_valid_d;
  logic       gate_open_d;

  assign port_beat.data      = s_axis_tdata;
  assign port_beat.user      = tuser_in_t'(s_axis_tuser);
  assign port_beat.last      = s_axis_tlast;
  assign port_beat.sync_log2 = cfg_sync_log2;
  assign port_beat.pass_busy = store_ing_pass_active;
  assign port_beat.pass_epoch = store_ing_epoch;

  assign s_axis_tready       = ready_q;
  assign port_accept         = s_axis_tvalid && ready_q;
  assign in_valid            = skid_valid_q || port_accept;
  assign in_beat             = skid_valid_q ? skid_beat_q : port_beat;

  // admit_free: the admission register is empty or hands its beat on
  assign skid_load           = port_accept && !admit_free;
  assign skid_valid_d        = skid_valid_q ? !admit_free : skid_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_d;
      ready_q      <= !skid_valid_d && gate_open_d;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_beat_q <= port_beat;
    end
  end

  // ==========================================================================
  // Framing state
  // ==========================================================================
  // The state describes the symbol after the last beat that entered the
  // admission register. Classification is independent of admission timing,
  // so it runs one stage ahead of the admission decision.
  logic                         frame_open_q;
  logic                         frame_closed_q;
  logic                         frame_error_q;
  logic                         frame_tone_open_q;
  logic      [    SYMBOL_W-1:0] frame_symbol_q;
  logic                         frame_sync_q;
  line_set_t                    frame_valid_q;
  logic      [TUSER_TONE_W-1:0] frame_exp_tone_q;
  logic      [     GROUP_W-1:0] frame_exp_group_q;
  logic      [TUSER_TONE_W-1:0] frame_last_tone_q;
  logic      [  TONE_CNT_W-1:0] frame_tone_count_q;
  logic      [             3:0] frame_sync_log2_q;
  logic      [    SYMBOL_W-1:0] frame_sync_mask_q;

  // last tone at the offered count
  logic      [TUSER_TONE_W-1:0] offered_last_tone;

  assign offered_last_tone = TUSER_TONE_W'(store_ing_tone_count - TONE_CNT_W'(1));

  // ==========================================================================
  // Classification
  // ==========================================================================
  tuser_in_t                  in_user;
  logic                       zero_pos;
  logic                       new_index;
  logic                       starts;
  logic                       sync_bad;
  logic        [SYMBOL_W-1:0] start_sync_mask;
  logic        [SYMBOL_W-1:0] sync_mask;
  logic                       fields_bad;
  logic                       pos_bad;
  logic                       at_last_open;
  logic                       at_last_start;
  logic                       start_fault;
  logic                       error_start;
  logic                       error_open;
  logic                       bypass;
  class_beat_t                classified;

  assign in_user = in_beat.user;

  // symbol boundary
  assign zero_pos = (in_user.tone == '0) && (in_user.group == '0);
  assign new_index = in_user.symbol != frame_symbol_q;
  assign starts = !frame_open_q || (zero_pos && new_index);

  // per-beat checks, a starting beat with its own sync period
  assign start_sync_mask = SYMBOL_W'((32'd1 << in_beat.sync_log2) - 32'd1);
  assign sync_mask = starts ? start_sync_mask : frame_sync_mask_q;
  assign sync_bad = in_user.sync != ((in_user.symbol & sync_mask) == '0);
  assign fields_bad    = new_index || (in_user.sync != frame_sync_q)
                         || (in_user.line_valid != frame_valid_q);
  assign pos_bad = (in_user.tone != frame_exp_tone_q) || (in_user.group != frame_exp_group_q);
  assign at_last_open = (in_user.tone == frame_last_tone_q) && (in_user.group == LAST_GROUP);
  assign at_last_start = (offered_last_tone == '0) && (LAST_GROUP == '0);

  assign start_fault = !zero_pos || sync_bad;
  assign error_start = start_fault || (in_beat.last != at_last_start);
  assign error_open = pos_bad || fields_bad || sync_bad || (in_beat.last != at_last_open);
  assign bypass = starts ? error_start : (frame_error_q || error_open);

  always_comb begin
    classified.beat        = in_beat;
    classified.lanes       = !bypass;
    classified.tone_first  = !bypass && (in_user.group == '0);
    classified.sym_first   = starts;
    classified.cut         = starts && frame_open_q && !frame_closed_q;
    classified.cut_abort   = starts && frame_open_q && frame_tone_open_q;
    classified.cut_count   = starts && frame_open_q && !frame_error_q;
    classified.abort_tone  = !starts && frame_tone_open_q && error_open;
    classified.first_error = starts ? error_start : (!frame_error_q && error_open);
    classified.start_fault = start_fault;
    classified.cut_symbol  = frame_symbol_q;
    classified.cut_sync    = frame_sync_q;
    if (starts) begin
      classified.sym_symbol = in_user.symbol;
      classified.sym_sync   = in_user.sync;
      classified.tone_count = store_ing_tone_count;
      classified.sync_log2  = in_beat.sync_log2;
    end else begin
      classified.sym_symbol = frame_symbol_q;
      classified.sym_sync   = frame_sync_q;
      classified.tone_count = frame_tone_count_q;
      classified.sync_log2  = frame_sync_log2_q;
    end
  end

  // expected position after this beat
  logic [TUSER_TONE_W-1:0] exp_tone_d;
  logic [     GROUP_W-1:0] exp_group_d;
  logic [TUSER_TONE_W-1:0] base_tone;
  logic [     GROUP_W-1:0] base_group;

  assign base_tone  = starts ? '0 : frame_exp_tone_q;
  assign base_group = starts ? '0 : frame_exp_group_q;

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
  // Admission stage
  // ==========================================================================
  class_beat_t admit_beat_q;
  logic        admit_valid_q;
  logic        cut_done_q;
  logic        close_now;
  logic        marker_now;
  logic        commit_hit;
  logic        free_any;
  logic        free_tone;
  logic        admit;
  logic        admit_load;

  assign marker_now = admit_valid_q && admit_beat_q.cut && !cut_done_q;
  // The port gate and the commit hold keep a waiting first beat's commit
  // from becoming pending. This term still guards the epoch of a tone whose
  // source changed a stalled beat.
  assign commit_hit = store_ing_commit_pending
                      && (store_ing_commit_tone == admit_beat_q.beat.user.tone[TONE_W-1:0]);
  assign free_any = egr_ing_free != '0;
  assign free_tone = egr_ing_free >= EGR_CNT_W'(NUM_BEATS);

  assign admit = admit_valid_q && !marker_now && free_any
                 && (!admit_beat_q.tone_first || (free_tone && canc_ing_lanes_free && !commit_hit))
                 && (!admit_beat_q.sym_first || lc_ing_sym_ready);

  assign admit_free = !admit_valid_q || admit;
  assign admit_load = in_valid && admit_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_valid_q <= 1'b0;
    end else if (admit_load || admit) begin
      admit_valid_q <= admit_load;
    end
  end

  // A first beat held here takes the offered count again in every cycle, so
  // its boundary applies the count offered in the cycle before.
  logic start_wait;
  logic start_bypass;

  assign start_wait   = admit_valid_q && admit_beat_q.sym_first && !admit;
  assign start_bypass = admit_beat_q.start_fault || (admit_beat_q.beat.last != at_last_start);

  always_ff @(posedge clk) begin
    if (admit_load) begin
      admit_beat_q <= classified;
    end else if (start_wait) begin
      admit_beat_q.lanes       <= !start_bypass;
      admit_beat_q.tone_first  <= !start_bypass && (admit_beat_q.beat.user.group == '0);
      admit_beat_q.first_error <= start_bypass;
      admit_beat_q.tone_count  <= store_ing_tone_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_done_q <= 1'b0;
    end else if (admit_load || marker_now) begin
      cut_done_q <= !admit_load;
    end
  end

  // framing state advances as each beat is classified
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q       <= 1'b0;
      frame_error_q      <= 1'b0;
      frame_tone_open_q  <= 1'b0;
      frame_symbol_q     <= '0;
      frame_sync_q       <= 1'b0;
      frame_valid_q      <= '0;
      frame_exp_tone_q   <= '0;
      frame_exp_group_q  <= '0;
      frame_last_tone_q  <= '0;
      frame_tone_count_q <= '0;
      frame_sync_log2_q  <= '0;
      frame_sync_mask_q  <= '0;
    end else if (admit_load) begin
      frame_open_q      <= !in_beat.last;
      frame_error_q     <= bypass;
      frame_tone_open_q <= !bypass && (in_user.group != LAST_GROUP);
      frame_exp_tone_q  <= exp_tone_d;
      frame_exp_group_q <= exp_group_d;
      if (starts) begin
        frame_symbol_q     <= in_user.symbol;
        frame_sync_q       <= in_user.sync;
        frame_valid_q      <= in_user.line_valid;
        frame_last_tone_q  <= offered_last_tone;
        frame_tone_count_q <= store_ing_tone_count;
        frame_sync_log2_q  <= in_beat.sync_log2;
        frame_sync_mask_q  <= start_sync_mask;
      end
    end else if (start_wait) begin
      frame_error_q      <= start_bypass;
      frame_tone_open_q  <= !start_bypass && (LAST_GROUP != '0);
      frame_last_tone_q  <= offered_last_tone;
      frame_tone_count_q <= store_ing_tone_count;
    end
  end

  // ==========================================================================
  // Symbol state latched at the boundary
  // ==========================================================================
  logic                  sym_start;
  logic                  sym_feq_en_q;
  logic [TONE_CNT_W-1:0] sym_tone_count_q;
  logic [           3:0] sym_sync_log2_q;
  logic                  slot_feq_en;

  assign sym_start = admit && admit_beat_q.sym_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_feq_en_q     <= 1'b0;
      sym_tone_count_q <= TONE_CNT_W'(MAX_TONES);
      sym_sync_log2_q  <= SYNC_LOG2_RESET;
    end else if (sym_start) begin
      sym_feq_en_q     <= cfg_feq_en;
      sym_tone_count_q <= admit_beat_q.tone_count;
      sym_sync_log2_q  <= admit_beat_q.sync_log2;
    end
  end

  assign slot_feq_en = admit_beat_q.sym_first ? cfg_feq_en : sym_feq_en_q;

  // ==========================================================================
  // Pass seen since the first beat
  // ==========================================================================
  // A pass that runs in any cycle from the port acceptance of a symbol's
  // first beat to its first result in the error former makes a sync symbol
  // overrun. The port stamp and the epoch step cover a pass that ends while
  // the beat waits here. The next symbol is admitted only after this one's
  // first result, so one flag serves.
  logic pass_seen_q;
  logic pass_seen_first;

  assign pass_seen_first = admit_beat_q.beat.pass_busy || store_ing_pass_active
                           || (admit_beat_q.beat.pass_epoch != store_ing_epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_seen_q <= 1'b0;
    end else if (sym_start) begin
      pass_seen_q <= pass_seen_first;
    end else if (store_ing_pass_active) begin
      pass_seen_q <= 1'b1;
    end
  end

  assign ing_ef_pass_seen = pass_seen_q;

  // ==========================================================================
  // Epoch tag
  // ==========================================================================
  logic [EPOCH_W-1:0] tone_tag;
  logic [EPOCH_W-1:0] tone_tag_q;
  logic [EPOCH_W-1:0] entry_tag;
  logic               tone_committed;

  assign tone_committed = store_ing_pass_active
                          && ({1'b0, admit_beat_q.beat.user.tone[TONE_W-1:0]}
                              < store_ing_committed_below);
  assign tone_tag = tone_committed ? store_ing_epoch + EPOCH_W'(1) : store_ing_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_tag_q <= '0;
    end else if (admit && admit_beat_q.tone_first) begin
      tone_tag_q <= tone_tag;
    end
  end

  always_comb begin
    if (!admit_beat_q.lanes) begin
      entry_tag = store_ing_epoch;
    end else if (admit_beat_q.tone_first) begin
      entry_tag = tone_tag;
    end else begin
      entry_tag = tone_tag_q;
    end
  end

  // ==========================================================================
  // Order entry, tap read, flight and events
  // ==========================================================================
  assign ing_egr_push = admit;
  assign ing_egr_entry.abort_before = admit_beat_q.abort_tone || admit_beat_q.cut_abort;
  assign ing_egr_entry.bypass = !admit_beat_q.lanes;
  assign ing_egr_entry.epoch = entry_tag;
  assign ing_egr_entry.last = admit_beat_q.beat.last;
  assign ing_egr_entry.user = admit_beat_q.beat.user;
  assign ing_egr_entry.data = admit_beat_q.beat.data;

  assign ing_store_rd_en = admit && admit_beat_q.lanes;
  assign ing_store_rd_addr = {
    1'b0, admit_beat_q.beat.user.tone[TONE_W-1:0], admit_beat_q.beat.user.group
  };

  assign ing_store_flight_start = admit && admit_beat_q.tone_first;
  assign ing_store_flight_tone = admit_beat_q.beat.user.tone[TONE_W-1:0];

  assign ing_lc_sym_start = sym_start;
  assign ing_lc_sym_valid = admit_beat_q.beat.user.line_valid;
  assign ing_lc_sym_epoch = admit_beat_q.beat.pass_epoch;
  assign ing_all_sym_tone_count = sym_start ? admit_beat_q.tone_count : sym_tone_count_q;
  assign ing_store_sym_tone_count = sym_tone_count_q;
  assign ing_all_sym_sync_log2 = sym_start ? admit_beat_q.sync_log2 : sym_sync_log2_q;
  assign ing_reg_symbol = sym_start;
  assign ing_reg_malformed           = (marker_now && admit_beat_q.cut_count)
                                       || (close_now && !frame_error_q)
                                       || (admit && admit_beat_q.first_error);

  // ==========================================================================
  // Acceptance gate
  // ==========================================================================
  // A beat that will open a tone or a symbol is accepted only shortly before
  // it can be admitted, so the latency counted from its acceptance stays
  // bounded when the source runs ahead of the lanes. The lane backlog
  // follows the canceller's schedule in admission time: 4G-1 cycles a beat
  // and one free cycle a tone.
  //
  // After a tone's last beat inside a symbol, ready stays low until the next
  // beat is on the port, and the gate decides from that beat's own TUSER,
  // because only the beat shows whether it cuts the symbol short. Elsewhere
  // the opener is predicted from the last accepted beat. A beat held at the
  // port is stable, so the frame state and the commit state of the cycle
  // decide its acceptance in the next.
  localparam int BACKLOG_MAX = 2 * (NUM_BEATS * PAIRS_PER_BEAT + 1);
  localparam int BACKLOG_W = $clog2(BACKLOG_MAX + 1);
  localparam int GATE_LEAD = 5;

  logic [BACKLOG_W-1:0] backlog_q;
  logic [BACKLOG_W-1:0] backlog_drained;
  logic [BACKLOG_W-1:0] backlog_d;
  logic                 opens_tone_q;
  logic                 opens_symbol_q;
  logic                 opens_tone_d;
  logic                 opens_symbol_d;
  logic                 tone_inside;
  logic                 lanes_near;

  assign backlog_drained = (backlog_q != '0) ? backlog_q - BACKLOG_W'(1) : '0;

  always_comb begin
    backlog_d = backlog_drained;
    if (ing_store_rd_en) begin
      backlog_d = backlog_drained + BACKLOG_W'(PAIRS_PER_BEAT)
                  + BACKLOG_W'(admit_beat_q.beat.user.group == LAST_GROUP);
    end
  end

  assign opens_tone_d   = port_accept ? (port_beat.last || (port_beat.user.group == LAST_GROUP))
                                      : opens_tone_q;
  assign opens_symbol_d = port_accept ? port_beat.last : opens_symbol_q;

  // group-0 beats still ahead of admission are not yet in the backlog
  assign tone_inside    = (port_accept && (port_beat.user.group == '0))
                          || (skid_valid_q && (skid_beat_q.user.group == '0))
                          || (admit_valid_q && admit_beat_q.tone_first && !admit);
  assign lanes_near     = !tone_inside && (backlog_d <= BACKLOG_W'(GATE_LEAD));

  // A commit is pending in the next cycle when the store shows it now or the
  // updater asks while none is pending.
  logic [TONE_W-1:0] held_tone;
  logic              commit_zero_next;
  logic              commit_held_next;

  assign held_tone        = port_beat.user.tone[TONE_W-1:0];
  assign commit_zero_next = (store_ing_commit_pending && (store_ing_commit_tone == '0))
                            || (upd_ing_commit_req && !store_ing_commit_pending
                                && (upd_ing_commit_tone == '0));
  assign commit_held_next = (store_ing_commit_pending && (store_ing_commit_tone == held_tone))
                            || (upd_ing_commit_req && !store_ing_commit_pending
                                && (upd_ing_commit_tone == held_tone));

  // predicted opener
  logic blind_open;

  always_comb begin
    if (opens_symbol_d) begin
      blind_open = lc_ing_sym_ready && lanes_near && !commit_zero_next;
    end else if (opens_tone_d) begin
      blind_open = 1'b0;
    end else begin
      blind_open = !commit_zero_next;
    end
  end

  // beat held at the port
  logic held;
  logic held_zero;
  logic held_closed;
  logic held_cut;
  logic held_opens;
  logic held_open;

  assign held        = s_axis_tvalid && !ready_q;
  assign held_zero   = (port_beat.user.tone == '0) && (port_beat.user.group == '0);
  assign held_closed = !frame_open_q || frame_closed_q;
  assign held_cut    = !held_closed && held_zero && (port_beat.user.symbol != frame_symbol_q);
  assign held_opens  = port_beat.user.group == '0;
  assign held_open   = !skid_valid_q && !held_cut && (!held_closed || lc_ing_sym_ready)
                       && (!held_opens || (lanes_near && !commit_held_next));

  assign gate_open_d = held ? held_open : blind_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_q      <= '0;
      opens_tone_q   <= 1'b1;
      opens_symbol_q <= 1'b1;
    end else begin
      backlog_q      <= backlog_d;
      opens_tone_q   <= opens_tone_d;
      opens_symbol_q <= opens_symbol_d;
    end
  end

  // ==========================================================================
  // Close of a symbol cut short at the port
  // ==========================================================================
  // A held beat that cuts the open symbol short sends the symbol's end
  // marker once every earlier beat has been admitted, and waits at the port
  // for the line controller as behind TLAST.
  assign close_now = held && held_cut && !skid_valid_q && !admit_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_closed_q <= 1'b0;
    end else if (close_now || admit_load) begin
      frame_closed_q <= !admit_load;
    end
  end

  // ==========================================================================
  // Commit hold
  // ==========================================================================
  // A requested commit is not taken as pending while a first beat of its
  // tone has been accepted and not yet admitted. The beat then passes and
  // the commit waits for its tone to leave flight. The hold is dropped while
  // admission waits for anything but the lanes, so a commit never waits for
  // egress credit or for the line controller, whose wait can depend on the
  // pass. A cut inside a tone, accepted before the port could see it, is the
  // one first beat that then waits for the commit.
  logic admit_waits_other;

  assign admit_waits_other     = admit_valid_q
                                 && (!free_tone
                                     || (admit_beat_q.sym_first && !lc_ing_sym_ready));
  assign ing_store_commit_hold = !admit_waits_other
                                 && ((port_accept && (port_beat.user.group == '0)
                                      && (port_beat.user.tone[TONE_W-1:0] == upd_ing_commit_tone))
                                     || (skid_valid_q && (skid_beat_q.user.group == '0)
                                         && (skid_beat_q.user.tone[TONE_W-1:0]
                                             == upd_ing_commit_tone))
                                     || (admit_valid_q && admit_beat_q.tone_first
                                         && (admit_beat_q.beat.user.tone[TONE_W-1:0]
                                             == upd_ing_commit_tone)));

  // ==========================================================================
  // Slot to the equalizer
  // ==========================================================================
  // A slot leaves with the beat's tap word, RAM_RD_LAT cycles after the read.
  slot_t slot_d;
  logic  slot_valid_d;

  always_comb begin
    slot_valid_d            = marker_now || close_now
                              || (admit && (admit_beat_q.lanes || admit_beat_q.abort_tone
                                            || admit_beat_q.beat.last));
    slot_d.beat = beat_t'(admit_beat_q.beat.data);
    slot_d.meta.feq_en = slot_feq_en;
    slot_d.meta.has_beat = !marker_now && admit_beat_q.lanes;
    slot_d.meta.tone = admit_beat_q.beat.user.tone[TONE_W-1:0];
    slot_d.meta.group = admit_beat_q.beat.user.group;
    if (close_now) begin
      slot_d.meta.feq_en    = sym_feq_en_q;
      slot_d.meta.has_beat  = 1'b0;
      slot_d.meta.tone      = '0;
      slot_d.meta.group     = '0;
      slot_d.meta.abort     = frame_tone_open_q;
      slot_d.meta.sym_end   = 1'b1;
      slot_d.meta.malformed = 1'b1;
      slot_d.meta.last      = 1'b0;
      slot_d.meta.sync      = frame_sync_q;
      slot_d.meta.symbol    = frame_symbol_q;
    end else if (marker_now) begin
      slot_d.meta.abort     = admit_beat_q.cut_abort;
      slot_d.meta.sym_end   = 1'b1;
      slot_d.meta.malformed = 1'b1;
      slot_d.meta.last      = 1'b0;
      slot_d.meta.sync      = admit_beat_q.cut_sync;
      slot_d.meta.symbol    = admit_beat_q.cut_symbol;
    end else begin
      slot_d.meta.abort     = admit_beat_q.abort_tone;
      slot_d.meta.sym_end   = admit_beat_q.beat.last;
      slot_d.meta.malformed = !admit_beat_q.lanes;
      slot_d.meta.last      = admit_beat_q.beat.last;
      slot_d.meta.sync      = admit_beat_q.sym_sync;
      slot_d.meta.symbol    = admit_beat_q.sym_symbol;
    end
  end

  slot_t slot_q      [SLOT_DELAY];
  logic  slot_valid_q[SLOT_DELAY];

  for (genvar stage = 0; stage < SLOT_DELAY; stage++) begin : g_slot
    slot_t slot_in;
    logic  valid_in;

    if (stage == 0) begin : g_first
      assign slot_in  = slot_d;
      assign valid_in = slot_valid_d;
    end else begin : g_next
      assign slot_in  = slot_q[stage-1];
      assign valid_in = slot_valid_q[stage-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[stage] <= 1'b0;
      end else begin
        slot_valid_q[stage] <= valid_in;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_in) begin
        slot_q[stage] <= slot_in;
      end
    end
  end

  assign ing_feq_valid = slot_valid_q[SLOT_DELAY-1];
  assign ing_feq_meta  = slot_q[SLOT_DELAY-1].meta;
  assign ing_feq_beat  = slot_q[SLOT_DELAY-1].beat;

endmodule
