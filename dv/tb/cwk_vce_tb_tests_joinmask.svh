// ============================================================================
// cwk_vce_tb_tests_joinmask.svh : joiners outside the mask, tone count in a batch
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
localparam int MASK_TONES = 4;
localparam int MASK_COUNT_TONES = 8;
localparam int MASK_COUNT_LOW = 4;
localparam real MASK_FEXT_MIN_DB = -44.0;
localparam real MASK_FEXT_MAX_DB = -38.0;
localparam real MASK_NOISE_DB = -70.0;
localparam int MASK_OLD_PART = 8000;
localparam int MASK_SYNC_LIMIT = 64;
localparam int MASK_PARTIAL_SYNCS = 7;
localparam int MASK_LATE_SYNCS = 5;
localparam int MASK_COUNT_SYNCS = 7;
localparam logic [31:0] MASK_COUNT_GATE = 32'h0000_04FF;
localparam int MASK_REPORTS = 8;

// An entry must leave at most a tenth of its coupling's power. On this
// channel an estimate of one whole Walsh period leaves about 30 dB on the
// mean and 19 dB at worst, set by the second-order crosstalk that zero
// forcing includes, while a partial sum or a word from before the batch
// leaves 0 dB or more.
localparam real MASK_CANCEL_DB = 10.0;

localparam int unsigned MASK_FIRST = NUM_LINES - 2;
localparam int unsigned MASK_SECOND = NUM_LINES - 1;
localparam line_set_t MASK_FIRST_BIT = line_set_t'(1 << MASK_FIRST);
localparam line_set_t MASK_SECOND_BIT = line_set_t'(1 << MASK_SECOND);
localparam line_set_t MASK_PAIR = MASK_FIRST_BIT | MASK_SECOND_BIT;

typedef struct {
  int  zero;
  int  estimates;
  int  bad;
  real worst_db;
  real low_mean_db;
  real high_mean_db;
} mask_judgement_t;

// ----------------------------------------------------------------------------
// Set-up and symbols
// ----------------------------------------------------------------------------
// One symbol of channel samples with the line-valid mask given
task automatic mask_symbol(input int unsigned symbol, input int unsigned tones,
                           input line_set_t valid);
  /*verilator no_inline_task*/
  in_beat_t                 beat;
  bit          [DATA_W-1:0] data;
  bit                       sync;
  int unsigned              total;
  sync  = is_sync(symbol);
  total = tones * NUM_BEATS;
  for (int unsigned n = 0; n < total; n++) begin
    void'(cwk_chan_beat(
        int'(symbol),
        int'(n / NUM_BEATS),
        int'(n % NUM_BEATS),
        int'(sync),
        int'((symbol >> sync_log2) & 15),
        data
    ));
    beat.data = data;
    beat.user = pack_user(symbol, sync, valid & ALL_LINES, n / NUM_BEATS, n % NUM_BEATS);
    beat.last = n == total - 1;
    tb.u_src.push(beat);
  end
endtask

task automatic mask_data(input int unsigned tones, input line_set_t valid = ALL_LINES);
  /*verilator no_inline_task*/
  mask_symbol(data_symbol(), tones, valid);
  wait_traffic();
endtask

