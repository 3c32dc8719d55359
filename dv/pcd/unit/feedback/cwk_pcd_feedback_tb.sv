// ============================================================================
// cwk_pcd_feedback_tb.sv : feedback unit testbench
// ============================================================================

module tb;

  import cwk_pcd_pkg::*;
  import fb_ref_pkg::*;

  // ==========================================================================
  // Sizes and run settings
  // ==========================================================================
  localparam int G = NUM_BEATS;
  localparam int WATCHDOG = 40000;

  // latency budgets from a start to its done record, in cycles
  localparam int CHAIN_ALONE_B2B = 120;
  localparam int CHAIN_ALONE_PACED = 168;
  localparam int CHAIN_CONTENDED = 160;
  localparam int BLOCK_LATENCY = 320;
  localparam int AFTER_CHAIN = 70;

  typedef enum int {
    ORDER_IDENTITY,
    ORDER_REVERSE,
    ORDER_RANDOM,
    ORDER_WORST
  } order_mode_e;

  typedef enum int {
    GAP_B2B,
    GAP_PACED,
    GAP_RANDOM,
    GAP_LATE
  } gap_mode_e;

  typedef enum int {
    DATA_GRID,
    DATA_RANDOM,
    DATA_FULL,
    DATA_ZERO
  } data_mode_e;

  typedef enum int {
    COEF_RANDOM,
    COEF_SMALL,
    COEF_FULL,
    COEF_ZERO
  } coef_mode_e;

  typedef enum int {
    EFF_ALL,
    EFF_RANDOM,
    EFF_NONE,
    EFF_SINGLE
  } eff_mode_e;

  typedef struct {
    order_mode_e order;
    gap_mode_e   gaps;
    data_mode_e  data;
    coef_mode_e  coefs;
    eff_mode_e   eff;
    int          scale_b;
    int          code;
    int          linear_pct;
    int          abort_pct;
    int          tone_pool;
    int          idle_pct;
    int          ff_delay_max;
    bit          alone;
  } knobs_t;

  // ==========================================================================
  // Device
  // ==========================================================================
  logic                        clk;
  logic                        rst_n;
  logic                        ing_all_start_valid;
  tone_start_t                 ing_all_start;
  logic                        ing_fb_beat_valid;
  tone_beat_t                  ing_fb_beat;
  logic                        ing_all_abort_valid;
  tone_abort_t                 ing_all_abort;
  logic                        fb_store_rd_en;
  logic        [FB_ADDR_W-1:0] fb_store_rd_addr;
  logic                        store_fb_rd_valid;
  logic        [   DATA_W-1:0] store_fb_rd_data;
  logic                        fb_ing_ctx_release;
  logic                        fb_ff_done_valid;
  tone_done_t                  fb_ff_done;
  logic                        ff_fb_v_rd_en;
  logic        [   SLOT_W-1:0] ff_fb_v_rd_slot;
  logic        [   BEAT_W-1:0] ff_fb_v_rd_beat;
  vbeat_t                      fb_ff_v_rd_data;
  logic                        fb_reg_busy;

  cwk_pcd_feedback u_feedback (
      .clk                (clk),
      .rst_n              (rst_n),
      .ing_all_start_valid(ing_all_start_valid),
      .ing_all_start      (ing_all_start),
      .ing_fb_beat_valid  (ing_fb_beat_valid),
      .ing_fb_beat        (ing_fb_beat),
      .ing_all_abort_valid(ing_all_abort_valid),
      .ing_all_abort      (ing_all_abort),
      .fb_store_rd_en     (fb_store_rd_en),
      .fb_store_rd_addr   (fb_store_rd_addr),
      .store_fb_rd_valid  (store_fb_rd_valid),
      .store_fb_rd_data   (store_fb_rd_data),
      .fb_ing_ctx_release (fb_ing_ctx_release),
      .fb_ff_done_valid   (fb_ff_done_valid),
      .fb_ff_done         (fb_ff_done),
      .ff_fb_v_rd_en      (ff_fb_v_rd_en),
      .ff_fb_v_rd_slot    (ff_fb_v_rd_slot),
      .ff_fb_v_rd_beat    (ff_fb_v_rd_beat),
      .fb_ff_v_rd_data    (fb_ff_v_rd_data),
      .fb_reg_busy        (fb_reg_busy)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  typedef struct {
    int         tone;
    int         slot;
    line_set_t  effective;
    bit         linear;
    int         u_re[MAX_LINES];
    int         u_im[MAX_LINES];
    int         code[MAX_LINES];
    int         gap[G];
    int         abort_after;
    int         abort_delay;
    int         ff_delay;
    set_words_t words;
    vset_t      v;
    longint     start_cycle;
    longint     last_beat_cycle;
    longint     done_cycle;
    bit         done;
    bit         gaps_in_envelope;
  } tone_t;

  knobs_t            knobs;
  tone_t             tones               [int];
  word_t             ram                 [longint];
  int                done_q              [         $];
  int                ff_q                [         $];
  int                live                [         $];
  bit                slot_busy           [TONE_SLOTS];
  int                slot_owner          [TONE_SLOTS];
  logic        [2:0] rd_pipe_valid;
  word_t             rd_pipe_data        [         3];
  int                ff_req_id;

  string             test_name;
  int unsigned       seed;
  longint            cycle;
  longint            last_progress;
  int                errors;
  int                next_id;
  int                next_slot;
  int                ctx_taken;
  int                ctx_released;
  int                done_seen;
  int                v_check_id;
  int                v_check_beat;
  bit                v_check_valid;
  bit                tb_quiet;
  ref_stats_t        stats;

  // statistics
  longint            busy_cycles;
  longint            reads_total;
  int                aborted_total;
  int                v_beats_checked;
  int                latency_max;
  int                latency_alone_b2b;
  int                latency_alone_paced;
  int                latency_contended;
  int                budget_checks;
  int                full_tones;
  int                contexts_max;
  int                aborts_in_flight;
  bit                abort_positions     [         G];

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 40) begin
      $display("FAIL %s: too many errors", test_name);
      $finish;
    end
  endtask

  function automatic int draw(input int low, input int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return draw(0, 99) < percent;
  endfunction

  function automatic longint word_addr(input int tone, input int word);
    return longint'(tone) * FB_STRIDE + longint'(word);
  endfunction

  function automatic word_t random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // ==========================================================================
  // Stimulus of one tone
  // ==========================================================================
  function automatic int grid_part(input int bits);
    int half;
    half = 1 << bits;
    return (2 * draw(0, half - 1) + 1) * 64 - half * 64;
  endfunction

  function automatic int data_part(input int code, input bit real_part);
    int bits;
    case (knobs.data)
      DATA_ZERO:   return 0;
      DATA_FULL: begin
        case (draw(
            0, 2
        ))
          0: return 32767;
          1: return -32768;
          default: return -32767;
        endcase
      end
      DATA_RANDOM: return int'(signed'(16'($urandom)));
      default: begin
        if (code < 2) return grid_part(9);
        bits = real_part ? (code + 1) / 2 : code / 2;
        return grid_part(bits);
      end
    endcase
  endfunction

  function automatic logic [15:0] coef_part(input int scale_b);
    case (knobs.coefs)
      COEF_ZERO: return '0;
      COEF_FULL: return chance(50) ? 16'h7FFF : 16'h8000;
      COEF_SMALL: return 16'(draw(-2048 >> scale_b, 2048 >> scale_b));
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic void make_order(output int order[MAX_LINES]);
    int pick;
    int swap;
    for (int k = 0; k < MAX_LINES; k++) begin
      order[k] = k;
    end
    case (knobs.order)
      ORDER_REVERSE: begin
        for (int k = 0; k < NUM_LINES; k++) begin
          order[k] = NUM_LINES - 1 - k;
        end
      end
      ORDER_IDENTITY: ;
      default: begin
        for (int k = NUM_LINES - 1; k > 0; k--) begin
          pick        = draw(0, k);
          swap        = order[k];
          order[k]    = order[pick];
          order[pick] = swap;
        end
        // first row from the last group
        if (knobs.order == ORDER_WORST) begin
          pick = draw(NUM_LANES * (G - 1), NUM_LINES - 1);
          for (int k = 0; k < NUM_LINES; k++) begin
            if (order[k] == pick) begin
              order[k] = order[0];
              order[0] = pick;
            end
          end
        end
      end
    endcase
    // positions at or above L hold any line
    for (int k = NUM_LINES; k < MAX_LINES; k++) begin
      order[k] = draw(0, MAX_LINES - 1);
    end
  endfunction

  // A fresh coefficient set for a tone, with random bits wherever the
  // layout says a field is ignored
  task automatic write_set(input int tone);
    int    order   [MAX_LINES];
    int    scale_b;
    word_t header;
    word_t word;
    int    base;
    scale_b = (knobs.scale_b >= 0) ? knobs.scale_b : draw(0, 7);
    make_order(order);
    header = random_word();
    for (int k = 0; k < MAX_LINES; k++) begin
      header[LINE_W*k+:LINE_W] = LINE_W'(order[k]);
    end
    header[74:72] = 3'(scale_b);
    header[95:80] = 16'(tone);
    ram[word_addr(tone, 0)] = header;
    for (int row = 1; row < NUM_LINES; row++) begin
      base = row_base(row);
      for (int j = 0; j < fb_row_words(row); j++) begin
        word = random_word();
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (NUM_LANES * j + lane < row) begin
            word[32*lane+:16]    = coef_part(scale_b);
            word[32*lane+16+:16] = coef_part(scale_b);
          end
        end
        ram[word_addr(tone, base+j)] = word;
      end
    end
    for (int w = FB_WORDS; w < FB_STRIDE; w++) begin
      ram[word_addr(tone, w)] = random_word();
    end
  endtask

  function automatic bit tone_live(input int tone);
    foreach (live[n]) begin
      if (tones[live[n]].tone == tone) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic make_tone(input int id);
    tone_t t;
    int    line;
    int    tone;

    // tone number, with a new set unless that tone is in the unit
    tone = draw(0, knobs.tone_pool - 1);
    if (!tone_live(tone)) begin
      write_set(tone);
    end
    t.tone = tone;

    // effective set
    t.effective = '0;
    case (knobs.eff)
      EFF_ALL: t.effective = line_set_t'((1 << NUM_LINES) - 1);
      EFF_NONE: t.effective = '0;
      EFF_SINGLE: t.effective[draw(0, NUM_LINES-1)] = 1'b1;
      default: t.effective = line_set_t'($urandom) & line_set_t'((1 << NUM_LINES) - 1);
    endcase
    t.linear = chance(knobs.linear_pct);

    // codes and points
    for (int i = 0; i < MAX_LINES; i++) begin
      t.code[i] = (knobs.code >= 0) ? knobs.code : draw(0, 15);
    end
    if (knobs.code == -2) begin
      line = draw(0, 15);
      for (int i = 0; i < MAX_LINES; i++) begin
        t.code[i] = (line + i) % 16;
      end
    end
    for (int i = 0; i < MAX_LINES; i++) begin
      t.u_re[i] = data_part(t.code[i], 1'b1);
      t.u_im[i] = data_part(t.code[i], 1'b0);
    end

    // beat gaps, the gap of beat b counted from beat b-1
    t.gaps_in_envelope = 1'b1;
    t.gap[0] = 0;
    for (int b = 1; b < G; b++) begin
      case (knobs.gaps)
        GAP_B2B:   t.gap[b] = 1;
        GAP_PACED: t.gap[b] = (b == 2) ? 18 : 17;
        GAP_LATE:  t.gap[b] = draw(40, 150);
        default:   t.gap[b] = draw(1, 17);
      endcase
    end
    if (knobs.gaps == GAP_LATE) t.gaps_in_envelope = 1'b0;

    // abort after 1 to G-1 beats, some cycles after the last of them
    t.abort_after = 0;
    if (G > 1 && chance(knobs.abort_pct)) begin
      t.abort_after = draw(1, G - 1);
      t.abort_delay = draw(1, 12);
    end
    t.ff_delay        = draw(0, knobs.ff_delay_max);
    t.done            = 1'b0;
    t.start_cycle     = 0;
    t.last_beat_cycle = 0;
    t.done_cycle      = 0;
    tones[id]         = t;
  endtask

  // ==========================================================================
  // RAM behind the coefficient store
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pipe_valid <= '0;
    end else begin
      rd_pipe_valid <= {rd_pipe_valid[1:0], fb_store_rd_en === 1'b1};
      rd_pipe_data[0] <= ram.exists(
          longint'(fb_store_rd_addr)
      ) ? ram[longint'(fb_store_rd_addr)] : 'x;
      for (int n = 1; n < RAM_RD_LAT; n++) begin
        rd_pipe_data[n] <= rd_pipe_data[n-1];
      end
    end
  end

  always_comb begin
    store_fb_rd_valid = rd_pipe_valid[RAM_RD_LAT-1];
    store_fb_rd_data  = rd_pipe_valid[RAM_RD_LAT-1] ? rd_pipe_data[RAM_RD_LAT-1] : 'x;
  end

  // ==========================================================================
  // Monitor: reads, done records, releases, v buffer reads
  // ==========================================================================
  task automatic check_read();
    int tone;
    int word;
    if (fb_store_rd_en !== 1'b1) begin
      if (fb_store_rd_en !== 1'b0) fail("read enable unknown");
      return;
    end
    reads_total++;
    if ($isunknown(fb_store_rd_addr)) begin
      fail("read address unknown");
      return;
    end
    tone = int'(fb_store_rd_addr) / FB_STRIDE;
    word = int'(fb_store_rd_addr) % FB_STRIDE;
    if (word >= FB_WORDS) begin
      fail($sformatf("read of tone %0d word %0d beyond the set", tone, word));
    end
    if (!tone_live(tone)) begin
      fail($sformatf("read of tone %0d word %0d, which is in no context", tone, word));
    end
  endtask

  task automatic check_done();
    int    id;
    tone_t t;
    int    latency;
    if (fb_ff_done_valid !== 1'b1) begin
      if (fb_ff_done_valid !== 1'b0) fail("done valid unknown");
      return;
    end
    if (done_q.size() == 0) begin
      fail("done record with no tone in the unit");
      return;
    end
    id = done_q.pop_front();
    t  = tones[id];
    done_seen++;
    if (int'(fb_ff_done.slot) != t.slot || int'(fb_ff_done.tone) != t.tone) begin
      fail($sformatf(
           "done slot %0d tone %0d, expected slot %0d tone %0d",
           fb_ff_done.slot,
           fb_ff_done.tone,
           t.slot,
           t.tone
           ));
    end
    if (t.abort_after != 0) begin
      if (fb_ff_done.aborted !== 1'b1 || int'(fb_ff_done.beats) != t.abort_after) begin
        fail($sformatf(
             "done of aborted tone %0d: aborted %0b beats %0d, expected 1 and %0d",
             t.tone,
             fb_ff_done.aborted,
             fb_ff_done.beats,
             t.abort_after
             ));
      end
      aborted_total++;
      slot_busy[t.slot] = 1'b0;
    end else begin
      if (fb_ff_done.aborted !== 1'b0 || int'(fb_ff_done.beats) != G) begin
        fail($sformatf(
             "done of tone %0d: aborted %0b beats %0d, expected 0 and %0d",
             t.tone,
             fb_ff_done.aborted,
             fb_ff_done.beats,
             G
             ));
      end
      if (fb_ff_done.effective !== t.effective) begin
        fail(
            $sformatf(
            "done of tone %0d: effective %h, expected %h", t.tone, fb_ff_done.effective, t.effective
            ));
      end
      if (int'(fb_ff_done.tag) != header_tag(
              t.words[0]
          ) || int'(fb_ff_done.scale_p) != header_scale_p(
              t.words[0]
          )) begin
        fail($sformatf(
             "done of tone %0d: tag %0d scale_p %0d, expected %0d and %0d",
             t.tone,
             fb_ff_done.tag,
             fb_ff_done.scale_p,
             header_tag(
                 t.words[0]
             ),
             header_scale_p(
                 t.words[0]
             )
             ));
      end
      latency = int'(cycle - t.start_cycle);
      if (t.gaps_in_envelope && latency > latency_max) latency_max = latency;
      if (t.gaps_in_envelope && latency > BLOCK_LATENCY - AFTER_CHAIN) begin
        fail($sformatf(
             "tone %0d done %0d cycles after its start, beyond %0d",
             t.tone,
             latency,
             BLOCK_LATENCY - AFTER_CHAIN
             ));
      end
      ff_q.push_back(id);
      if (t.effective == line_set_t'((1 << NUM_LINES) - 1)) full_tones++;
    end
    tones[id].done       = 1'b1;
    tones[id].done_cycle = cycle;
    foreach (live[n]) begin
      if (live[n] == id) begin
        live.delete(n);
        break;
      end
    end
  endtask

  // Codes whose rows the design wrapped or saturated with the expected v
  logic [15:0] wrap_re_up_seen = '0;
  logic [15:0] wrap_re_down_seen = '0;
  logic [15:0] wrap_im_up_seen = '0;
  logic [15:0] wrap_im_down_seen = '0;
  logic        linear_sat_seen = 1'b0;

  cwk_pcd_fb_cover u_fb_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .wrap_re_up  (wrap_re_up_seen),
    .wrap_re_down(wrap_re_down_seen),
    .wrap_im_up  (wrap_im_up_seen),
    .wrap_im_down(wrap_im_down_seen),
    .linear_sat  (linear_sat_seen)
  );

  function automatic void take_cover(input tone_t t, input int line);
    int code;
    code = t.code[line];
    if (!t.effective[line]) return;
    if (t.v.saturated[line]) linear_sat_seen = 1'b1;
    if (t.v.wrap_re[line] > 0) wrap_re_up_seen[code] = 1'b1;
    if (t.v.wrap_re[line] < 0) wrap_re_down_seen[code] = 1'b1;
    if (t.v.wrap_im[line] > 0) wrap_im_up_seen[code] = 1'b1;
    if (t.v.wrap_im[line] < 0) wrap_im_down_seen[code] = 1'b1;
  endfunction

  task automatic check_v();
    tone_t    t;
    vsample_t got;
    int       line;
    longint   want_re;
    longint   want_im;
    if (!v_check_valid) return;
    t = tones[v_check_id];
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      line = NUM_LANES * v_check_beat + lane;
      if (line >= NUM_LINES) continue;
      got     = fb_ff_v_rd_data[lane];
      want_re = t.v.re[line];
      want_im = t.v.im[line];
      if ($isunknown(got) || longint'(got.re) != want_re || longint'(got.im) != want_im) begin
        fail($sformatf(
             "tone %0d slot %0d line %0d (code %0d, %s, %s): v %0d %0d, expected %0d %0d",
             t.tone,
             t.slot,
             line,
             t.code[line],
             t.effective[line] ? "effective" : "not effective",
             t.linear ? "linear" : "modulo",
             longint'(got.re),
             longint'(got.im),
             want_re,
             want_im
             ));
      end else begin
        take_cover(t, line);
      end
    end
    v_beats_checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1 && !tb_quiet) begin
      check_read();
      check_done();
      check_v();
      if (fb_reg_busy === 1'b1) busy_cycles++;
      if (fb_ing_ctx_release === 1'b1) begin
        ctx_released++;
        if (ctx_released > ctx_taken) fail("context released with none taken");
      end else if (fb_ing_ctx_release !== 1'b0) begin
        fail("context release unknown");
      end
      if (fb_ff_done_valid === 1'b1 || fb_ing_ctx_release === 1'b1) last_progress = cycle;
      if (ctx_taken - ctx_released > contexts_max) contexts_max = ctx_taken - ctx_released;
    end
    v_check_valid <= ff_fb_v_rd_en;
    v_check_id    <= ff_req_id;
    v_check_beat  <= int'(ff_fb_v_rd_beat);
    cycle         <= cycle + 1;
    if (cycle - last_progress > longint'(WATCHDOG)) begin
      $display("FAIL %s: watchdog, no done record or release for %0d cycles", test_name, WATCHDOG);
      $finish;
    end
  end

  // ==========================================================================
  // Ingress and feedforward sides
  // ==========================================================================
  task automatic idle_inputs();
    ing_all_start_valid = 1'b0;
    ing_fb_beat_valid = 1'b0;
    ing_all_abort_valid = 1'b0;
    ing_all_start = tone_start_t'({$urandom, $urandom});
    ing_fb_beat = tone_beat_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    ing_all_abort = tone_abort_t'($urandom);
  endtask

  function automatic tone_beat_t beat_of(input int id, input int beat);
    tone_beat_t record;
    int         line;
    record.slot = SLOT_W'(tones[id].slot);
    record.beat = BEAT_W'(beat);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      line = NUM_LANES * beat + lane;
      record.data[lane].re = SAMPLE_W'(tones[id].u_re[line]);
      record.data[lane].im = SAMPLE_W'(tones[id].u_im[line]);
      record.codes[lane] = CODE_W'(tones[id].code[line]);
    end
    return record;
  endfunction

  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send_tone(input int id);
    tone_start_t start;
    int          beats;

    // admission: a context and the next slot free
    while (ctx_taken - ctx_released >= FB_CONTEXTS || slot_busy[next_slot]) begin
      @(negedge clk);
      idle_inputs();
    end
    if (knobs.alone) begin
      while (live.size() != 0 || ff_q.size() != 0 || ctx_taken != ctx_released) begin
        @(negedge clk);
        idle_inputs();
      end
      cycles(4);
    end
    tones[id].slot        = next_slot;
    slot_busy[next_slot]  = 1'b1;
    slot_owner[next_slot] = id;
    next_slot             = (next_slot + 1) % TONE_SLOTS;
    tones[id].words[0]    = ram[word_addr(tones[id].tone, 0)];
    for (int w = 1; w < FB_STRIDE; w++) begin
      tones[id].words[w] = ram[word_addr(tones[id].tone, w)];
    end
    tone_v(tones[id].words, tones[id].u_re, tones[id].u_im, tones[id].code, tones[id].effective,
           tones[id].linear, tones[id].v, stats);

    // first beat with the start
    start.slot      = SLOT_W'(tones[id].slot);
    start.tone      = TONE_W'(tones[id].tone);
    start.effective = tones[id].effective;
    start.linear    = tones[id].linear;
    @(negedge clk);
    idle_inputs();
    ing_all_start_valid = 1'b1;
    ing_all_start       = start;
    ing_fb_beat_valid   = 1'b1;
    ing_fb_beat         = beat_of(id, 0);
    ctx_taken++;
    tones[id].start_cycle = cycle;
    live.push_back(id);
    done_q.push_back(id);

    // later beats
    beats = (tones[id].abort_after != 0) ? tones[id].abort_after : G;
    for (int b = 1; b < beats; b++) begin
      repeat (tones[id].gap[b]) begin
        @(negedge clk);
        idle_inputs();
      end
      ing_fb_beat_valid = 1'b1;
      ing_fb_beat       = beat_of(id, b);
    end
    tones[id].last_beat_cycle = cycle;

    // abort with reads of the tone still in flight
    if (tones[id].abort_after != 0) begin
      repeat (tones[id].abort_delay) begin
        @(negedge clk);
        idle_inputs();
      end
      ing_all_abort_valid = 1'b1;
      ing_all_abort.slot  = SLOT_W'(tones[id].slot);
      ing_all_abort.beats = BEAT_CNT_W'(tones[id].abort_after);
      if (rd_pipe_valid != '0) aborts_in_flight++;
      abort_positions[tones[id].abort_after] = 1'b1;
    end
  endtask

  // The feedforward reads the v of every tone in done order, beats in any
  // order and some twice, then frees the slot.
  task automatic feedforward_side();
    int id;
    int order[G];
    int pick;
    int swap;
    forever begin
      @(negedge clk);
      ff_fb_v_rd_en   = 1'b0;
      ff_fb_v_rd_slot = SLOT_W'($urandom);
      ff_fb_v_rd_beat = BEAT_W'($urandom);
      if (ff_q.size() == 0) continue;
      id = ff_q.pop_front();
      repeat (tones[id].ff_delay) @(negedge clk);
      for (int b = 0; b < G; b++) order[b] = b;
      for (int b = G - 1; b > 0; b--) begin
        pick        = draw(0, b);
        swap        = order[b];
        order[b]    = order[pick];
        order[pick] = swap;
      end
      for (int b = 0; b < G + 1; b++) begin
        ff_fb_v_rd_en   = 1'b1;
        ff_fb_v_rd_slot = SLOT_W'(tones[id].slot);
        ff_fb_v_rd_beat = BEAT_W'((b < G) ? order[b] : draw(0, G - 1));
        ff_req_id       = id;
        @(negedge clk);
        ff_fb_v_rd_en = 1'b0;
        if (chance(30)) @(negedge clk);
      end
      @(negedge clk);
      ff_fb_v_rd_en = 1'b0;
      slot_busy[tones[id].slot] = 1'b0;
    end
  endtask

  // ==========================================================================
  // Handshake assertions
  // ==========================================================================
  property p_start_with_first_beat;
    @(posedge clk) disable iff (!rst_n)
    ing_all_start_valid |-> ing_fb_beat_valid && ing_fb_beat.beat == '0
                            && ing_fb_beat.slot == ing_all_start.slot;
  endproperty

  property p_no_start_with_abort;
    @(posedge clk) disable iff (!rst_n) !(ing_all_start_valid && ing_all_abort_valid);
  endproperty

  property p_read_latency;
    @(posedge clk) disable iff (!rst_n) fb_store_rd_en |-> ##RAM_RD_LAT store_fb_rd_valid;
  endproperty

  property p_read_known;
    @(posedge clk) disable iff (!rst_n) fb_store_rd_en |-> !$isunknown(
        fb_store_rd_addr
    );
  endproperty

  property p_read_in_set;
    @(posedge clk) disable iff (!rst_n)
    fb_store_rd_en |-> (int'(fb_store_rd_addr) % FB_STRIDE) < FB_WORDS;
  endproperty

  property p_done_known;
    @(posedge clk) disable iff (!rst_n) fb_ff_done_valid |-> !$isunknown(
        fb_ff_done
    );
  endproperty

  property p_v_read_known;
    @(posedge clk) disable iff (!rst_n) ff_fb_v_rd_en |=> !$isunknown(
        fb_ff_v_rd_data[0]
    );
  endproperty

  property p_controls_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {fb_store_rd_en, fb_ff_done_valid, fb_ing_ctx_release, fb_reg_busy}
    );
  endproperty

  a_start_with_first_beat :
  assert property (p_start_with_first_beat)
  else fail("start without its first beat");
  a_no_start_with_abort :
  assert property (p_no_start_with_abort)
  else fail("start and abort in one cycle");
  a_read_latency :
  assert property (p_read_latency)
  else fail("read data not back after the RAM latency");
  a_read_known :
  assert property (p_read_known)
  else fail("read address unknown");
  a_read_in_set :
  assert property (p_read_in_set)
  else fail("read beyond the words of a set");
  a_done_known :
  assert property (p_done_known)
  else fail("done record unknown");
  a_v_read_known :
  assert property (p_v_read_known)
  else fail("v read data unknown");
  a_controls_known :
  assert property (p_controls_known)
  else fail("control output unknown");

  // ==========================================================================
  // Runs
  // ==========================================================================
  function automatic knobs_t default_knobs();
    knobs_t k;
    k.order        = ORDER_RANDOM;
    k.gaps         = GAP_B2B;
    k.data         = DATA_GRID;
    k.coefs        = COEF_RANDOM;
    k.eff          = EFF_ALL;
    k.scale_b      = -1;
    k.code         = -1;
    k.linear_pct   = 0;
    k.abort_pct    = 0;
    k.tone_pool    = MAX_TONES;
    k.idle_pct     = 0;
    k.ff_delay_max = 0;
    k.alone        = 1'b0;
    return k;
  endfunction

  task automatic wait_drained();
    int limit;
    limit = 0;
    while ((live.size() != 0 || ff_q.size() != 0 || ctx_taken != ctx_released
            || slot_busy.sum() with (int'(item)) != 0) && limit < WATCHDOG) begin
      @(negedge clk);
      idle_inputs();
      limit++;
    end
    if (limit >= WATCHDOG) begin
      fail($sformatf(
           "not drained: %0d tones in the unit, %0d contexts held",
           live.size(),
           ctx_taken - ctx_released
           ));
    end
    cycles(8);
  endtask

  task automatic run_tones(input int count);
    int id;
    for (int n = 0; n < count; n++) begin
      id = next_id++;
      make_tone(id);
      while (chance(
          knobs.idle_pct
      )) begin
        @(negedge clk);
        idle_inputs();
      end
      send_tone(id);
    end
    wait_drained();
  endtask

  // Chain time of tones alone, of a pair and of a paced tone
  task automatic measure_chain();
    int id;
    int latency;
    knobs       = default_knobs();
    knobs.alone = 1'b1;
    for (int order = ORDER_IDENTITY; order <= ORDER_WORST; order++) begin
      knobs.order = order_mode_e'(order);
      for (int rep = 0; rep < 4; rep++) begin
        id = next_id++;
        make_tone(id);
        send_tone(id);
        wait_drained();
        latency = int'(tones[id].done_cycle - tones[id].start_cycle);
        if (latency > latency_alone_b2b) latency_alone_b2b = latency;
      end
    end

    knobs.order = ORDER_WORST;
    knobs.gaps  = GAP_PACED;
    for (int rep = 0; rep < 4; rep++) begin
      id = next_id++;
      make_tone(id);
      send_tone(id);
      wait_drained();
      latency = int'(tones[id].done_cycle - tones[id].start_cycle);
      if (latency > latency_alone_paced) latency_alone_paced = latency;
    end

    // two tones back to back, the second one contending
    knobs.gaps = GAP_B2B;
    for (int rep = 0; rep < 4; rep++) begin
      knobs.alone = 1'b1;
      id          = next_id++;
      make_tone(id);
      send_tone(id);
      knobs.alone = 1'b0;
      id          = next_id++;
      make_tone(id);
      send_tone(id);
      wait_drained();
      latency = int'(tones[id].done_cycle - tones[id].start_cycle);
      if (latency > latency_contended) latency_contended = latency;
    end

    $display(
        "chain: alone back to back %0d cycles (budget %0d), alone paced %0d (budget %0d), contended %0d (budget %0d)",
        latency_alone_b2b, CHAIN_ALONE_B2B, latency_alone_paced, CHAIN_ALONE_PACED,
        latency_contended, CHAIN_CONTENDED);
    if (latency_alone_b2b > CHAIN_ALONE_B2B) fail("chain of a tone alone beyond its budget");
    if (latency_alone_paced > CHAIN_ALONE_PACED) fail("chain of a paced tone beyond its budget");
    if (latency_contended > CHAIN_CONTENDED) fail("chain of a contended tone beyond its budget");
    budget_checks += 3;
  endtask

  task automatic reset_device(input int low_cycles);
    tb_quiet = 1'b1;
    rst_n    = 1'b0;
    idle_inputs();
    ff_fb_v_rd_en = 1'b0;
    repeat (low_cycles) begin
      @(negedge clk);
      if (fb_store_rd_en !== 1'b0 || fb_ff_done_valid !== 1'b0 || fb_ing_ctx_release !== 1'b0) begin
        fail("output valid during reset");
      end
    end
    live.delete();
    done_q.delete();
    ff_q.delete();
    foreach (slot_busy[n]) slot_busy[n] = 1'b0;
    ctx_taken    = 0;
    ctx_released = 0;
    next_slot    = 0;
    @(negedge clk);
    rst_n    = 1'b1;
    tb_quiet = 1'b0;
    last_progress = cycle;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic run_test();
    int tone_count;
    tone_count = (NUM_LINES > 4) ? 120 : 300;
    knobs      = default_knobs();
    case (test_name)
      "identity": begin
        knobs.order = ORDER_IDENTITY;
        run_tones(tone_count);
      end
      "reverse": begin
        knobs.order = ORDER_REVERSE;
        run_tones(tone_count);
      end
      "random_order": begin
        knobs.gaps = GAP_RANDOM;
        knobs.idle_pct = 20;
        run_tones(tone_count);
      end
      "worst_order": begin
        knobs.order = ORDER_WORST;
        run_tones(tone_count / 2);
        knobs.gaps = GAP_PACED;
        run_tones(tone_count / 2);
      end
      "contexts": begin
        // slots held by a slow feedforward, then free running
        knobs.ff_delay_max = 150;
        run_tones(tone_count / 2);
        knobs.ff_delay_max = 0;
        knobs.tone_pool    = 4;
        run_tones(tone_count / 2);
        if (contexts_max != FB_CONTEXTS) begin
          fail($sformatf("stimulus held at most %0d contexts", contexts_max));
        end
      end
      "paced": begin
        knobs.gaps = GAP_PACED;
        run_tones(tone_count / 2);
        knobs.gaps = GAP_RANDOM;
        run_tones(tone_count / 2);
      end
      "late": begin
        knobs.gaps  = GAP_LATE;
        knobs.order = ORDER_WORST;
        run_tones(tone_count / 4);
      end
      "codes": begin
        knobs.code = -2;
        knobs.scale_b = 0;
        run_tones(tone_count * 2);
        knobs.scale_b = -1;
        run_tones(tone_count);
        for (int code = 2; code < 16; code++) begin
          if (stats.wrapped_re[code] == 0 || stats.wrapped_im[code] == 0) begin
            fail($sformatf(
                 "stimulus wrapped no part of code %0d (%0d real, %0d imaginary)",
                 code,
                 stats.wrapped_re[code],
                 stats.wrapped_im[code]
                 ));
          end
        end
      end
      "linear": begin
        knobs.linear_pct = 100;
        run_tones(tone_count / 2);
        knobs.linear_pct = 50;
        knobs.code = -2;
        knobs.data = DATA_FULL;
        run_tones(tone_count / 2);
        knobs.code = 0;
        knobs.linear_pct = 0;
        run_tones(tone_count / 4);
        knobs.code = 1;
        run_tones(tone_count / 4);
        if (stats.saturated == 0) fail("stimulus saturated no linear row");
      end
      "effective": begin
        knobs.eff = EFF_RANDOM;
        run_tones(tone_count);
        knobs.eff = EFF_NONE;
        run_tones(8);
        knobs.eff = EFF_SINGLE;
        run_tones(16);
        knobs.eff = EFF_RANDOM;
        knobs.linear_pct = 50;
        run_tones(tone_count / 2);
      end
      "fullscale": begin
        knobs.data  = DATA_FULL;
        knobs.coefs = COEF_FULL;
        knobs.code  = -2;
        run_tones(tone_count / 2);
        knobs.data = DATA_RANDOM;
        run_tones(tone_count / 2);
        knobs.linear_pct = 100;
        knobs.data = DATA_FULL;
        run_tones(tone_count / 4);
      end
      "zero": begin
        knobs.data  = DATA_ZERO;
        knobs.coefs = COEF_ZERO;
        run_tones(tone_count / 4);
        knobs.coefs = COEF_RANDOM;
        run_tones(tone_count / 4);
        knobs.data  = DATA_GRID;
        knobs.coefs = COEF_ZERO;
        run_tones(tone_count / 4);
      end
      "scales": begin
        knobs.coefs = COEF_SMALL;
        for (int scale = 0; scale < 8; scale++) begin
          knobs.scale_b = scale;
          knobs.coefs   = (scale % 2 == 0) ? COEF_RANDOM : COEF_SMALL;
          run_tones(tone_count / 8);
        end
      end
      "abort": begin
        knobs.abort_pct = 40;
        knobs.gaps = GAP_RANDOM;
        run_tones(tone_count);
        knobs.abort_pct = 60;
        knobs.gaps = GAP_B2B;
        knobs.tone_pool = 3;
        run_tones(tone_count);
        $display("aborts with feedback RAM reads in flight: %0d", aborts_in_flight);
        for (int beats = 1; beats < G; beats++) begin
          if (!abort_positions[beats]) fail($sformatf("no abort after %0d beats", beats));
        end
        if (G > 1 && aborts_in_flight == 0) fail("no abort with reads in flight");
      end
      "reuse": begin
        knobs.tone_pool = 2;
        knobs.ff_delay_max = 40;
        run_tones(tone_count);
        knobs.tone_pool = 1;
        knobs.ff_delay_max = 0;
        run_tones(tone_count / 2);
      end
      "timing": begin
        measure_chain();
      end
      "reset": begin
        knobs.abort_pct = 20;
        knobs.gaps = GAP_RANDOM;
        for (int rep = 0; rep < 4; rep++) begin
          fork
            run_tones(1000);
            cycles(draw(20, 600));
          join_any
          disable fork;
          reset_device(draw(1, 5));
          fork
            feedforward_side();
          join_none
          run_tones(20);
        end
      end
      "random": begin
        for (int phase = 0; phase < 12; phase++) begin
          knobs.order        = order_mode_e'(draw(0, 3));
          knobs.gaps         = gap_mode_e'(draw(0, 2));
          knobs.data         = data_mode_e'(draw(0, 2));
          knobs.eff          = chance(50) ? EFF_ALL : EFF_RANDOM;
          knobs.linear_pct   = draw(0, 30);
          knobs.abort_pct    = draw(0, 30);
          knobs.tone_pool    = chance(30) ? 3 : MAX_TONES;
          knobs.idle_pct     = draw(0, 30);
          knobs.ff_delay_max = draw(0, 60);
          run_tones(tone_count / 4);
        end
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_order";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors        = 0;
    cycle         = 0;
    last_progress = 0;
    next_id       = 0;
    tb_quiet      = 1'b1;
    v_check_valid = 1'b0;
    for (int code = 0; code < 16; code++) begin
      stats.wrapped_re[code] = 0;
      stats.wrapped_im[code] = 0;
    end
    stats.saturated     = 0;
    stats.rows          = 0;
    ctx_taken           = 0;
    ctx_released        = 0;
    done_seen           = 0;
    busy_cycles         = 0;
    reads_total         = 0;
    aborted_total       = 0;
    v_beats_checked     = 0;
    latency_max         = 0;
    latency_alone_b2b   = 0;
    latency_alone_paced = 0;
    latency_contended   = 0;
    budget_checks       = 0;
    full_tones          = 0;
    contexts_max        = 0;
    aborts_in_flight    = 0;
    foreach (abort_positions[n]) abort_positions[n] = 1'b0;
    ff_fb_v_rd_en = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    cycles(3);
    reset_device(4);
    fork
      feedforward_side();
    join_none
    run_test();
    cycles(20);
    if (done_seen != next_id && test_name != "reset") begin
      fail($sformatf("%0d done records for %0d tones", done_seen, next_id));
    end
    $display("tones %0d, aborted %0d, v beats checked %0d, rows %0d, reads %0d, busy %0d", next_id,
             aborted_total, v_beats_checked, stats.rows, reads_total, busy_cycles);
    $display("largest start-to-done latency within the source envelope: %0d cycles", latency_max);
    if (v_beats_checked == 0 && test_name != "reset") fail("no v checked");

    // every word of a fully effective tone passes the lanes
    $display("lane cycles %0d for %0d fully effective tones of %0d words", busy_cycles, full_tones,
             FB_B_WORDS);
    if (test_name != "reset" && busy_cycles < longint'(full_tones) * FB_B_WORDS) begin
      fail("fewer lane cycles than words of the fully effective tones");
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
