// ============================================================================
// cwk_pcd_tb_tests_targets.svh : full load, latency and accuracy runs
// ============================================================================

// ----------------------------------------------------------------------------
// Full load with a full refresh of the sets streaming in
// ----------------------------------------------------------------------------
// Symbols come every 143,750 cycles at 17.5 cycles a beat. The busy
// counters are cleared at the first beat of symbol 1 and read at the first
// beat of symbol 4, while the refresh streams from symbol 1 on.
task automatic test_full_load();
  /*verilator no_inline_task*/
  localparam int SYMBOLS = 6;
  int unsigned     tones;
  longint unsigned refresh_start;
  longint unsigned refresh_end;
  longint unsigned window_start;
  logic     [31:0] ff_busy;
  logic     [31:0] fb_busy;
  logic     [31:0] cycles;
  logic     [31:0] count;
  real             ff_percent;
  real             fb_percent;
  real             refresh_symbols;
  longint unsigned period_max;
  longint unsigned period_min;
  int              expected_commits;
  int              mask;

  tones = MAX_TONES;
  set_tone_count(tones);
  set_lines(ALL_LINES);
  tb.u_scoreboard.snapshot_enable = 1'b1;
  tb.u_src.configure(SRC_FULL_LOAD, seed);
  tb.u_src.set_symbol_period(SYMBOL_CYCLES);
  for (int s = 0; s < SYMBOLS; s++) send_symbol(s == 3);

  // the refresh starts with symbol 1
  wait_beats_in(tones * GROUPS + 1);
  refresh_start = tb.u_scoreboard.cycle;
  reg_write(REG_COUNTER_CLEAR, 32'd1);
  window_start = tb.u_scoreboard.cycle;
  for (int t = 0; t < int'(tones); t++) send_packet(t, 4096, 2);

  // refresh end, seen on COMMIT_COUNT
  refresh_end = 0;
  fork
    begin
      void'(pcd_model_apb_read(int'(REG_COMMIT_COUNT), expected_commits, mask));
      do begin
        repeat (256) @(posedge tb.clk);
        reg_observe(REG_COMMIT_COUNT, count);
      end while (int'(count) < int'(tones) &&
                 tb.u_scoreboard.cycle < refresh_start + 8 * longint'(SYMBOL_CYCLES));
      refresh_end = tb.u_scoreboard.cycle;
    end
    begin
      wait_beats_in(4 * tones * GROUPS + 1);
    end
  join_any
  wait_beats_in(4 * tones * GROUPS + 1);
  reg_observe(REG_FF_BUSY_COUNT, ff_busy);
  reg_observe(REG_FB_BUSY_COUNT, fb_busy);
  reg_observe(REG_CYCLE_COUNT, cycles);
  wait fork;

  ff_percent = 100.0 * real'(ff_busy) / real'(cycles);
  fb_percent = 100.0 * real'(fb_busy) / real'(cycles);
  result("full_load_ff_busy_percent", $sformatf("%.2f", ff_percent));
  result("full_load_fb_busy_percent", $sformatf("%.2f", fb_percent));
  result("full_load_window_cycles", $sformatf("%0d", cycles));
  if (ff_percent > LANE_BUSY_LIMIT) begin
    fail($sformatf("feedforward lanes %.2f %% busy, limit %0d %%", ff_percent, LANE_BUSY_LIMIT));
  end
  if (fb_percent > LANE_BUSY_LIMIT) begin
    fail($sformatf("feedback lanes %.2f %% busy, limit %0d %%", fb_percent, LANE_BUSY_LIMIT));
  end
  if (ff_busy == 0 || fb_busy == 0) fail("a busy counter stayed at zero under full load");

  if (refresh_end == 0 || int'(count) < int'(tones)) begin
    fail($sformatf("refresh of %0d sets not done after 8 symbols (%0d commits)", tones, count));
  end else begin
    refresh_symbols = real'(refresh_end - refresh_start) / real'(SYMBOL_CYCLES);
    result("full_refresh_symbols", $sformatf("%.2f", refresh_symbols));
    if (refresh_symbols > REFRESH_SYMBOLS) begin
      fail($sformatf("refresh took %.2f symbols, limit %0d", refresh_symbols, REFRESH_SYMBOLS));
    end
  end

  // every symbol started on time, so the load was sustained
  wait_traffic();
  period_max = 0;
  period_min = '1;
  for (int i = 1; i < tb.u_src.symbol_starts.size(); i++) begin
    longint unsigned period;
    period = tb.u_src.symbol_starts[i] - tb.u_src.symbol_starts[i-1];
    if (period > period_max) period_max = period;
    if (period < period_min) period_min = period;
  end
  result("full_load_symbol_cycles_max", $sformatf("%0d", period_max));
  result("full_load_symbol_cycles_min", $sformatf("%0d", period_min));
  if (period_max > longint'(SYMBOL_CYCLES) + 1) begin
    fail($sformatf("a symbol took %0d cycles to enter, full load is %0d", period_max,
                   SYMBOL_CYCLES));
  end
  tb.u_src.set_symbol_period(0);
  wait_commits();
  check_images(tones);
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Latency from the first beat in to the last beat out
// ----------------------------------------------------------------------------
task automatic test_latency();
  /*verilator no_inline_task*/
  src_mode_e   modes [] = '{SRC_BACK_TO_BACK, SRC_FULL_LOAD, SRC_BEAT_LIMITS};
  string       names [] = '{"b2b", "full_load", "beat_limits"};
  int unsigned     tones;
  int unsigned     worst;
  longint unsigned first_cycle;
  longint unsigned first_beats;
  tones = min_int(64, MAX_TONES);
  worst = 0;
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  set_lines(ALL_LINES);
  foreach (modes[m]) begin
    tb.u_src.configure(modes[m], seed);
    tb.u_scoreboard.latency_clear();
    tb.u_scoreboard.latency_enable = 1'b1;
    first_cycle = tb.u_scoreboard.cycle;
    first_beats = tb.u_scoreboard.beats_in;
    for (int s = 0; s < 3; s++) send_symbol(s == 1);
    tb.u_src.wait_idle();
    result($sformatf("latency_%s_ingress_cycles_per_beat", names[m]),
           $sformatf("%.2f", real'(tb.u_scoreboard.cycle - first_cycle) /
                             real'(tb.u_scoreboard.beats_in - first_beats)));
    wait_traffic();
    tb.u_scoreboard.latency_enable = 1'b0;
    result($sformatf("latency_%s_max", names[m]), $sformatf("%0d", tb.u_scoreboard.latency_max));
    result($sformatf("latency_%s_min", names[m]), $sformatf("%0d", tb.u_scoreboard.latency_min));
    result($sformatf("latency_%s_mean", names[m]),
           $sformatf("%.1f", real'(tb.u_scoreboard.latency_sum) /
                             real'(tb.u_scoreboard.latency_tones)));
    if (modes[m] == SRC_BEAT_LIMITS) begin
      for (int g = 1; g < GROUPS; g++) begin
        result($sformatf("latency_beat_limits_offset_%0d", g),
               $sformatf("%0d", tb.u_scoreboard.beat_offset_max[g]));
      end
    end
    if (tb.u_scoreboard.latency_tones == 0) fail($sformatf("no latency measured, %s", names[m]));
    if (tb.u_scoreboard.latency_max > LATENCY_LIMIT) begin
      fail($sformatf("latency %0d cycles with %s beats, limit %0d", tb.u_scoreboard.latency_max,
                     names[m], LATENCY_LIMIT));
    end
    if (tb.u_scoreboard.latency_max > worst) worst = tb.u_scoreboard.latency_max;
  end
  result("latency_max", $sformatf("%0d", worst));
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Accuracy on synthetic channels through the double-precision library
// ----------------------------------------------------------------------------
task automatic test_accuracy();
  /*verilator no_inline_task*/
  localparam int SYMBOLS = 8;
  int unsigned     tones;
  int              beats;
  bit [DATA_W-1:0] word;
  real             pairs;
  real             excess_mean;
  real             excess_worst;

  tones = min_int(64, MAX_TONES);
  set_tone_count(tones);
  set_lines(ALL_LINES);
  if (pcd_dpi_chan_new(NUM_LINES, int'(tones), int'(seed), -45.0, -25.0) == 0) begin
    fail("channel library refused the channel");
    return;
  end

  // the sets of the channel
  for (int unsigned t = 0; t < tones; t++) begin
    int tag;
    tag   = take_tag();
    beats = pcd_dpi_chan_packet(int'(t), tag, 0, word);
    if (beats != PACKET_BEATS) fail($sformatf("channel packet of %0d beats", beats));
    for (int n = 0; n < beats; n++) begin
      coef_beat_t beat;
      void'(pcd_dpi_chan_packet(int'(t), tag, n, word));
      beat.data = word;
      beat.last = n == beats - 1;
      tb.u_coef_src.push(beat);
    end
  end
  tb.u_coef_src.wait_idle();
  wait_commits();

  // one symbol at a time, so that every output meets its own points
  tb.u_scoreboard.capture_enable = 1'b1;
  for (int s = 0; s < SYMBOLS; s++) begin
    int unsigned symbol;
    symbol = take_symbol();
    for (int unsigned t = 0; t < tones; t++) begin
      bit       [511:0] points;
      bit       [ 63:0] codes;
      in_beat_t         beat;
      pcd_dpi_chan_points(int'(t), points, codes);
      for (int g = 0; g < GROUPS; g++) begin
        code_beat_t group_codes;
        for (int k = 0; k < NUM_LANES; k++) group_codes[k] = codes[4*(4*g+k)+:4];
        beat.data = points[128*g+:128];
        beat.user = pack_user(symbol, 1'b0, ALL_LINES, t, g, group_codes);
        beat.last = t == tones - 1 && g == GROUPS - 1;
        tb.u_src.push(beat);
      end
    end
    wait_traffic();
  end
  tb.u_scoreboard.capture_enable = 1'b0;

  pcd_dpi_chan_result(pairs, excess_mean, excess_worst);
  result("accuracy_pairs_at_45db_percent", $sformatf("%.2f", 100.0 * pairs));
  result("accuracy_excess_db_mean", $sformatf("%.3f", excess_mean));
  result("accuracy_excess_db_worst", $sformatf("%.3f", excess_worst));
  result("accuracy_tones_received", $sformatf("%0d", tb.u_scoreboard.captured_tones));
  if (tb.u_scoreboard.captured_tones != longint'(SYMBOLS * tones)) begin
    fail($sformatf("%0d tones reached the channel, %0d sent", tb.u_scoreboard.captured_tones,
                   SYMBOLS * tones));
  end
  if (pairs < ACCURACY_PAIRS) begin
    fail($sformatf("%.2f %% of pairs at %.0f dB, target %.0f %%", 100.0 * pairs, ACCURACY_DB,
                   100.0 * ACCURACY_PAIRS));
  end
  if (excess_mean > ACCURACY_EXCESS_DB) begin
    fail($sformatf("residual %.3f dB above the double-precision precoder, limit %.1f dB",
                   excess_mean, ACCURACY_EXCESS_DB));
  end
  pcd_dpi_chan_free();
  check_counters();
endtask
