// ============================================================================
// cwk_vce_tb_tests_body.svh : bodies of the top-level tests
// ============================================================================

// ----------------------------------------------------------------------------
// Stream path with idle lines
// ----------------------------------------------------------------------------
task automatic test_smoke();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(16, MAX_TONES);
  set_tone_count(tones);
  send_data_symbols(2, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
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
      REG_LINE_STATE,
      REG_LINE_MASK,
      REG_LINE_EFFECTIVE,
      REG_LINE_PENDING,
      REG_HOST_STATUS,
      REG_HOST_RDATA0,
      REG_SYMBOL_COUNT,
      REG_MALFORMED_COUNT,
      REG_OVERRUN_COUNT,
      REG_PASS_COUNT,
      REG_LANE_BUSY_COUNT,
      REG_CYCLE_COUNT,
      REG_SAT_COUNT,
      REG_EPOCH,
      REG_LINE_STATS
  };
  logic [11:0] read_write[] = '{
      REG_CTRL,
      REG_SYNC_PERIOD,
      REG_PILOT_SHIFT,
      REG_PILOT_SEED,
      REG_EVENT_ENABLE,
      REG_HOST_ADDR,
      REG_HOST_WDATA0,
      REG_HOST_WDATA0 + 12'h4,
      REG_HOST_WDATA0 + 12'h8,
      REG_HOST_WDATA0 + 12'hC,
      REG_STEP_EXP0,
      REG_STEP_EXP0 + 12'h4,
      REG_STEP_EXP0 + 12'h8,
      REG_STEP_EXP0 + 12'hC,
      REG_UPDATE_CTRL,
      REG_CLIP_TRACK,
      REG_CLIP_JOIN,
      REG_GATE,
      REG_COLLAPSE_THRESH
  };
  logic [31:0] value;
  logic [11:0] odd_address;
  int unsigned tones;

  // reset value of every word, and PSLVERR on every hole
  for (int address = 0; address < 4096; address += 4) reg_read(12'(address), value);

  // addresses off the word grid are unmapped
  for (int i = 0; i < 16; i++) begin
    odd_address = {rng_next(rng) [11:2], 2'(1 + i % 3)};
    reg_read(odd_address, value);
    reg_write(odd_address, 32'd0);
  end
  reg_write(REG_CTRL | 12'h1, 32'd1);
  reg_read(REG_CTRL, value);

  // read-only registers refuse writes
  foreach (read_only[i]) begin
    reg_write(read_only[i], rng_next(rng));
    reg_read(read_only[i], value);
  end

  // read-write registers honour the strobes
  foreach (read_write[i]) begin
    for (int round = 0; round < 4; round++) begin
      value = rng_next(rng);
      reg_write(read_write[i], value, 4'(rng_below(rng, 16)));
      reg_read(read_write[i], value);
    end
  end
  for (int r = 0; r < NUM_TONE_SCALE_REGS; r++) begin
    value = rng_next(rng);
    reg_write(REG_TONE_SCALE0 + 12'(4 * r), value, 4'(rng_below(rng, 16)));
    reg_read(REG_TONE_SCALE0 + 12'(4 * r), value);
  end

  // write-only registers read as zero
  reg_write(REG_COUNTER_CLEAR, 32'd1);
  reg_read(REG_COUNTER_CLEAR, value);
  reg_read(REG_LINE_CMD, value);
  reg_read(REG_HOST_CMD, value);

  // refused values
  reg_write(REG_SYNC_PERIOD, 32'd3);
  reg_write(REG_SYNC_PERIOD, 32'd13);
  reg_write(REG_SYNC_PERIOD, 32'd15);
  reg_write(REG_SYNC_PERIOD, 32'd4);
  reg_write(REG_SYNC_PERIOD, 32'd12);
  set_sync_log2(8);
  reg_read(REG_SYNC_PERIOD, value);
  reg_write(REG_PILOT_SHIFT, 32'd15);
  reg_write(REG_PILOT_SHIFT, 32'd14);
  reg_write(REG_PILOT_SEED, 32'd0);
  reg_write(REG_PILOT_SEED, 32'h0080_0000);
  reg_read(REG_PILOT_SEED, value);
  reg_write(REG_GATE, 32'h0000_0010);
  reg_write(REG_GATE, 32'h0000_0F10, 4'b0010);
  reg_read(REG_GATE, value);
  for (int op = 5; op < 8; op++) reg_write(REG_LINE_CMD, {13'd0, 3'(op), 16'h0001});
  reg_write(REG_LINE_CMD, {13'd0, CMD_MASK, 16'h0001}, 4'b0111);
  reg_write(REG_LINE_CMD, {13'd0, CMD_MASK, 16'h0001}, 4'b1011);
  reg_write(REG_TONE_COUNT, 32'd0);
  reg_write(REG_TONE_COUNT, 32'(MAX_TONES + 1));
  reg_read(REG_TONE_COUNT, value);
  reg_read(REG_EVENT_STATUS, value);

  // host window limits
  reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_TAP, 1 << TAP_ADDR_W));
  reg_write(REG_HOST_CMD, 32'd0);
  reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, (1 << COEF_ADDR_W) - 1));
  reg_write(REG_HOST_CMD, 32'd0, 4'b1110);
  if (COEF_ADDR_W < 17) begin
    reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, 1 << COEF_ADDR_W));
    reg_write(REG_HOST_CMD, 32'd0);
  end
  reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_TAP, 3));
  reg_write(REG_HOST_CMD, 32'd0);
  reg_write(REG_HOST_CMD, 32'd0);
  host_wait();
  reg_read(REG_HOST_RDATA0, value);

  // tone count during a zero fill
  tones = min_int(16, MAX_TONES / 2);
  set_tone_count(tones);
  send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  reg_write(REG_TONE_COUNT, 32'(MAX_TONES));
  reg_write(REG_TONE_COUNT, 32'(tones));
  set_tone_count(MAX_TONES);
  set_tone_count(tones);

  // scales are refused while a line is in service
  line_cmd(CMD_REJOIN, 16'h0001);
  send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  reg_write(REG_TONE_SCALE0, 32'h7654_3210);
  line_cmd(CMD_LEAVE, 16'h0001);
  send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  reg_write(REG_TONE_SCALE0, 32'h7654_3210);
  reg_read(REG_TONE_SCALE0, value);

  // command errors, W1C and counter clear
  line_cmd(CMD_JOIN, 16'h0002);
  line_cmd(CMD_LEAVE, 16'h0002);
  line_cmd(CMD_MASK, 16'h0004);
  line_cmd(CMD_MASK, 16'h0004);
  reg_read(REG_LINE_PENDING, value);
  reg_read(REG_EVENT_STATUS, value);
  reg_write(REG_EVENT_STATUS, 32'h0000_0001);
  reg_read(REG_EVENT_STATUS, value);
  reg_write(REG_EVENT_STATUS, 32'h0000_00FF);
  reg_read(REG_EVENT_STATUS, value);
  send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  for (int address = 'h000; address < 'h100; address += 4) reg_read(12'(address), value);
  reg_write(REG_COUNTER_CLEAR, 32'd1);
  reg_read(REG_SYMBOL_COUNT, value);
  reg_read(REG_MALFORMED_COUNT, value);
  for (int address = 'h200; address < 'h400; address += 4) reg_read(12'(address), value);
endtask

// ----------------------------------------------------------------------------
// Accesses in the first cycle after reset
// ----------------------------------------------------------------------------
task automatic test_reg_first_cycle();
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [31:0] unused;
  bit          error;
  bit          aborted;

  apply_reset(3);
  reg_read(REG_ID, value);
  apply_reset(1);
  reg_write(REG_CTRL, 32'd1);
  reg_read(REG_CTRL, value);
  apply_reset(5);
  reg_write(REG_EVENT_ENABLE, 32'h0000_00FF);
  reg_read(REG_EVENT_ENABLE, value);

  // a reset cuts an access short, and the next one starts at release
  fork
    tb.u_apb.access(1'b1, REG_PILOT_SHIFT, 32'd3, 4'hF, unused, error, aborted);
    begin
      @(posedge tb.clk);
      apply_reset(4);
    end
  join
  if (!aborted) begin
    fail("an access cut by reset completed");
  end
  reg_read(REG_PILOT_SHIFT, value);
  reg_read(REG_CTRL, value);
endtask

// ----------------------------------------------------------------------------
// Zero coefficients, so the outputs are the FEQ outputs
// ----------------------------------------------------------------------------
task automatic test_identity();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(32, MAX_TONES);
  bring_up(tones, TAPS_UNITY, 0, ALL_LINES, 1'b0);
  send_data_symbols(3, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  set_feq(1'b1);
  send_data_symbols(3, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

// ----------------------------------------------------------------------------
// Random taps and coefficients at every group scale
// ----------------------------------------------------------------------------
task automatic test_random_coef();
  /*verilator no_inline_task*/
  int unsigned tones;
  int unsigned order [8];
  int unsigned scales[8];

  tones = min_int(64, MAX_TONES);
  foreach (order[i]) order[i] = i;
  for (int i = 7; i > 0; i--) begin
    int unsigned j;
    int unsigned keep;
    j        = rng_below(rng, i + 1);
    keep     = order[i];
    order[i] = order[j];
    order[j] = keep;
  end

  // first half of the scales
  for (int g = 0; g < 8; g++) scales[g] = order[g%4];
  set_tone_count(tones);
  write_scales(scales);
  write_taps(0, tones, TAPS_RANDOM);
  write_coefs(0, tones, 2048);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);
  send_data_symbols(2, tones, ALL_LINES, DATA_RANDOM);
  send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
  wait_traffic();

  // other half, with full-range coefficients
  line_cmd(CMD_LEAVE, ALL_LINES);
  send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
  wait_traffic();
  for (int g = 0; g < 8; g++) scales[g] = order[4+g%4];
  write_scales(scales);
  write_coefs(0, tones, 32768);
  line_cmd(CMD_REJOIN, ALL_LINES);
  send_data_symbols(2, tones, ALL_LINES, DATA_SMALL);
  send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

// ----------------------------------------------------------------------------
// Masked and TUSER-invalid lines neither contribute nor receive
// ----------------------------------------------------------------------------
task automatic test_masked_lines();
  /*verilator no_inline_task*/
  int unsigned        tones;
  line_set_t          masked;
  line_set_t          invalid;
  logic        [31:0] value;

  tones   = min_int(16, MAX_TONES);
  masked  = line_set_t'(rng_next(rng)) & ALL_LINES;
  invalid = line_set_t'(rng_next(rng)) & ALL_LINES;
  bring_up(tones, TAPS_RANDOM, 4096, ALL_LINES, 1'b1);
  send_data_symbols(2, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  line_cmd(CMD_MASK, masked);
  send_data_symbols(2, tones, ALL_LINES, DATA_RANDOM);
  send_data_symbols(2, tones, ~invalid, DATA_RANDOM);
  wait_traffic();
  reg_read(REG_LINE_MASK, value);
  reg_read(REG_LINE_EFFECTIVE, value);
  line_cmd(CMD_UNMASK, masked);
  send_data_symbols(2, tones, ~invalid, DATA_RANDOM);
  send_data_symbols(2, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

// ----------------------------------------------------------------------------
// Full-scale and all-zero inputs
// ----------------------------------------------------------------------------
task automatic test_full_scale();
  /*verilator no_inline_task*/
  int unsigned        tones;
  logic        [31:0] value;
  tones = min_int(16, MAX_TONES);
  bring_up(tones, TAPS_RANDOM, 4096, ALL_LINES, 1'b1);
  send_data_symbols(2, tones, ALL_LINES, DATA_FULL);
  send_data_symbols(2, tones, ALL_LINES, DATA_ZERO);
  wait_traffic();
  set_feq(1'b0);
  send_data_symbols(1, tones, ALL_LINES, DATA_FULL);
  send_data_symbols(1, tones, ALL_LINES, DATA_ZERO);
  wait_traffic();
  reg_read(REG_SAT_COUNT, value);
  reg_read(REG_EVENT_STATUS, value);
endtask

// Taps of magnitude two on full-scale inputs, so z needs its guard bit
task automatic test_full_scale_gain2();
  /*verilator no_inline_task*/
  int unsigned        tones;
  logic        [31:0] value;
  tones = min_int(16, MAX_TONES);
  bring_up(tones, TAPS_TWO, 4096, ALL_LINES, 1'b1);
  send_data_symbols(3, tones, ALL_LINES, DATA_FULL);
  wait_traffic();
  reg_read(REG_SAT_COUNT, value);
  reg_read(REG_EVENT_STATUS, value);
endtask

// ----------------------------------------------------------------------------
// Every malformed kind, each followed by well-formed symbols
// ----------------------------------------------------------------------------
task automatic test_malformed();
  /*verilator no_inline_task*/
  int unsigned        tones;
  int unsigned        total;
  int unsigned        position;
  logic        [31:0] value;

  tones = min_int(16, MAX_TONES);
  total = tones * NUM_BEATS;
  bring_up(tones, TAPS_RANDOM, 4096, ALL_LINES, 1'b1);
  for (int kind = 1; kind < NUM_FRAME_KINDS; kind++) begin
    for (int variant = 0; variant < 3; variant++) begin
      case (variant)
        0:       position = 1 + rng_below(rng, total - 2);
        1:       position = (kind == FRAME_INDEX_CHANGE) ? NUM_BEATS : 0;
        default: position = (kind == FRAME_EARLY_LAST) ? total - 2 : total - 1;
      endcase
      send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
      send_symbol(data_symbol(), tones, ALL_LINES, DATA_RANDOM, frame_kind_e'(kind), position);
      send_data_symbols(2, tones, ALL_LINES, DATA_RANDOM);
      wait_traffic();
    end
    reg_read(REG_MALFORMED_COUNT, value);
  end
  reg_read(REG_EVENT_STATUS, value);
  reg_read(REG_SYMBOL_COUNT, value);
endtask

// ----------------------------------------------------------------------------
// Tone count changes at symbol boundaries
// ----------------------------------------------------------------------------
task automatic test_tone_count();
  /*verilator no_inline_task*/
  int unsigned            counts       [5];
  int unsigned            loaded;
  int unsigned            symbol_beats;
  longint unsigned        start;
  logic            [31:0] value;

  counts[0] = min_int(16, MAX_TONES / 2);
  counts[1] = min_int(32, MAX_TONES);
  counts[2] = (counts[0] + counts[1]) / 2;
  counts[3] = min_int(48, MAX_TONES);
  counts[4] = counts[0];

  bring_up(counts[0], TAPS_RANDOM, 4096, ALL_LINES, 1'b1);
  loaded = counts[0];
  send_data_symbols(2, counts[0], ALL_LINES, DATA_RANDOM);
  wait_traffic();

  // each change is written while a symbol is halfway through the ingress
  for (int step = 1; step < 5; step++) begin
    if (counts[step] > loaded) begin
      write_taps(loaded, counts[step] - loaded, TAPS_RANDOM);
      loaded = counts[step];
    end
    start        = tb.u_scoreboard.beats_in;
    symbol_beats = counts[step-1] * NUM_BEATS;
    send_symbol(data_symbol(), counts[step-1], ALL_LINES, DATA_RANDOM);
    wait_beats_in(start + longint'(symbol_beats) / 2);
    set_tone_count(counts[step]);
    send_data_symbols(2, counts[step], ALL_LINES, DATA_RANDOM);
    wait_traffic();
    reg_read(REG_TONE_COUNT_CUR, value);
  end
endtask

// ----------------------------------------------------------------------------
// Line commands written mid-symbol act at the next boundary
// ----------------------------------------------------------------------------
task automatic test_line_cmd_traffic();
  /*verilator no_inline_task*/
  int unsigned            tones;
  longint unsigned        start;
  line_set_t              lines;
  line_cmd_e              op;
  logic            [31:0] value;

  tones = min_int(32, MAX_TONES);
  bring_up(tones, TAPS_RANDOM, 4096, ALL_LINES & line_set_t'(rng_next(rng)), 1'b1);
  tb.u_src.configure(SRC_RANDOM_GAPS, seed);
  for (int i = 0; i < 12; i++) begin
    start = tb.u_scoreboard.beats_in;
    send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
    wait_beats_in(start + tones * NUM_BEATS / 2);
    op    = line_cmd_e'(1 + rng_below(rng, 4));
    lines = line_set_t'(rng_next(rng)) & ALL_LINES;
    line_cmd(op, lines);
  end
  send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  reg_read(REG_LINE_STATE, value);
  reg_read(REG_LINE_MASK, value);
endtask

// ----------------------------------------------------------------------------
// Events, enables, W1C and the interrupt
// ----------------------------------------------------------------------------
task automatic test_events_irq();
  /*verilator no_inline_task*/
  int unsigned              tones;
  logic        [      31:0] value;
  logic        [       3:0] strobe;
  logic        [DATA_W-1:0] word;

  tones = min_int(16, MAX_TONES);
  set_tone_count(tones);
  write_taps(0, tones, TAPS_TWO);

  // a disabled event sets its bit and leaves irq low
  line_cmd(CMD_JOIN, 16'h0001);
  reg_read(REG_LINE_PENDING, value);
  reg_read(REG_EVENT_STATUS, value);
  check_irq();
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_CMD_ERROR));
  check_irq();
  reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_MALFORMED));
  check_irq();
  reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_CMD_ERROR));
  check_irq();
  reg_read(REG_EVENT_STATUS, value);

  // malformed symbol
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_MALFORMED));
  send_symbol(data_symbol(), tones, ALL_LINES, DATA_RANDOM, FRAME_WRONG_TONE, 3);
  send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  check_irq();
  reg_read(REG_EVENT_STATUS, value);
  reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_MALFORMED));
  check_irq();

  // host access
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_HOST_DONE));
  host_read(MODEL_RAM_COEF, 5, word);
  check_irq();
  reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_HOST_DONE));
  check_irq();

  // output saturation with a gain of two
  set_feq(1'b1);
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_OUTPUT_SAT));
  send_data_symbols(1, tones, ALL_LINES, DATA_FULL);
  wait_traffic();
  check_irq();
  reg_read(REG_EVENT_STATUS, value);
  reg_write(REG_EVENT_ENABLE, 32'h0000_0000);
  check_irq();
  reg_write(REG_EVENT_ENABLE, 32'h0000_00FF);
  check_irq();
  reg_write(REG_EVENT_STATUS, 32'h0000_00FF);
  check_irq();

  // random enables over random events
  for (int i = 0; i < 8; i++) begin
    reg_write(REG_EVENT_ENABLE, rng_next(rng) & 32'hFF);
    case (rng_below(
        rng, 3
    ))
      0:       line_cmd(CMD_LEAVE, 16'h0001);
      1: begin
        send_symbol(data_symbol(), tones, ALL_LINES, DATA_RANDOM, FRAME_MISSING_BEAT, 2);
        send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
        wait_traffic();
      end
      default: host_read(MODEL_RAM_TAP, 1, word);
    endcase
    check_irq();
    reg_read(REG_EVENT_STATUS, value);
    value  = value & rng_next(rng);
    strobe = 4'(rng_below(rng, 16));
    reg_write(REG_EVENT_STATUS, value, strobe);
    check_irq();
    strobe = 4'(rng_below(rng, 16));
    reg_write(REG_COUNTER_CLEAR, 32'd1, strobe);
    reg_read(REG_SYMBOL_COUNT, value);
  end
endtask

// ----------------------------------------------------------------------------
// Reset in mid-traffic with accesses outstanding
// ----------------------------------------------------------------------------
task automatic test_reset_traffic();
  /*verilator no_inline_task*/
  int unsigned            tones;
  longint unsigned        start;
  logic            [31:0] value;
  logic            [31:0] unused;
  bit                     error;
  bit                     aborted;

  tones = min_int(32, MAX_TONES);
  for (int round = 0; round < 2; round++) begin
    bring_up(tones, TAPS_RANDOM, 4096, ALL_LINES, 1'b1);
    start = tb.u_scoreboard.beats_in;
    send_data_symbols(4, tones, ALL_LINES, DATA_RANDOM);
    wait_beats_in(start + tones * NUM_BEATS * 3 / 2);

    // a host access left busy and a register access in flight
    if (round == 0) begin
      reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, 7));
      reg_write(REG_HOST_CMD, 32'd0);
    end else begin
      reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, (tones + 1) * COEF_STRIDE));
      reg_write(REG_HOST_WDATA0, rng_next(rng));
      reg_write(REG_HOST_CMD, 32'd1);
    end
    fork
      tb.u_apb.access(1'b0, REG_SYMBOL_COUNT, '0, '0, unused, error, aborted);
      begin
        @(posedge tb.clk);
        #1;
        tb.rst_n = 1'b0;
        tb.u_src.flush();
        // one full symbol at the reset tone count waits at the source, so
        // a beat is offered in the first cycle after reset
        next_symbol = 1;
        sync_log2   = 8;
        send_symbol(data_symbol(), MAX_TONES, ALL_LINES, DATA_RANDOM);
        repeat (3 + round) @(posedge tb.clk);
        @(negedge tb.clk);
        tb.rst_n    = 1'b1;
        tone_count  = MAX_TONES;
        pilot_seed  = PILOT_SEED_RESET;
        pilot_shift = PILOT_SHIFT_RESET;
      end
    join
    if (!aborted) fail("an access cut by reset completed");
    reg_read(REG_ID, value);
    reg_read(REG_HOST_STATUS, value);
    reg_read(REG_LINE_STATE, value);
    wait_traffic();
  end
  bring_up(tones, TAPS_RANDOM, 4096, ALL_LINES, 1'b1);
  send_data_symbols(2, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

// ----------------------------------------------------------------------------
// Egress backpressure during traffic
// ----------------------------------------------------------------------------
task automatic test_backpressure();
  /*verilator no_inline_task*/
  int unsigned tones;
  tones = min_int(32, MAX_TONES);
  bring_up(tones, TAPS_RANDOM, 4096, ALL_LINES, 1'b1);
  tb.u_sink.configure(SINK_RANDOM, seed);
  tb.u_sink.set_ready_percent(40);
  send_data_symbols(4, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  tb.u_sink.configure(SINK_LONG_STALLS, seed);
  tb.u_sink.set_stalls(2, 100, 1500);
  send_data_symbols(4, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  tb.u_sink.configure(SINK_ALWAYS, seed);
  tb.u_sink.hold(3000);
  send_data_symbols(2, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

// ----------------------------------------------------------------------------
// Random mixed traffic
// ----------------------------------------------------------------------------
task automatic test_random_mixed();
  /*verilator no_inline_task*/
  int unsigned            tones;
  int unsigned            loaded;
  longint unsigned        start;
  int unsigned            choice;
  logic            [31:0] draw;

  loaded = min_int(32, MAX_TONES);
  tones  = loaded;
  bring_up(loaded, TAPS_RANDOM, 8192, ALL_LINES & line_set_t'(rng_next(rng)), 1'b1);
  for (int i = 0; i < 24; i++) begin
    choice = rng_below(rng, 10);
    draw   = rng_next(rng);
    case (choice)
      0: tb.u_src.configure(src_mode_e'(draw % 4), rng_next(rng));
      1: begin
        tb.u_sink.configure(sink_mode_e'(draw % 3), rng_next(rng));
        tb.u_sink.set_stalls(1, 50, 600);
      end
      2: begin
        start = tb.u_scoreboard.beats_in;
        send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
        wait_beats_in(start + tones * NUM_BEATS / 2);
        line_cmd(line_cmd_e'(1 + draw % 4), line_set_t'(rng_next(rng)) & ALL_LINES);
      end
      3: begin
        send_symbol(data_symbol(), tones, ALL_LINES, DATA_RANDOM,
                    frame_kind_e'(1 + draw % (NUM_FRAME_KINDS - 1)), 1 + rng_below(
                    rng, tones * NUM_BEATS - 1));
      end
      4: begin
        wait_traffic();
        tones = min_int(loaded, 4 + rng_below(rng, loaded - 3));
        set_tone_count(tones);
      end
      default: begin
        send_data_symbols(1, tones, (draw[4] != 0) ? ALL_LINES : line_set_t'(rng_next(rng)),
                          data_kind_e'(draw % 4));
      end
    endcase
  end
  wait_traffic();
endtask

// ----------------------------------------------------------------------------
// Latency at full-load pacing, at the beat limits and back-to-back
// ----------------------------------------------------------------------------
task automatic test_latency();
  /*verilator no_inline_task*/
  int unsigned tones;
  string       names [3] = '{"back_to_back", "full_load", "beat_limits"};
  src_mode_e   modes [3] = '{SRC_BACK_TO_BACK, SRC_FULL_LOAD, SRC_BEAT_LIMITS};

  tones = min_int(64, MAX_TONES);
  bring_up(tones, TAPS_RANDOM, 4096, ALL_LINES, 1'b1);
  tb.u_sink.configure(SINK_ALWAYS, seed);
  foreach (modes[m]) begin
    tb.u_src.configure(modes[m], seed);
    tb.u_scoreboard.latency_clear();
    tb.u_scoreboard.latency_enable = 1'b1;
    send_data_symbols(3, tones, ALL_LINES, DATA_RANDOM);
    wait_traffic();
    tb.u_scoreboard.latency_enable = 1'b0;
    if (tb.u_scoreboard.latency_tones == 0) begin
      fail($sformatf("no latency measured for %s", names[m]));
    end else begin
      $display(
          "RESULT latency_%s_max_cycles=%0d min=%0d tones=%0d limit=%0d beat_offsets=%0d/%0d/%0d",
          names[m], tb.u_scoreboard.latency_max, tb.u_scoreboard.latency_min,
          tb.u_scoreboard.latency_tones, LATENCY_LIMIT, tb.u_scoreboard.beat_offset_max[1],
          tb.u_scoreboard.beat_offset_max[2], tb.u_scoreboard.beat_offset_max[3]);
      if (tb.u_scoreboard.latency_max > LATENCY_LIMIT) begin
        fail($sformatf(
             "latency %0d cycles over the limit of %0d (%s)",
             tb.u_scoreboard.latency_max,
             LATENCY_LIMIT,
             names[m]
             ));
      end
    end
  end
endtask

// ----------------------------------------------------------------------------
// Lane busy over full symbols at one symbol per 143,750 cycles
// ----------------------------------------------------------------------------
task automatic test_lane_busy();
  /*verilator no_inline_task*/
  localparam int SYMBOLS = 2;
  longint unsigned        start;
  logic            [31:0] busy;
  logic            [31:0] cycles;
  int                     lane_start;
  real                    percent;

  backdoor_taps(MAX_TONES, TAPS_RANDOM);
  backdoor_coefs(MAX_TONES, 2048);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);
  tb.u_src.configure(SRC_FIXED_RATE, seed);
  tb.u_sink.configure(SINK_ALWAYS, seed);

  reg_write(REG_COUNTER_CLEAR, 32'd1);
  start      = tb.cycle;
  lane_start = cwk_model_lane_cycles();
  for (int s = 0; s < SYMBOLS; s++) begin
    while (tb.cycle < start + longint'(s) * SYMBOL_CYCLES) @(posedge tb.clk);
    send_data_symbols(1, MAX_TONES, ALL_LINES, DATA_SMALL);
    tb.u_src.wait_idle();
  end
  while (tb.cycle < start + longint'(SYMBOLS) * SYMBOL_CYCLES) @(posedge tb.clk);
  reg_observe(REG_LANE_BUSY_COUNT, busy);
  reg_observe(REG_CYCLE_COUNT, cycles);
  wait_traffic();
  if (cycles == 0) begin
    fail("cycle counter read zero");
  end else begin
    percent = 100.0 * real'(busy) / real'(cycles);
    $display("RESULT lane_busy_percent=%0.2f busy=%0d cycles=%0d limit=%0d", percent, busy, cycles,
             LANE_BUSY_LIMIT);
    if (percent > real'(LANE_BUSY_LIMIT)) fail("lane busy over the limit");
  end
  if (int'(busy) != cwk_model_lane_cycles() - lane_start) begin
    fail($sformatf(
         "LANE_BUSY_COUNT %0d, model counts %0d lane cycles",
         busy,
         cwk_model_lane_cycles() - lane_start
         ));
  end
endtask

// ----------------------------------------------------------------------------
// Sync symbols with active lines move coefficients one epoch at a time
// ----------------------------------------------------------------------------
task automatic test_update_pass();
  /*verilator no_inline_task*/
  int unsigned        tones;
  int                 epoch_before;
  logic        [31:0] value;

  tones = min_int(16, MAX_TONES);
  set_sync_log2(4);
  next_symbol = 17;
  bring_up(tones, TAPS_UNITY, 256, ALL_LINES, 1'b1);
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_EPOCH));
  send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);

  // three sync symbols seed the impulse gate of every line
  for (int i = 0; i < 3; i++) begin
    send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
    send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
  end
  wait_traffic();

  // data symbols follow the sync symbol while its pass runs
  for (int round = 0; round < 3; round++) begin
    if (round == 2) begin
      tb.u_sink.configure(SINK_LONG_STALLS, seed);
      tb.u_sink.set_stalls(3, 200, 1200);
    end
    epoch_before = cwk_model_epoch();
    send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
    send_data_symbols(4, tones, ALL_LINES, DATA_SMALL);
    wait_traffic();
    wait_pass_done(200_000);
    if (cwk_model_epoch() == epoch_before)
      fail($sformatf("no update pass ran in round %0d", round));
    check_irq();
    reg_read(REG_EVENT_STATUS, value);
    reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_EPOCH));
    reg_read(REG_EPOCH, value);
    reg_read(REG_PASS_COUNT, value);
    check_coef_image(tones);
    check_tap_image(tones);
    send_data_symbols(2, tones, ALL_LINES, DATA_SMALL);
    wait_traffic();
  end
  tb.u_sink.configure(SINK_ALWAYS, seed);

  // a malformed sync symbol starts no pass and moves no coefficient
  epoch_before = cwk_model_epoch();
  send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT, FRAME_WRONG_TONE, tones * NUM_BEATS / 2);
  send_data_symbols(2, tones, ALL_LINES, DATA_SMALL);
  wait_traffic();
  if (cwk_model_pass_pending() != 0) fail("the model started a pass on a malformed sync symbol");
  repeat (2000) @(posedge tb.clk);
  reg_read(REG_EPOCH, value);
  reg_read(REG_PASS_COUNT, value);
  check_coef_image(tones);
  check_tap_image(tones);

  // a sync symbol that starts while a pass runs overruns and stores nothing
  epoch_before = cwk_model_epoch();
  send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
  wait_traffic();
  send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
  wait_traffic();
  wait_pass_done(200_000);
  if (cwk_model_epoch() != (epoch_before + 1) % 256) fail("the overrun case ran no single pass");
  reg_read(REG_OVERRUN_COUNT, value);
  reg_read(REG_EVENT_STATUS, value);
  check_coef_image(tones);
  check_tap_image(tones);
  send_data_symbols(2, tones, ALL_LINES, DATA_SMALL);
  wait_traffic();

  for (int i = 0; i < NUM_LINES; i++) begin
    reg_read(REG_LINE_STATS + 12'(LINE_STATS_STRIDE * i + STAT_ACCEPTED_COUNT), value);
    reg_read(REG_LINE_STATS + 12'(LINE_STATS_STRIDE * i + STAT_POWER_EST), value);
    reg_read(REG_LINE_STATS + 12'(LINE_STATS_STRIDE * i + STAT_ENERGY_LAST), value);
  end
endtask