// Taps from the direct paths, zero-forcing coefficients between the lines
// of service, and words of up to MASK_OLD_PART a part, as after reset or an
// earlier use of the lines, in the rows and columns of old
task automatic mask_bring_up(input int unsigned channel_seed, input int unsigned tones,
                             input line_set_t service, input line_set_t old);
  /*verilator no_inline_task*/
  logic        [DATA_W-1:0] word;
  int unsigned              row;
  int unsigned              column;

  cwk_model_set_join_built(1);
  chan_tones = tones;
  set_sync_log2(4);
  next_symbol = 17;
  set_tone_count(tones);
  cwk_chan_init(int'(channel_seed), NUM_LINES, int'(tones), MASK_FEXT_MIN_DB, MASK_FEXT_MAX_DB,
                MASK_NOISE_DB, CHAN_AMPLITUDE);
  cwk_chan_set_direct_taps(1);
  cwk_chan_set_pilot(int'(pilot_seed), int'(pilot_shift), int'(sync_log2));

  for (int unsigned t = 0; t < tones; t++) begin
    for (int unsigned b = 0; b < NUM_BEATS; b++) begin
      word = chan_tap_word(t, b);
      tb.u_tap_ram.poke(t * 4 + b, word);
      cwk_model_ram_write(MODEL_RAM_TAP, int'(t * 4 + b), word);
    end
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      word = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        pair_of_slot(w, k, row, column);
        if (row >= NUM_LINES || column >= NUM_LINES) continue;
        if (old[row] || old[column]) begin
          word[32*k+:16]    = 16'(rng_range(rng, -MASK_OLD_PART, MASK_OLD_PART));
          word[32*k+16+:16] = 16'(rng_range(rng, -MASK_OLD_PART, MASK_OLD_PART));
        end else begin
          word[32*k+:32] = 32'(cwk_chan_ideal_coef(int'(row), int'(column), int'(t), 0));
        end
      end
      tb.u_coef_ram.poke(t * COEF_STRIDE + w, word);
      cwk_model_ram_write(MODEL_RAM_COEF, int'(t * COEF_STRIDE + w), word);
    end
  end

  set_feq(1'b1);
  line_cmd(CMD_REJOIN, service);
  mask_data(tones);
endtask

// A sync symbol, its pass, and the data symbol behind it
task automatic mask_sync(input int unsigned tones, input line_set_t valid);
  /*verilator no_inline_task*/
  mask_symbol(sync_symbol(), tones, valid);
  wait_traffic();
  wait_pass_done(RULES_PASS_BOUND);
  mask_data(tones, valid);
endtask

// Sync symbols until LINE_STATE shows every line of joiners ACTIVE. Each
// read is checked against the model.
task automatic mask_until_active(input int unsigned tones, input line_set_t valid,
                                 input line_set_t joiners, output int syncs);
  /*verilator no_inline_task*/
  logic [31:0] value;
  syncs = 0;
  do begin
    mask_sync(tones, valid);
    syncs++;
    reg_read(REG_LINE_STATE, value);
  end while (!lines_in_state(value, joiners, LINE_ACTIVE) && syncs < MASK_SYNC_LIMIT);
  if (!lines_in_state(value, joiners, LINE_ACTIVE)) begin
    fail($sformatf("lines 0x%04h not ACTIVE after %0d sync symbols", joiners, syncs));
  end
endtask

// ----------------------------------------------------------------------------
// Coefficient RAM against the channel
// ----------------------------------------------------------------------------
// Every entry of the rows and columns of lines, read from the RAM, against
// the channel's zero-forcing coefficient. An entry is zero, an estimate
// that cancels its coupling by MASK_CANCEL_DB or more, or bad. A zero entry
// is bad too where estimates are required.
task automatic mask_judge(input string name, input line_set_t lines, input int unsigned tones,
                          input bit estimates_only, output mask_judgement_t result);
  /*verilator no_inline_task*/
  logic        [DATA_W-1:0] word;
  logic        [      31:0] ideal;
  int unsigned              row;
  int unsigned              column;
  int                       seen_re;
  int                       seen_im;
  int                       ideal_re;
  int                       ideal_im;
  real                      ratio;
  real                      level_db;
  real                      low_sum;
  real                      high_sum;
  int                       low_count;
  int                       high_count;
  bit                       zero;
  string                    what;

  what            = estimates_only ? "no estimate" : "neither zero nor an estimate";
  result          = '{default: 0};
  result.worst_db = -400.0;
  low_sum         = 0.0;
  high_sum        = 0.0;
  low_count       = 0;
  high_count      = 0;
  for (int unsigned t = 0; t < tones; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      word = tb.u_coef_ram.peek(t * COEF_STRIDE + w);
      for (int k = 0; k < NUM_LANES; k++) begin
        pair_of_slot(w, k, row, column);
        if (row >= NUM_LINES || column >= NUM_LINES || !(lines[row] || lines[column])) continue;
        ideal    = 32'(cwk_chan_ideal_coef(int'(row), int'(column), int'(t), 0));
        seen_re  = int'($signed(word[32*k+:16]));
        seen_im  = int'($signed(word[32*k+16+:16]));
        ideal_re = int'($signed(ideal[15:0]));
        ideal_im = int'($signed(ideal[31:16]));
        zero     = seen_re == 0 && seen_im == 0;
        ratio    = (real'(seen_re - ideal_re) ** 2 + real'(seen_im - ideal_im) ** 2) /
            (real'(ideal_re) ** 2 + real'(ideal_im) ** 2);
        level_db = 10.0 * $log10(ratio);
        if (t < tones / 2) begin
          low_sum += ratio;
          low_count++;
        end else begin
          high_sum += ratio;
          high_count++;
        end
        if (zero && !estimates_only) begin
          result.zero++;
        end else if (!zero && level_db <= -MASK_CANCEL_DB) begin
          result.estimates++;
          if (level_db > result.worst_db) result.worst_db = level_db;
        end else begin
          result.bad++;
          if (result.bad <= MASK_REPORTS) begin
            fail($sformatf(
                 "%s: tone %0d entry (%0d, %0d) is (%0d, %0d) for the coupling's coefficient (%0d, %0d), %0.1f dB of the coupling left",
                 name, t, row, column, seen_re, seen_im, ideal_re, ideal_im, level_db));
          end
        end
      end
    end
  end
  result.low_mean_db  = low_count != 0 ? 10.0 * $log10(low_sum / real'(low_count)) : 0.0;
  result.high_mean_db = high_count != 0 ? 10.0 * $log10(high_sum / real'(high_count)) : 0.0;
  if (result.bad != 0) begin
    fail($sformatf("%s: %0d of %0d entries of lines 0x%04h are %s", name, result.bad,
                   result.zero + result.estimates + result.bad, lines, what));
  end
endtask

// The records and pass count are the model's, kept until the next batch
task automatic mask_report(input string name, input int syncs, input mask_judgement_t judged);
  /*verilator no_inline_task*/
  line_set_t incomplete;
  incomplete = '0;
  for (int line = 0; line < NUM_LINES; line++) begin
    if (join_model_record(line) != 32'h0000_FFFF) incomplete[line] = 1'b1;
  end
  $display(
      "RESULT %s syncs=%0d model_batch_passes=%0d model_incomplete_rows=0x%04h zero_entries=%0d estimates=%0d bad_entries=%0d worst_estimate_db=%0.1f low_tones_mean_db=%0.1f high_tones_mean_db=%0.1f limit_db=%0.1f",
      name, syncs, join_model_batch_passes(), incomplete, judged.zero, judged.estimates,
      judged.bad, judged.worst_db, judged.low_mean_db, judged.high_mean_db, -MASK_CANCEL_DB);
endtask

// Model images after the lines became ACTIVE
task automatic mask_images(input int unsigned tones);
  /*verilator no_inline_task*/
  case_event(EVENT_JOIN_DONE, 1'b1, "lines ACTIVE");
  check_coef_image(tones);
  check_tap_image(tones);
endtask

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// Two lines join and record four Walsh indices, the first leaves, and every
// later sync symbol leaves the second out of its mask. The bound of 48
// passes ends the batch, and the second line's row and column hold zero.
task automatic test_join_mask_partial();
  /*verilator no_inline_task*/
  mask_judgement_t judged;
  int              syncs;

  mask_bring_up(seed + 700, MASK_TONES, ALL_LINES & ~MASK_PAIR, MASK_PAIR);
  line_cmd(CMD_JOIN, MASK_PAIR);
  mask_data(MASK_TONES);
  case_state(MASK_SECOND, LINE_JOINING, "JOIN");
  repeat (MASK_PARTIAL_SYNCS) mask_sync(MASK_TONES, ALL_LINES);
  $display("record of line %0d after %0d sync symbols: 0x%04h", MASK_SECOND, MASK_PARTIAL_SYNCS,
           join_model_record(MASK_SECOND));

  line_cmd(CMD_LEAVE, MASK_FIRST_BIT);
  mask_data(MASK_TONES);
  case_state(MASK_FIRST, LINE_IDLE, "LEAVE of a joiner");
  reg_write(REG_EVENT_STATUS, 32'hFF);
  mask_until_active(MASK_TONES, ALL_LINES & ~MASK_PAIR, MASK_SECOND_BIT, syncs);
  mask_images(MASK_TONES);
  mask_judge("join_mask_partial", MASK_PAIR, MASK_TONES, 1'b0, judged);
  mask_report("join_mask_partial", syncs, judged);
endtask

// Two lines join over old words, and the second is left out of the mask of
// the first sync symbols of the batch. Both must become ACTIVE with
// estimates in every entry of their rows and columns.
task automatic test_join_mask_late();
  /*verilator no_inline_task*/
  mask_judgement_t judged;
  int              syncs;

  mask_bring_up(seed + 710, MASK_TONES, ALL_LINES & ~MASK_PAIR, MASK_PAIR);
  line_cmd(CMD_JOIN, MASK_PAIR);
  mask_data(MASK_TONES);
  case_state(MASK_SECOND, LINE_JOINING, "JOIN");
  reg_write(REG_EVENT_STATUS, 32'hFF);
  repeat (MASK_LATE_SYNCS) mask_sync(MASK_TONES, ALL_LINES & ~MASK_SECOND_BIT);
  case_state(MASK_FIRST, LINE_JOINING, "late joiner outside the mask");
  mask_until_active(MASK_TONES, ALL_LINES, MASK_PAIR, syncs);
  mask_images(MASK_TONES);
  mask_judge("join_mask_late", MASK_PAIR, MASK_TONES, 1'b1, judged);
  mask_report("join_mask_late", syncs + MASK_LATE_SYNCS, judged);
endtask

// One line joins over old words beside all others and is outside the mask
// of every sync symbol
task automatic test_join_mask_never();
  /*verilator no_inline_task*/
  mask_judgement_t judged;
  int              syncs;

  mask_bring_up(seed + 720, MASK_TONES, ALL_LINES & ~MASK_SECOND_BIT, MASK_SECOND_BIT);
  line_cmd(CMD_JOIN, MASK_SECOND_BIT);
  mask_data(MASK_TONES);
  case_state(MASK_SECOND, LINE_JOINING, "JOIN");
  reg_write(REG_EVENT_STATUS, 32'hFF);
  mask_until_active(MASK_TONES, ALL_LINES & ~MASK_SECOND_BIT, MASK_SECOND_BIT, syncs);
  mask_images(MASK_TONES);
  mask_judge("join_mask_never", MASK_SECOND_BIT, MASK_TONES, 1'b0, judged);
  mask_report("join_mask_never", syncs, judged);
endtask

// TONE_COUNT is lowered for one sync symbol of a batch and raised again.
// The joiners must hold estimates on every tone, the upper tones too.
task automatic test_tone_count_batch();
  /*verilator no_inline_task*/
  mask_judgement_t judged;
  int              syncs;

  mask_bring_up(seed + 730, MASK_COUNT_TONES, ALL_LINES & ~MASK_PAIR, MASK_PAIR);
  reg_write(REG_GATE, MASK_COUNT_GATE);
  line_cmd(CMD_JOIN, MASK_PAIR);
  mask_data(MASK_COUNT_TONES);
  case_state(MASK_SECOND, LINE_JOINING, "JOIN");
  reg_write(REG_EVENT_STATUS, 32'hFF);
  repeat (MASK_COUNT_SYNCS) mask_sync(MASK_COUNT_TONES, ALL_LINES);

  // one sync symbol at the lower count
  set_tone_count(MASK_COUNT_LOW);
  mask_symbol(sync_symbol(), MASK_COUNT_LOW, ALL_LINES);
  wait_traffic();
  wait_pass_done(RULES_PASS_BOUND);
  set_tone_count(MASK_COUNT_TONES);
  mask_data(MASK_COUNT_TONES);
  case_state(MASK_SECOND, LINE_JOINING, "count raised again");

  mask_until_active(MASK_COUNT_TONES, ALL_LINES, MASK_PAIR, syncs);
  mask_images(MASK_COUNT_TONES);
  mask_judge("tone_count_batch", MASK_PAIR, MASK_COUNT_TONES, 1'b1, judged);
  mask_report("tone_count_batch", syncs + MASK_COUNT_SYNCS + 1, judged);
endtask

task automatic dispatch_joinmask(input string name, output bit found);
  /*verilator no_inline_task*/
  case (name)
    "join_mask_partial", "join_mask_late", "join_mask_never", "tone_count_batch": found = 1'b1;
    default: found = 1'b0;
  endcase
  if (!found) return;
  if (!JOIN_EN || NUM_LINES < 4) begin
    fail($sformatf("%s needs the joining estimator and four lines or more", name));
    return;
  end
  case (name)
    "join_mask_partial": test_join_mask_partial();
    "join_mask_late":    test_join_mask_late();
    "join_mask_never":   test_join_mask_never();
    default:             test_tone_count_batch();
  endcase
endtask
