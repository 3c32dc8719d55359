// ============================================================================
// cwk_pcd_tb_tests_meet.svh : requests that meet, and the held restart beat
// ============================================================================

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
localparam int MEET_FIRST = -8;
localparam int MEET_LAST = 16;

// A one-beat packet with TLAST is cut short and dropped, which raises
// PACKET_DROP and counts in DROP_COUNT. A register access starts offset
// cycles after the beat is queued, or before it when offset is negative.
// Returns the cycle of the dropping beat and the cycle of the access: the
// access phase of a write, the setup phase of a read.
task automatic drop_with_access(input int offset, input bit write,
                                input logic [11:0] address, input logic [31:0] data,
                                output longint unsigned drop_cycle,
                                output longint unsigned access_cycle,
                                output logic [31:0] value);
  /*verilator no_inline_task*/
  coef_beat_t      beat;
  longint unsigned drops;
  drops     = tb.u_scoreboard.packets_dropped;
  beat.data = gen_coef_word(rng, 4096);
  beat.last = 1'b1;
  value     = '0;
  @(posedge tb.clk);
  fork
    begin
      repeat ((offset < 0) ? -offset : 0) @(posedge tb.clk);
      tb.u_coef_src.push(beat);
    end
    begin
      repeat ((offset > 0) ? offset : 0) @(posedge tb.clk);
      // the scoreboard records the access at the edge that ends it, after
      // this process may have resumed
      if (write) begin
        reg_write(address, data);
        #1 access_cycle = tb.u_scoreboard.last_write_cycle;
      end else begin
        reg_observe(address, value);
        #1 access_cycle = tb.u_scoreboard.last_read_setup_cycle;
      end
    end
  join
  while (tb.u_scoreboard.packets_dropped == drops && tb.rst_n) @(posedge tb.clk);
  drop_cycle = tb.u_scoreboard.last_drop_cycle;
  repeat (8) @(posedge tb.clk);
endtask

