// ============================================================================
// tb_front.sv : ingress, equalizer and egress unit testbench
// ============================================================================

module tb_front;
  import cwk_vce_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int G = NUM_BEATS;
  localparam longint LANE_RUN = longint'(4 * G - 1);
  localparam longint LEAD = longint'(CANC_LEAD);
  localparam longint ROUND_LAT = 6;
  localparam int SYNC_LOG2 = 4;
  localparam longint WATCHDOG = 200000;
  localparam longint BURST_GAP = 72 - longint'(G);

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Device signals
  // ==========================================================================
  logic                         s_axis_tvalid;
  logic                         s_axis_tready;
  logic       [     DATA_W-1:0] s_axis_tdata;
  logic       [ TUSER_IN_W-1:0] s_axis_tuser;
  logic                         s_axis_tlast;
  logic                         m_axis_tvalid;
  logic                         m_axis_tready;
  logic       [     DATA_W-1:0] m_axis_tdata;
  logic       [TUSER_OUT_W-1:0] m_axis_tuser;
  logic                         m_axis_tlast;

  logic                         cfg_feq_en;
  logic       [            3:0] cfg_sync_log2;
  logic       [ TONE_CNT_W-1:0] store_ing_tone_count;
  logic                         store_ing_commit_pending;
  logic       [     TONE_W-1:0] store_ing_commit_tone;
  logic                         upd_ing_commit_req;
  logic       [     TONE_W-1:0] upd_ing_commit_tone;
  logic       [    EPOCH_W-1:0] store_ing_epoch;
  logic                         store_ing_pass_active;
  logic       [ TONE_CNT_W-1:0] store_ing_committed_below;
  logic                         canc_ing_lanes_free;
  logic       [  EGR_CNT_W-1:0] egr_ing_free;
  logic                         lc_ing_sym_ready;

  logic                         ing_store_rd_en;
  logic       [ TAP_ADDR_W-1:0] ing_store_rd_addr;
  logic                         ing_feq_valid;
  slot_meta_t                   ing_feq_meta;
  beat_t                        ing_feq_beat;
  logic                         ing_store_flight_start;
  logic       [     TONE_W-1:0] ing_store_flight_tone;
  logic                         ing_store_commit_hold;
  logic                         ing_egr_push;
  egr_entry_t                   ing_egr_entry;
  logic                         ing_lc_sym_start;
  line_set_t                    ing_lc_sym_valid;
  logic       [ TONE_CNT_W-1:0] ing_all_sym_tone_count;
  logic       [ TONE_CNT_W-1:0] ing_store_sym_tone_count;
  logic       [            3:0] ing_all_sym_sync_log2;
  logic                         ing_reg_symbol;
  logic                         ing_reg_malformed;
  logic                         ing_ef_pass_seen;
  logic       [    EPOCH_W-1:0] ing_lc_sym_epoch;
  logic                         sym_start_q;

  logic       [     DATA_W-1:0] tap_bus;
  logic                         feq_canc_valid;
  slot_meta_t                   feq_canc_meta;
  zbeat_t                       feq_canc_beat;
  logic                         canc_res_valid;
  result_t                      canc_res;

  // ==========================================================================
  // Units under test
  // ==========================================================================
  cwk_vce_ingress u_ingress (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axis_tvalid            (s_axis_tvalid),
      .s_axis_tready            (s_axis_tready),
      .s_axis_tdata             (s_axis_tdata),
      .s_axis_tuser             (s_axis_tuser),
      .s_axis_tlast             (s_axis_tlast),
      .cfg_feq_en               (cfg_feq_en),
      .cfg_sync_log2            (cfg_sync_log2),
      .store_ing_tone_count     (store_ing_tone_count),
      .store_ing_commit_pending (store_ing_commit_pending),
      .store_ing_commit_tone    (store_ing_commit_tone),
      .upd_ing_commit_req       (upd_ing_commit_req),
      .upd_ing_commit_tone      (upd_ing_commit_tone),
      .store_ing_epoch          (store_ing_epoch),
      .store_ing_pass_active    (store_ing_pass_active),
      .store_ing_committed_below(store_ing_committed_below),
      .canc_ing_lanes_free      (canc_ing_lanes_free),
      .egr_ing_free             (egr_ing_free),
      .lc_ing_sym_ready         (lc_ing_sym_ready),
      .ing_store_rd_en          (ing_store_rd_en),
      .ing_store_rd_addr        (ing_store_rd_addr),
      .ing_feq_valid            (ing_feq_valid),
      .ing_feq_meta             (ing_feq_meta),
      .ing_feq_beat             (ing_feq_beat),
      .ing_store_flight_start   (ing_store_flight_start),
      .ing_store_flight_tone    (ing_store_flight_tone),
      .ing_store_commit_hold    (ing_store_commit_hold),
      .ing_egr_push             (ing_egr_push),
      .ing_egr_entry            (ing_egr_entry),
      .ing_lc_sym_start         (ing_lc_sym_start),
      .ing_lc_sym_valid         (ing_lc_sym_valid),
      .ing_lc_sym_epoch         (ing_lc_sym_epoch),
      .ing_all_sym_tone_count   (ing_all_sym_tone_count),
      .ing_store_sym_tone_count (ing_store_sym_tone_count),
      .ing_all_sym_sync_log2    (ing_all_sym_sync_log2),
      .ing_reg_symbol           (ing_reg_symbol),
      .ing_reg_malformed        (ing_reg_malformed),
      .ing_ef_pass_seen         (ing_ef_pass_seen)
  );

  cwk_vce_feq u_feq (
      .clk           (clk),
      .rst_n         (rst_n),
      .ing_feq_valid (ing_feq_valid),
      .ing_feq_meta  (ing_feq_meta),
      .ing_feq_beat  (ing_feq_beat),
      .ram_feq_taps  (tap_bus),
      .feq_canc_valid(feq_canc_valid),
      .feq_canc_meta (feq_canc_meta),
      .feq_canc_beat (feq_canc_beat)
  );

  cwk_vce_egress u_egress (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_egr_push      (ing_egr_push),
      .ing_egr_entry     (ing_egr_entry),
      .egr_ing_free      (egr_ing_free),
      .canc_egr_res_valid(canc_res_valid),
      .canc_egr_res      (canc_res),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tlast      (m_axis_tlast)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  typedef struct {
    logic [DATA_W-1:0] data;
    tuser_in_t         user;
    logic              last;
  } tb_beat_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    tuser_out_t        user;
    logic              last;
    longint            accept_cycle;
  } tb_out_t;

  typedef struct {
    line_set_t             line_valid;
    logic [TONE_CNT_W-1:0] tone_count;
  } tb_symbol_t;

  tb_beat_t                src_q           [          $];
  tb_out_t                 exp_q           [          $];
  tb_symbol_t              exp_sym_q       [          $];
  int                      src_next;
  int                      rcv_next;
  int                      sym_next;
  int                      errors;
  int                      src_valid_pct;
  int                      snk_ready_pct;
  int                      lanes_free_pct;
  int                      sym_ready_pct;
  int                      commit_rate;
  int                      got_symbols;
  int                      got_malformed;
  int                      exp_symbols;
  int                      exp_malformed;
  int                      max_latency;
  logic                    measure_latency;

  logic       [DATA_W-1:0] taps            [MAX_TONES*4];

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $error("%0d: %s", cycle, msg);
  endtask

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================
  function automatic longint round_even(input longint v, input int n);
    longint q;
    longint r;
    longint half;
    if (n == 0) return v;
    q    = v >>> n;
    r    = v - (q <<< n);
    half = longint'(1) <<< (n - 1);
    if (r > half || (r == half && q[0])) q = q + 1;
    return q;
  endfunction

  function automatic longint clamp(input longint v, input int w);
    longint top;
    top = (longint'(1) <<< (w - 1)) - 1;
    if (v > top) return top;
    if (v < -top - 1) return -top - 1;
    return v;
  endfunction

  // equalized line sample, 17-bit parts
  function automatic void feq_sample(input logic [31:0] x, input logic [31:0] tap,
                                     input logic enable, output longint zr, output longint zi);
    longint xr;
    longint xi;
    longint mr;
    longint mi;
    int     e;
    xr = longint'($signed(x[15:0]));
    xi = longint'($signed(x[31:16]));
    if (!enable) begin
      zr = xr;
      zi = xi;
      return;
    end
    mr = longint'($signed(tap[13:0]));
    mi = longint'($signed(tap[27:14]));
    e  = int'(tap[31:28]);
    zr = clamp(round_even(xr * mr - xi * mi, 24 - e), 17);
    zi = clamp(round_even(xr * mi + xi * mr, 24 - e), 17);
  endfunction

  // output of the identity canceller: y = sat16(z)
  function automatic logic [DATA_W-1:0] cancelled_beat(
      input logic [DATA_W-1:0] x, input logic [DATA_W-1:0] tap_word, input logic enable);
    logic [DATA_W-1:0] y;
    longint zr;
    longint zi;
    y = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (k < NUM_LINES) begin
        feq_sample(x[32*k+:32], tap_word[32*k+:32], enable, zr, zi);
        y[32*k+:16]    = 16'(clamp(zr, 16));
        y[32*k+16+:16] = 16'(clamp(zi, 16));
      end
    end
    return y;
  endfunction

  // ==========================================================================
  // Reference framing
  // ==========================================================================
  // Runs the stream rules over the beats in send order. A beat passes
  // unchanged with bypass once its symbol has an error, together with the
  // earlier beats of the tone that was in progress.
  logic                     ref_open;
  logic                     ref_error;
  logic      [SYMBOL_W-1:0] ref_symbol;
  logic                     ref_sync;
  line_set_t                ref_valid;
  int                       ref_exp_tone;
  int                       ref_exp_group;
  int                       ref_count;
  logic                     ref_feq_en;
  int                       ref_tone_start;

  task automatic ref_reset();
    ref_open       = 1'b0;
    ref_error      = 1'b0;
    ref_tone_start = -1;
  endtask

  task automatic ref_bypass_tone();
    if (ref_open && !ref_error && ref_exp_group != 0 && ref_tone_start >= 0) begin
      for (int i = ref_tone_start; i < exp_q.size(); i++) begin
        exp_q[i].user.bypass = 1'b1;
        exp_q[i].data        = src_q[i].data;
      end
    end
  endtask

  task automatic ref_beat(input tb_beat_t b, input int phase_count, input logic feq_en,
                          input logic [EPOCH_W-1:0] epoch, input logic pass_active,
                          input int committed_below);
    tb_out_t o;
    logic    error;
    logic    at_last;
    logic    sync_expected;

    // symbol boundary
    if (!ref_open || (b.user.tone == 0 && b.user.group == 0 && b.user.symbol != ref_symbol)) begin
      if (ref_open) begin
        ref_bypass_tone();
        if (!ref_error) exp_malformed++;
      end
      ref_open       = 1'b1;
      ref_error      = 1'b0;
      ref_symbol     = b.user.symbol;
      ref_sync       = b.user.sync;
      ref_valid      = b.user.line_valid;
      ref_exp_tone   = 0;
      ref_exp_group  = 0;
      ref_count      = phase_count;
      ref_feq_en     = feq_en;
      ref_tone_start = -1;
      exp_symbols++;
      exp_sym_q.push_back('{line_valid: b.user.line_valid, tone_count: TONE_CNT_W'(phase_count)});
    end

    // checks
    at_last = (ref_exp_tone == ref_count - 1) && (ref_exp_group == G - 1);
    sync_expected = (b.user.symbol % (1 << SYNC_LOG2)) == 0;
    error = (int'(b.user.tone) != ref_exp_tone) || (int'(b.user.group) != ref_exp_group)
            || (b.last != at_last) || (b.user.symbol != ref_symbol)
            || (b.user.sync != ref_sync) || (b.user.line_valid != ref_valid)
            || (b.user.sync != sync_expected);

    o.user.in = b.user;
    o.last = b.last;
    o.user.epoch = epoch;
    if (error && !ref_error) begin
      ref_bypass_tone();
      ref_error = 1'b1;
      exp_malformed++;
    end
    if (ref_error) begin
      o.user.bypass = 1'b1;
      o.data        = b.data;
    end else begin
      o.user.bypass = 1'b0;
      o.data = cancelled_beat(b.data, taps[int'(b.user.tone)*4+int'(b.user.group)], ref_feq_en);
      if (pass_active && int'(b.user.tone) < committed_below) o.user.epoch = epoch + 1'b1;
      if (ref_exp_group == 0) ref_tone_start = exp_q.size();
      if (ref_exp_group == G - 1) begin
        ref_exp_group = 0;
        ref_exp_tone++;
      end else begin
        ref_exp_group++;
      end
    end
    o.accept_cycle = 0;
    exp_q.push_back(o);
    if (b.last) ref_open = 1'b0;
  endtask

  // ==========================================================================
  // Stimulus generation
  // ==========================================================================
  typedef enum int {
    DEF_NONE,
    DEF_DROP,
    DEF_DUPLICATE,
    DEF_WRONG_TONE,
    DEF_EARLY_LAST,
    DEF_NO_LAST,
    DEF_MASK_CHANGE,
    DEF_BAD_SYNC,
    DEF_INDEX_CHANGE,
    DEF_TRUNCATE,
    DEF_LATE_START,
    DEF_COUNT
  } defect_e;

  int unsigned next_symbol;

  function automatic logic [DATA_W-1:0] random_data(input int style);
    logic [DATA_W-1:0] d;
    for (int w = 0; w < DATA_W / 32; w++) d[32*w+:32] = $urandom();
    if (style == 1) begin
      for (int k = 0; k < 2 * NUM_LANES; k++)
      d[16*k+:16] = ($urandom_range(1) != 0) ? 16'h7FFF : 16'h8000;
    end else if (style == 2) begin
      d = '0;
    end
    return d;
  endfunction

  task automatic make_symbol(input int count, input defect_e defect, ref tb_beat_t out[$]);
    tb_beat_t  beats [$];
    tb_beat_t  b;
    line_set_t mask;
    int        style;
    int        pos;
    int        total;

    mask  = line_set_t'($urandom());
    style = ($urandom_range(9) == 0) ? 1 : (($urandom_range(19) == 0) ? 2 : 0);
    for (int t = 0; t < count; t++) begin
      for (int g = 0; g < G; g++) begin
        b.data            = random_data(style);
        b.user.symbol     = SYMBOL_W'(next_symbol);
        b.user.sync       = (next_symbol % (1 << SYNC_LOG2)) == 0;
        b.user.line_valid = mask;
        b.user.tone       = TUSER_TONE_W'(t);
        b.user.group      = GROUP_W'(g);
        b.last            = (t == count - 1) && (g == G - 1);
        beats.push_back(b);
      end
    end
    total = beats.size();
    pos   = $urandom_range(total - 1);

    case (defect)
      DEF_DROP: if (total > 1) beats.delete(pos);
      DEF_DUPLICATE: beats.insert(pos, beats[pos]);
      DEF_WRONG_TONE:
      beats[pos].user.tone = beats[pos].user.tone ^ TUSER_TONE_W'(1 + $urandom_range(6));
      DEF_EARLY_LAST: if (pos < total - 1) beats[pos].last = 1'b1;
      DEF_NO_LAST: beats[total-1].last = 1'b0;
      DEF_MASK_CHANGE: for (int i = pos; i < total; i++) beats[i].user.line_valid ^= 16'h0001;
      DEF_BAD_SYNC: for (int i = 0; i < total; i++) beats[i].user.sync = !beats[i].user.sync;
      DEF_INDEX_CHANGE: beats[pos].user.symbol = beats[pos].user.symbol + 16'd7;
      DEF_TRUNCATE: if (pos > 0) beats = beats[0:pos-1];
      DEF_LATE_START: if (total > 1) beats = beats[1+$urandom_range(total-2):total-1];
      default: ;
    endcase

    foreach (beats[i]) out.push_back(beats[i]);
    next_symbol += 1 + (($urandom_range(7) == 0) ? $urandom_range(3) : 0);
  endtask

  // one phase of traffic: symbols generated, reference run, stream sent
  task automatic run_phase(input string name, input int symbols, input int count,
                           input int defect_pct, input logic feq_en,
                           input logic [EPOCH_W-1:0] epoch, input logic pass_active,
                           input int committed_below, input logic check_latency);
    tb_beat_t beats [$];
    int       first;
    longint   start;

    if (count > MAX_TONES) count = MAX_TONES;

    for (int s = 0; s < symbols; s++) begin
      defect_e defect;
      defect = DEF_NONE;
      if (s != symbols - 1 && int'($urandom_range(99)) < defect_pct) begin
        defect = defect_e'(1 + $urandom_range(DEF_COUNT - 2));
      end
      make_symbol(count, defect, beats);
    end

    // configuration holds while the phase runs
    @(posedge clk);
    cfg_feq_en                <= feq_en;
    store_ing_tone_count      <= TONE_CNT_W'(count);
    store_ing_epoch           <= epoch;
    store_ing_pass_active     <= pass_active;
    store_ing_committed_below <= TONE_CNT_W'(committed_below);
    repeat (4) @(posedge clk);

    first           = exp_q.size();
    max_latency     = 0;
    measure_latency = check_latency;
    foreach (beats[i]) begin
      src_q.push_back(beats[i]);
      ref_beat(beats[i], count, feq_en, epoch, pass_active, committed_below);
    end

    start = cycle;
    while ((rcv_next < exp_q.size()) && (cycle - start < WATCHDOG)) @(posedge clk);
    if (rcv_next < exp_q.size()) begin
      fail(
          $sformatf(
          "%s: watchdog, %0d of %0d beats left egress", name, rcv_next - first, exp_q.size() - first
          ));
    end
    repeat (40) @(posedge clk);
    if (check_latency) begin
      $display("%s: %0d beats, latency at most %0d cycles", name, exp_q.size() - first,
               max_latency);
      if (max_latency > 96) fail($sformatf("%s: latency %0d above 96", name, max_latency));
    end else begin
      $display("%s: %0d beats, %0d symbols and %0d malformed so far", name, exp_q.size() - first,
               exp_symbols, exp_malformed);
    end
  endtask

  // ==========================================================================
  // Stream source
  // ==========================================================================
  longint accept_cycle   [$];

  // Mode 0 offers beats at random, mode 1 paces them at 17.5 cycles and
  // mode 2 sends each tone back to back once every 70 cycles.
  int     src_mode;
  longint src_next_cycle;
  int     src_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tvalid  <= 1'b0;
      src_next_cycle <= 0;
      src_count      <= 0;
    end else if (!s_axis_tvalid || s_axis_tready) begin
      if (s_axis_tvalid) accept_cycle.push_back(cycle);
      if (src_next < src_q.size() && cycle + 1 >= src_next_cycle && int'($urandom_range(
              99
          )) < src_valid_pct) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= src_q[src_next].data;
        s_axis_tuser  <= src_q[src_next].user;
        s_axis_tlast  <= src_q[src_next].last;
        src_next      <= src_next + 1;
        src_count     <= src_count + 1;
        case (src_mode)
          1: src_next_cycle <= cycle + 1 + ((src_count % 2 == 0) ? 17 : 18);
          2:
          src_next_cycle <= cycle + ((int'(src_q[src_next].user.group) == G - 1) ? BURST_GAP : 2);
          default: src_next_cycle <= 0;
        endcase
      end else begin
        s_axis_tvalid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Stream sink and comparison
  // ==========================================================================
  always @(posedge clk) begin
    m_axis_tready <= int'($urandom_range(99)) < snk_ready_pct;
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      if (rcv_next >= exp_q.size()) begin
        fail("egress beat with nothing expected");
      end else begin
        tb_out_t e;
        e = exp_q[rcv_next];
        if (m_axis_tdata !== e.data || m_axis_tuser !== e.user || m_axis_tlast !== e.last) begin
          fail($sformatf(
               "beat %0d tone %0d group %0d: data %h user %h last %b, want %h %h %b",
               rcv_next,
               e.user.in.tone,
               e.user.in.group,
               m_axis_tdata,
               m_axis_tuser,
               m_axis_tlast,
               e.data,
               e.user,
               e.last
               ));
        end
        if (measure_latency && rcv_next < accept_cycle.size()
            && e.user.in.group == GROUP_W'(G - 1) && !e.user.bypass && rcv_next >= G - 1) begin
          int latency;
          latency = int'(cycle - accept_cycle[rcv_next-G+1]);
          if (latency > max_latency) max_latency <= latency;
        end
      end
      rcv_next <= rcv_next + 1;
    end
  end

  // ==========================================================================
  // Symbol events
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && ing_lc_sym_start) begin
      got_symbols <= got_symbols + 1;
      if (sym_next >= exp_sym_q.size()) begin
        fail("symbol start with no symbol expected");
      end else if (ing_lc_sym_valid !== exp_sym_q[sym_next].line_valid
                   || ing_all_sym_tone_count !== exp_sym_q[sym_next].tone_count
                   || ing_all_sym_sync_log2 !== cfg_sync_log2) begin
        fail($sformatf(
             "symbol %0d start: valid %h count %0d sync log2 %0d, want %h %0d",
             sym_next,
             ing_lc_sym_valid,
             ing_all_sym_tone_count,
             ing_all_sym_sync_log2,
             exp_sym_q[sym_next].line_valid,
             exp_sym_q[sym_next].tone_count
             ));
      end
      sym_next <= sym_next + 1;
    end

    // the store learns the symbol's count in the cycle after its boundary
    if (rst_n && sym_start_q && ing_store_sym_tone_count !== exp_sym_q[sym_next-1].tone_count) begin
      fail($sformatf("count in use %0d after symbol %0d start, want %0d",
                     ing_store_sym_tone_count, sym_next - 1, exp_sym_q[sym_next-1].tone_count));
    end

    // pass state taken at the port, constant within a phase
    sym_start_q <= rst_n && ing_lc_sym_start;
    if (rst_n && ing_lc_sym_start && ing_lc_sym_epoch !== store_ing_epoch) begin
      fail($sformatf("symbol start epoch %0d, want %0d", ing_lc_sym_epoch, store_ing_epoch));
    end
    if (rst_n && sym_start_q && ing_ef_pass_seen !== store_ing_pass_active) begin
      fail($sformatf("pass seen %b at a symbol start, pass flag %b", ing_ef_pass_seen,
                     store_ing_pass_active));
    end
    if (rst_n && ing_reg_malformed) got_malformed <= got_malformed + 1;
  end

  // ==========================================================================
  // Tap RAM stand-in
  // ==========================================================================
  logic                  tap_rd_en_q  [RAM_RD_LAT];
  logic [TAP_ADDR_W-1:0] tap_rd_addr_q[RAM_RD_LAT];

  always @(posedge clk) begin
    tap_rd_en_q[0]   <= rst_n && ing_store_rd_en;
    tap_rd_addr_q[0] <= ing_store_rd_addr;
    for (int i = 1; i < RAM_RD_LAT; i++) begin
      tap_rd_en_q[i]   <= tap_rd_en_q[i-1];
      tap_rd_addr_q[i] <= tap_rd_addr_q[i-1];
    end
  end

  // the bus carries noise when no ingress read is due
  always_comb begin
    if (tap_rd_en_q[RAM_RD_LAT-1]) begin
      tap_bus = taps[tap_rd_addr_q[RAM_RD_LAT-1][TAP_ADDR_W-2:0]];
    end else begin
      tap_bus = {4{32'hA5A5_5A5A}};
    end
  end

  // ==========================================================================
  // Commit stand-in
  // ==========================================================================
  // A request becomes pending in the cycle after it is seen with the hold
  // low, as the store takes it.
  int commit_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_ing_commit_pending <= 1'b0;
      upd_ing_commit_req       <= 1'b0;
      upd_ing_commit_tone      <= '0;
      commit_left              <= 0;
    end else if (store_ing_commit_pending) begin
      if (commit_left == 0) begin
        store_ing_commit_pending <= 1'b0;
      end else begin
        commit_left <= commit_left - 1;
      end
    end else if (upd_ing_commit_req) begin
      if (!ing_store_commit_hold) begin
        store_ing_commit_pending <= 1'b1;
        store_ing_commit_tone    <= upd_ing_commit_tone;
        upd_ing_commit_req       <= 1'b0;
        commit_left              <= 5 + $urandom_range(60);
      end
    end else if (commit_rate != 0 && $urandom_range(commit_rate - 1) == 0) begin
      upd_ing_commit_req  <= 1'b1;
      upd_ing_commit_tone <= TONE_W'($urandom_range(int'(store_ing_tone_count) - 1));
    end
  end

  // ==========================================================================
  // Canceller stand-in
  // ==========================================================================
  // Lanes run LANE_RUN cycles per beat and leave one free cycle per tone.
  // The same schedule, seen from the admission side, gives lanes_free.
  typedef struct {
    result_t rec;
    longint  ready;
  } tb_res_t;

  longint  adm_cycle_q[$];
  int      adm_addr_q [$];
  tb_res_t res_q      [$];
  longint  plan_busy;
  int      free_quiet;
  logic    plan_open;
  longint  lanes_busy;
  int      tone_beats;
  zbeat_t  tone_z     [G];
  int      started;
  int      ended;

  always @(posedge clk) begin
    if (!rst_n) begin
      plan_busy           <= 0;
      plan_open           <= 1'b0;
      free_quiet          <= 0;
      canc_ing_lanes_free <= 1'b0;
    end else begin
      longint busy;
      logic   open;
      busy = plan_busy;
      open = plan_open;
      if (ing_store_rd_en) begin
        longint arrive;
        arrive = cycle + LEAD;
        busy   = ((arrive > busy) ? arrive : busy) + LANE_RUN;
        if (int'(ing_store_rd_addr[GROUP_W-1:0]) == G - 1) begin
          busy = busy + 1;
          open = 1'b0;
        end else begin
          open = 1'b1;
        end
      end
      if (ing_feq_valid && ing_feq_meta.abort) open = 1'b0;
      plan_busy <= busy;
      plan_open <= open;
      // like the canceller, a high cycle is followed by CANC_LEAD low ones
      if (canc_ing_lanes_free) begin
        free_quiet          <= CANC_LEAD - 1;
        canc_ing_lanes_free <= 1'b0;
      end else if (free_quiet != 0) begin
        free_quiet          <= free_quiet - 1;
        canc_ing_lanes_free <= 1'b0;
      end else begin
        canc_ing_lanes_free <= !open && (busy <= cycle + 1 + LEAD) &&
            (int'($urandom_range(99)) < lanes_free_pct);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lanes_busy     <= 0;
      tone_beats     <= 0;
      canc_res_valid <= 1'b0;
      res_q.delete();
      ended <= 0;
    end else begin
      tb_res_t r;
      if (ing_store_rd_en) begin
        adm_cycle_q.push_back(cycle);
        adm_addr_q.push_back(int'(ing_store_rd_addr));
      end
      if (ing_reg_symbol !== ing_lc_sym_start) fail("symbol pulse differs from the symbol start");
      if (ing_store_flight_start !== (ing_store_rd_en && ing_store_rd_addr[GROUP_W-1:0] == '0))
        fail("flight start differs from the first read of a tone");
      if (ing_store_flight_start && ing_store_flight_tone != ing_store_rd_addr[GROUP_W+:TONE_W])
        fail("flight tone differs from the read");
      if (feq_canc_valid) begin
        slot_meta_t m;
        m = feq_canc_meta;
        if (m.abort) begin
          if (tone_beats == 0) fail("abort marker with no tone open");
          r.rec         = '0;
          r.rec.aborted = 1'b1;
          r.rec.sym_end = m.sym_end;
          r.ready       = cycle + 1;
          res_q.push_back(r);
          tone_beats <= 0;
        end
        if (m.has_beat) begin
          longint start;
          int     addr;
          if (adm_cycle_q.size() == 0) begin
            fail("slot with no admission");
          end else begin
            addr = adm_addr_q.pop_front();
            if (cycle - adm_cycle_q.pop_front() != LEAD) fail("slot not CANC_LEAD after admission");
            if (addr != int'({1'b0, m.tone, m.group}))
              fail("slot tone or group differs from its read");
          end
          if (int'(m.group) != tone_beats) begin
            fail($sformatf("slot group %0d with %0d beats of the tone seen", m.group, tone_beats));
          end
          if (m.group == '0 && lanes_busy > cycle) fail("tone arrived while the lanes were busy");
          start = (cycle > lanes_busy) ? cycle : lanes_busy;
          tone_z[int'(m.group)] <= feq_canc_beat;
          if (int'(m.group) == G - 1) begin
            lanes_busy <= start + LANE_RUN + 1;
            tone_beats <= 0;
            for (int g = 0; g < G; g++) begin
              r.rec          = '0;
              r.rec.has_beat = 1'b1;
              r.rec.sym_end  = m.sym_end && (g == G - 1);
              r.rec.tone     = m.tone;
              r.rec.group    = GROUP_W'(g);
              for (int k = 0; k < NUM_LANES; k++) begin
                if (k < NUM_LINES) begin
                  zsample_t z;
                  z             = (g == G - 1) ? feq_canc_beat[k] : tone_z[g][k];
                  r.rec.y[k].re = SAMPLE_W'(clamp(longint'(z.re), 16));
                  r.rec.y[k].im = SAMPLE_W'(clamp(longint'(z.im), 16));
                end else begin
                  r.rec.y[k] = 32'hDEAD_BEEF;
                end
              end
              r.ready = start + LANE_RUN + ROUND_LAT + longint'(g);
              res_q.push_back(r);
            end
          end else begin
            lanes_busy <= start + LANE_RUN;
            tone_beats <= int'(m.group) + 1;
          end
        end else if (m.sym_end && !m.abort) begin
          r.rec         = '0;
          r.rec.sym_end = 1'b1;
          r.ready       = cycle + 1;
          res_q.push_back(r);
        end
      end

      // results in order, one a cycle
      canc_res_valid <= 1'b0;
      if (res_q.size() != 0 && res_q[0].ready <= cycle) begin
        canc_res_valid <= 1'b1;
        canc_res       <= res_q[0].rec;
        if (res_q[0].rec.sym_end) ended <= ended + 1;
        void'(res_q.pop_front());
      end
    end
  end

  // ==========================================================================
  // Line controller stand-in
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      started          <= 0;
      lc_ing_sym_ready <= 1'b0;
    end else begin
      int started_next;
      started_next = started + int'(ing_lc_sym_start);
      started <= started_next;
      lc_ing_sym_ready <= (started_next == ended + int'(canc_res_valid && canc_res.sym_end))
                          && (int'($urandom_range(
          99
      )) < sym_ready_pct);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors          = 0;
    src_next        = 0;
    rcv_next        = 0;
    sym_next        = 0;
    got_symbols     = 0;
    got_malformed   = 0;
    exp_symbols     = 0;
    exp_malformed   = 0;
    max_latency     = 0;
    measure_latency = 1'b0;
    next_symbol     = 16 * 5;
    ref_reset();

    // taps with exponents 9 to 15, unity and two among them
    foreach (taps[i]) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        case ($urandom_range(
            5
        ))
          0:       taps[i][32*k+:32] = {4'd12, 14'd0, 14'd4096};
          1:       taps[i][32*k+:32] = {4'd13, 14'd0, 14'd4096};
          default: taps[i][32*k+:32] = {4'(9 + $urandom_range(6)), 28'($urandom())};
        endcase
      end
    end

    cfg_feq_en                = 1'b0;
    cfg_sync_log2             = 4'(SYNC_LOG2);
    store_ing_tone_count      = TONE_CNT_W'(6);
    store_ing_epoch           = '0;
    store_ing_pass_active     = 1'b0;
    store_ing_committed_below = '0;

    // reset, asserted by an edge so that the asynchronous branches run
    #0.5 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    if (s_axis_tready !== 1'b0 || m_axis_tvalid !== 1'b0) fail("stream handshake active in reset");
    @(negedge clk);
    rst_n          = 1'b1;

    // clean streams for latency, egress always ready
    src_valid_pct  = 100;
    snk_ready_pct  = 100;
    lanes_free_pct = 100;
    sym_ready_pct  = 100;
    commit_rate    = 0;
    src_mode       = 0;
    run_phase("latency_flood", 6, 12, 0, 1'b1, 8'd5, 1'b1, 3, 1'b1);
    src_mode = 1;
    run_phase("latency_paced", 3, 12, 0, 1'b1, 8'd5, 1'b1, 7, 1'b1);
    src_mode = 2;
    run_phase("latency_burst", 3, 12, 0, 1'b0, 8'd6, 1'b0, 0, 1'b1);
    src_mode = 0;

    // pass-through with random flow control
    src_valid_pct  = 60;
    snk_ready_pct  = 50;
    lanes_free_pct = 70;
    sym_ready_pct  = 80;
    commit_rate    = 50;
    run_phase("clean_bypass_feq", 12, 5, 0, 1'b0, 8'd255, 1'b1, 2, 1'b0);

    // framing errors
    src_valid_pct = 80;
    snk_ready_pct = 70;
    commit_rate   = 40;
    run_phase("framing_errors", 160, 6, 60, 1'b1, 8'd9, 1'b0, 0, 1'b0);

    // tone count change at a boundary, heavy backpressure
    snk_ready_pct = 20;
    run_phase("count_change_backpressure", 60, 3, 40, 1'b1, 8'd10, 1'b0, 0, 1'b0);

    // full-rate errors
    src_valid_pct  = 100;
    snk_ready_pct  = 100;
    lanes_free_pct = 100;
    sym_ready_pct  = 100;
    run_phase("errors_full_rate", 120, 4, 50, 1'b1, 8'd11, 1'b0, 0, 1'b0);

    // totals
    if (got_symbols != exp_symbols)
      fail($sformatf("%0d symbol starts, want %0d", got_symbols, exp_symbols));
    if (got_malformed != exp_malformed)
      fail($sformatf("%0d malformed, want %0d", got_malformed, exp_malformed));
    if (rcv_next != exp_q.size())
      fail($sformatf("%0d beats out, want %0d", rcv_next, exp_q.size()));

    if (errors == 0)
      $display(
          "PASS tb_front seed %0d: %0d beats, %0d symbols, %0d malformed",
          seed,
          exp_q.size(),
          exp_symbols,
          exp_malformed
      );
    else $fatal(1, "FAIL tb_front seed %0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
