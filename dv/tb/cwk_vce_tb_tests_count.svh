// ============================================================================
// cwk_vce_tb_tests_count.svh : tone count changes against the count in use
// ============================================================================

localparam int unsigned COUNT_USE = 16;
localparam int unsigned COUNT_LOW = 8;
localparam int unsigned COUNT_BACK = 12;
localparam int unsigned COUNT_FILLED = 96;
localparam int unsigned COUNT_LOW_SYMBOLS = 3;
localparam int unsigned COUNT_MAGNITUDE = 4096;
localparam int unsigned COUNT_WATCH = 1000;
localparam int unsigned COUNT_CYCLE_FROM = 10;
localparam int unsigned COUNT_CYCLE_TO = 6;
localparam int unsigned COUNT_CYCLE_DELAYS = 5;

// ============================================================================
// Coefficient RAM write log
// ============================================================================
typedef struct {
  longint unsigned   cycle;
  int unsigned       address;
  logic [DATA_W-1:0] data;
} count_write_t;

count_write_t count_writes[$];
bit count_logging = 1'b0;
bit count_logger_started = 1'b0;

task automatic count_log_start();
  /*verilator no_inline_task*/
  count_writes.delete();
  count_logging = 1'b1;
  if (count_logger_started) return;
  count_logger_started = 1'b1;
  fork
    forever begin
      @(negedge tb.clk);
      if (count_logging && tb.rst_n && tb.coef_ram_wr_en === 1'b1) begin
        count_writes.push_back('{tb.cycle, int'(tb.coef_ram_wr_addr), tb.coef_ram_wr_data});
      end
    end
  join_none
endtask

// The zero-fill bit of STATUS as the model gives it, or -1 when not known
function automatic int count_model_fill();
  int data;
  int mask;
  void'(cwk_model_apb_read_mask(int'(REG_STATUS), data, mask));
  if (!mask[STATUS_ZERO_FILL]) return -1;
  return int'(data[STATUS_ZERO_FILL]);
endfunction

