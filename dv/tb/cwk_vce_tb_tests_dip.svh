// ============================================================================
// cwk_vce_tb_tests_dip.svh : tone count dip over a clearing pass
// ============================================================================

localparam int unsigned DIP_TONES = 8;
localparam int unsigned DIP_LOW = 4;
localparam int DIP_OLD_PART = 8000;
localparam int DIP_MAGNITUDE = 1024;
localparam int DIP_OFFSET_FIRST = -3;
localparam int DIP_OFFSET_LAST = 2;
localparam int DIP_FILL_POLLS = 16;
localparam int DIP_ACTIVE_LIMIT = 3;
localparam int DIP_AFTER_SYMBOLS = 2;
localparam int DIP_PASS_BOUND = 50_000;

localparam int unsigned DIP_LINE = NUM_LINES - 1;
localparam line_set_t DIP_LINE_BIT = line_set_t'(1 << DIP_LINE);

int unsigned dip_failed_offsets = 0;

// ============================================================================
// Coefficient words
// ============================================================================
function automatic bit dip_slot_of_line(input int unsigned word, input int unsigned lane);
  int unsigned row;
  int unsigned column;
  pair_of_slot(word, lane, row, column);
  return row < NUM_LINES && column < NUM_LINES && (row == DIP_LINE || column == DIP_LINE);
endfunction

