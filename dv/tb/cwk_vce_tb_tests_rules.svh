// ============================================================================
// cwk_vce_tb_tests_rules.svh : fold start, batch end and host window cases
// ============================================================================

import "DPI-C" cwk_model_fold_line = function int rules_model_fold_line();

localparam int RULES_TONES = 8;
localparam int RULES_MAGNITUDE = 2048;
localparam int unsigned RULES_FOLD_LINE = 0;
localparam int RULES_GAP_MAX = 40;
localparam int RULES_JOIN_TONES = 4;
localparam int RULES_JOIN_SYNCS = 7;
localparam int RULES_JOIN_LIMIT = 200;
localparam int unsigned RULES_LEAVER = 14;
localparam int unsigned RULES_STAYER = 15;
localparam line_set_t RULES_CLEAR_VALID = line_set_t'(16'h4000);
localparam int RULES_PAUSE_TONES = 4;
localparam int RULES_HOST_TONES = 6;
localparam int RULES_FILL_FROM = 4;
localparam int RULES_FILL_TO = 300;
localparam int RULES_FILL_TONE = 1000;
localparam line_set_t RULES_SWEEP_FOLDED = line_set_t'(16'h1FFF);

// An 8-tone pass or fold ends within a few thousand cycles on an idle
// block, so a pass the design dropped is reported soon.
localparam int RULES_PASS_BOUND = 50_000;

