// ============================================================================
// cwk_pcd_tb_tests_sets.svh : coefficient packet, commit and host read tests
// ============================================================================

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Queues the beats of a symbol from index first up to, not including, last
task automatic push_beats(ref in_beat_t beats[$], input int first, input int last);
  /*verilator no_inline_task*/
  for (int i = first; i < last && i < beats.size(); i++) tb.u_src.push(beats[i]);
endtask

// Sends tone's first beat, waits until it is accepted, then sends a packet
// for the tone and waits until the packet is accepted, so that its commit
// waits for the tone in flight.
task automatic packet_behind_first_beat(ref in_beat_t beats[$], input int unsigned tone,
                                        input int unsigned sent);
  /*verilator no_inline_task*/
  longint unsigned packets;
  longint unsigned target;
  int              upto;
  upto   = (int'(tone * GROUPS) + 1 < beats.size()) ? int'(tone * GROUPS) + 1 : beats.size();
  target = tb.u_scoreboard.beats_in + longint'(upto) - longint'(sent);
  push_beats(beats, int'(sent), upto);
  wait_beats_in(target);
  packets = tb.u_scoreboard.packets_accepted;
  send_packet(tone, 8192, 2);
  wait_packets(packets + tb.u_scoreboard.packets_dropped + 1);
endtask

// ----------------------------------------------------------------------------
// A framing error at every beat position of a tone in flight, with a commit
// pending for that tone
// ----------------------------------------------------------------------------
task automatic test_frame_in_flight();
  /*verilator no_inline_task*/
  int unsigned tones;
  frame_kind_e kinds[] = '{FRAME_WRONG_GROUP, FRAME_EARLY_LAST, FRAME_RESTART, FRAME_WRONG_TONE,
                           FRAME_MASK_CHANGE};
  tones = min_int(4, MAX_TONES);
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  set_lines(ALL_LINES);
  foreach (kinds[k]) begin
    for (int position = 0; position <= GROUPS; position++) begin
      in_beat_t    beats[$];
      int unsigned tone;
      int unsigned error_beat;
      longint unsigned base;
      tone       = (tones > 1) ? 1 : 0;
      error_beat = tone * GROUPS + position;
      if (error_beat >= tones * GROUPS) continue;
      if (kinds[k] == FRAME_RESTART && error_beat == 0) continue;
      build_symbol(rng, take_symbol(), 1'b0, tone_count, ALL_LINES, DATA_POINTS, CODES_RANDOM,
                   kinds[k], error_beat, beats);
      base = tb.u_scoreboard.beats_in;
      packet_behind_first_beat(beats, tone, 0);
      push_beats(beats, int'(tone * GROUPS) + 1, beats.size());
      // the next symbol shows the tone with its new set
      send_symbol();
      wait_traffic();
      if (tb.u_scoreboard.beats_in - base != longint'(beats.size()) + longint'(tones * GROUPS)) begin
        fail($sformatf("error at beat %0d of tone %0d: %0d beats in, %0d sent", position, tone,
                       tb.u_scoreboard.beats_in - base, longint'(beats.size()) + longint'(tones * GROUPS)));
      end
    end
  end
  check_images(tones);
  check_counters();
endtask

// ----------------------------------------------------------------------------
// A packet for a tone in flight, and two packets for one tone back to back
// ----------------------------------------------------------------------------
task automatic test_packet_flight();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(8, MAX_TONES);
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  set_lines(ALL_LINES);
  for (int round = 0; round < 4; round++) begin
    in_beat_t    beats[$];
    int unsigned tone;
    tone = rng_below(rng, tones);
    build_symbol(rng, take_symbol(), 1'b0, tone_count, ALL_LINES, DATA_POINTS, CODES_RANDOM,
                 FRAME_OK, 0, beats);
    packet_behind_first_beat(beats, tone, 0);
    push_beats(beats, int'(tone * GROUPS) + 1, beats.size());
    send_symbol();
    wait_traffic();
  end
  check_images(tones);
  check_counters();
endtask

task automatic test_packet_b2b();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(8, MAX_TONES);
  set_tone_count(tones);
  set_lines(ALL_LINES);
  for (int round = 0; round < 4; round++) begin
    int unsigned tone;
    tone = rng_below(rng, tones);
    send_packet(tone, 8192, 2);
    send_packet(tone, 8192, 2);
    if (round % 2 == 1) begin
      send_symbol();
      send_packet(tone, 8192, 2);
      send_packet(tone, 8192, 2);
    end
    tb.u_coef_src.wait_idle();
    send_symbol();
    wait_traffic();
    wait_commits();
    check_images(tones);
  end
  send_symbol();
  wait_traffic();
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Packets cut short, missing TLAST, bad tone, bad order
// ----------------------------------------------------------------------------
task automatic test_packet_faults();
  /*verilator no_inline_task*/
  int unsigned  tones;
  logic  [31:0] value;
  packet_kind_e kinds[] = '{PKT_SHORT, PKT_NO_LAST, PKT_BAD_TONE, PKT_BAD_ORDER};
  tones = min_int(8, MAX_TONES);
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  set_lines(ALL_LINES);
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_PACKET_DROP));
  foreach (kinds[k]) begin
    for (int trial = 0; trial < 3; trial++) begin
      send_packet(rng_below(rng, tones), 8192, 2, kinds[k]);
      send_packet(rng_below(rng, tones), 8192, 2);
    end
    tb.u_coef_src.wait_idle();
    wait_commits();
    check_images(tones);
    check_irq();
    reg_read(REG_EVENT_STATUS, value);
    reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_PACKET_DROP));
    check_irq();
    send_symbol();
    wait_traffic();
  end
  // a short packet of one beat, and TLAST missing up to a packet's end
  send_packet(0, 8192, 2, PKT_NO_LAST);
  send_packet(1 % tones, 8192, 2, PKT_NO_LAST);
  send_packet(2 % tones, 8192, 2);
  tb.u_coef_src.wait_idle();
  wait_commits();
  check_images(tones);
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Packets streaming during traffic, with faults and backpressure
// ----------------------------------------------------------------------------
task automatic test_packet_traffic();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(16, MAX_TONES);
  set_tone_count(tones);
  set_lines(ALL_LINES);
  tb.u_src.configure(SRC_RANDOM_GAPS, seed);
  tb.u_sink.configure(SINK_RANDOM, seed);
  tb.u_coef_src.configure(seed, 20, 6);
  for (int s = 0; s < 12; s++) begin
    send_symbol(s % 5 == 4, (s % 3 == 2) ? line_set_t'(rng_next(rng)) : ALL_LINES);
    for (int p = 0; p < 4; p++) begin
      packet_kind_e kind;
      int unsigned  tone;
      kind = PKT_OK;
      if (rng_below(rng, 8) == 0) kind = packet_kind_e'(rng_range(rng, 1, 4));
      tone = rng_below(rng, tones);
      send_packet(tone, 8192, 3, kind);
    end
    if (s == 6) set_lines(line_set_t'(rng_next(rng)));
  end
  tb.u_coef_src.wait_idle();
  wait_traffic();
  wait_commits();
  check_images(tones);
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Commit length and the hold of the tone's first beat
// ----------------------------------------------------------------------------
task automatic test_commit_hold();
  /*verilator no_inline_task*/
  int unsigned     tones;
  longint unsigned worst_hold;
  longint unsigned commit_max;
  tones      = min_int(8, MAX_TONES);
  worst_hold = 0;
  commit_max = 0;
  set_tone_count(tones);
  set_lines(ALL_LINES);
  for (int round = 0; round < 4; round++) begin
    in_beat_t        beats[$];
    int unsigned     tone;
    longint unsigned packet_cycle;
    longint unsigned first_write;
    longint unsigned last_write;
    longint unsigned first_beat;
    longint unsigned packets;
    longint unsigned beats_before;
    tone = 1 + (round % (tones - 1));
    build_symbol(rng, take_symbol(), 1'b0, tone_count, ALL_LINES, DATA_POINTS, CODES_RANDOM,
                 FRAME_OK, 0, beats);

    // the tones before, then the packet, then the tone's first beat at once
    push_beats(beats, 0, int'(tone * GROUPS));
    wait_traffic();
    packets = tb.u_scoreboard.packets_accepted;
    send_packet(tone, 8192, 2);
    wait_packets(packets + tb.u_scoreboard.packets_dropped + 1);
    packet_cycle = tb.u_scoreboard.last_packet_cycle;
    beats_before = tb.u_scoreboard.beats_in;
    push_beats(beats, int'(tone * GROUPS), beats.size());

    // watch the commit's writes and the first beat's acceptance; the ports
    // read just after an edge hold what the next edge samples
    first_write = 0;
    last_write  = 0;
    first_beat  = 0;
    while ((first_beat == 0 || last_write == 0 || tb.u_scoreboard.cycle < last_write + 4) &&
           tb.u_scoreboard.cycle < packet_cycle + 10_000) begin
      @(posedge tb.clk);
      #1;
      if (tb.ff_ram_wr_en && int'(tb.ff_ram_wr_addr) / SP == int'(tone)) begin
        if (first_write == 0) first_write = tb.u_scoreboard.cycle + 1;
        last_write = tb.u_scoreboard.cycle + 1;
      end
      if (tb.fb_ram_wr_en && int'(tb.fb_ram_wr_addr) / SB == int'(tone)) begin
        if (first_write == 0) first_write = tb.u_scoreboard.cycle + 1;
        last_write = tb.u_scoreboard.cycle + 1;
      end
      if (first_beat == 0 && tb.u_scoreboard.beats_in > beats_before) begin
        first_beat = tb.u_scoreboard.cycle;
      end
    end
    if (first_write == 0) begin
      fail($sformatf("no commit of tone %0d seen", tone));
    end else begin
      result($sformatf("commit_cycles_%0d", round), $sformatf("%0d", last_write - first_write + 1));
      result($sformatf("first_beat_hold_%0d", round), $sformatf("%0d", first_beat - packet_cycle));
      if (last_write - first_write + 1 > longint'(COMMIT_CYCLES)) begin
        fail($sformatf("commit of tone %0d took %0d cycles, more than %0d", tone,
                       last_write - first_write + 1, COMMIT_CYCLES));
      end
      if (first_beat < last_write) begin
        fail($sformatf("first beat of tone %0d accepted at cycle %0d, before its commit ended at %0d",
                       tone, first_beat, last_write));
      end
      if (last_write - first_write + 1 > commit_max) commit_max = last_write - first_write + 1;
      if (first_beat - packet_cycle > worst_hold) worst_hold = first_beat - packet_cycle;
    end
    wait_traffic();
  end
  result("commit_cycles_max", $sformatf("%0d", commit_max));
  result("first_beat_hold_max", $sformatf("%0d", worst_hold));
  wait_commits();
  check_images(tones);
  check_counters();
endtask

// ----------------------------------------------------------------------------
// Host reads of both RAMs, idle and under traffic
// ----------------------------------------------------------------------------
task automatic test_host_read();
  /*verilator no_inline_task*/
  int unsigned       tones;
  logic [DATA_W-1:0] word;
  logic [31:0]       value;
  tones = min_int(8, MAX_TONES);
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  set_lines(ALL_LINES);
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_HOST_DONE));
  for (int i = 0; i < 12; i++) begin
    host_read(1'b0, rng_below(rng, tones * SB), word);
    host_read(1'b1, rng_below(rng, tones * SP), word);
  end
  check_irq();
  reg_read(REG_EVENT_STATUS, value);

  // under traffic; the datapath reads of the same RAM come first
  tb.u_src.configure(SRC_BACK_TO_BACK, seed);
  for (int s = 0; s < 6; s++) send_symbol();
  for (int i = 0; i < 8; i++) begin
    host_read(1'b1, rng_below(rng, tones * SP), word);
    host_read(1'b0, rng_below(rng, tones * SB), word);
  end

  // a command while a read is busy may be refused or follow the first
  reg_write(REG_HOST_ADDR, 32'h8000_0000);
  reg_write(REG_HOST_CMD, 32'd1);
  tb.u_scoreboard.apb_check_skip = 1'b1;
  reg_write(REG_HOST_CMD, 32'd1);
  result("host_cmd_second_refused", $sformatf("%0d", last_slverr));
  tb.u_scoreboard.apb_check_skip = 1'b0;
  begin
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      reg_observe(REG_HOST_STATUS, status);
      polls++;
    end while (!status[HOST_STATUS_DONE] && polls < POLL_LIMIT);
    pcd_model_host_done();
    for (int i = 0; i < 4; i++) reg_read(REG_HOST_RDATA0 + 12'(4 * i), value);
  end
  wait_traffic();
  check_counters();
endtask

// ----------------------------------------------------------------------------
// The first beat of a tone offered across the last beat of a packet for it
// ----------------------------------------------------------------------------
// The offer moves from a few packet beats before the last one to after it,
// so the beat is accepted before, with or after the packet's last beat; the
// model orders the two within a cycle as the specification does.
task automatic test_commit_race();
  /*verilator no_inline_task*/
  int unsigned tones;
  int unsigned same_cycle;
  tones      = min_int(8, MAX_TONES);
  same_cycle = 0;
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  set_lines(ALL_LINES);
  for (int offset = 6; offset >= -2; offset--) begin
    in_beat_t        beats[$];
    int unsigned     tone;
    longint unsigned beats_before;
    longint unsigned first_beat;
    tone = 1 + (int'(offset + 2) % int'(tones - 1));
    build_symbol(rng, take_symbol(), 1'b0, tone_count, ALL_LINES, DATA_POINTS, CODES_RANDOM,
                 FRAME_OK, 0, beats);
    push_beats(beats, 0, int'(tone * GROUPS));
    wait_traffic();
    send_packet(tone, 8192, 2);
    if (offset >= 0) begin
      while (tb.u_coef_src.pending() > offset && tb.rst_n) @(posedge tb.clk);
    end else begin
      tb.u_coef_src.wait_idle();
      repeat (-offset) @(posedge tb.clk);
    end
    beats_before = tb.u_scoreboard.beats_in;
    push_beats(beats, int'(tone * GROUPS), beats.size());
    while (tb.u_scoreboard.beats_in == beats_before) @(posedge tb.clk);
    first_beat = tb.u_scoreboard.cycle;
    tb.u_coef_src.wait_idle();
    if (first_beat == tb.u_scoreboard.last_packet_cycle) same_cycle++;
    result($sformatf("commit_race_offset_%0d", offset),
           $sformatf("%0d", longint'(first_beat) - longint'(tb.u_scoreboard.last_packet_cycle)));
    wait_traffic();
    send_symbol();
    wait_traffic();
  end
  result("commit_race_same_cycle", $sformatf("%0d", same_cycle));
  wait_commits();
  check_images(tones);
  check_counters();
endtask