// Cycles from a dropping beat to the edge at which the register first
// shows it, found by reads whose setup phase sweeps across that edge. A
// read returns the value held in its setup phase, so a register updated at
// edge n is first seen by a read set up in cycle n + 1.
task automatic calibrate_drop(input logic [11:0] address, input logic [31:0] bit_mask,
                              input logic [11:0] clear_address, input logic [31:0] clear_data,
                              output int delay);
  /*verilator no_inline_task*/
  int seen_first;
  int unseen_last;
  seen_first  = 1 << 30;
  unseen_last = -1;
  for (int offset = MEET_FIRST; offset <= MEET_LAST; offset++) begin
    longint unsigned drop_cycle;
    longint unsigned setup_cycle;
    logic [31:0]     value;
    reg_write(clear_address, clear_data);
    repeat (4) @(posedge tb.clk);
    drop_with_access(offset, 1'b0, address, '0, drop_cycle, setup_cycle, value);
    $display("meet: read 0x%03h set up %0d cycles after the drop: 0x%08h", address,
             longint'(setup_cycle) - longint'(drop_cycle), value);
    if ((value & bit_mask) != 0) begin
      if (int'(setup_cycle - drop_cycle) < seen_first) seen_first = int'(setup_cycle - drop_cycle);
    end else if (int'(setup_cycle) - int'(drop_cycle) > unseen_last) begin
      unseen_last = int'(setup_cycle) - int'(drop_cycle);
    end
  end
  reg_write(clear_address, clear_data);
  delay = seen_first - 1;
  if (seen_first == (1 << 30) || unseen_last != seen_first - 1) begin
    fail($sformatf("0x%03h: no single edge at which a drop shows (first seen %0d, last unseen %0d)",
                   address, seen_first, unseen_last));
  end
  result($sformatf("meet_drop_to_0x%03h", address), $sformatf("%0d", delay));
endtask

// ----------------------------------------------------------------------------
// An event raised in the cycle its status bit is cleared
// ----------------------------------------------------------------------------
// PACKET_DROP is raised a fixed number of cycles after the dropping beat,
// measured first. A write of 1 to its bit then sweeps across that edge:
// a clear before the raise leaves the bit set, one in the same cycle leaves
// it set, and one after it clears it.
task automatic test_meet_event_clear();
  /*verilator no_inline_task*/
  logic [31:0] drop_bit;
  int          delay;
  int unsigned meets;
  drop_bit = 32'(1 << EVENT_PACKET_DROP);
  meets    = 0;
  calibrate_drop(REG_EVENT_STATUS, drop_bit, REG_EVENT_STATUS, drop_bit, delay);
  for (int offset = MEET_FIRST; offset <= MEET_LAST; offset++) begin
    longint unsigned drop_cycle;
    longint unsigned clear_cycle;
    longint unsigned raise_cycle;
    logic [31:0]     value;
    logic [31:0]     unused;
    bit              expected;
    repeat (4) @(posedge tb.clk);
    drop_with_access(offset, 1'b1, REG_EVENT_STATUS, drop_bit, drop_cycle, clear_cycle, unused);
    raise_cycle = drop_cycle + longint'(delay);
    expected    = raise_cycle >= clear_cycle;
    if (raise_cycle == clear_cycle) meets++;
    reg_observe(REG_EVENT_STATUS, value);
    $display("meet: raise at edge %0d, clear at edge %0d, PACKET_DROP %0b", raise_cycle,
             clear_cycle, value[EVENT_PACKET_DROP]);
    if (value[EVENT_PACKET_DROP] != expected) begin
      fail($sformatf("PACKET_DROP raised at edge %0d, cleared at edge %0d: bit %0b, expected %0b",
                     raise_cycle, clear_cycle, value[EVENT_PACKET_DROP], expected));
    end
    // the model saw the drop and the clear in its own order
    reg_write(REG_EVENT_STATUS, drop_bit);
  end
  result("meet_event_clear_same_cycle", $sformatf("%0d", meets));
  if (meets == 0) fail("no clear met the raise of its event in one cycle");
  check_counters();
endtask

// ----------------------------------------------------------------------------
// A counter increment in the cycle of COUNTER_CLEAR
// ----------------------------------------------------------------------------
// DROP_COUNT shows a drop at an edge measured first. A clear at that edge or
// later must leave it 0, and a clear two or more cycles earlier must leave
// the later increment counted. A clear one cycle earlier meets the increment
// before the counter's own register, and either outcome is reported.
task automatic test_meet_counter_clear();
  /*verilator no_inline_task*/
  int          delay;
  int unsigned meets;
  int unsigned early_zero;
  meets      = 0;
  early_zero = 0;
  calibrate_drop(REG_DROP_COUNT, 32'hFFFF_FFFF, REG_COUNTER_CLEAR, 32'd1, delay);
  for (int offset = MEET_FIRST; offset <= MEET_LAST; offset++) begin
    longint unsigned drop_cycle;
    longint unsigned clear_cycle;
    longint unsigned count_cycle;
    logic [31:0]     value;
    logic [31:0]     unused;
    reg_write(REG_COUNTER_CLEAR, 32'd1);
    repeat (4) @(posedge tb.clk);
    drop_with_access(offset, 1'b1, REG_COUNTER_CLEAR, 32'd1, drop_cycle, clear_cycle, unused);
    count_cycle = drop_cycle + longint'(delay);
    reg_observe(REG_DROP_COUNT, value);
    $display("meet: increment at edge %0d, clear at edge %0d, DROP_COUNT %0d", count_cycle,
             clear_cycle, value);
    if (count_cycle == clear_cycle) meets++;
    if (clear_cycle >= count_cycle && value != 0) begin
      fail($sformatf("DROP_COUNT increment at edge %0d, clear at edge %0d: %0d, expected 0",
                     count_cycle, clear_cycle, value));
    end else if (clear_cycle + 2 <= count_cycle && value != 1) begin
      fail($sformatf("DROP_COUNT increment at edge %0d, clear at edge %0d: %0d, expected 1",
                     count_cycle, clear_cycle, value));
    end else if (clear_cycle + 1 == count_cycle) begin
      result("meet_counter_clear_one_before", $sformatf("%0d", value));
      if (value == 0) early_zero++;
    end
  end
  reg_write(REG_COUNTER_CLEAR, 32'd1);
  result("meet_counter_clear_same_cycle", $sformatf("%0d", meets));
  if (meets == 0) fail("no clear met a counter increment in one cycle");
  check_counters();
endtask

// ----------------------------------------------------------------------------
// A host read of a word that a commit writes
// ----------------------------------------------------------------------------
// A packet for an idle tone commits once its last beat is in. HOST_ADDR names
// one of the tone's words, and HOST_CMD is written at a delay after the
// packet is queued that sweeps across the cycle the commit writes that word.
// The read must return the old or the new word.
task automatic host_read_word(output logic [DATA_W-1:0] word, output bit done);
  /*verilator no_inline_task*/
  logic [31:0] status;
  logic [31:0] part;
  int          polls;
  word = '0;
  done = 1'b0;
  reg_write(REG_HOST_CMD, 32'd1);
  if (last_slverr) begin
    fail("HOST_CMD refused");
    return;
  end
  polls = 0;
  do begin
    reg_observe(REG_HOST_STATUS, status);
    polls++;
  end while (!status[HOST_STATUS_DONE] && polls < POLL_LIMIT && tb.rst_n);
  if (!status[HOST_STATUS_DONE]) begin
    fail("host read never completed");
    return;
  end
  pcd_model_host_done();
  for (int i = 0; i < 4; i++) begin
    reg_observe(REG_HOST_RDATA0 + 12'(4 * i), part);
    word[32*i+:32] = part;
  end
  done = 1'b1;
endtask

task automatic test_meet_host_commit();
  /*verilator no_inline_task*/
  localparam int TRIALS = 24;
  localparam int STEP = (FILL_TONE_CYCLES + 12 + TRIALS - 1) / TRIALS;
  int unsigned tones;
  int unsigned meets;
  int unsigned old_words;
  int unsigned new_words;
  tones     = min_int(8, MAX_TONES);
  meets     = 0;
  old_words = 0;
  new_words = 0;
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  tb.u_scoreboard.write_cycles_enable = 1'b1;
  for (int trial = 0; trial < 2 * TRIALS; trial++) begin
    coef_beat_t        beats[$];
    bit                ff_ram;
    int unsigned       tone;
    int unsigned       word;
    int unsigned       address;
    int                delay;
    logic [DATA_W-1:0] old_word;
    logic [DATA_W-1:0] new_word;
    logic [DATA_W-1:0] seen;
    longint unsigned   packets;
    longint unsigned   written;
    longint            distance;
    bit                done;
    ff_ram  = trial % 2 == 1;
    tone    = (trial / 2) % tones;
    delay   = PACKET_BEATS - 6 + STEP * (trial / 2);
    word    = ff_ram ? WP / 2 : WB / 2;
    address = ff_ram ? ff_address(tone, word) : fb_address(tone, word);
    old_word = model_image(ff_ram ? MODEL_RAM_FF : MODEL_RAM_FB, address);
    build_packet(rng, tone, take_tag(), 8192, 2, PKT_OK, beats);
    new_word = beats[ff_ram ? WB + word : word].data;
    packets  = tb.u_scoreboard.packets_accepted;
    reg_write(REG_HOST_ADDR, {ff_ram, 14'd0, 17'(address)});
    @(posedge tb.clk);
    foreach (beats[i]) tb.u_coef_src.push(beats[i]);
    repeat ((delay > 0) ? delay : 0) @(posedge tb.clk);
    host_read_word(seen, done);
    while (tb.u_scoreboard.packets_accepted == packets && tb.rst_n) @(posedge tb.clk);
    if (!done) continue;
    if (seen === old_word) old_words++;
    else if (seen === new_word) new_words++;
    else fail($sformatf("host read of %s word %0d of tone %0d during its commit: %032h, old %032h, new %032h",
                        ff_ram ? "feedforward" : "feedback", word, tone, seen, old_word, new_word));
    wait_commits();
    written  = tb.u_scoreboard.write_cycle[tb.u_scoreboard.write_key(ff_ram, address)];
    distance = longint'(tb.u_scoreboard.host_read_cycle) - longint'(written);
    if (distance >= -4 && distance <= 4) meets++;
  end
  tb.u_scoreboard.write_cycles_enable = 1'b0;
  result("meet_host_commit_within_4", $sformatf("%0d", meets));
  result("meet_host_commit_old_new", $sformatf("%0d/%0d", old_words, new_words));
  if (meets == 0) fail("no host read met the commit's write of its word within 4 cycles");
  check_images(tones);
  check_counters();
endtask

// ----------------------------------------------------------------------------
// A restart beat held in the ingress while a packet for tone 0 commits
// ----------------------------------------------------------------------------
// A packet for tone 0 streams in but for its last beat. Symbol A sends tone 0
// and tone 1 whole and the first beats of tone 2, so three tones hold the
// feedback contexts. Tone 0 of symbol B then arrives with a new index, aborts
// tone 2 and waits in the holding entry. The packet's last beat follows, so
// tone 0 of B must wait for the commit and take the new set, which the
// scoreboard fixes at the tone's header read.
task automatic test_held_restart();
  /*verilator no_inline_task*/
  int unsigned tones;
  int unsigned cases;
  tones = min_int(8, MAX_TONES);
  cases = 0;
  if (GROUPS < 2 || tones < 4) begin
    fail("the held restart needs two beats a tone and four tones");
    return;
  end
  set_tone_count(tones);
  load_sets(tones, 8192, 2);
  set_lines(ALL_LINES);
  for (int position = 1; position < GROUPS; position++) begin
    coef_beat_t      packet[$];
    in_beat_t        symbol_a[$];
    in_beat_t        symbol_b[$];
    int unsigned     tag;
    int unsigned     symbol_b_index;
    longint unsigned base;
    longint unsigned held_cycle;
    longint unsigned packets;
    longint unsigned held;
    longint unsigned key;

    tag = take_tag();
    build_packet(rng, 0, int'(tag), 8192, 2, PKT_OK, packet);
    for (int i = 0; i < packet.size() - 1; i++) tb.u_coef_src.push(packet[i]);
    tb.u_coef_src.wait_idle();

    build_symbol(rng, take_symbol(), 1'b0, tone_count, ALL_LINES, DATA_POINTS, CODES_RANDOM,
                 FRAME_RESTART, 2 * GROUPS + position, symbol_a);
    symbol_b_index = take_symbol();
    build_symbol(rng, symbol_b_index, 1'b0, tone_count, ALL_LINES, DATA_POINTS, CODES_RANDOM,
                 FRAME_OK, 0, symbol_b);
    base = tb.u_scoreboard.beats_in;
    held = tb.u_scoreboard.held_starts;
    foreach (symbol_a[i]) tb.u_src.push(symbol_a[i]);
    tb.u_src.push(symbol_b[0]);
    wait_beats_in(base + longint'(symbol_a.size()) + 1);
    held_cycle = tb.u_scoreboard.cycle;
    if (tb.u_scoreboard.held_starts != held + 1) begin
      fail($sformatf("position %0d: tone 0 of the new symbol was not a held restart", position));
    end

    packets = tb.u_scoreboard.packets_accepted;
    tb.u_coef_src.push(packet[packet.size()-1]);
    while (tb.u_scoreboard.packets_accepted == packets && tb.rst_n) @(posedge tb.clk);
    for (int i = 1; i < symbol_b.size(); i++) tb.u_src.push(symbol_b[i]);
    wait_traffic();
    wait_commits();

    // the held tone took its set after the packet's last beat, and its tag
    key = {32'(symbol_b_index & 32'hFFFF), 32'd0};
    if (tb.u_scoreboard.held_resolve_cycle <= tb.u_scoreboard.last_packet_cycle) begin
      fail($sformatf("position %0d: the held tone took its set at cycle %0d, before the packet's last beat at %0d",
                     position, tb.u_scoreboard.held_resolve_cycle, tb.u_scoreboard.last_packet_cycle));
    end else if (tb.u_scoreboard.last_packet_cycle <= held_cycle) begin
      fail($sformatf("position %0d: the packet ended at cycle %0d, before the restart beat was held",
                     position, tb.u_scoreboard.last_packet_cycle));
    end else begin
      cases++;
    end
    if (!tb.u_scoreboard.egress_tag.exists(key)) begin
      fail($sformatf("position %0d: tone 0 of symbol %0d left no precoded beat", position,
                     symbol_b_index));
    end else if (tb.u_scoreboard.egress_tag[key] != tag) begin
      fail($sformatf("position %0d: tone 0 of symbol %0d left with tag %0d, the new set's is %0d",
                     position, symbol_b_index, tb.u_scoreboard.egress_tag[key], tag));
    end
  end
  result("held_restart_cases", $sformatf("%0d", cases));
  check_images(tones);
  check_counters();
endtask
