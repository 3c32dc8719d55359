// ============================================================================
// cwk_vce_tb_tests_hostpass.svh : host access loops beside an update pass
// ============================================================================

localparam int HOSTPASS_TONES = 256;
localparam int HOSTPASS_TONE = 263;
localparam int HOSTPASS_PERIOD = 20;
localparam logic [31:0] HOSTPASS_GATE = 32'h0000_04FF;
localparam int HOSTPASS_BOUND_SYMBOLS = 8;
localparam int HOSTPASS_MAX_DATA = 11;
localparam int HOSTPASS_FEED_AHEAD = 64;

// Full-load symbol of 256 tones, one beat every 17.5 cycles
localparam int HOSTPASS_SYMBOL_CYCLES = HOSTPASS_TONES * NUM_BEATS * 35 / 2;

typedef enum int {
  HOSTPASS_COEF_READ  = 0,
  HOSTPASS_TAP_READ   = 1,
  HOSTPASS_COEF_WRITE = 2
} hostpass_kind_e;

// ============================================================================
// Port monitor
// ============================================================================
bit hostpass_watching = 1'b0;
bit hostpass_feeding = 1'b0;
longint unsigned hostpass_sync_first;
longint unsigned hostpass_sync_last;
longint unsigned hostpass_pass_end;
longint unsigned hostpass_commands[$];
logic [DATA_W-1:0] hostpass_words[$];
int unsigned hostpass_slots;
longint unsigned hostpass_longest_wait;