// Lines in service on random taps and coefficients over tones, with a
// symbol of COUNT_USE tones so that count is the one in use
task automatic count_bring_up(input int unsigned tones);
  /*verilator no_inline_task*/
  set_tone_count(COUNT_USE);
  backdoor_taps(tones, TAPS_RANDOM);
  backdoor_coefs(tones, COUNT_MAGNITUDE);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);
  send_data_symbols(1, COUNT_USE, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

// Polls STATUS until the zero fill ends, then tells the model
task automatic count_wait_fill();
  /*verilator no_inline_task*/
  logic [31:0] status;
  int          polls;
  polls = 0;
  do begin
    reg_observe(REG_STATUS, status);
    polls++;
  end while (status[STATUS_ZERO_FILL] && polls < POLL_LIMIT);
  if (status[STATUS_ZERO_FILL]) fail("zero fill never ended");
  cwk_model_zero_fill_done();
endtask

// ============================================================================
// Lower, then raise within the count in use
// ============================================================================
// With 16 tones in use, TONE_COUNT goes to 8 and then to 12 with no symbol
// boundary between. 12 does not rise above the count in use, so no zero
// fill runs and tones 8 to 11 keep their coefficients, which the 12-tone
// symbols after it apply.
task automatic test_tone_count_lower_raise();
  /*verilator no_inline_task*/
  logic [31:0] value;
  int          fill;

  count_bring_up(COUNT_USE);

  count_log_start();
  reg_write(REG_TONE_COUNT, 32'(COUNT_LOW));
  if (last_slverr) fail("TONE_COUNT 8 refused");
  reg_write(REG_TONE_COUNT, 32'(COUNT_BACK));
  if (last_slverr) fail("TONE_COUNT 12 refused");
  reg_read(REG_STATUS, value);
  reg_read(REG_TONE_COUNT_CUR, value);
  repeat (COUNT_WATCH) @(posedge tb.clk);
  count_logging = 1'b0;

  // no pass and no host access runs, so every write here is a fill
  fill = count_model_fill();
  if (fill < 0) begin
    fail("the model does not know whether a zero fill runs");
  end else if (fill == 0 && count_writes.size() != 0) begin
    fail($sformatf(
         "%0d coefficient RAM writes after TONE_COUNT 12 with 16 tones in use, the first to tone %0d in cycle %0d",
         count_writes.size(),
         count_writes[0].address / COEF_STRIDE,
         count_writes[0].cycle
         ));
  end
  reg_read(REG_STATUS, value);
  reg_read(REG_TONE_COUNT_CUR, value);

  send_data_symbols(2, COUNT_BACK, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  check_coef_image(COUNT_USE);
endtask

// ============================================================================
// A raise and its zero fill under a running stream
// ============================================================================
// A 16-tone symbol is halfway in when TONE_COUNT goes to 8 and then to 96.
// 96 rises above the 16 in use, so the fill covers tones 16 to 95 only,
// while the 16-tone symbol finishes and 8-tone symbols, which the offered
// count applies, run beside it. The fill is long enough that every one of
// their boundaries comes before its last write. Then 96-tone symbols
// follow, tones 8 to 15 with the coefficients they had.
task automatic test_tone_count_fill_stream();
  /*verilator no_inline_task*/
  longint unsigned        start;
  longint unsigned        last_first;
  int unsigned            high;
  int unsigned            tone;
  int unsigned            outside;
  logic            [31:0] status;

  high = min_int(COUNT_FILLED, MAX_TONES);
  if (high <= COUNT_USE) begin
    fail("the fill test needs more than 16 tones");
    return;
  end
  count_bring_up(COUNT_USE);
  backdoor_taps(high, TAPS_RANDOM);

  count_log_start();
  start = tb.u_scoreboard.beats_in;
  send_data_symbols(1, COUNT_USE, ALL_LINES, DATA_RANDOM);
  send_data_symbols(COUNT_LOW_SYMBOLS, COUNT_LOW, ALL_LINES, DATA_RANDOM);
  wait_beats_in(start + COUNT_USE * NUM_BEATS / 2);
  reg_write(REG_TONE_COUNT, 32'(COUNT_LOW));
  if (last_slverr) fail("TONE_COUNT 8 refused");
  reg_write(REG_TONE_COUNT, 32'(high));
  if (last_slverr) fail($sformatf("TONE_COUNT %0d refused", high));

  // the stream at the offered count ends while the fill still runs
  tb.u_src.wait_idle();
  last_first = tb.u_src.symbol_starts[$];
  reg_observe(REG_STATUS, status);
  if (!status[STATUS_ZERO_FILL]) begin
    fail($sformatf("the zero fill ended before the last 8-tone symbol, first beat in cycle %0d",
                   last_first));
  end
  wait_traffic();
  count_wait_fill();
  count_logging = 1'b0;

  // the fill writes zero to words 0 to W-1 of the added tones and no other
  outside = 0;
  foreach (count_writes[n]) begin
    tone = count_writes[n].address / COEF_STRIDE;
    if (tone < COUNT_USE || tone >= high || count_writes[n].address % COEF_STRIDE >= COEF_WORDS ||
        count_writes[n].data !== '0) begin
      outside++;
      if (outside <= IMAGE_REPORTS) begin
        fail($sformatf("fill write to tone %0d word %0d in cycle %0d, data %032h", tone,
                       count_writes[n].address % COEF_STRIDE, count_writes[n].cycle,
                       count_writes[n].data));
      end
    end
  end
  if (count_writes.size() != (high - COUNT_USE) * COEF_WORDS) begin
    fail($sformatf("%0d fill writes, %0d expected", count_writes.size(),
                   (high - COUNT_USE) * COEF_WORDS));
  end
  reg_read(REG_TONE_COUNT_CUR, status);
  reg_read(REG_MALFORMED_COUNT, status);

  send_data_symbols(2, high, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  check_coef_image(high);
endtask

// ============================================================================
// Cycle in which a lowered count applies
// ============================================================================
// With 10 tones in use, TONE_COUNT 6 is written with its access phase in
// cycle h, and TONE_COUNT_CUR is read with its setup phase in h + 1. A
// 6-tone symbol starts on the idle block with its first beat accepted in
// h + d, so its boundary is h + d + 1. The lowered count is offered from
// h + 1, so the read gives 6 and every d from 1 on takes 6 tones. The
// model takes the write after the push of a first beat accepted in h and
// before one accepted later, which is the same rule.
task automatic test_tone_count_lower_cycle();
  /*verilator no_inline_task*/
  longint unsigned        access;
  logic            [31:0] value;
  logic            [31:0] unused;
  bit                     error;
  bit                     aborted;
  bit                     late;
  bit                     setup_seen;
  bit                     access_seen;
  int                     expected;

  if (MAX_TONES < COUNT_CYCLE_FROM) begin
    fail("the lowered count test needs 10 tones");
    return;
  end
  backdoor_taps(COUNT_CYCLE_FROM, TAPS_RANDOM);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);

  for (int unsigned delay = 0; delay < COUNT_CYCLE_DELAYS; delay++) begin
    set_tone_count(COUNT_CYCLE_FROM);
    backdoor_coefs(COUNT_CYCLE_FROM, COUNT_MAGNITUDE);
    send_data_symbols(1, COUNT_CYCLE_FROM, ALL_LINES, DATA_RANDOM);
    cover_idle();
    reg_read(REG_TONE_COUNT_CUR, value);
    reg_read(REG_MALFORMED_COUNT, value);

    cover_plan(access);
    fork
      cover_send_at(access + longint'(delay), COUNT_CYCLE_TO, ALL_LINES, FRAME_OK, 0);
      begin
        cover_until(access - 2, late);
        if (late) fail($sformatf("d %0d: TONE_COUNT cannot reach cycle %0d", delay, access));
        fork
          tb.u_apb.access(1'b1, REG_TONE_COUNT, 32'(COUNT_CYCLE_TO), 4'hF, unused, error, aborted);
          begin
            @(negedge tb.clk);
            setup_seen = tb.psel && !tb.penable;
            @(negedge tb.clk);
            access_seen = tb.psel && tb.penable && tb.pready;
          end
        join
        if (!setup_seen || !access_seen) begin
          fail($sformatf("d %0d: TONE_COUNT missed access cycle %0d", delay, access));
        end

        // the model after the push of a beat accepted in h, the read at once
        #1;
        expected = cwk_model_apb_write(int'(REG_TONE_COUNT), int'(COUNT_CYCLE_TO), 32'hF);
        if (error != (expected == MODEL_SLVERR)) begin
          fail($sformatf("d %0d: TONE_COUNT PSLVERR %0b, model %0d", delay, error, expected));
        end
        tone_count = COUNT_CYCLE_TO;
        fork
          tb.u_apb.access(1'b0, REG_TONE_COUNT_CUR, '0, '0, value, error, aborted, 1'b1);
          begin
            @(negedge tb.clk);
            setup_seen = tb.psel && !tb.penable && tb.cycle == access + 1;
          end
        join
        if (!setup_seen) fail($sformatf("d %0d: TONE_COUNT_CUR read not set up in h + 1", delay));
        check_read(REG_TONE_COUNT_CUR, value, error);
        $display("d %0d: TONE_COUNT_CUR set up in h + 1 reads %0d", delay, value);
      end
    join
    wait_traffic();
    reg_read(REG_MALFORMED_COUNT, value);
    $display("d %0d: MALFORMED_COUNT %0d after the 6-tone symbol", delay, value);

    // 6 in use, so that the return to 10 is a raise with its fill
    send_data_symbols(1, COUNT_CYCLE_TO, ALL_LINES, DATA_RANDOM);
    wait_traffic();
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic dispatch_count(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "tone_count_lower_raise":  test_tone_count_lower_raise();
    "tone_count_fill_stream":  test_tone_count_fill_stream();
    "tone_count_lower_cycle":  test_tone_count_lower_cycle();
    default:                   found = 1'b0;
  endcase
endtask