// Old words in the line's row and column, small random ones elsewhere
task automatic dip_load();
  /*verilator no_inline_task*/
  logic [DATA_W-1:0] word;
  for (int unsigned t = 0; t < DIP_TONES; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      for (int unsigned k = 0; k < NUM_LANES; k++) begin
        if (dip_slot_of_line(w, k)) begin
          word[32*k+:32] = {16'(DIP_OLD_PART), 16'(DIP_OLD_PART)};
        end else begin
          word[32*k+:16]    = 16'(rng_range(rng, -DIP_MAGNITUDE, DIP_MAGNITUDE - 1));
          word[32*k+16+:16] = 16'(rng_range(rng, -DIP_MAGNITUDE, DIP_MAGNITUDE - 1));
        end
      end
      tb.u_coef_ram.poke(t * COEF_STRIDE + w, word);
      cwk_model_ram_write(MODEL_RAM_COEF, int'(t * COEF_STRIDE + w), word);
    end
  end
endtask

// Nonzero entries of the line's row and column on one tone, from a word
function automatic int unsigned dip_word_entries(input int unsigned word_index,
                                                 input logic [DATA_W-1:0] word);
  int unsigned count;
  count = 0;
  for (int unsigned k = 0; k < NUM_LANES; k++) begin
    if (dip_slot_of_line(word_index, k) && word[32*k+:32] !== '0) count++;
  end
  return count;
endfunction

// A coefficient word through the host window. The data registers are read
// unchecked, so that a stale word gives one failure for the check below
// rather than one for each data register.
task automatic dip_host_read(input int unsigned address, output logic [DATA_W-1:0] word);
  /*verilator no_inline_task*/
  logic [31:0] part;
  word = '0;
  reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, address));
  reg_write(REG_HOST_CMD, 32'd0);
  if (last_slverr) begin
    fail($sformatf("host read of coefficient word %0d refused", address));
    return;
  end
  do_host_wait();
  for (int i = 0; i < NUM_HOST_DATA_REGS; i++) begin
    reg_observe(REG_HOST_RDATA0 + 12'(4 * i), part);
    word[32*i+:32] = part;
  end
endtask

// Row and column of the line on every tone in use, through the RAM model
// and, with host set, through the host window
task automatic dip_check_cleared(input int offset, input string what, input bit host);
  /*verilator no_inline_task*/
  logic        [DATA_W-1:0] word;
  int unsigned              left       [DIP_TONES];
  int unsigned              host_left;
  string                    tones_left;

  tones_left = "";
  for (int unsigned t = 0; t < DIP_TONES; t++) begin
    left[t] = 0;
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      left[t] += dip_word_entries(w, tb.u_coef_ram.peek(t * COEF_STRIDE + w));
    end
    if (left[t] != 0) tones_left = {tones_left, $sformatf(" %0d:%0d", t, left[t])};
  end
  if (tones_left != "") begin
    fail($sformatf(
         "d %0d, %s: line %0d row and column not zero in RAM, tone:entries%s",
         offset,
         what,
         DIP_LINE,
         tones_left
         ));
  end

  if (!host) return;
  host_left = 0;
  for (int unsigned t = 0; t < DIP_TONES; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      if (!(dip_slot_of_line(w, 0) || dip_slot_of_line(w, 1) || dip_slot_of_line(w, 2) ||
            dip_slot_of_line(w, 3))) begin
        continue;
      end
      dip_host_read(t * COEF_STRIDE + w, word);
      host_left += dip_word_entries(w, word);
    end
  end
  if (host_left != 0) begin
    fail($sformatf("d %0d, %s: host window reads %0d nonzero entries of line %0d", offset, what,
                   host_left, DIP_LINE));
  end
endtask

// ============================================================================
// Raise with its access phase in a given cycle
// ============================================================================
// The model is told after the push of a first beat accepted in the access
// phase, as the block takes that beat's boundary before the write.
task automatic dip_raise_at(input longint unsigned access_cycle, output bit fill_seen);
  /*verilator no_inline_task*/
  logic [31:0] unused;
  logic [31:0] status;
  bit          late;
  bit          error;
  bit          aborted;
  bit          setup_seen;
  bit          access_seen;

  fill_seen = 1'b0;
  cover_until(access_cycle - 2, late);
  if (late) begin
    fail($sformatf("TONE_COUNT cannot reach access cycle %0d", access_cycle));
    return;
  end
  fork
    tb.u_apb.access(1'b1, REG_TONE_COUNT, 32'(DIP_TONES), 4'hF, unused, error, aborted);
    begin
      @(negedge tb.clk);
      setup_seen = tb.psel && !tb.penable;
      @(negedge tb.clk);
      access_seen = tb.psel && tb.penable && tb.pready;
    end
  join
  if (!setup_seen || !access_seen) fail($sformatf("TONE_COUNT missed access cycle %0d", access_cycle));
  #1;
  check_write(REG_TONE_COUNT, 32'(DIP_TONES), 4'hF, error);
  if (error) fail($sformatf("TONE_COUNT %0d refused", DIP_TONES));
  tone_count = DIP_TONES;

  repeat (DIP_FILL_POLLS) begin
    reg_observe(REG_STATUS, status);
    if (status[STATUS_ZERO_FILL]) fill_seen = 1'b1;
  end
endtask

// ============================================================================
// One trial
// ============================================================================
// From reset, with old words in the line's row and column and 8 tones in
// use, the line goes to the clear set (JOIN without the joining estimator,
// LEAVE of a joiner with it). TONE_COUNT 4 is written, and TONE_COUNT 8
// with its access phase d cycles after the acceptance of the first beat
// of a sync symbol. From d = 0 on, that symbol's boundary applies 4 and its
// pass clears tones 0 to 3 only, so the write must zero-fill tones 4 to 7
// for the line to hold zero on every tone in use once it is ACTIVE.
task automatic dip_trial(input int offset);
  /*verilator no_inline_task*/
  longint unsigned        first;
  logic            [31:0] value;
  int unsigned            sync_tones;
  int unsigned            symbols;
  int unsigned            failures_before;
  bit                     fill_seen;
  bit                     active;

  failures_before = failures;
  apply_reset(8);
  set_sync_log2(4);
  set_tone_count(DIP_TONES);
  backdoor_taps(DIP_TONES, TAPS_UNITY);
  dip_load();
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES & ~DIP_LINE_BIT);
  send_data_symbols(1, DIP_TONES, ALL_LINES, DATA_RANDOM);
  wait_traffic();

  // line to the clear set
  case_command(CMD_JOIN, DIP_LINE_BIT, 1'b0, $sformatf("d %0d: JOIN", offset));
  send_data_symbols(1, DIP_TONES, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  if (JOIN_EN) begin
    case_state(DIP_LINE, LINE_JOINING, $sformatf("d %0d: JOIN", offset));
    case_command(CMD_LEAVE, DIP_LINE_BIT, 1'b0, $sformatf("d %0d: LEAVE of the joiner", offset));
    send_data_symbols(1, DIP_TONES, ALL_LINES, DATA_RANDOM);
    wait_traffic();
  end
  case_state(DIP_LINE, LINE_IDLE, $sformatf("d %0d: clear set", offset));

  // dip to 4, and back to 8 around the sync symbol's first beat
  reg_write(REG_EVENT_STATUS, 32'hFF);
  reg_write(REG_TONE_COUNT, 32'(DIP_LOW));
  if (last_slverr) fail($sformatf("d %0d: TONE_COUNT %0d refused", offset, DIP_LOW));
  tone_count = DIP_LOW;
  rules_expect_count(REG_TONE_COUNT_CUR, DIP_LOW, $sformatf("d %0d: lowered", offset));
  cover_idle();

  sync_tones = (offset >= 0) ? DIP_LOW : DIP_TONES;
  cover_plan(first);
  fork
    cover_send_at(first, sync_tones, ALL_LINES, FRAME_OK, 0, 1'b1);
    dip_raise_at(longint'(first) + longint'(offset), fill_seen);
  join
  wait_traffic();
  wait_pass_done(DIP_PASS_BOUND);
  count_wait_fill();
  $display("d %0d: sync symbol of %0d tones, ZERO_FILL seen %0b", offset, sync_tones, fill_seen);

  if (offset >= 0 && !fill_seen) begin
    fail($sformatf(
         "d %0d: no zero fill seen after TONE_COUNT %0d over a boundary that applied %0d",
         offset,
         DIP_TONES,
         DIP_LOW
         ));
  end else if (offset < 0 && fill_seen) begin
    fail($sformatf("d %0d: zero fill seen for a count not above the count in use", offset));
  end
  rules_expect_count(REG_TONE_COUNT_CUR, DIP_TONES, $sformatf("d %0d: raised", offset));
  rules_expect_count(REG_MALFORMED_COUNT, 0, $sformatf("d %0d: sync symbol", offset));
  case_event(EVENT_EPOCH, 1'b1, $sformatf("d %0d: clearing pass", offset));
  case_state(DIP_LINE, LINE_IDLE, $sformatf("d %0d: after the clearing pass", offset));
  dip_check_cleared(offset, "after the clearing pass", 1'b0);

  // 8-tone symbols until the line is ACTIVE
  if (JOIN_EN) case_command(CMD_REJOIN, DIP_LINE_BIT, 1'b0, $sformatf("d %0d: REJOIN", offset));
  symbols = 0;
  active  = 1'b0;
  while (!active && symbols < DIP_ACTIVE_LIMIT) begin
    send_data_symbols(1, DIP_TONES, ALL_LINES, DATA_RANDOM);
    wait_traffic();
    symbols++;
    reg_read(REG_LINE_STATE, value);
    active = value[2*DIP_LINE+:2] == 2'(LINE_ACTIVE);
  end
  if (!active) begin
    fail($sformatf("d %0d: line %0d not ACTIVE after %0d symbols", offset, DIP_LINE, symbols));
  end else if (symbols != 1) begin
    fail($sformatf("d %0d: line %0d ACTIVE after %0d symbols, 1 expected", offset, DIP_LINE,
                   symbols));
  end
  if (!JOIN_EN) case_event(EVENT_JOIN_DONE, 1'b1, $sformatf("d %0d: activation", offset));
  dip_check_cleared(offset, "ACTIVE", 1'b1);
  check_coef_image(DIP_TONES);

  // the lanes apply the row and column
  send_data_symbols(DIP_AFTER_SYMBOLS, DIP_TONES, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  rules_expect_count(REG_TONE_COUNT_CUR, DIP_TONES, $sformatf("d %0d: end", offset));
  if (failures != failures_before) dip_failed_offsets++;
endtask

task automatic test_tone_count_dip();
  /*verilator no_inline_task*/
  if (MAX_TONES < DIP_TONES) begin
    fail("the dip test needs 8 tones");
    return;
  end
  for (int offset = DIP_OFFSET_FIRST; offset <= DIP_OFFSET_LAST; offset++) dip_trial(offset);
  $display("tone count dip: %0d of %0d offsets failed", dip_failed_offsets,
           DIP_OFFSET_LAST - DIP_OFFSET_FIRST + 1);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic dispatch_dip(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "tone_count_dip": test_tone_count_dip();
    default:          found = 1'b0;
  endcase
endtask
