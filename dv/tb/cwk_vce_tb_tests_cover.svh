// ============================================================================
// cwk_vce_tb_tests_cover.svh : tests of rare meeting cases
// ============================================================================

// ============================================================================
// Cycle-exact stimulus
// ============================================================================
// A cycle is numbered by tb.cycle as read at the falling edge. An access
// started at the falling edge of cycle c has its setup phase in c + 1 and its
// access phase in c + 2, and a beat pushed at that edge is offered in c + 1.
localparam int COVER_TONES = 4;
localparam int COVER_SETTLE = 64;
localparam int COVER_SWEEP = 24;
localparam int COVER_TRACE = 48;
localparam int COVER_ERROR_SWEEP = 120;

// Cycles from the acceptance of a first beat to its boundary on an idle
// block, as the interface specification gives them
localparam int COVER_BOUNDARY_DELAY = 1;

bit cover_trace[$];

task automatic cover_now(output longint unsigned now);
  /*verilator no_inline_task*/
  @(negedge tb.clk);
  now = tb.cycle;
endtask

// Waits for the falling edge of a later cycle
task automatic cover_until(input longint unsigned target, output bit late);
  /*verilator no_inline_task*/
  @(negedge tb.clk);
  late = tb.cycle > target;
  while (tb.cycle < target) @(negedge tb.clk);
endtask

// An empty block with no access pending, so every trial starts alike
task automatic cover_idle();
  /*verilator no_inline_task*/
  wait_traffic();
  repeat (COVER_SETTLE) @(posedge tb.clk);
endtask

// Writes with the access phase in a given cycle, checked on the bus. A
// checked write goes through the register agent and its model check; an
// unchecked one goes straight to the bus, for outcomes that the model cannot
// time.
task automatic cover_write_at(input longint unsigned access_cycle, input logic [11:0] address,
                              input logic [31:0] data, input bit checked, output bit error);
  /*verilator no_inline_task*/
  bit          late;
  bit          aborted;
  bit          setup_seen;
  bit          access_seen;
  logic [31:0] unused;

  error = 1'b0;
  cover_until(access_cycle - 2, late);
  if (late) begin
    fail($sformatf("write to 0x%03h cannot reach access cycle %0d", address, access_cycle));
    return;
  end
  fork
    if (checked) begin
      reg_write(address, data);
      error = last_slverr;
    end else begin
      tb.u_apb.access(1'b1, address, data, 4'hF, unused, error, aborted);
    end
    begin
      @(negedge tb.clk);
      setup_seen = tb.psel && !tb.penable;
      @(negedge tb.clk);
      access_seen = tb.psel && tb.penable && tb.pready;
    end
  join
  if (!setup_seen || !access_seen) begin
    fail($sformatf("write to 0x%03h missed access cycle %0d", address, access_cycle));
  end
endtask

// Reads, unchecked by the model, with the setup phase in a given cycle
task automatic cover_read_at(input longint unsigned setup_cycle, input logic [11:0] address,
                             output logic [31:0] data);
  /*verilator no_inline_task*/
  bit late;
  bit setup_seen;
  bit access_seen;

  data = '0;
  cover_until(setup_cycle - 1, late);
  if (late) begin
    fail($sformatf("read of 0x%03h cannot reach setup cycle %0d", address, setup_cycle));
    return;
  end
  fork
    reg_observe(address, data);
    begin
      @(negedge tb.clk);
      setup_seen = tb.psel && !tb.penable;
      @(negedge tb.clk);
      access_seen = tb.psel && tb.penable && tb.pready;
    end
  join
  if (!setup_seen || !access_seen) begin
    fail($sformatf("read of 0x%03h missed setup cycle %0d", address, setup_cycle));
  end
endtask