// Every event is sampled half a cycle ahead of the edge that takes it, so
// the differences between them are exact cycle counts.
task automatic hostpass_monitor(input hostpass_kind_e kind, input int unsigned address,
                                input int unsigned last_commit);
  /*verilator no_inline_task*/
  tuser_in_t       user;
  bit              hit;
  longint unsigned command;

  while (hostpass_watching) begin
    @(negedge tb.clk);
    if (!tb.rst_n) continue;

    // sync symbol at the ingress
    user = tuser_in_t'(tb.s_axis_tuser);
    if (tb.s_axis_tvalid === 1'b1 && tb.s_axis_tready === 1'b1 && user.sync) begin
      if (hostpass_sync_first == 0) hostpass_sync_first = tb.cycle;
      if (tb.s_axis_tlast && hostpass_sync_last == 0) hostpass_sync_last = tb.cycle;
    end

    // end of the pass
    if (hostpass_sync_last != 0 && hostpass_pass_end == 0 && tb.coef_ram_wr_en === 1'b1 &&
        int'(tb.coef_ram_wr_addr) == last_commit) begin
      hostpass_pass_end = tb.cycle;
    end

    // HOST_CMD access phases
    if (tb.psel && tb.penable && tb.pready === 1'b1 && tb.pwrite && tb.paddr == REG_HOST_CMD &&
        tb.pslverr === 1'b0) begin
      hostpass_commands.push_back(tb.cycle);
    end

    // host accesses at the RAM port
    case (kind)
      HOSTPASS_COEF_READ: hit = tb.coef_ram_rd_en === 1'b1 && int'(tb.coef_ram_rd_addr) == address;
      HOSTPASS_TAP_READ: hit = tb.tap_ram_rd_en === 1'b1 && int'(tb.tap_ram_rd_addr) == address;
      default: hit = tb.coef_ram_wr_en === 1'b1 && int'(tb.coef_ram_wr_addr) == address;
    endcase
    if (hit) begin
      if (hostpass_commands.size() == 0) begin
        fail($sformatf(
             "host word %0d at the RAM port in cycle %0d with no HOST_CMD", address, tb.cycle));
      end else begin
        command = hostpass_commands.pop_front();
        if (tb.cycle - command > hostpass_longest_wait) hostpass_longest_wait = tb.cycle - command;
      end
      if (kind == HOSTPASS_COEF_WRITE) begin
        if (hostpass_words.size() == 0) begin
          fail("host write at the RAM port with no word written");
        end else if (tb.coef_ram_wr_data !== hostpass_words[0]) begin
          fail($sformatf(
               "host write of %032h at the RAM port, HOST_WDATA held %032h",
               tb.coef_ram_wr_data,
               hostpass_words[0]
               ));
        end
        if (hostpass_words.size() != 0) void'(hostpass_words.pop_front());
      end
      hostpass_slots++;
    end
  end
endtask

// Data symbols at full load until the pass ends
task automatic hostpass_feed(input int unsigned tones);
  /*verilator no_inline_task*/
  int unsigned sent;
  sent = 0;
  while (hostpass_feeding && sent < HOSTPASS_MAX_DATA && hostpass_pass_end == 0) begin
    if (tb.u_src.pending() < HOSTPASS_FEED_AHEAD) begin
      send_symbol(data_symbol(), tones, ALL_LINES, DATA_SMALL);
      sent++;
    end
    @(posedge tb.clk);
  end
endtask

// ============================================================================
// Host loop beside the pass of one sync symbol
// ============================================================================
// The loop starts with the sync symbol's first beat and runs until the
// pass's last commit write, the write of word W - 1 of tone N - 1. It starts
// a HOST_CMD every period cycles, or as soon as the access before it has
// ended, and checks every access against the model's RAM image.
task automatic hostpass_measure(input string label, input hostpass_kind_e kind,
                                input int unsigned address, input int unsigned tones,
                                input int unsigned period, input int unsigned symbol_cycles);
  /*verilator no_inline_task*/
  int                           ram;
  int unsigned                  commands;
  longint unsigned              next_command;
  longint unsigned              give_up;
  longint unsigned              bound;
  longint unsigned              length;
  logic            [DATA_W-1:0] written;
  bit              [DATA_W-1:0] expected;
  logic            [      31:0] value;
  int unsigned                  polls;
  int                           epoch_before;

  ram   = (kind == HOSTPASS_TAP_READ) ? MODEL_RAM_TAP : MODEL_RAM_COEF;
  bound = longint'(HOSTPASS_BOUND_SYMBOLS) * symbol_cycles;
  if (cwk_model_pass_pending() != 0) wait_pass_done(PASS_BOUND);
  epoch_before = cwk_model_epoch();

  // host window set up ahead of the sync symbol
  reg_write(REG_HOST_ADDR, host_address(ram, address));
  written = '0;
  if (kind == HOSTPASS_COEF_WRITE) begin
    for (int i = 1; i < NUM_HOST_DATA_REGS; i++) begin
      written[32*i+:32] = rng_next(rng);
      reg_write(REG_HOST_WDATA0 + 12'(4 * i), written[32*i+:32]);
    end
  end

  // monitor, sync symbol and full-load feed
  hostpass_sync_first   = 0;
  hostpass_sync_last    = 0;
  hostpass_pass_end     = 0;
  hostpass_slots        = 0;
  hostpass_longest_wait = 0;
  hostpass_commands.delete();
  hostpass_words.delete();
  hostpass_watching = 1'b1;
  hostpass_feeding  = 1'b1;
  tb.u_src.configure(SRC_FIXED_RATE, seed);
  send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
  fork
    hostpass_monitor(kind, address, (tones - 1) * COEF_STRIDE + COEF_WORDS - 1);
    hostpass_feed(tones);
  join_none
  while (hostpass_sync_first == 0) @(posedge tb.clk);

  // A host access may wait for the whole pass, so the guard lies past the
  // pass bound and the feed.
  give_up      = hostpass_sync_first + (longint'(HOSTPASS_MAX_DATA) + 2) * symbol_cycles;
  commands     = 0;
  next_command = tb.cycle;
  while (hostpass_pass_end == 0 && tb.cycle < give_up) begin
    if (kind == HOSTPASS_COEF_WRITE) begin
      written[31:0] = rng_next(rng);
      reg_write(REG_HOST_WDATA0, written[31:0]);
    end
    while (tb.cycle < next_command) @(posedge tb.clk);
    next_command = tb.cycle + longint'(period);
    if (kind == HOSTPASS_COEF_WRITE) hostpass_words.push_back(written);
    reg_write(REG_HOST_CMD, {31'd0, kind == HOSTPASS_COEF_WRITE});
    if (last_slverr) begin
      fail($sformatf("HOST_CMD %0d refused", commands));
      if (kind == HOSTPASS_COEF_WRITE) void'(hostpass_words.pop_back());
      break;
    end
    commands++;

    polls = 0;
    do begin
      reg_read(REG_HOST_STATUS, value);
      polls++;
    end while (!value[HOST_STATUS_DONE] && tb.cycle < give_up + longint'(symbol_cycles));
    if (!value[HOST_STATUS_DONE]) begin
      fail($sformatf("host access %0d not done after %0d polls", commands, polls));
      break;
    end
    cwk_model_host_done();

    if (kind != HOSTPASS_COEF_WRITE) begin
      cwk_model_ram_read(ram, int'(address), expected);
      reg_read(REG_HOST_RDATA0, value);
      if (value !== expected[31:0]) begin
        fail($sformatf(
             "host read %0d: HOST_RDATA0 %08h, model %08h", commands, value, expected[31:0]));
      end
    end
  end
  hostpass_feeding = 1'b0;

  // the rest of the last read word
  if (kind != HOSTPASS_COEF_WRITE) begin
    for (int i = 1; i < NUM_HOST_DATA_REGS; i++) begin
      reg_read(REG_HOST_RDATA0 + 12'(4 * i), value);
      if (value !== expected[32*i+:32]) begin
        fail($sformatf("host read: HOST_RDATA%0d %08h, model %08h", i, value, expected[32*i+:32]));
      end
    end
  end

  // pass length against the bound
  if (hostpass_pass_end == 0) begin
    fail($sformatf("no pass ended within %0d symbols of the sync symbol", HOSTPASS_MAX_DATA + 2));
    wait_traffic();
    wait_pass_done(PASS_BOUND);
    repeat (4) @(posedge tb.clk);
  end
  if (hostpass_pass_end != 0) begin
    length = hostpass_pass_end - hostpass_sync_last;
    $display(
        "RESULT %s pass_length_symbols=%0.2f cycles=%0d limit=%0d host_accesses=%0d longest_host_wait=%0d",
        label, real'(length) / real'(symbol_cycles), length, HOSTPASS_BOUND_SYMBOLS, commands,
        hostpass_longest_wait);
    if (length > bound) begin
      fail($sformatf(
           "pass ended %0d cycles after the sync symbol's last beat, past %0d symbols",
           length,
           HOSTPASS_BOUND_SYMBOLS
           ));
    end
  end
  if (commands == 0) fail("no host access started while the pass ran");
  if (hostpass_slots != commands) begin
    fail($sformatf("%0d host accesses, %0d at the RAM port", commands, hostpass_slots));
  end

  // images after the traffic
  wait_traffic();
  wait_pass_done(PASS_BOUND);
  hostpass_watching = 1'b0;
  if (cwk_model_epoch() != (epoch_before + 1) % 256) fail("not exactly one pass completed");
  reg_read(REG_PASS_COUNT, value);
  tb.u_src.configure(SRC_BACK_TO_BACK, seed);
  check_coef_image(tones);
  check_tap_image(tones);
  cwk_model_ram_read(ram, int'(address), expected);
  if (kind == HOSTPASS_TAP_READ) written = tb.u_tap_ram.peek(address);
  else written = tb.u_coef_ram.peek(address);
  if (written !== expected) begin
    fail($sformatf("host word %0d holds %032h, model %032h", address, written, expected));
  end
  $display("%s: checks ended in cycle %0d", label, tb.cycle);
endtask

// ============================================================================
// Host loops beside a 256-tone pass at full load
// ============================================================================
// Tone 263 lies outside the count, so neither the lanes nor the pass touch
// the host word.
task automatic test_host_loop_256(input string label, input hostpass_kind_e kind);
  /*verilator no_inline_task*/
  int unsigned              address;
  logic        [DATA_W-1:0] word;

  if (HOSTPASS_TONE >= MAX_TONES) begin
    fail("the build has no tone 263");
    return;
  end
  set_sync_log2(4);
  next_symbol = 17;
  set_tone_count(HOSTPASS_TONES);
  backdoor_taps(HOSTPASS_TONES, TAPS_UNITY);
  backdoor_coefs(HOSTPASS_TONES, 256);
  reg_write(REG_GATE, HOSTPASS_GATE);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);

  // host word
  if (kind == HOSTPASS_TAP_READ) begin
    address = HOSTPASS_TONE * 4;
    word    = gen_tap_word(rng, TAPS_RANDOM);
    tb.u_tap_ram.poke(address, word);
  end else begin
    address = HOSTPASS_TONE * COEF_STRIDE;
    word    = gen_coef_word(rng, 4096);
    tb.u_coef_ram.poke(address, word);
  end
  cwk_model_ram_write((kind == HOSTPASS_TAP_READ) ? MODEL_RAM_TAP : MODEL_RAM_COEF, int'(address),
                      word);

  seed_gate_pilots(HOSTPASS_TONES);
  hostpass_measure(label, kind, address, HOSTPASS_TONES, HOSTPASS_PERIOD, HOSTPASS_SYMBOL_CYCLES);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic dispatch_hostpass(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "host_read_loop_256":     test_host_loop_256(name, HOSTPASS_COEF_READ);
    "host_read_loop_256_tap": test_host_loop_256(name, HOSTPASS_TAP_READ);
    "host_write_loop_256":    test_host_loop_256(name, HOSTPASS_COEF_WRITE);
    default:                  found = 1'b0;
  endcase
endtask
