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
// Dispatch
// ============================================================================
task automatic dispatch_timing(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "timing_sync_period": test_timing_sync_period();
    "timing_cmd_error":   test_timing_cmd_error();
    default:              found = 1'b0;
  endcase
endtask