// Queues a symbol so that its first beat is offered, and accepted, in a
// given cycle
task automatic cover_send_at(input longint unsigned first_cycle, input int unsigned tones,
                             input line_set_t valid, input frame_kind_e frame,
                             input int unsigned error_beat, input bit sync = 1'b0);
  /*verilator no_inline_task*/
  bit late;

  cover_until(first_cycle - 1, late);
  if (late) fail($sformatf("symbol cannot start in cycle %0d", first_cycle));
  if (!tb.s_axis_tready) fail($sformatf("ingress not ready in idle cycle %0d", tb.cycle));
  if (sync) send_symbol(sync_symbol(), tones, valid, DATA_PILOT, frame, error_beat);
  else send_symbol(data_symbol(), tones, valid, DATA_RANDOM, frame, error_beat);
  @(negedge tb.clk);
  if (!(tb.s_axis_tvalid && tb.s_axis_tready)) begin
    fail($sformatf("first beat not accepted in cycle %0d", first_cycle));
  end
endtask

// A symbol starting soon, with room for accesses planned before it
task automatic cover_plan(output longint unsigned first_cycle);
  /*verilator no_inline_task*/
  longint unsigned now;
  cover_now(now);
  first_cycle = now + 8;
endtask

// CMD_ERROR after a command, read at once and again after the delay of
// its raise, both reads checked against the model
task automatic cover_cmd_error(output bit raised);
  /*verilator no_inline_task*/
  logic [31:0] value;
  reg_read(REG_EVENT_STATUS, value);
  reg_read(REG_EVENT_STATUS, value);
  raised = value[EVENT_CMD_ERROR];
endtask

// irq as seen in each cycle from a given one
task automatic cover_record_irq(input longint unsigned from_cycle, input int unsigned length);
  /*verilator no_inline_task*/
  bit late;

  cover_trace.delete();
  cover_until(from_cycle, late);
  if (late) fail($sformatf("irq trace cannot start in cycle %0d", from_cycle));
  repeat (length) begin
    cover_trace.push_back(tb.irq === 1'b1);
    @(negedge tb.clk);
  end
endtask

// First cycle in which irq is high, within a limit
task automatic cover_irq_rise(input longint unsigned from_cycle, input int unsigned limit,
                              output longint unsigned rise);
  /*verilator no_inline_task*/
  bit late;

  rise = 0;
  cover_until(from_cycle, late);
  for (int unsigned n = 0; n < limit; n++) begin
    if (tb.irq === 1'b1) begin
      rise = tb.cycle;
      return;
    end
    @(negedge tb.clk);
  end
  fail($sformatf("irq did not rise within %0d cycles of cycle %0d", limit, from_cycle));
endtask

// Cycle of a symbol boundary after the first beat, from reads of LINE_MASK
// swept across it while a MASK or UNMASK of the given line waits for it, and
// checked against the specified delay. The mask register takes the new bit
// at the end of the boundary cycle.
task automatic cover_find_boundary(input int unsigned tones, input int unsigned line,
                                   output int unsigned offset);
  /*verilator no_inline_task*/
  longint unsigned        first;
  logic            [31:0] previous;
  logic            [31:0] value;
  bit                     found;

  found  = 1'b0;
  offset = 0;
  for (int unsigned setup = 1; setup <= COVER_SWEEP && !found; setup++) begin
    cover_idle();
    reg_read(REG_LINE_MASK, previous);
    line_cmd(previous[line] ? CMD_UNMASK : CMD_MASK, line_set_t'(1 << line));
    cover_idle();
    cover_plan(first);
    fork
      cover_send_at(first, tones, ALL_LINES, FRAME_OK, 0);
      cover_read_at(first + longint'(setup), REG_LINE_MASK, value);
    join
    if (value[line] != previous[line]) begin
      found  = 1'b1;
      offset = setup - 1;
    end
  end
  cover_idle();
  if (!found) fail("no boundary found in the sweep of LINE_MASK reads");
  else if (offset != COVER_BOUNDARY_DELAY) begin
    fail($sformatf("symbol boundary %0d cycles after the first beat, %0d specified", offset,
                   COVER_BOUNDARY_DELAY));
  end
endtask

// ============================================================================
// Line commands that meet before a boundary
// ============================================================================
task automatic test_cover_cmd_pairs();
  /*verilator no_inline_task*/
  int unsigned        tones;
  logic        [31:0] value;

  bit                 raised;

  tones = min_int(COVER_TONES, MAX_TONES);
  set_tone_count(tones);

  // two mask commands, the second refused
  line_cmd(CMD_MASK, 16'h0004);
  line_cmd(CMD_UNMASK, 16'h0004);
  cover_cmd_error(raised);
  if (!raised) fail("UNMASK after a pending MASK raised no CMD_ERROR");
  reg_read(REG_LINE_PENDING, value);
  reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_CMD_ERROR));

  // a mask and a state command for one line, in both orders
  line_cmd(CMD_REJOIN, 16'h0008);
  line_cmd(CMD_MASK, 16'h0008);
  line_cmd(CMD_MASK, 16'h0010);
  line_cmd(CMD_REJOIN, 16'h0010);
  cover_cmd_error(raised);
  if (raised) fail("a mask and a state command for one line were refused");

  // two state commands, the second refused
  line_cmd(CMD_REJOIN, 16'h0020);
  line_cmd(CMD_LEAVE, 16'h0020);
  cover_cmd_error(raised);
  if (!raised) fail("LEAVE after a pending REJOIN raised no CMD_ERROR");
  reg_read(REG_LINE_PENDING, value);
  if (value[5:2] != 4'b1111) fail($sformatf("LINE_PENDING 0x%04h before the boundary", value));

  // every accepted operation acts at the boundary
  send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  reg_read(REG_LINE_MASK, value);
  if (value[5:2] != 4'b0111) fail($sformatf("LINE_MASK 0x%04h after the boundary", value));
  reg_read(REG_LINE_STATE, value);
  for (int line = 3; line <= 5; line++) begin
    if (value[2*line+:2] != 2'(LINE_ACTIVE)) begin
      fail($sformatf("line %0d in state %0d after REJOIN", line, value[2*line+:2]));
    end
  end
  reg_read(REG_LINE_PENDING, value);
  reg_read(REG_LINE_EFFECTIVE, value);
  send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

// ============================================================================
// Event raised in the cycle of its W1C clear
// ============================================================================
// HOST_DONE of a host read on an idle block is raised a fixed number of
// cycles after the HOST_CMD access phase. That delay is taken from the rise of
// irq with the bit clear, and the clear is then aimed one cycle before, at
// and after the raise, with the bit already set. irq follows EVENT_STATUS by
// one cycle, so its trace shows the bit in every cycle.
task automatic test_cover_event_clear();
  /*verilator no_inline_task*/
  longint unsigned        now;
  longint unsigned        command;
  longint unsigned        rise;
  longint unsigned        raise_cycle;
  longint unsigned        clear_cycle;
  longint unsigned        trace_start;
  int                     raise_offset;
  int                     deltas          [3] = '{0, -1, 1};
  bit                     status;
  bit                     previous_status;
  bit                     expected_irq;
  bit                     error;
  int unsigned            wrong;
  logic            [31:0] value;

  reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, 5));
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_HOST_DONE));

  // delay of the raise
  cover_idle();
  cover_now(now);
  command = now + 3;
  cover_write_at(command, REG_HOST_CMD, 32'd0, 1'b1, error);
  cover_irq_rise(command + 1, 400, rise);
  raise_offset = int'(rise - 2 - command);
  host_wait();
  $display("HOST_DONE raised %0d cycles after the HOST_CMD access phase", raise_offset);
  if (raise_offset < 4) fail("HOST_DONE raised too soon to meet a later W1C write");

  foreach (deltas[i]) begin
    cover_idle();
    reg_observe(REG_EVENT_STATUS, value);
    if (!value[EVENT_HOST_DONE]) fail("HOST_DONE not set before a trial");
    cover_now(now);
    command     = now + 3;
    raise_cycle = command + longint'(raise_offset);
    clear_cycle = raise_cycle + longint'(deltas[i]);
    trace_start = command + 1;
    fork
      begin
        cover_write_at(command, REG_HOST_CMD, 32'd0, 1'b1, error);
        cover_write_at(clear_cycle, REG_EVENT_STATUS, 32'(1 << EVENT_HOST_DONE), 1'b1, error);
      end
      cover_record_irq(trace_start, COVER_TRACE);
    join
    host_wait();

    // expected bit and irq, cycle by cycle, from the W1C rule
    status          = 1'b1;
    previous_status = 1'b1;
    wrong           = 0;
    for (int n = 0; n < COVER_TRACE; n++) begin
      longint unsigned cycle_now;
      cycle_now    = trace_start + longint'(n);
      expected_irq = previous_status;
      if (cover_trace[n] != expected_irq) wrong++;
      previous_status = status;
      if (cycle_now == raise_cycle) status = 1'b1;
      else if (cycle_now == clear_cycle) status = 1'b0;
    end
    if (wrong != 0) begin
      fail($sformatf(
           "clear %0d cycles from the raise: irq differs from the W1C rule in %0d cycles",
           deltas[i],
           wrong
           ));
    end
    reg_observe(REG_EVENT_STATUS, value);
    if (value[EVENT_HOST_DONE] != (deltas[i] <= 0)) begin
      fail($sformatf(
           "clear %0d cycles from the raise: HOST_DONE reads %0d", deltas[i], value[EVENT_HOST_DONE]
           ));
    end
  end

  // back in step with the model
  reg_write(REG_EVENT_STATUS, 32'h0000_00FF);
  reg_read(REG_EVENT_STATUS, value);
  check_irq();
endtask

// ============================================================================
// COUNTER_CLEAR in the cycle of an increment
// ============================================================================
// SYMBOL_COUNT counts at the symbol boundary, whose cycle is found from the
// LINE_MASK sweep. COUNTER_CLEAR is then aimed before, at and after it. The
// register shows a count a few cycles after the boundary, so the outcome is
// read once the block is idle.
task automatic test_cover_counter_clear();
  /*verilator no_inline_task*/
  int unsigned            tones;
  int unsigned            offset;
  longint unsigned        first;
  logic            [31:0] value;
  int                     deltas [4] = '{0, -1, 1, 2};
  bit                     error;

  tones = min_int(COVER_TONES, MAX_TONES);
  set_tone_count(tones);
  cover_find_boundary(tones, 7, offset);

  foreach (deltas[i]) begin
    cover_idle();
    cover_plan(first);
    fork
      cover_send_at(first, tones, ALL_LINES, FRAME_OK, 0);
      cover_write_at(first + longint'(offset) + longint'(deltas[i]), REG_COUNTER_CLEAR, 32'd1, 1'b1,
                     error);
    join
    cover_idle();
    reg_observe(REG_SYMBOL_COUNT, value);
    if (value != ((deltas[i] < 0) ? 32'd1 : 32'd0)) begin
      fail($sformatf("clear %0d cycles from the boundary: SYMBOL_COUNT reads %0d", deltas[i], value
           ));
    end
  end

  // back in step with the model
  reg_write(REG_COUNTER_CLEAR, 32'd1);
  reg_read(REG_SYMBOL_COUNT, value);
endtask

// ============================================================================
// LINE_CMD access phase near a boundary
// ============================================================================
// A command acts at the first boundary two or more cycles after its access
// phase. MASK and UNMASK of an idle line are aimed from two cycles previous to
// one cycle after the boundary, and LINE_MASK and LINE_PENDING show where
// each one acted. The model takes the boundary at the first beat, so the
// reads between the trial symbol and the next one are not model-checked.
task automatic test_cover_cmd_boundary();
  /*verilator no_inline_task*/
  int unsigned            tones;
  int unsigned            offset;
  longint unsigned        first;
  longint unsigned        boundary;
  int                     deltas      [4] = '{-2, -1, 0, 1};
  logic            [31:0] mask_before;
  logic            [31:0] value;
  logic            [31:0] pending;
  line_cmd_e              op;
  bit                     error;

  tones = min_int(COVER_TONES, MAX_TONES);
  set_tone_count(tones);
  cover_find_boundary(tones, 7, offset);

  foreach (deltas[i]) begin
    cover_idle();
    reg_read(REG_LINE_MASK, mask_before);
    op = mask_before[0] ? CMD_UNMASK : CMD_MASK;
    cover_plan(first);
    boundary = first + longint'(offset);
    fork
      cover_send_at(first, tones, ALL_LINES, FRAME_OK, 0);
      cover_write_at(boundary + longint'(deltas[i]), REG_LINE_CMD, {13'd0, op, 16'h0001}, 1'b1,
                     error);
    join
    cover_idle();
    reg_observe(REG_LINE_MASK, value);
    reg_observe(REG_LINE_PENDING, pending);
    if (deltas[i] <= -2) begin
      if (value[0] == mask_before[0] || pending[0]) begin
        fail($sformatf("command %0d cycles from the boundary did not act at it", deltas[i]));
      end
    end else if (value[0] != mask_before[0] || !pending[0]) begin
      fail($sformatf("command %0d cycles from the boundary did not wait for the next one", deltas[i]
           ));
    end

    // the next boundary leaves every command acted on
    send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
    wait_traffic();
    reg_read(REG_LINE_MASK, value);
    reg_read(REG_LINE_PENDING, pending);
    if (value[0] == mask_before[0])
      fail($sformatf("command %0d cycles from the boundary lost", deltas[i]));
  end
  reg_read(REG_EVENT_STATUS, value);
  if (value[EVENT_CMD_ERROR]) fail("a command near a boundary was refused");
endtask

// ============================================================================
// TONE_SCALE write in the boundary that activates a line
// ============================================================================
// The scale lock is judged in the access phase, so a write in the boundary
// cycle of a REJOIN still sees no line in service, and one a cycle later is
// refused. The model activates the line at the first beat, so these writes
// bypass it. One active line has no pair to cancel, so the scale it did not
// see changes no output.
task automatic test_cover_scale_activation();
  /*verilator no_inline_task*/
  int unsigned            tones;
  int unsigned            offset;
  longint unsigned        first;
  int                     deltas [2] = '{0, 1};
  logic            [31:0] value;
  logic            [31:0] scale;
  bit                     error;

  tones = min_int(COVER_TONES, MAX_TONES);
  scale = 32'h0000_0003;
  foreach (deltas[i]) begin
    if (i != 0) begin
      apply_reset(8);
      next_symbol = 1;
    end
    set_tone_count(tones);
    cover_find_boundary(tones, 7, offset);

    cover_idle();
    line_cmd(CMD_REJOIN, 16'h0040);
    cover_plan(first);
    fork
      cover_send_at(first, tones, ALL_LINES, FRAME_OK, 0);
      cover_write_at(first + longint'(offset) + longint'(deltas[i]), REG_TONE_SCALE0, scale, 1'b0,
                     error);
    join
    cover_idle();
    reg_read(REG_LINE_STATE, value);
    if (value[13:12] != 2'(LINE_ACTIVE)) fail("REJOIN did not act at the boundary");
    reg_observe(REG_TONE_SCALE0, value);
    if (deltas[i] <= 0) begin
      if (error || value != scale) begin
        fail($sformatf(
             "TONE_SCALE write in the activating boundary: PSLVERR %0d, reads 0x%08h", error, value
             ));
      end
    end else if (!error || value != 32'd0) begin
      fail($sformatf(
           "TONE_SCALE write after the activating boundary: PSLVERR %0d, reads 0x%08h", error, value
           ));
    end

    // refused with a line in service
    reg_write(REG_TONE_SCALE0, 32'h0000_0005);
    if (!last_slverr) fail("TONE_SCALE write with an ACTIVE line accepted");
    send_data_symbols(1, tones, ALL_LINES, DATA_RANDOM);
    wait_traffic();
  end
endtask

// ============================================================================
// HOST_CMD in the cycle the previous access completes
// ============================================================================
// The completion cycle of a host read on an idle block is found by
// HOST_STATUS reads swept after its HOST_CMD. A HOST_CMD write of the same
// word is then aimed before, at and after it, and must be refused up to and
// including the completion cycle.
task automatic test_cover_host_cmd_done();
  /*verilator no_inline_task*/
  int unsigned                  HOST_WORD = 3;
  longint unsigned              now;
  longint unsigned              command;
  logic            [      31:0] value;
  logic            [      31:0] data;
  int unsigned                  done_offset;
  int                           deltas        [3] = '{0, -1, 1};
  bit                           found;
  bit                           error;
  bit              [DATA_W-1:0] old_word;
  logic            [DATA_W-1:0] new_word;
  logic            [DATA_W-1:0] seen;

  reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, HOST_WORD));

  // completion cycle
  found       = 1'b0;
  done_offset = 0;
  for (int unsigned setup = 2; setup <= COVER_SWEEP && !found; setup++) begin
    cover_idle();
    cover_now(now);
    command = now + 3;
    cover_write_at(command, REG_HOST_CMD, 32'd0, 1'b1, error);
    if (error) fail("host read refused");
    cover_read_at(command + longint'(setup), REG_HOST_STATUS, value);
    if (value[HOST_STATUS_DONE]) begin
      found       = 1'b1;
      done_offset = setup - 1;
    end else if (!value[HOST_STATUS_BUSY]) begin
      fail($sformatf("HOST_STATUS 0x%08h neither busy nor done", value));
    end
    host_wait();
  end
  if (!found) fail("host read did not complete in the sweep");
  $display("host read completes %0d cycles after its access phase", done_offset);
  if (done_offset + 1 < 3) fail("host read completes too soon to meet a second HOST_CMD");

  foreach (deltas[i]) begin
    cover_idle();
    cwk_model_ram_read(MODEL_RAM_COEF, HOST_WORD, old_word);
    for (int part = 0; part < DATA_W / 32; part++) new_word[32*part+:32] = rng_next(rng);
    for (int part = 0; part < NUM_HOST_DATA_REGS; part++) begin
      reg_write(REG_HOST_WDATA0 + 12'(4 * part), new_word[32*part+:32]);
    end
    cover_now(now);
    command = now + 3;
    cover_write_at(command, REG_HOST_CMD, 32'd0, 1'b1, error);
    if (error) fail("host read refused");
    cover_write_at(command + longint'(done_offset) + longint'(deltas[i]), REG_HOST_CMD, 32'd1, 1'b1,
                   error);
    if (error != (deltas[i] <= 0)) begin
      fail($sformatf("HOST_CMD %0d cycles from the completion: PSLVERR %0d", deltas[i], error));
    end
    host_wait();

    // the read data stays, and the word holds the write only if it ran
    for (int part = 0; part < NUM_HOST_DATA_REGS; part++) begin
      reg_read(REG_HOST_RDATA0 + 12'(4 * part), data);
      if (data != old_word[32*part+:32]) begin
        fail($sformatf(
             "HOST_CMD %0d cycles from the completion: HOST_RDATA%0d 0x%08h", deltas[i], part, data
             ));
      end
    end
    seen = tb.u_coef_ram.peek(HOST_WORD);
    if (seen !== ((deltas[i] <= 0) ? old_word : new_word)) begin
      fail($sformatf(
           "HOST_CMD %0d cycles from the completion: word %0d holds %032h",
           deltas[i],
           HOST_WORD,
           seen
           ));
    end
    reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, HOST_WORD));
  end
  check_coef_image(min_int(COVER_TONES, MAX_TONES));
endtask

// ============================================================================
// Host tap write against the error buffer writes
// ============================================================================
// A sync symbol stores an error word for every tone and group even with
// every line idle. A host write of a tap word of a tone outside the count is
// started at every offset across the symbol, so some wait for an error write
// in the same cycle. Both writes must land: the host word and the error
// buffer are compared with the model.
task automatic test_cover_error_host_tap();
  /*verilator no_inline_task*/
  int unsigned                  tones;
  int unsigned                  spare;
  longint unsigned              first;
  logic            [DATA_W-1:0] word;
  logic            [DATA_W-1:0] seen;
  bit              [DATA_W-1:0] expected;
  bit                           error;
  int unsigned                  wrong;

  tones = min_int(COVER_TONES, MAX_TONES / 4);
  spare = (2 * tones) * 4;
  set_tone_count(tones);

  for (int unsigned offset = 0; offset < COVER_ERROR_SWEEP; offset++) begin
    cover_idle();
    for (int part = 0; part < DATA_W / 32; part++) word[32*part+:32] = rng_next(rng);
    reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_TAP, spare));
    for (int part = 0; part < NUM_HOST_DATA_REGS; part++) begin
      reg_write(REG_HOST_WDATA0 + 12'(4 * part), word[32*part+:32]);
    end
    cover_plan(first);
    fork
      cover_send_at(first, tones, ALL_LINES, FRAME_OK, 0, 1'b1);
      cover_write_at(first + 2 + longint'(offset), REG_HOST_CMD, 32'd1, 1'b1, error);
    join
    if (error) fail($sformatf("host tap write at offset %0d refused", offset));
    host_wait();
    seen = tb.u_tap_ram.peek(spare);
    if (seen !== word)
      fail($sformatf("host tap write at offset %0d: word holds %032h", offset, seen));

    // error buffer of the sync symbol
    cover_idle();
    wrong = 0;
    for (int unsigned address = MAX_TONES * 4; address < MAX_TONES * 4 + tones * 4; address++) begin
      cwk_model_ram_read(MODEL_RAM_TAP, int'(address), expected);
      if (tb.u_tap_ram.peek(address) !== expected) wrong++;
    end
    if (wrong != 0) begin
      fail($sformatf(
           "host tap write at offset %0d: %0d error words differ from the model", offset, wrong));
    end
  end
  check_tap_image(2 * tones + 1);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic dispatch_cover(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "cover_cmd_pairs":        test_cover_cmd_pairs();
    "cover_event_clear":      test_cover_event_clear();
    "cover_counter_clear":    test_cover_counter_clear();
    "cover_cmd_boundary":     test_cover_cmd_boundary();
    "cover_scale_activation": test_cover_scale_activation();
    "cover_host_cmd_done":    test_cover_host_cmd_done();
    "cover_error_host_tap":   test_cover_error_host_tap();
    default:                  found = 1'b0;
  endcase
endtask