// ============================================================================
// Helpers
// ============================================================================
// Words first_word..last_word of tones first_tone.. against the model image
// of the current epoch, the words at or above W included
task automatic rules_check_words(input int unsigned first_tone, input int unsigned tones,
                                 input int unsigned first_word, input int unsigned last_word);
  /*verilator no_inline_task*/
  bit          [DATA_W-1:0] expected;
  logic        [DATA_W-1:0] seen;
  int unsigned              wrong;
  int unsigned              address;

  wrong = 0;
  for (int unsigned t = first_tone; t < first_tone + tones; t++) begin
    for (int unsigned w = first_word; w <= last_word; w++) begin
      address = t * COEF_STRIDE + w;
      cwk_model_ram_read(MODEL_RAM_COEF, int'(address), expected);
      seen = tb.u_coef_ram.peek(address);
      if (seen !== expected) begin
        wrong++;
        if (wrong <= IMAGE_REPORTS) begin
          fail($sformatf("coefficient RAM tone %0d word %0d: %032h, model %032h", t, w, seen,
                         expected));
        end
      end
    end
  end
  if (wrong != 0) fail($sformatf("%0d coefficient words differ from the model", wrong));
endtask

task automatic rules_expect_count(input logic [11:0] address, input int unsigned expected,
                                  input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  reg_read(address, value);
  if (value != expected) fail($sformatf("%s: register 0x%03h reads %0d, %0d expected", what,
                                        address, value, expected));
endtask

task automatic rules_expect_fold(input bit in_set, input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  reg_read(REG_LINE_FOLD, value);
  if (value[RULES_FOLD_LINE] != in_set) begin
    fail($sformatf("%s: LINE_FOLD 0x%04h, line %0d %s expected", what, value[15:0],
                   RULES_FOLD_LINE, in_set ? "in the set" : "out of the set"));
  end
endtask

task automatic rules_bring_up(input int unsigned tones, input line_set_t active);
  /*verilator no_inline_task*/
  set_sync_log2(4);
  set_tone_count(tones);
  backdoor_taps(tones, TAPS_UNITY);
  backdoor_coefs(tones, RULES_MAGNITUDE);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, active);
  send_symbol(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

// ============================================================================
// Fold boundary right behind a sync symbol with accepted rows
// ============================================================================
// Line 0 leaves, sync symbols 16, 32 and 48 seed the gate for the new set
// with no fold boundary between them, and symbol 72 follows sync symbol 64
// at once. The pass of symbol 64 runs, and the fold waits for the fold
// boundary of symbol 88.
task automatic test_fold_after_sync();
  /*verilator no_inline_task*/
  logic [31:0] value;

  if (NUM_LINES < 4) begin
    fail("the fold test needs a fold over two or more lines");
    return;
  end
  rules_bring_up(RULES_TONES, ALL_LINES);
  line_cmd(CMD_LEAVE, line_set_t'(1 << RULES_FOLD_LINE));
  send_symbol(2, RULES_TONES, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  rules_expect_fold(1'b1, "LEAVE");

  for (int unsigned symbol = 16; symbol <= 48; symbol += 16) begin
    send_symbol(symbol, RULES_TONES, ALL_LINES, DATA_PILOT);
    wait_traffic();
  end
  if (cwk_model_epoch() != 0) fail("a pass ran on a seeding row");
  reg_write(REG_EVENT_STATUS, 32'hFF);

  // sync symbol 64 and, right behind it, fold boundary 72
  send_symbol(64, RULES_TONES, ALL_LINES, DATA_PILOT);
  send_symbol(72, RULES_TONES, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  if (rules_model_fold_line() >= 0) fail("the model folds at the boundary right behind the sync");
  wait_pass_done(RULES_PASS_BOUND);
  repeat (COVER_SETTLE) @(posedge tb.clk);
  rules_expect_count(REG_PASS_COUNT, 1, "sync symbol 64");
  rules_expect_fold(1'b1, "boundary of symbol 72");
  reg_read(REG_EVENT_STATUS, value);
  if (value[EVENT_SYNC_OVERRUN]) fail("SYNC_OVERRUN raised");
  check_coef_image(RULES_TONES);
  check_tap_image(RULES_TONES);

  // the fold at the next fold boundary
  send_symbol(73, RULES_TONES, ALL_LINES, DATA_RANDOM);
  send_symbol(88, RULES_TONES, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  wait_pass_done(RULES_PASS_BOUND);
  if (cwk_model_epoch() != 2) fail("the model started no fold at the boundary of symbol 88");
  repeat (COVER_SETTLE) @(posedge tb.clk);
  rules_expect_count(REG_PASS_COUNT, 2, "fold boundary 88");
  rules_expect_fold(1'b0, "fold boundary 88");
  reg_read(REG_EVENT_STATUS, value);
  check_coef_image(RULES_TONES);
  check_tap_image(RULES_TONES);
  send_symbol(89, RULES_TONES, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  next_symbol = 90;
endtask

// ============================================================================
// Fold boundary behind a sync symbol with no accepted row
// ============================================================================
// Each trial brings line 0 back, sends a sync symbol with every line
// effective, then LEAVE, and a sync symbol that is the first seeding row of
// the new set, so no row is accepted. The fold boundary follows it after 0 to
// 40 idle cycles. The verdict starts no pass, so the fold starts at that
// boundary.
task automatic test_fold_after_seed_row();
  /*verilator no_inline_task*/
  int unsigned base;
  int          epoch_before;
  logic [31:0] passes;

  if (NUM_LINES < 4) begin
    fail("the fold test needs a fold over two or more lines");
    return;
  end
  rules_bring_up(RULES_TONES, ALL_LINES);
  for (int gap = 0; gap <= RULES_GAP_MAX; gap++) begin
    base = 64 * (gap + 1);
    if (gap != 0) line_cmd(CMD_REJOIN, line_set_t'(1 << RULES_FOLD_LINE));
    send_symbol(base + 1, RULES_TONES, ALL_LINES, DATA_RANDOM);
    send_symbol(base + 16, RULES_TONES, ALL_LINES, DATA_PILOT);
    wait_traffic();
    case_state(RULES_FOLD_LINE, LINE_ACTIVE, $sformatf("gap %0d, REJOIN", gap));

    line_cmd(CMD_LEAVE, line_set_t'(1 << RULES_FOLD_LINE));
    epoch_before = cwk_model_epoch();
    send_symbol(base + 32, RULES_TONES, ALL_LINES, DATA_PILOT);
    if (gap != 0) begin
      tb.u_src.wait_idle();
      repeat (gap - 1) @(posedge tb.clk);
    end
    send_symbol(base + 40, RULES_TONES, ALL_LINES, DATA_RANDOM);
    wait_traffic();
    wait_pass_done(RULES_PASS_BOUND);
    repeat (COVER_SETTLE) @(posedge tb.clk);

    reg_read(REG_PASS_COUNT, passes);
    if (passes != gap + 1) fail($sformatf("gap %0d: PASS_COUNT %0d, %0d expected", gap, passes,
                                          gap + 1));
    rules_expect_fold(1'b0, $sformatf("gap %0d", gap));
    if (cwk_model_epoch() != epoch_before + 1) begin
      fail($sformatf("gap %0d: the model ran %0d passes", gap, cwk_model_epoch() - epoch_before));
    end
    check_coef_image(RULES_TONES);
    $display("fold boundary %0d idle cycles behind a seeding row: PASS_COUNT %0d", gap, passes);
  end
  next_symbol = base + 41;
endtask

// ============================================================================
// Fold boundary swept across the last commit write of a pass
// ============================================================================
// Lines 0 to 12 leave, so the fold set lasts for many folds, and the gate is
// seeded for lines 13 to 15. Each trial sends a sync symbol with accepted
// rows and offers the fold boundary 8 symbols later so that its first beat is
// accepted offset cycles after the pass's last commit write. The fold starts
// at that boundary exactly when the first beat comes one or more cycles after
// the write.
task automatic rules_fold_trial(input int unsigned tones, input int offset,
                                input longint unsigned delay, output longint unsigned last_in,
                                output longint unsigned first_in,
                                output longint unsigned pass_end, output bit folded);
  /*verilator no_inline_task*/
  int unsigned        sync;
  int unsigned        boundary;
  int unsigned        last_word;
  int                 epoch_before;
  logic        [31:0] fold_before;
  logic        [31:0] fold_after;
  tuser_in_t          user;
  bit                 last_seen;
  bit                 watched;

  last_word = (tones - 1) * COEF_STRIDE + COEF_WORDS - 1;
  reg_read(REG_LINE_FOLD, fold_before);
  if (fold_before[15:0] == '0) fail("the fold set is empty before the trial");
  epoch_before = cwk_model_epoch();
  sync         = sync_symbol();
  boundary     = sync + 8;
  next_symbol  = boundary + 1;
  last_in      = 0;
  first_in     = 0;
  pass_end     = 0;
  last_seen    = 1'b0;
  watched      = 1'b0;
  fork
    send_symbol(sync, tones, ALL_LINES, DATA_PILOT);
    begin
      wait (last_seen || watched);
      @(negedge tb.clk);
      while (tb.cycle + 1 < last_in + delay + longint'(offset)) @(negedge tb.clk);
      send_symbol(boundary, tones, ALL_LINES, DATA_RANDOM);
    end
    begin
      for (int n = 0; n < SWEEP_WATCH && (first_in == 0 || pass_end == 0); n++) begin
        @(negedge tb.clk);
        user = tb.s_axis_tuser;
        if (tb.s_axis_tvalid === 1'b1 && tb.s_axis_tready === 1'b1) begin
          if (tb.s_axis_tlast === 1'b1 && int'(user.symbol) == int'(sync)) begin
            last_in   = tb.cycle;
            last_seen = 1'b1;
          end
          if (int'(user.symbol) == int'(boundary) && user.tone == 0 && user.group == 0 &&
              first_in == 0) begin
            first_in = tb.cycle;
          end
        end
        if (last_seen && pass_end == 0 && tb.coef_ram_wr_en === 1'b1 &&
            int'(tb.coef_ram_wr_addr) == int'(last_word)) begin
          pass_end = tb.cycle;
        end
      end
      watched = 1'b1;
    end
  join
  wait_traffic();
  wait_pass_done(RULES_PASS_BOUND);
  repeat (COVER_SETTLE) @(posedge tb.clk);
  reg_read(REG_LINE_FOLD, fold_after);
  folded = fold_after != fold_before;
  if (cwk_model_epoch() != epoch_before + 1 + int'(folded)) begin
    fail($sformatf("sync %0d: %0d passes, a fold %0d", sync, cwk_model_epoch() - epoch_before,
                   folded));
  end
  check_coef_image(tones);
endtask

task automatic test_fold_pass_end_sweep();
  /*verilator no_inline_task*/
  int unsigned     tones;
  int              hits        [SWEEP_EARLY+SWEEP_LATE+1];
  int              offset_seen;
  longint unsigned delay;
  longint unsigned last_in;
  longint unsigned first_in;
  longint unsigned pass_end;
  bit              folded;

  if (NUM_LINES != 16) begin
    fail("the sweep needs 16 lines");
    return;
  end
  tones = 16;
  rules_bring_up(tones, ALL_LINES);
  next_symbol = 17;
  line_cmd(CMD_LEAVE, RULES_SWEEP_FOLDED);
  send_symbol(2, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  seed_gate_pilots(tones);
  foreach (hits[i]) hits[i] = 0;

  // pass length with the boundary well after it
  rules_fold_trial(tones, 4000, 0, last_in, first_in, pass_end, folded);
  if (pass_end == 0 || !folded) fail("calibration: no pass end, or no fold after it");
  delay = pass_end - last_in;
  $display("pass ends %0d cycles after the sync symbol's last beat", delay);

  for (int offset = -SWEEP_EARLY; offset <= SWEEP_LATE; offset++) begin
    for (int attempt = 0; attempt < SWEEP_TRIES && hits[offset+SWEEP_EARLY] == 0; attempt++) begin
      rules_fold_trial(tones, offset, delay, last_in, first_in, pass_end, folded);
      if (first_in == 0 || pass_end == 0) begin
        fail($sformatf("offset %0d: first beat or pass end not seen", offset));
        break;
      end
      offset_seen = int'(first_in) - int'(pass_end);
      $display("RESULT fold_pass_end_sweep offset=%0d first_beat=%0d pass_end=%0d folded=%0d",
               offset_seen, first_in, pass_end, folded);
      if (folded != (offset_seen >= 1)) begin
        fail($sformatf(
             "fold boundary %0d cycles after the pass's last commit write: fold %0d, rule %0d",
             offset_seen, folded, offset_seen >= 1));
      end
      if (offset_seen >= -SWEEP_EARLY && offset_seen <= SWEEP_LATE) begin
        hits[offset_seen+SWEEP_EARLY]++;
      end
      if (offset_seen != offset) delay = pass_end - last_in;
    end
  end
  foreach (hits[i]) begin
    if (hits[i] == 0) fail($sformatf("offset %0d never placed", i - SWEEP_EARLY));
  end
endtask

// ============================================================================
// A pass that only clears, beside a joiner with an incomplete record
// ============================================================================
// Lines 14 and 15 join beside lines 0 to 13, and seven sync symbols give
// three seeding rows and four accepted rows. LEAVE takes line 14 to IDLE and
// to the clear set, and a sync symbol with line_valid 0x4000 has empty
// effective and joining sets, so its pass only clears. Line 15 stays JOINING
// until its record is complete or the batch reaches its 48th pass.
task automatic test_join_clear_incomplete();
  /*verilator no_inline_task*/
  line_set_t   joiners;
  int          record;
  int          syncs;
  int          epoch_before;
  logic [31:0] value;
  bit          active;

  if (!JOIN_EN || NUM_LINES != 16) begin
    fail("the test needs the joining estimator and 16 lines");
    return;
  end
  joiners = line_set_t'((1 << RULES_LEAVER) | (1 << RULES_STAYER));
  set_sync_log2(4);
  next_symbol = 17;
  set_tone_count(RULES_JOIN_TONES);
  backdoor_taps(RULES_JOIN_TONES, TAPS_UNITY);
  backdoor_coefs(RULES_JOIN_TONES, 256);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES & ~joiners);
  send_data_symbols(1, RULES_JOIN_TONES, ALL_LINES, DATA_SMALL);
  wait_traffic();

  line_cmd(CMD_JOIN, joiners);
  send_data_symbols(1, RULES_JOIN_TONES, ALL_LINES, DATA_SMALL);
  wait_traffic();
  case_state(RULES_STAYER, LINE_JOINING, "JOIN");
  for (int i = 0; i < RULES_JOIN_SYNCS; i++) begin
    send_data_symbols(1, RULES_JOIN_TONES, ALL_LINES, DATA_SMALL);
    send_symbol(sync_symbol(), RULES_JOIN_TONES, ALL_LINES, DATA_PILOT);
    wait_traffic();
    wait_pass_done(RULES_PASS_BOUND);
  end
  record = case_model_record(RULES_STAYER);
  $display("record of line %0d after %0d sync symbols: 0x%04h", RULES_STAYER, RULES_JOIN_SYNCS,
           record);
  if (record == 0 || record == int'(CASE_RECORD_FULL)) begin
    fail($sformatf("record 0x%04h of line %0d is not partial", record, RULES_STAYER));
  end

  line_cmd(CMD_LEAVE, line_set_t'(1 << RULES_LEAVER));
  send_data_symbols(1, RULES_JOIN_TONES, ALL_LINES, DATA_SMALL);
  wait_traffic();
  case_state(RULES_LEAVER, LINE_IDLE, "LEAVE of a joiner");

  // the pass that only clears
  reg_write(REG_EVENT_STATUS, 32'hFF);
  epoch_before = cwk_model_epoch();
  send_symbol(sync_symbol(), RULES_JOIN_TONES, RULES_CLEAR_VALID, DATA_PILOT);
  wait_traffic();
  wait_pass_done(RULES_PASS_BOUND);
  if (cwk_model_epoch() != epoch_before + 1) fail("the model ran no clearing pass");
  send_data_symbols(1, RULES_JOIN_TONES, ALL_LINES, DATA_SMALL);
  wait_traffic();
  case_state(RULES_STAYER, LINE_JOINING, "boundary after the pass that only clears");
  case_event(EVENT_JOIN_DONE, 1'b0, "boundary after the pass that only clears");
  rules_entries_cleared(line_set_t'(1 << RULES_LEAVER), RULES_JOIN_TONES);
  check_coef_image(RULES_JOIN_TONES);

  // the batch completes by the record or by the pass bound
  syncs  = 0;
  active = 1'b0;
  while (!active && syncs < RULES_JOIN_LIMIT) begin
    send_data_symbols(1, RULES_JOIN_TONES, ALL_LINES, DATA_SMALL);
    send_symbol(sync_symbol(), RULES_JOIN_TONES, ALL_LINES, DATA_PILOT);
    wait_traffic();
    wait_pass_done(RULES_PASS_BOUND);
    syncs++;
    send_data_symbols(1, RULES_JOIN_TONES, ALL_LINES, DATA_SMALL);
    wait_traffic();
    reg_read(REG_LINE_STATE, value);
    active = value[2*RULES_STAYER+:2] == 2'(LINE_ACTIVE);
    if (!active && value[2*RULES_STAYER+:2] != 2'(LINE_JOINING)) begin
      fail($sformatf("line %0d left JOINING for state %0d", RULES_STAYER, value[2*RULES_STAYER+:2]));
      break;
    end
  end
  record = case_model_record(RULES_STAYER);
  $display("line %0d ACTIVE %0b after %0d more sync symbols, record 0x%04h, batch passes %0d",
           RULES_STAYER, active, syncs, record, join_model_batch_passes());
  if (!active) fail($sformatf("line %0d not ACTIVE after %0d sync symbols", RULES_STAYER, syncs));
  else if (record != int'(CASE_RECORD_FULL) && join_model_batch_passes() < BATCH_PASS_LIMIT) begin
    fail($sformatf("line %0d ACTIVE with record 0x%04h", RULES_STAYER, record));
  end
  case_event(EVENT_JOIN_DONE, 1'b1, "batch completed");
  check_coef_image(RULES_JOIN_TONES);
  check_tap_image(RULES_JOIN_TONES);
endtask

// Entries of rows and columns of lines over the first tones that are not zero
task automatic rules_entries_cleared(input line_set_t lines, input int unsigned tones);
  /*verilator no_inline_task*/
  int unsigned saved;
  saved      = case_tones;
  case_tones = tones;
  case_entries_cleared(lines, "pass that only clears");
  case_tones = saved;
endtask

// ============================================================================
// Source pause inside a tone
// ============================================================================
// Tone 0's third beat comes 600, 5,000 and 20,000 cycles after its second.
// The egress watchdog is lengthened for the pause, in which no beat can
// leave.
task automatic test_stream_pause_in_tone();
  /*verilator no_inline_task*/
  int unsigned     pauses      [3] = '{600, 5_000, 20_000};
  int unsigned     saved_limit;
  in_beat_t        beats       [$];
  longint unsigned start;
  longint unsigned second;
  longint unsigned third;

  if (NUM_BEATS < 3) begin
    fail("the pause test needs three beats a tone");
    return;
  end
  rules_bring_up(RULES_PAUSE_TONES, ALL_LINES);
  saved_limit = tb.u_scoreboard.watchdog_limit;
  foreach (pauses[i]) begin
    tb.u_scoreboard.watchdog_limit = pauses[i] + saved_limit;
    build_symbol(rng, data_symbol(), RULES_PAUSE_TONES, ALL_LINES, DATA_RANDOM, FRAME_OK, 0,
                 sync_log2, pilot_seed, pilot_shift, beats);
    start = tb.u_scoreboard.beats_in;
    tb.u_src.push(beats[0]);
    tb.u_src.push(beats[1]);
    wait_beats_in(start + 2);
    second = tb.cycle;
    repeat (pauses[i] - 1) @(posedge tb.clk);
    for (int n = 2; n < beats.size(); n++) tb.u_src.push(beats[n]);
    wait_beats_in(start + 3);
    third = tb.cycle;
    wait_traffic();
    $display("tone 0 beat 2 accepted %0d cycles after beat 1", third - second);
    if (third - second < longint'(pauses[i])) fail("the pause was cut short");
  end
  tb.u_scoreboard.watchdog_limit = saved_limit;
  send_data_symbols(1, RULES_PAUSE_TONES, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

// ============================================================================
// Host accesses to the words at or above W
// ============================================================================
// HOST_CMD writes words W to S-1 of tones in use and of a tone outside the
// count, reads them back, and writes one more during a pass. Neither the
// lanes nor the pass touch them, so they hold the host words throughout.
task automatic test_host_high_words();
  /*verilator no_inline_task*/
  int unsigned                  tones;
  int unsigned                  targets [3];
  int unsigned                  address;
  int unsigned                  spare;
  logic            [DATA_W-1:0] written [int unsigned];
  logic            [DATA_W-1:0] word;
  longint unsigned              start;

  if (COEF_WORDS == COEF_STRIDE) begin
    fail("the build has no coefficient words at or above W");
    return;
  end
  tones   = RULES_TONES;
  spare   = tones + 1;
  targets = '{1, tones - 1, spare};
  rules_bring_up(tones, ALL_LINES);

  foreach (targets[i]) begin
    for (int unsigned w = COEF_WORDS; w < COEF_STRIDE; w++) begin
      address          = targets[i] * COEF_STRIDE + w;
      written[address] = gen_coef_word(rng, RULES_MAGNITUDE);
      host_write(MODEL_RAM_COEF, address, written[address]);
    end
  end
  foreach (written[a]) begin
    host_read(MODEL_RAM_COEF, a, word);
    if (word !== written[a]) fail($sformatf("word %0d read back %032h, wrote %032h", a, word,
                                            written[a]));
  end

  // traffic and a pass, with one more write while the pass runs
  send_data_symbols(2, tones, ALL_LINES, DATA_RANDOM);
  seed_gate_pilots(tones);
  start = tb.u_scoreboard.beats_out;
  send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
  send_data_symbols(2, tones, ALL_LINES, DATA_RANDOM);
  while (tb.u_scoreboard.beats_out < start + tones * NUM_BEATS) @(posedge tb.clk);
  address          = COEF_STRIDE - 1;
  written[address] = gen_coef_word(rng, RULES_MAGNITUDE);
  host_write(MODEL_RAM_COEF, address, written[address]);
  host_read(MODEL_RAM_COEF, address, word);
  wait_traffic();
  wait_pass_done(RULES_PASS_BOUND);
  if (cwk_model_epoch() == 0) fail("no pass ran");

  foreach (written[a]) begin
    if (tb.u_coef_ram.peek(a) !== written[a]) begin
      fail($sformatf("word %0d holds %032h after the pass, host wrote %032h", a,
                     tb.u_coef_ram.peek(a), written[a]));
    end
  end
  check_coef_image(tones);
  check_tap_image(tones);
  rules_check_words(0, spare + 1, 0, COEF_STRIDE - 1);
  send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

// ============================================================================
// Host read, then host write, while a pass runs under traffic
// ============================================================================
// Line 0 is left out of the sync symbols, so no pass moves word 0 of a tone.
// Behind the sync symbol come four data symbols. The HOST_CMD read of a tone
// outside the count is aimed into the canceller's reads of tone 1, so it
// takes the free cycle after that tone, and the HOST_CMD write to word 0 of
// tone 4 follows as soon as the read is done.
task automatic test_host_read_write_pass();
  /*verilator no_inline_task*/
  int unsigned                  tones;
  int unsigned                  read_address;
  int unsigned                  write_address;
  line_set_t                    sync_valid;
  longint unsigned              egress_end;
  longint unsigned              tone_read;
  logic            [DATA_W-1:0] word;
  logic            [DATA_W-1:0] expected;
  bit              [DATA_W-1:0] model_word;
  logic            [      31:0] part;
  bit                           seen;
  bit                           error;

  tones         = RULES_HOST_TONES;
  read_address  = (tones + 2) * COEF_STRIDE;
  write_address = 4 * COEF_STRIDE;
  sync_valid    = ALL_LINES & ~line_set_t'(1);
  rules_bring_up(tones, ALL_LINES);
  next_symbol = 17;
  for (int i = 0; i < SEEDING_SYNCS; i++) begin
    send_symbol(sync_symbol(), tones, sync_valid, DATA_PILOT);
    wait_traffic();
  end
  if (cwk_model_epoch() != 0) fail("a pass ran on a seeding row");

  reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, read_address));
  cover2_log_start();
  fork
    begin
      send_symbol(sync_symbol(), tones, sync_valid, DATA_PILOT);
      send_data_symbols(4, tones, ALL_LINES, DATA_SMALL);
    end
    begin
      cover2_wait_last(1'b1, egress_end);
      cover2_wait_access(1'b0, COEF_STRIDE, tone_read, seen);
      cover_write_at(tone_read + 10, REG_HOST_CMD, 32'd0, 1'b1, error);
      if (error) fail("host read refused");
      expected = cover2_new_word(write_address);
      cover2_host_setup(write_address, expected);
      do_host_wait();
      reg_write(REG_HOST_CMD, 32'd1);
      if (last_slverr) fail("host write refused");
      do_host_wait();
    end
  join
  cover2_logging = 1'b0;
  if (cwk_model_pass_pending() == 0 && cwk_model_epoch() == 0) fail("no pass ran");
  for (int i = 0; i < NUM_HOST_DATA_REGS; i++) begin
    reg_read(REG_HOST_RDATA0 + 12'(4 * i), part);
    word[32*i+:32] = part;
  end
  cwk_model_ram_read(MODEL_RAM_COEF, int'(read_address), model_word);
  if (word !== model_word) fail($sformatf("host read %032h, model %032h", word, model_word));
  wait_traffic();
  wait_pass_done(RULES_PASS_BOUND);
  if (cwk_model_epoch() != 1) fail($sformatf("%0d passes ran, 1 expected", cwk_model_epoch()));
  if (tb.u_coef_ram.peek(write_address) !== expected) fail("word 0 of tone 4 lost the host word");
  check_coef_image(tones);
  check_tap_image(tones);
  send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
  wait_traffic();
endtask

// ============================================================================
// Host write behind a long zero fill
// ============================================================================
// TONE_COUNT 4 in use is raised to 300, which zero-fills 17,760 words, and a
// HOST_CMD write to tone 1000 follows at once. The fill goes ahead, so the
// host word reaches the RAM after the last fill write.
task automatic test_host_write_long_fill();
  /*verilator no_inline_task*/
  int unsigned                  address;
  longint unsigned              fill_last;
  longint unsigned              host_cycle;
  logic            [DATA_W-1:0] word;
  logic            [      31:0] status;
  int                           polls;
  bit                           watching;

  if (MAX_TONES <= RULES_FILL_TONE) begin
    fail("the build has no tone 1000");
    return;
  end
  set_sync_log2(4);
  next_symbol = 17;
  set_tone_count(RULES_FILL_FROM);
  backdoor_taps(RULES_FILL_TO, TAPS_UNITY);
  backdoor_coefs(RULES_FILL_FROM, RULES_MAGNITUDE);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);
  send_data_symbols(1, RULES_FILL_FROM, ALL_LINES, DATA_SMALL);
  wait_traffic();

  address    = RULES_FILL_TONE * COEF_STRIDE + 5;
  word       = gen_coef_word(rng, RULES_MAGNITUDE);
  fill_last  = 0;
  host_cycle = 0;
  watching   = 1'b1;
  fork
    while (watching) begin
      @(negedge tb.clk);
      if (tb.coef_ram_wr_en === 1'b1) begin
        if (int'(tb.coef_ram_wr_addr) == address) host_cycle = tb.cycle;
        else if (int'(tb.coef_ram_wr_addr) >= RULES_FILL_FROM * COEF_STRIDE &&
                 int'(tb.coef_ram_wr_addr) < RULES_FILL_TO * COEF_STRIDE) fill_last = tb.cycle;
      end
    end
  join_none
  reg_write(REG_TONE_COUNT, RULES_FILL_TO);
  if (last_slverr) fail("TONE_COUNT 300 refused");
  do_host_write(MODEL_RAM_COEF, address, word);
  polls = 0;
  do begin
    reg_read(REG_STATUS, status);
    polls++;
  end while (status[STATUS_ZERO_FILL] && polls < POLL_LIMIT);
  if (status[STATUS_ZERO_FILL]) fail("zero fill never ended");
  cwk_model_zero_fill_done();
  tone_count = RULES_FILL_TO;
  repeat (4) @(posedge tb.clk);
  watching = 1'b0;

  $display("last fill write in cycle %0d, host write in cycle %0d", fill_last, host_cycle);
  if (host_cycle == 0) fail("the host word never reached the RAM port");
  else if (host_cycle <= fill_last) fail("the host write went ahead of the zero fill");
  if (tb.u_coef_ram.peek(address) !== word) fail("tone 1000 does not hold the host word");
  rules_check_words(RULES_FILL_TONE, 1, 0, COEF_STRIDE - 1);
  rules_check_words(0, RULES_FILL_TO, COEF_WORDS, COEF_STRIDE - 1);
  check_coef_image(RULES_FILL_TO);
  send_data_symbols(1, RULES_FILL_TO, ALL_LINES, DATA_SMALL);
  wait_traffic();
endtask

// ============================================================================
// Host read loop while a pass runs under a source that never pauses
// ============================================================================
// The host reads coefficient words of a tone outside the count as fast as
// the APB allows, for HOST_LOOP_SYMBOLS symbols behind the sync symbol. The
// free cycle after each tone is the only one the canceller leaves, and the
// pass ranks ahead of the host there. The test counts the commit writes in
// that time and measures how long the pass takes.
localparam int HOST_LOOP_SYMBOLS = 12;

task automatic test_host_read_loop_pass();
  /*verilator no_inline_task*/
  int unsigned                  tones;
  int unsigned                  spare;
  int unsigned                  word_index;
  int unsigned                  symbols;
  int unsigned                  reads;
  int                           epoch_before;
  longint unsigned              start;
  longint unsigned              sync_out;
  longint unsigned              loop_end;
  longint unsigned              pass_end;
  longint unsigned              loop_commits;
  longint unsigned              last_commit;
  longint unsigned              commit_gap;
  logic            [DATA_W-1:0] word;
  bit              [DATA_W-1:0] model_word;
  logic            [      31:0] part;
  bit                           watching;

  tones = (MAX_TONES >= 32) ? 16 : MAX_TONES;
  spare = tones + 1;
  if (spare >= MAX_TONES) begin
    fail("the build has no tone outside the test's count");
    return;
  end
  set_sync_log2(4);
  next_symbol = 17;
  bring_up(tones + 2, TAPS_UNITY, 256, ALL_LINES, 1'b1);
  set_tone_count(tones);
  seed_gate_pilots(tones);

  tb.u_src.configure(SRC_BACK_TO_BACK, seed);
  epoch_before = cwk_model_epoch();
  start        = tb.u_scoreboard.beats_out;
  send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
  send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
  feeding     = 1'b1;
  source_gaps = 0;
  fork
    feed_source(tones);
  join_none

  // commit writes while the loop runs, and the end of the pass
  loop_commits = 0;
  last_commit  = 0;
  commit_gap   = 0;
  loop_end     = 0;
  pass_end     = 0;
  watching     = 1'b1;
  fork
    while (watching) begin
      @(negedge tb.clk);
      if (tb.coef_ram_wr_en === 1'b1 && int'(tb.coef_ram_wr_addr) < tones * COEF_STRIDE &&
          loop_end == 0) begin
        loop_commits++;
        if (last_commit != 0 && tb.cycle - last_commit > commit_gap) begin
          commit_gap = tb.cycle - last_commit;
        end
        last_commit = tb.cycle;
      end
      if (pass_end == 0 && cwk_model_pass_pending() == 0 && cwk_model_epoch() != epoch_before) begin
        pass_end = tb.cycle;
      end
    end
  join_none

  // the loop starts once the sync symbol has left
  while (tb.u_scoreboard.beats_out < start + tones * NUM_BEATS) @(posedge tb.clk);
  sync_out   = tb.cycle;
  symbols    = HOST_LOOP_SYMBOLS + 1;
  reads      = 0;
  word_index = 0;
  reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, spare * COEF_STRIDE));
  while (tb.u_scoreboard.beats_out < start + symbols * tones * NUM_BEATS) begin
    reg_write(REG_HOST_CMD, 32'd0);
    if (last_slverr) fail("host read refused");
    word_index = (word_index + 1) % COEF_WORDS;
    reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, spare * COEF_STRIDE + word_index));
    do_host_wait();
    for (int i = 0; i < NUM_HOST_DATA_REGS; i++) begin
      reg_read(REG_HOST_RDATA0 + 12'(4 * i), part);
      word[32*i+:32] = part;
    end
    cwk_model_ram_read(MODEL_RAM_COEF,
                       int'(spare * COEF_STRIDE + (word_index + COEF_WORDS - 1) % COEF_WORDS),
                       model_word);
    if (word !== model_word) fail($sformatf("host read %032h, model %032h", word, model_word));
    reads++;
  end
  loop_end = tb.cycle;
  if (last_commit == 0) last_commit = sync_out;
  if (loop_end - last_commit > commit_gap) commit_gap = loop_end - last_commit;

  wait_pass_done(PASS_BOUND);
  feeding = 1'b0;
  watching = 1'b0;
  if (source_gaps != 0) fail($sformatf("the source paused for %0d cycles", source_gaps));
  if (cwk_model_epoch() != (epoch_before + 1) % 256) fail("no pass completed under the stream");
  $display("host read loop: %0d reads in %0d cycles, %0d commit writes meanwhile", reads,
           loop_end - sync_out, loop_commits);
  $display("host read loop: longest run without a commit write in the loop %0d cycles",
           commit_gap);
  $display("host read loop: the pass ended %0d cycles after the sync symbol left, %0d after the loop",
           pass_end - sync_out, pass_end - loop_end);
  wait_traffic();
  check_coef_image(tones);
  check_tap_image(tones);
  rules_check_words(spare, 1, 0, COEF_STRIDE - 1);
endtask

// ============================================================================
// Host read loop during a pass at full size and full load
// ============================================================================
// The pass of a 2,048-tone sync symbol runs under one symbol per 143,360
// cycles while the host polls word W of tone 0, which no pass touches, as
// fast as the APB allows: HOST_CMD, HOST_STATUS until done, HOST_RDATA0.
// The pass must still end within 8 symbols of 143,750 cycles.
task automatic test_host_read_loop_full();
  /*verilator no_inline_task*/
  localparam int HIGH_WORDS = COEF_STRIDE - COEF_WORDS;
  logic [DATA_W-1:0] word;

  if (HIGH_WORDS == 0) begin
    fail("the build has no words at or above W");
    return;
  end
  set_sync_log2(4);
  next_symbol = 17;
  backdoor_taps(MAX_TONES, TAPS_UNITY);
  backdoor_coefs(MAX_TONES, 256);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);
  for (int w = 0; w < HIGH_WORDS; w++) begin
    word = gen_coef_word(rng, RULES_MAGNITUDE);
    do_host_write(MODEL_RAM_COEF, COEF_WORDS + w, word);
  end
  seed_gate_pilots(MAX_TONES);

  hostpass_measure("host_read_loop_full", HOSTPASS_COEF_READ, COEF_WORDS, MAX_TONES, 0,
                   SYMBOL_CYCLES);
  rules_check_words(0, 1, COEF_WORDS, COEF_STRIDE - 1);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic dispatch_rules(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "fold_after_sync":       test_fold_after_sync();
    "fold_after_seed_row":   test_fold_after_seed_row();
    "fold_pass_end_sweep":   test_fold_pass_end_sweep();
    "join_clear_incomplete": test_join_clear_incomplete();
    "stream_pause_in_tone":  test_stream_pause_in_tone();
    "host_high_words":       test_host_high_words();
    "host_read_write_pass":  test_host_read_write_pass();
    "host_write_long_fill":  test_host_write_long_fill();
    "host_read_loop_pass":   test_host_read_loop_pass();
    "host_read_loop_full":   test_host_read_loop_full();
    default:                 found = 1'b0;
  endcase
endtask
