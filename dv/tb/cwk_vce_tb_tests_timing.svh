// ============================================================================
// cwk_vce_tb_tests_timing.svh : sync period and boundary timing tests
// ============================================================================

localparam int TIMING_PERIOD_EARLY = 4;
localparam int TIMING_PERIOD_LATE = 4;
localparam int unsigned TIMING_PERIOD_OLD = 4;
localparam int unsigned TIMING_PERIOD_NEW = 5;
localparam int unsigned TIMING_FOLD_LINE = 0;

// ============================================================================
// SYNC_PERIOD written around a boundary
// ============================================================================
// Symbol index I is a multiple of 16 and an odd multiple of 16 modulo 32, and
// it is sent as a data symbol. Under a period of 16 it is malformed (false
// sync flag) and no fold boundary. Under a period of 32 it is well formed and
// a fold boundary, so the frozen line's fold pass starts. The write from 16
// to 32 is swept across the first beat's acceptance. The model takes it
// before the push of that beat when its access phase is earlier, and after
// it otherwise, so the egress beats, LINE_FOLD and the counters are checked
// against the period the specification gives the symbol.
task automatic timing_model_period(input longint unsigned access_cycle,
                                   input longint unsigned first_cycle, input bit bus_error);
  /*verilator no_inline_task*/
  bit late;
  int expected;

  if (access_cycle < first_cycle) cover_until(first_cycle, late);
  else cover_until(access_cycle + 1, late);
  if (late) fail($sformatf("model write of SYNC_PERIOD late for cycle %0d", access_cycle));
  expected = cwk_model_apb_write(int'(REG_SYNC_PERIOD), int'(TIMING_PERIOD_NEW), 32'hF);
  if (bus_error != (expected == MODEL_SLVERR)) begin
    fail($sformatf("SYNC_PERIOD write: PSLVERR %0b, model %0d", bus_error, expected));
  end
endtask

// Line TIMING_FOLD_LINE back into the fold set through REJOIN and LEAVE,
// on data symbols that are no fold boundary
task automatic timing_refold(input int unsigned symbol, input int unsigned tones);
  /*verilator no_inline_task*/
  line_cmd(CMD_REJOIN, line_set_t'(1 << TIMING_FOLD_LINE));
  send_symbol(symbol + 1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  line_cmd(CMD_LEAVE, line_set_t'(1 << TIMING_FOLD_LINE));
  send_symbol(symbol + 2, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

task automatic test_timing_sync_period();
  /*verilator no_inline_task*/
  int unsigned            tones;
  int unsigned            symbol;
  int unsigned            new_seen;
  int unsigned            old_seen;
  longint unsigned        first;
  longint unsigned        access;
  logic            [31:0] malformed_before;
  logic            [31:0] malformed_after;
  logic            [31:0] fold;
  bit                     error;
  bit                     applies;

  if (NUM_LINES < 4) begin
    fail("the sync period test needs a fold over two or more lines");
    return;
  end
  tones = min_int(COVER_TONES, MAX_TONES);
  set_sync_log2(TIMING_PERIOD_OLD);
  set_tone_count(tones);
  backdoor_taps(tones, TAPS_UNITY);
  backdoor_coefs(tones, 2048);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);
  send_symbol(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  line_cmd(CMD_LEAVE, line_set_t'(1 << TIMING_FOLD_LINE));
  send_symbol(2, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();

  symbol   = 16;
  new_seen = 0;
  old_seen = 0;
  for (int offset = -TIMING_PERIOD_EARLY; offset <= TIMING_PERIOD_LATE; offset++) begin
    reg_read(REG_LINE_FOLD, fold);
    if (!fold[TIMING_FOLD_LINE]) fail($sformatf("offset %0d: line not in the fold set", offset));
    reg_read(REG_MALFORMED_COUNT, malformed_before);
    cover_idle();
    cover_plan(first);
    access = longint'(first) + longint'(offset);

    // the symbol is built as a data symbol of the new period
    sync_log2 = TIMING_PERIOD_NEW;
    fork
      begin
        bit late;
        cover_until(first - 1, late);
        if (late) fail($sformatf("offset %0d: symbol cannot start in cycle %0d", offset, first));
        send_symbol(symbol, tones, ALL_LINES, DATA_RANDOM);
        @(negedge tb.clk);
        if (!(tb.s_axis_tvalid && tb.s_axis_tready)) begin
          fail($sformatf("offset %0d: first beat not accepted in cycle %0d", offset, first));
        end
      end
      begin
        cover_write_at(access, REG_SYNC_PERIOD, 32'(TIMING_PERIOD_NEW), 1'b0, error);
        timing_model_period(access, first, error);
      end
    join
    wait_traffic();

    // outcome of the period the symbol took
    applies = access < first;
    reg_read(REG_MALFORMED_COUNT, malformed_after);
    reg_read(REG_LINE_FOLD, fold);
    if (applies) begin
      new_seen++;
      if (malformed_after != malformed_before) begin
        fail($sformatf("offset %0d: symbol %0d malformed under the new period", offset, symbol));
      end
      if (fold[TIMING_FOLD_LINE]) fail($sformatf("offset %0d: no fold under the new period", offset));
      wait_pass_done(PASS_BOUND);
    end else begin
      old_seen++;
      if (malformed_after != malformed_before + 1) begin
        fail($sformatf("offset %0d: symbol %0d well formed under the old period", offset, symbol));
      end
      if (!fold[TIMING_FOLD_LINE]) fail($sformatf("offset %0d: fold under the old period", offset));
    end
    $display("SYNC_PERIOD access phase %0d cycles from the first beat: %s period", offset,
             applies ? "new" : "old");

    // back to the old period, with the line in the fold set again
    set_sync_log2(TIMING_PERIOD_OLD);
    if (applies) timing_refold(symbol, tones);
    symbol += 32;
  end
  if (new_seen == 0 || old_seen == 0) fail("the sweep did not meet both periods");
  next_symbol = symbol;
endtask

// ============================================================================
// CMD_ERROR after a refused command
// ============================================================================
// LEAVE of an IDLE line is refused. EVENT_STATUS is read with its setup
// phase 2 to 6 cycles after the command's access phase, and irq is traced.
// The bit shows to reads set up TIMING_CMD_ERROR_READ or more cycles after
// the access phase, and irq rises one cycle later.
localparam int TIMING_CMD_ERROR_READ = 3;

task automatic test_timing_cmd_error();
  /*verilator no_inline_task*/
  longint unsigned        first;
  longint unsigned        rise;
  logic            [31:0] value;
  bit                     error;

  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_CMD_ERROR));
  for (int setup = 2; setup <= 6; setup++) begin
    cover_idle();
    cover_plan(first);
    fork
      cover_write_at(first, REG_LINE_CMD, {13'd0, CMD_LEAVE, 16'h0001}, 1'b1, error);
      begin
        cover_read_at(first + longint'(setup), REG_EVENT_STATUS, value);
        check_read(REG_EVENT_STATUS, value, 1'b0);
      end
      if (setup == 2) cover_irq_rise(first, 16, rise);
    join
    if (error) fail("LINE_CMD answered with PSLVERR");
    if (value[EVENT_CMD_ERROR] != (setup >= TIMING_CMD_ERROR_READ)) begin
      fail($sformatf("CMD_ERROR %0b in a read set up %0d cycles after the command",
                     value[EVENT_CMD_ERROR], setup));
    end
    if (setup == 2 && rise != first + longint'(TIMING_CMD_ERROR_READ) + 1) begin
      fail($sformatf("irq rose %0d cycles after the command", rise - first));
    end
    reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_CMD_ERROR));
    check_irq();
  end
  reg_write(REG_EVENT_ENABLE, 32'd0);
endtask

// ============================================================================
// Tone latency log
// ============================================================================
// Every tone's first ingress beat, the offsets of its later beats and the
// cycle of its last egress beat, keyed by symbol and tone. Cycles are
// numbered as tb.cycle reads at the falling edge, as the scoreboard counts
// latency.
localparam int unsigned LATENCY_TONES = 8;
localparam int unsigned LATENCY_GAP_STEP = 12;
localparam int unsigned LATENCY_GAP_LAST = 228;
localparam logic [31:0] LATENCY_GATE = 32'h0000_04FF;
localparam int unsigned LATENCY_MAGNITUDE = 4096;
localparam int unsigned LATENCY_WAIT = 20_000;

typedef struct {
  longint unsigned offered;
  longint unsigned first;
  longint unsigned offset[4];
  longint unsigned last_out;
  bit              done;
  bit              bypass;
} latency_tone_t;

latency_tone_t   latency_log       [longint unsigned];
bit              latency_logging = 1'b0;
bit              latency_logger_started = 1'b0;
longint unsigned latency_commit_first;
longint unsigned latency_commit_last;

function automatic longint unsigned latency_key(input int unsigned symbol, input int unsigned tone);
  return (longint'(16'(symbol)) << 12) | longint'(tone);
endfunction

task automatic latency_log_start();
  /*verilator no_inline_task*/
  latency_log.delete();
  latency_commit_first = 0;
  latency_commit_last  = 0;
  latency_logging      = 1'b1;
  if (latency_logger_started) return;
  latency_logger_started = 1'b1;
  fork
    forever begin
      @(negedge tb.clk);
      if (latency_logging && tb.rst_n) latency_sample();
    end
  join_none
endtask

function automatic void latency_sample();
  tuser_in_t       user;
  tuser_out_t      out;
  longint unsigned key;
  latency_tone_t   entry;

  if (tb.s_axis_tvalid === 1'b1) begin
    user = tb.s_axis_tuser;
    key  = latency_key(int'(user.symbol), int'(user.tone));
    if (user.group == 0 && !latency_log.exists(key)) begin
      entry         = '{default: 0};
      entry.offered = tb.cycle;
      latency_log[key] = entry;
    end
    if (tb.s_axis_tready === 1'b1 && latency_log.exists(key)) begin
      if (user.group == 0) latency_log[key].first = tb.cycle;
      else latency_log[key].offset[user.group] = tb.cycle - latency_log[key].first;
    end
  end
  if (tb.m_axis_tvalid === 1'b1 && tb.m_axis_tready === 1'b1) begin
    out = tb.m_axis_tuser;
    key = latency_key(int'(out.in.symbol), int'(out.in.tone));
    if (latency_log.exists(key)) begin
      if (out.bypass) latency_log[key].bypass = 1'b1;
      if (int'(out.in.group) == NUM_BEATS - 1) begin
        latency_log[key].last_out = tb.cycle;
        latency_log[key].done     = 1'b1;
      end
    end
  end
  if (tb.coef_ram_wr_en === 1'b1 && int'(tb.coef_ram_wr_addr) < COEF_WORDS) begin
    if (latency_commit_first == 0) latency_commit_first = tb.cycle;
    latency_commit_last = tb.cycle;
  end
endfunction

function automatic int unsigned latency_beat_limit(input int unsigned group);
  case (group)
    1:       return BEAT_LIMIT_1;
    2:       return BEAT_LIMIT_2;
    default: return BEAT_LIMIT_3;
  endcase
endfunction

// Whether a tone's later beats came within the limits of the latency bound
function automatic bit latency_conforms(input latency_tone_t entry);
  for (int unsigned g = 1; g < NUM_BEATS; g++) begin
    if (entry.offset[g] > longint'(latency_beat_limit(g))) return 1'b0;
  end
  return 1'b1;
endfunction

// Judges every cancelled tone whose beats kept the limits, and tone 0 of
// a given symbol, which must keep them because its source offered them in
// time, against the bound of 96 cycles
task automatic latency_judge(input string what, input int unsigned symbol, output int latency);
  /*verilator no_inline_task*/
  latency_tone_t entry;
  longint unsigned key;
  int unsigned judged;
  int unsigned worst;

  latency = -1;
  judged  = 0;
  worst   = 0;
  foreach (latency_log[k]) begin
    entry = latency_log[k];
    if (entry.bypass || !entry.done || !latency_conforms(entry)) continue;
    judged++;
    if (entry.last_out - entry.first > longint'(worst)) worst = int'(entry.last_out - entry.first);
    if (entry.last_out - entry.first > longint'(LATENCY_LIMIT)) begin
      fail($sformatf(
           "%s: symbol %0d tone %0d took %0d cycles, first beat in cycle %0d, beats 1 to 3 at +%0d +%0d +%0d",
           what,
           k >> 12,
           k % 4096,
           entry.last_out - entry.first,
           entry.first,
           entry.offset[1],
           entry.offset[2],
           entry.offset[3]
           ));
    end
  end

  key = latency_key(symbol, 0);
  if (!latency_log.exists(key) || !latency_log[key].done) begin
    fail($sformatf("%s: tone 0 of symbol %0d did not leave", what, symbol));
  end else if (latency_log[key].bypass) begin
    fail($sformatf("%s: tone 0 of symbol %0d left bypassed", what, symbol));
  end else if (!latency_conforms(latency_log[key])) begin
    entry = latency_log[key];
    fail($sformatf(
         "%s: beats of tone 0 of symbol %0d offered in time but accepted at +%0d +%0d +%0d, past their limits, last egress beat after %0d cycles",
         what,
         symbol,
         entry.offset[1],
         entry.offset[2],
         entry.offset[3],
         entry.last_out - entry.first
         ));
  end else begin
    latency = int'(latency_log[key].last_out - latency_log[key].first);
  end
  if (judged == 0) fail($sformatf("%s: no tone judged", what));
  $display("%s: %0d tones judged, worst %0d cycles, tone 0 of symbol %0d %0d cycles", what, judged,
           worst, symbol, latency);
endtask

// Offers a beat from a given cycle, or at once when the block held the
// beat before it past that cycle, and waits for its acceptance. The call
// starts at a falling edge and returns at the one of the acceptance cycle.
task automatic latency_push_at(input in_beat_t beat, input longint unsigned offer,
                               output longint unsigned accepted);
  /*verilator no_inline_task*/
  int unsigned waited;

  while (tb.cycle + 1 < offer) @(negedge tb.clk);
  tb.u_src.push(beat);
  waited = 0;
  do begin
    @(negedge tb.clk);
    waited++;
  end while (!(tb.s_axis_tvalid === 1'b1 && tb.s_axis_tready === 1'b1) && waited < LATENCY_WAIT);
  if (waited >= LATENCY_WAIT) fail($sformatf("beat offered in cycle %0d never accepted", offer));
  accepted = tb.cycle;
endtask

// ============================================================================
// First beat of a tone against the commit of that tone
// ============================================================================
// N = 8, sync period 16, and a gate margin that refuses no row. Behind each
// sync symbol whose pass commits tones 0 to 7, a data symbol with back to
// back beats starts 0 to 228 idle cycles after the sync symbol's last beat,
// so for some placements its tone 0 opens while the commit of tone 0 is
// pending. Every tone keeps the latency bound, which the block may meet by
// holding the first beat at the port.
task automatic test_latency_commit_meet();
  /*verilator no_inline_task*/
  int unsigned     tones;
  int unsigned     symbol;
  int unsigned     met;
  int              epoch_before;
  int              latency;
  int              worst;
  longint unsigned last_in;
  longint unsigned offered;
  bit              late;

  tones = min_int(LATENCY_TONES, MAX_TONES);
  set_sync_log2(4);
  next_symbol = 17;
  set_tone_count(tones);
  backdoor_taps(tones, TAPS_UNITY);
  backdoor_coefs(tones, 256);
  set_feq(1'b1);
  reg_write(REG_GATE, LATENCY_GATE);
  line_cmd(CMD_REJOIN, ALL_LINES);
  tb.u_sink.configure(SINK_ALWAYS, seed);
  send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
  wait_traffic();
  seed_gate_pilots(tones);

  met   = 0;
  worst = -1;
  for (int unsigned gap = 0; gap <= LATENCY_GAP_LAST; gap += LATENCY_GAP_STEP) begin
    epoch_before = cwk_model_epoch();
    latency_log_start();
    send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
    symbol = data_symbol();
    if (gap == 0) begin
      send_symbol(symbol, tones, ALL_LINES, DATA_RANDOM);
    end else begin
      cover2_wait_last(1'b0, last_in);
      cover_until(last_in + longint'(gap), late);
      if (late) fail($sformatf("gap %0d: data symbol cannot follow in time", gap));
      send_symbol(symbol, tones, ALL_LINES, DATA_RANDOM);
    end
    wait_traffic();
    wait_pass_done(PASS_BOUND);
    latency_logging = 1'b0;
    if (cwk_model_epoch() == epoch_before) fail($sformatf("gap %0d: no update pass ran", gap));

    offered = latency_log.exists(latency_key(symbol, 0)) ?
        latency_log[latency_key(symbol, 0)].offered : 0;
    if (offered + 2 >= latency_commit_first && offered <= latency_commit_last) met++;
    latency_judge($sformatf("gap %0d", gap), symbol, latency);
    $display("gap %0d: tone 0 offered in cycle %0d, commit of tone 0 written in cycles %0d to %0d",
             gap, offered, latency_commit_first, latency_commit_last);
    if (latency > worst) worst = latency;
  end
  $display("RESULT latency_commit_meet_tone0_max_cycles=%0d placements_meeting_commit=%0d limit=%0d",
           worst, met, LATENCY_LIMIT);
  if (met == 0) fail("no placement offered tone 0 while its commit was pending");
  check_coef_image(tones);
endtask

// ============================================================================
// First beat that cuts short a symbol without TLAST
// ============================================================================
// An 8-tone symbol paced at 16 and 17 cycles a beat stops after tone 4 or
// tone 5 and sends no TLAST. The next symbol's first beat is offered in the
// cycle after, and its beats 1 to 3 follow back to back, at +17, +35 and
// +52, or at the limits of +34, +49 and +64. The new symbol's tone 0, like
// every other tone, keeps the latency bound.
task automatic test_latency_cut_symbol();
  /*verilator no_inline_task*/
  int unsigned     tones;
  int unsigned     symbol;
  int unsigned     stop;
  int              latency;
  int              worst;
  int unsigned     offsets[3][3] = '{'{1, 2, 3}, '{17, 35, 52}, '{34, 49, 64}};
  string           names[3] = '{"back to back", "+17 +35 +52", "at the limits"};
  in_beat_t        cut[$];
  in_beat_t        beats[$];
  longint unsigned accepted;
  longint unsigned first;
  logic     [31:0] value;

  tones = min_int(LATENCY_TONES, MAX_TONES);
  set_tone_count(tones);
  backdoor_taps(tones, TAPS_RANDOM);
  backdoor_coefs(tones, LATENCY_MAGNITUDE);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);
  tb.u_sink.configure(SINK_ALWAYS, seed);
  send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();

  worst = -1;
  for (int unsigned complete = 5; complete <= 6; complete++) begin
    for (int pattern = 0; pattern < 3; pattern++) begin
      string what;
      what = $sformatf("cut after tone %0d, beats %s", complete - 1, names[pattern]);
      cover_idle();
      latency_log_start();

      // the cut symbol, paced
      build_symbol(rng, data_symbol(), tones, ALL_LINES, DATA_RANDOM, FRAME_OK, 0, sync_log2,
                   pilot_seed, pilot_shift, cut);
      stop = complete * NUM_BEATS;
      @(negedge tb.clk);
      accepted = tb.cycle;
      for (int unsigned n = 0; n < stop; n++) begin
        latency_push_at(cut[n], (n == 0) ? accepted + 1 : accepted + ((n % 2 != 0) ? 16 : 17),
                        accepted);
      end

      // the next symbol, tone 0 at the pattern, the other tones back to back
      symbol = data_symbol();
      build_symbol(rng, symbol, tones, ALL_LINES, DATA_RANDOM, FRAME_OK, 0, sync_log2, pilot_seed,
                   pilot_shift, beats);
      latency_push_at(beats[0], accepted + 1, first);
      for (int unsigned g = 1; g < NUM_BEATS; g++) begin
        latency_push_at(beats[g], first + longint'(offsets[pattern][g-1]), accepted);
      end
      for (int unsigned n = NUM_BEATS; n < beats.size(); n++) tb.u_src.push(beats[n]);
      wait_traffic();
      latency_logging = 1'b0;

      latency_judge(what, symbol, latency);
      if (latency > worst) worst = latency;
      reg_read(REG_MALFORMED_COUNT, value);
    end
  end
  $display("RESULT latency_cut_symbol_tone0_max_cycles=%0d limit=%0d", worst, LATENCY_LIMIT);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic dispatch_timing(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "timing_sync_period": test_timing_sync_period();
    "timing_cmd_error":   test_timing_cmd_error();
    "latency_commit_meet": test_latency_commit_meet();
    "latency_cut_symbol":  test_latency_cut_symbol();
    default:              found = 1'b0;
  endcase
endtask
