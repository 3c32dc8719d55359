// ============================================================================
// cwk_pcd_tb_tests_body.svh : data path, register and framing tests
// ============================================================================

// ----------------------------------------------------------------------------
// Identity sets on a few tones
// ----------------------------------------------------------------------------
task automatic test_smoke();
  /*verilator no_inline_task*/
  set_tone_count(min_int(8, MAX_TONES));
  set_lines(ALL_LINES);
  send_symbol();
  send_symbol();
  wait_traffic();
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Reset values, access types and refused writes
// ----------------------------------------------------------------------------
task automatic test_reg_access();
  /*verilator no_inline_task*/
  logic [11:0] read_only[] = '{
      REG_ID,
      REG_BUILD,
      REG_STATUS,
      REG_TONE_COUNT_CUR,
      REG_LINE_EFFECTIVE,
      REG_HOST_STATUS,
      REG_HOST_RDATA0,
      REG_HOST_RDATA0 + 12'h4,
      REG_HOST_RDATA0 + 12'h8,
      REG_HOST_RDATA0 + 12'hC,
      REG_SYMBOL_COUNT,
      REG_MALFORMED_COUNT,
      REG_PACKET_COUNT,
      REG_DROP_COUNT,
      REG_COMMIT_COUNT,
      REG_SAT_COUNT,
      REG_FF_BUSY_COUNT,
      REG_FB_BUSY_COUNT,
      REG_CYCLE_COUNT
  };
  logic [11:0] read_write[] = '{REG_CTRL, REG_LINE_ENABLE, REG_EVENT_ENABLE, REG_HOST_ADDR};
  logic [31:0] value;
  logic [31:0] cycles_before;
  logic [31:0] cycles_after;

  // reset value of every word, and PSLVERR on every hole
  for (int address = 0; address < 4096; address += 4) reg_read(12'(address), value);

  // addresses off the word grid are unmapped
  for (int i = 0; i < 16; i++) begin
    logic [11:0] odd_address;
    odd_address = {rng_next(rng) [11:2], 2'(1 + i % 3)};
    reg_read(odd_address, value);
    reg_write(odd_address, 32'd0);
  end
  reg_write(REG_CTRL | 12'h1, 32'd1);
  reg_read(REG_CTRL, value);

  // read-only registers refuse writes and keep their value
  foreach (read_only[i]) begin
    reg_write(read_only[i], rng_next(rng));
    reg_read(read_only[i], value);
  end

  // read-write registers, whole and byte by byte
  foreach (read_write[i]) begin
    reg_write(read_write[i], rng_next(rng));
    reg_read(read_write[i], value);
    for (int b = 0; b < 4; b++) begin
      reg_write(read_write[i], rng_next(rng), 4'(1 << b));
      reg_read(read_write[i], value);
    end
    reg_write(read_write[i], 32'hFFFF_FFFF);
    reg_read(read_write[i], value);
    reg_write(read_write[i], 32'h0);
    reg_read(read_write[i], value);
  end

  // tone count: zero, above the build and a merge that lands on zero
  reg_write(REG_TONE_COUNT, 32'd0);
  reg_write(REG_TONE_COUNT, 32'(MAX_TONES + 1));
  reg_write(REG_TONE_COUNT, 32'hFFFF_FFFF);
  reg_write(REG_TONE_COUNT, 32'd1);
  reg_read(REG_TONE_COUNT, value);
  reg_write(REG_TONE_COUNT, 32'h0000_0100, 4'b0001);
  reg_read(REG_TONE_COUNT, value);
  reg_write(REG_TONE_COUNT, 32'(MAX_TONES));
  reg_read(REG_TONE_COUNT, value);
  tone_count = MAX_TONES;

  // write-only registers read as zero
  reg_read(REG_COUNTER_CLEAR, value);
  reg_read(REG_HOST_CMD, value);

  // host command: a strobe low, addresses past either RAM
  reg_write(REG_HOST_ADDR, 32'd0);
  reg_write(REG_HOST_CMD, 32'd1, 4'b0111);
  reg_write(REG_HOST_ADDR, 32'(MAX_TONES * SB));
  reg_write(REG_HOST_CMD, 32'd1);
  reg_write(REG_HOST_ADDR, 32'h8000_0000 | 32'(MAX_TONES * SP));
  reg_write(REG_HOST_CMD, 32'd1);
  begin
    logic [DATA_W-1:0] word;
    host_read(1'b0, MAX_TONES * SB - 1, word);
    host_read(1'b1, MAX_TONES * SP - 1, word);
    host_read(1'b0, 0, word);
  end
  reg_read(REG_HOST_STATUS, value);

  // events: write one to clear, byte strobes, interrupt
  reg_read(REG_EVENT_STATUS, value);
  reg_write(REG_EVENT_ENABLE, 32'h1F);
  check_irq();
  reg_write(REG_EVENT_STATUS, 32'h1F, 4'b1110);
  reg_read(REG_EVENT_STATUS, value);
  check_irq();
  reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_FILL_DONE));
  reg_read(REG_EVENT_STATUS, value);
  check_irq();
  reg_write(REG_EVENT_STATUS, 32'h1F);
  reg_read(REG_EVENT_STATUS, value);
  check_irq();

  // counters: a symbol, then a clear with its byte off and on
  set_tone_count(min_int(4, MAX_TONES));
  set_lines(ALL_LINES);
  send_symbol();
  wait_traffic();
  check_counters();
  reg_observe(REG_CYCLE_COUNT, cycles_before);
  reg_write(REG_COUNTER_CLEAR, 32'd1, 4'b1110);
  reg_read(REG_SYMBOL_COUNT, value);
  reg_write(REG_COUNTER_CLEAR, 32'd1);
  reg_read(REG_SYMBOL_COUNT, value);
  reg_observe(REG_CYCLE_COUNT, cycles_after);
  if (cycles_after >= cycles_before || cycles_after > 16) fail($sformatf("CYCLE_COUNT %0d after a clear", cycles_after));
  reg_read(REG_ID, value);
  reg_read(REG_BUILD, value);
endtask

// ----------------------------------------------------------------------------
// An access in the first cycle after reset, and beats offered all through
// the identity fill
// ----------------------------------------------------------------------------
task automatic test_reg_first_cycle();
  /*verilator no_inline_task*/
  logic     [31:0] value;
  bit              aborted;
  in_beat_t        beats   [$];
  coef_beat_t      packet  [$];
  longint unsigned release_cycle;
  longint unsigned data_ready_cycle;
  longint unsigned coef_ready_cycle;
  bit              data_seen;
  bit              coef_seen;

  for (int round = 0; round < 2; round++) begin
    // the beats wait on both buses before reset ends
    tone_count = MAX_TONES;
    build_symbol(rng, take_symbol(), 1'b0, min_int(2, MAX_TONES), ALL_LINES, DATA_POINTS,
                 CODES_RANDOM, FRAME_OK, 0, beats);
    foreach (beats[i]) tb.u_src.push(beats[i]);
    build_packet(rng, 0, take_tag(), 4096, 2, PKT_OK, packet);
    foreach (packet[i]) tb.u_coef_src.push(packet[i]);
    if (round == 1) apply_reset(3);
    release_cycle = tb.cycle;

    // the first access starts in the first cycle after reset
    fork
      begin
        if (round == 0) apb(1'b0, REG_ID, '0, '0, value, aborted);
        else apb(1'b1, REG_LINE_ENABLE, 32'(ALL_LINES), 4'hF, value, aborted);
      end
      begin
        data_seen = 1'b0;
        coef_seen = 1'b0;
        data_ready_cycle = 0;
        coef_ready_cycle = 0;
        while (!(data_seen && coef_seen) && tb.cycle < release_cycle + longint'(FILL_CYCLES) + 100_000) begin
          @(posedge tb.clk);
          if (tb.s_axis_tready && !data_seen) begin
            data_seen = 1'b1;
            data_ready_cycle = tb.cycle;
          end
          if (tb.s_coef_tready && !coef_seen) begin
            coef_seen = 1'b1;
            coef_ready_cycle = tb.cycle;
          end
          if (tb.cycle > release_cycle + 2) begin
            if (!tb.s_axis_tvalid && !data_seen) fail("a data beat was withdrawn during the fill");
            if (!tb.s_coef_tvalid && !coef_seen) fail("a packet beat was withdrawn during the fill");
          end
        end
      end
    join
    if (aborted) fail("first access after reset aborted");
    if (round == 0) begin
      check_read(REG_ID, value, last_slverr);
    end else begin
      line_enable = ALL_LINES;
    end
    result($sformatf("first_access_wait_states_%0d", round), $sformatf("%0d", tb.u_apb.wait_states));
    if (!data_seen || !coef_seen) fail("a stream slave never became ready after the fill");
    result($sformatf("fill_cycles_data_%0d", round), $sformatf("%0d", data_ready_cycle - release_cycle));
    result($sformatf("fill_cycles_coef_%0d", round), $sformatf("%0d", coef_ready_cycle - release_cycle));
    if (data_ready_cycle - release_cycle < longint'(FILL_CYCLES)) begin
      fail($sformatf("data slave ready %0d cycles after reset, before the fill of %0d cycles",
                     data_ready_cycle - release_cycle, FILL_CYCLES));
    end
    if (coef_ready_cycle - release_cycle < longint'(FILL_CYCLES)) begin
      fail($sformatf("coefficient slave ready %0d cycles after reset, before the fill of %0d",
                     coef_ready_cycle - release_cycle, FILL_CYCLES));
    end
    wait_fill();
    reg_read(REG_EVENT_STATUS, value);
    wait_traffic();
    wait_commits();
    check_images(min_int(4, MAX_TONES));
    check_counters();
  end
endtask

// ----------------------------------------------------------------------------
// Identity sets
// ----------------------------------------------------------------------------
task automatic test_identity();
  /*verilator no_inline_task*/
  set_tone_count(min_int(16, MAX_TONES));
  set_lines(ALL_LINES);
  send_symbol();
  send_symbol(1'b0, ALL_LINES, DATA_POINTS, CODES_LINEAR);
  send_symbol(1'b1);
  send_symbol(1'b0, ALL_LINES, DATA_RANDOM, CODES_LINEAR);
  wait_traffic();
  check_images(MAX_TONES);
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Random sets, masks and codes
// ----------------------------------------------------------------------------
task automatic test_random_coef();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(32, MAX_TONES);
  set_tone_count(tones);
  load_sets(tones, 8192, 3);
  set_lines(ALL_LINES);
  for (int s = 0; s < 6; s++) begin
    line_set_t valid;
    valid = (s % 2 == 0) ? ALL_LINES : line_set_t'(rng_next(rng));
    if (s == 3) set_lines(line_set_t'(rng_next(rng)));
    send_symbol(s == 4, valid);
  end
  wait_traffic();
  check_images(tones);
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Every modulo code on every line
// ----------------------------------------------------------------------------
task automatic test_modulo_codes();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(32, MAX_TONES);
  set_tone_count(tones);
  load_sets(tones, 16384, 2);
  set_lines(ALL_LINES);
  for (int s = 0; s < 4; s++) send_symbol(1'b0, ALL_LINES, DATA_POINTS, CODES_SWEEP);
  send_symbol(1'b0, ALL_LINES, DATA_RANDOM, CODES_SWEEP);
  wait_traffic();
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Sync symbols and CTRL.LINEAR precode every line linearly
// ----------------------------------------------------------------------------
task automatic test_sync_linear();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(16, MAX_TONES);
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  set_lines(ALL_LINES);
  for (int s = 0; s < 4; s++) send_symbol(1'b1);
  send_symbol(1'b1, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  check_counters();
endtask

task automatic test_ctrl_linear();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(16, MAX_TONES);
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  set_lines(ALL_LINES);
  reg_write(REG_CTRL, 32'd1);
  send_symbol();
  send_symbol();
  wait_traffic();
  reg_write(REG_CTRL, 32'd0);
  send_symbol();
  wait_traffic();
  check_counters();
endtask

// ----------------------------------------------------------------------------
// A line enabled and another disabled at symbol boundaries under load; the
// write lands a few beats before, at, or just after each boundary.
// ----------------------------------------------------------------------------
task automatic test_line_boundary();
  /*verilator no_inline_task*/
  int unsigned     tones;
  int unsigned     symbols;
  longint unsigned boundary;
  line_set_t       lines;
  tones   = min_int(16, MAX_TONES);
  symbols = 10;
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  lines = ALL_LINES & ~line_set_t'(1);
  set_lines(lines);
  tb.u_src.configure(SRC_BACK_TO_BACK, seed);
  for (int s = 0; s < symbols; s++) send_symbol(s == 5);
  boundary = tb.u_scoreboard.beats_in;
  for (int s = 1; s < symbols; s++) begin
    int on;
    int off;
    int early;
    boundary = boundary + tones * GROUPS;
    on    = s % NUM_LINES;
    off   = (s + 1) % NUM_LINES;
    early = (s % 4) * 2;
    wait_beats_in(boundary - longint'(early) - 2);
    lines[on]  = 1'b1;
    lines[off] = 1'b0;
    set_lines(lines);
  end
  wait_traffic();
  check_counters();
endtask

// ----------------------------------------------------------------------------
// The same at full load: every tone of the build at 17.5 cycles a beat and
// 143,750 cycles a symbol, the write landing two beats before each boundary
// ----------------------------------------------------------------------------
task automatic test_line_full_load();
  /*verilator no_inline_task*/
  int unsigned     tones;
  longint unsigned boundary;
  line_set_t       lines;
  tones = MAX_TONES;
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  lines = ALL_LINES & ~line_set_t'(1);
  set_lines(lines);
  tb.u_src.configure(SRC_FULL_LOAD, seed);
  tb.u_src.set_symbol_period(SYMBOL_CYCLES);
  for (int s = 0; s < 4; s++) send_symbol(s == 2);
  boundary = tb.u_scoreboard.beats_in;
  for (int s = 1; s < 4; s++) begin
    boundary = boundary + tones * GROUPS;
    wait_beats_in(boundary - 2);
    lines[s % NUM_LINES]       = 1'b1;
    lines[(s + 1) % NUM_LINES] = 1'b0;
    set_lines(lines);
  end
  wait_traffic();
  tb.u_src.set_symbol_period(0);
  check_counters();
endtask

// ----------------------------------------------------------------------------
// A sync symbol right after a data symbol, back to back, bit-exact
// ----------------------------------------------------------------------------
task automatic test_sync_after_data();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(16, MAX_TONES);
  set_tone_count(tones);
  load_sets(tones, 16384, 2);
  set_lines(ALL_LINES);
  tb.u_src.configure(SRC_BACK_TO_BACK, seed);
  for (int s = 0; s < 4; s++) begin
    send_symbol(1'b0);
    send_symbol(1'b1);
  end
  send_symbol(1'b0);
  wait_traffic();
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Malformed symbols of every kind, each followed by a clean one
// ----------------------------------------------------------------------------
task automatic test_malformed();
  /*verilator no_inline_task*/
  int unsigned tones;
  int unsigned total;
  tones = min_int(8, MAX_TONES);
  total = tones * GROUPS;
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  set_lines(ALL_LINES);
  for (int kind = 1; kind < NUM_FRAME_KINDS; kind++) begin
    for (int trial = 0; trial < 3; trial++) begin
      int unsigned position;
      position = (trial == 0) ? 0 : (trial == 1) ? total - 1 : rng_below(rng, total);
      if (kind == FRAME_RESTART && position == 0) position = 1;
      send_symbol(1'b0, ALL_LINES, DATA_POINTS, CODES_RANDOM, frame_kind_e'(kind), position);
      send_symbol();
    end
  end
  // a symbol that starts at tone 1
  begin
    in_beat_t beats[$];
    build_symbol(rng, take_symbol(), 1'b0, tones, ALL_LINES, DATA_POINTS, CODES_RANDOM,
                 FRAME_OK, 0, beats);
    for (int i = GROUPS; i < beats.size(); i++) tb.u_src.push(beats[i]);
  end
  send_symbol();
  tb.u_sink.configure(SINK_RANDOM, seed);
  for (int trial = 0; trial < 8; trial++) begin
    frame_kind_e kind;
    int unsigned position;
    kind     = frame_kind_e'(rng_range(rng, 1, NUM_FRAME_KINDS - 1));
    position = rng_range(rng, 1, total - 1);
    send_symbol(1'b0, ALL_LINES, DATA_POINTS, CODES_RANDOM, kind, position);
  end
  send_symbol();
  wait_traffic();
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Tone count changes at symbol boundaries
// ----------------------------------------------------------------------------
task automatic test_tone_count();
  /*verilator no_inline_task*/
  int unsigned counts[] = '{1, 3, 2, 4, 1};
  logic [31:0] value;
  load_sets(min_int(8, MAX_TONES), 8192, 2);
  set_lines(ALL_LINES);
  foreach (counts[i]) begin
    set_tone_count(min_int(counts[i] * ((MAX_TONES >= 8) ? 2 : 1), MAX_TONES));
    send_symbol();
    send_symbol(1'b1);
    wait_traffic();
    reg_read(REG_TONE_COUNT_CUR, value);
  end

  // written while a symbol streams: the symbol keeps its own count
  tb.u_src.configure(SRC_RANDOM_GAPS, seed);
  set_tone_count(min_int(4, MAX_TONES));
  for (int s = 0; s < 4; s++) send_symbol();
  wait_beats_in(tb.u_scoreboard.beats_in + 3);
  reg_write(REG_TONE_COUNT, 32'(min_int(2, MAX_TONES)));
  wait_traffic();
  tone_count = min_int(2, MAX_TONES);
  send_symbol();
  wait_traffic();
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Egress backpressure while sets commit
// ----------------------------------------------------------------------------
task automatic test_backpressure();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(16, MAX_TONES);
  set_tone_count(tones);
  set_lines(ALL_LINES);
  tb.u_sink.configure(SINK_LONG_STALLS, seed);
  tb.u_sink.set_stalls(5, 50, 600);
  tb.u_scoreboard.watchdog_limit = 20_000;
  for (int s = 0; s < 8; s++) begin
    send_symbol(s == 3);
    for (int t = 0; t < int'(tones); t += 3) send_packet(t, 8192, 2);
  end
  tb.u_coef_src.wait_idle();
  wait_traffic();
  tb.u_sink.configure(SINK_RANDOM, seed);
  send_symbol();
  wait_traffic();
  check_images(tones);
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Full-scale and all-zero inputs
// ----------------------------------------------------------------------------
task automatic test_full_scale();
  /*verilator no_inline_task*/
  int unsigned tones;
  logic [31:0] value;
  tones = min_int(16, MAX_TONES);
  set_tone_count(tones);
  load_sets(tones, 32768, 0);
  set_lines(ALL_LINES);
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_OUTPUT_SAT));
  send_symbol(1'b0, ALL_LINES, DATA_FULL, CODES_LINEAR);
  send_symbol(1'b0, ALL_LINES, DATA_FULL, CODES_RANDOM);
  send_symbol(1'b1, ALL_LINES, DATA_FULL);
  wait_traffic();
  check_irq();
  reg_read(REG_SAT_COUNT, value);
  if (value == 0) fail("full-scale inputs saturated no output");
  result("saturated_samples", $sformatf("%0d", value));
  send_symbol(1'b0, ALL_LINES, DATA_ZERO, CODES_LINEAR);
  send_symbol(1'b0, ALL_LINES, DATA_ZERO, CODES_RANDOM);
  send_symbol(1'b1, ALL_LINES, DATA_ZERO);
  wait_traffic();
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Reset in mid-packet and mid-symbol, with an access in the first cycle
// after it
// ----------------------------------------------------------------------------
task automatic test_reset_traffic();
  /*verilator no_inline_task*/
  int unsigned tones;
  logic [31:0] value;
  bit          aborted;
  wait_fill();
  tones = min_int(8, MAX_TONES);
  for (int round = 0; round < 3; round++) begin
    set_tone_count(tones);
    set_lines(ALL_LINES);
    tb.u_sink.configure(SINK_RANDOM, seed + round);
    for (int t = 0; t < int'(tones); t++) send_packet(t, 8192, 2);
    for (int s = 0; s < 4; s++) send_symbol();
    case (round)
      0: wait_beats_in(tb.u_scoreboard.beats_in + tones * GROUPS + 1);
      1: wait_packets(tb.u_scoreboard.packets_accepted + 2);
      default: repeat (rng_range(rng, 40, 400)) @(posedge tb.clk);
    endcase
    if (round == 1) repeat (30) @(posedge tb.clk);
    apply_reset(rng_range(rng, 1, 6));
    tb.u_src.flush();
    tb.u_coef_src.flush();
    apb(1'b0, REG_STATUS, '0, '0, value, aborted);
    if (aborted) fail("first access after reset aborted");
    else check_read(REG_STATUS, value, last_slverr);
    wait_fill();
    check_images(MAX_TONES);
    check_counters();
  end
  set_tone_count(tones);
  set_lines(ALL_LINES);
  load_sets(tones, 8192, 2);
  send_symbol();
  wait_traffic();
  check_images(tones);
endtask

// ----------------------------------------------------------------------------
// LINE_ENABLE, CTRL and TONE_COUNT written around a symbol's first beat
// ----------------------------------------------------------------------------
// On an idle block the first beat is offered from a few cycles before the
// write's access phase ends to a few after, so the two meet in one cycle in
// some trials; the model applies such a write from the next symbol.
task automatic test_config_race();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(4, MAX_TONES);
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  set_lines(ALL_LINES);
  for (int target = 0; target < 3; target++) begin
    for (int offset = 0; offset < 7; offset++) begin
      in_beat_t beats[$];
      wait_traffic();
      repeat (8) @(posedge tb.clk);
      build_symbol(rng, take_symbol(), 1'b0, tone_count, ALL_LINES, DATA_POINTS, CODES_RANDOM,
                   FRAME_OK, 0, beats);
      fork
        begin
          case (target)
            0: set_lines(line_enable ^ line_set_t'(32'h1 << (offset % NUM_LINES)));
            1: reg_write(REG_CTRL, 32'(offset % 2));
            default: reg_write(REG_TONE_COUNT, 32'(tones));
          endcase
        end
        begin
          repeat (offset) @(posedge tb.clk);
          foreach (beats[i]) tb.u_src.push(beats[i]);
        end
      join
      wait_traffic();
      send_symbol();
    end
  end
  wait_traffic();
  result("config_write_meets_first_beat", $sformatf("%0d", tb.u_scoreboard.config_meets));
  if (tb.u_scoreboard.config_meets == 0) fail("no write met a symbol's first beat in one cycle");
  reg_write(REG_CTRL, 32'd0);
  check_counters();
endtask
