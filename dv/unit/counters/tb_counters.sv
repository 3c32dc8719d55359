// ============================================================================
// tb_counters.sv : block counter increments, clear and wrap
// ============================================================================

module tb_counters;

  import cwk_vce_pkg::*;

  localparam int NUM_COUNTERS = 7;
  localparam int NUM_STEP_INPUTS = 5;
  localparam int SLOT_SAT = 6;
  localparam int SETTLE = 8;
  localparam int MAX_SAT_STEP = 4;
  localparam int WRAP_RUN = 64;
  localparam logic [STAT_W-1:0] WRAP_START = '1 - STAT_W'(15);
  localparam logic [STAT_W-1:0] WRAP_START_SAT = '1 - STAT_W'(63);

  // ==========================================================================
  // Clock, reset and block
  // ==========================================================================
  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              clear = 1'b0;
  logic              symbol = 1'b0;
  logic              malformed = 1'b0;
  logic              overrun = 1'b0;
  logic              epoch = 1'b0;
  logic              busy = 1'b0;
  logic [       2:0] sat = '0;
  logic [STAT_W-1:0] count            [NUM_COUNTERS];

  always #5 clk = ~clk;

  cwk_vce_regs_counters u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .ing_reg_symbol    (symbol),
      .ing_reg_malformed (malformed),
      .ef_reg_overrun    (overrun),
      .store_reg_epoch   (epoch),
      .canc_reg_busy     (busy),
      .canc_reg_sat_count(sat),
      .symbol_count      (count[0]),
      .malformed_count   (count[1]),
      .overrun_count     (count[2]),
      .pass_count        (count[3]),
      .lane_busy_count   (count[4]),
      .cycle_count       (count[5]),
      .sat_count         (count[6])
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================
  int unsigned failures = 0;
  int unsigned checks = 0;
  int unsigned seed = 1;

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("%s", message);
    end
  endfunction

  function automatic string counter_name(input int slot);
    case (slot)
      0:       return "SYMBOL_COUNT";
      1:       return "MALFORMED_COUNT";
      2:       return "OVERRUN_COUNT";
      3:       return "PASS_COUNT";
      4:       return "LANE_BUSY_COUNT";
      5:       return "CYCLE_COUNT";
      default: return "SAT_COUNT";
    endcase
  endfunction

  // Inputs change at the falling edge, away from the sampling edge.
  task automatic drive(input logic [NUM_STEP_INPUTS-1:0] events, input logic [2:0] sat_step);
    @(negedge clk);
    symbol    = events[0];
    malformed = events[1];
    overrun   = events[2];
    epoch     = events[3];
    busy      = events[4];
    sat       = sat_step;
  endtask

  task automatic idle(input int cycles);
    drive('0, '0);
    repeat (cycles) @(negedge clk);
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic case_reset();
    logic [STAT_W-1:0] start;
    idle(SETTLE);
    for (int slot = 0; slot < NUM_COUNTERS; slot++) begin
      if (slot != 5)
        check(count[slot] == '0, $sformatf("%s not 0 after reset", counter_name(slot)));
    end
    start = count[5];
    repeat (100) @(negedge clk);
    check(count[5] - start == STAT_W'(100), $sformatf(
          "CYCLE_COUNT moved by %0d in 100 cycles", count[5] - start));
  endtask

  // Random increments, counted here and compared once they have settled
  task automatic case_increments();
    longint unsigned                       expected [NUM_COUNTERS];
    logic            [         STAT_W-1:0] start    [NUM_COUNTERS];
    logic            [NUM_STEP_INPUTS-1:0] events;
    logic            [                2:0] sat_step;

    idle(SETTLE);
    foreach (start[slot]) start[slot] = count[slot];
    foreach (expected[slot]) expected[slot] = 0;
    for (int n = 0; n < 5000; n++) begin
      events   = NUM_STEP_INPUTS'($urandom());
      sat_step = 3'($urandom() % (MAX_SAT_STEP + 1));
      drive(events, sat_step);
      for (int slot = 0; slot < NUM_STEP_INPUTS; slot++) expected[slot] += longint'(events[slot]);
      expected[SLOT_SAT] += longint'(sat_step);
    end
    idle(SETTLE);
    for (int slot = 0; slot < NUM_COUNTERS; slot++) begin
      if (slot == 5) continue;
      check(count[slot] - start[slot] == STAT_W'(expected[slot]), $sformatf(
            "%s moved by %0d, expected %0d",
            counter_name(
                slot
            ),
            count[slot] - start[slot],
            expected[slot]
            ));
    end
  endtask

  // A clear with no increment leaves every counter at 0 and restarts the
  // cycle count.
  task automatic case_clear();
    drive('1, 3'd3);
    repeat (20) @(negedge clk);
    idle(SETTLE);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    idle(SETTLE);
    for (int slot = 0; slot < NUM_COUNTERS; slot++) begin
      if (slot != 5)
        check(count[slot] == '0, $sformatf(
              "%s is %0d after a clear", counter_name(slot), count[slot]));
    end
    check(count[5] <= STAT_W'(SETTLE + 2), $sformatf("CYCLE_COUNT is %0d after a clear", count[5]));
  endtask

  // Every counter is forced to just under 2^32 and then runs through the wrap
  // with its increment held on, so each step is checked as it crosses 0. The
  // force acts on the counter flops of the block (count_q), because reaching
  // the wrap by increments takes 2^32 cycles. With +WRAP_FULL the counters
  // get there by increments alone.
  task automatic case_wrap(input bit full);
    logic            [STAT_W-1:0] previous[NUM_COUNTERS];
    logic            [STAT_W-1:0] step;
    bit                           wrapped [NUM_COUNTERS];
    longint unsigned              run;

    idle(SETTLE);
    if (!full) begin
      force u_dut.count_q = {WRAP_START_SAT, {(NUM_COUNTERS - 1) {WRAP_START}}};
      @(negedge clk);
      release u_dut.count_q;
      run = longint'(WRAP_RUN);
    end else begin
      run = (64'd1 << STAT_W) + longint'(WRAP_RUN);
    end

    drive('1, 3'(MAX_SAT_STEP));
    foreach (previous[slot]) previous[slot] = count[slot];
    foreach (wrapped[slot]) wrapped[slot] = 1'b0;
    for (longint unsigned n = 0; n < run; n++) begin
      @(negedge clk);
      for (int slot = 0; slot < NUM_COUNTERS; slot++) begin
        step = (slot == SLOT_SAT) ? STAT_W'(MAX_SAT_STEP) : STAT_W'(1);
        // the first cycles still carry the values before the increments
        if (n >= longint'(SETTLE) && count[slot] != previous[slot] + step) begin
          check(1'b0, $sformatf(
                "%s stepped from 0x%08h to 0x%08h", counter_name(slot), previous[slot], count[slot]
                ));
        end
        if (count[slot] < previous[slot]) wrapped[slot] = 1'b1;
        previous[slot] = count[slot];
      end
    end
    for (int slot = 0; slot < NUM_COUNTERS; slot++) begin
      check(wrapped[slot], $sformatf("%s did not wrap", counter_name(slot)));
    end
    idle(SETTLE);
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case_reset();
    case_increments();
    case_clear();
    case_wrap($test$plusargs("WRAP_FULL"));
    case_increments();
    $display("tb_counters: %0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("tb_counters: PASS");
    else $display("tb_counters: FAIL");
    $finish;
  end

endmodule
