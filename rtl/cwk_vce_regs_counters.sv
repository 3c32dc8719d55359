// ============================================================================
// cwk_vce_regs_counters.sv : block counters of the register unit
// ============================================================================

module cwk_vce_regs_counters
  import cwk_vce_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // clear from COUNTER_CLEAR, wins over every increment
  input logic clear,

  // increments
  input logic       ing_reg_symbol,
  input logic       ing_reg_malformed,
  input logic       ef_reg_overrun,
  input logic       store_reg_epoch,
  input logic       canc_reg_busy,
  input logic [2:0] canc_reg_sat_count,

  // values
  output logic [STAT_W-1:0] symbol_count,
  output logic [STAT_W-1:0] malformed_count,
  output logic [STAT_W-1:0] overrun_count,
  output logic [STAT_W-1:0] pass_count,
  output logic [STAT_W-1:0] lane_busy_count,
  output logic [STAT_W-1:0] cycle_count,
  output logic [STAT_W-1:0] sat_count
);

  // ==========================================================================
  // Counter slots
  // ==========================================================================
  localparam int SLOT_SYMBOL = 0;
  localparam int SLOT_MALFORMED = 1;
  localparam int SLOT_OVERRUN = 2;
  localparam int SLOT_PASS = 3;
  localparam int SLOT_LANE_BUSY = 4;
  localparam int SLOT_CYCLE = 5;
  localparam int SLOT_SAT = 6;
  localparam int NUM_COUNTERS = 7;

  localparam int STEP_W = 3;

  logic [NUM_COUNTERS-1:0][STEP_W-1:0] step;
  logic [NUM_COUNTERS-1:0][STAT_W-1:0] count_q;

  assign step[SLOT_SYMBOL]    = STEP_W'(ing_reg_symbol);
  assign step[SLOT_MALFORMED] = STEP_W'(ing_reg_malformed);
  assign step[SLOT_OVERRUN]   = STEP_W'(ef_reg_overrun);
  assign step[SLOT_PASS]      = STEP_W'(store_reg_epoch);
  assign step[SLOT_LANE_BUSY] = STEP_W'(canc_reg_busy);
  assign step[SLOT_CYCLE]     = STEP_W'(1);
  assign step[SLOT_SAT]       = canc_reg_sat_count;

  // ==========================================================================
  // Counters
  // ==========================================================================
  // The increments are registered first to keep the sources' paths short. A
  // clear also drops the increment in flight, which belongs to the cycle of
  // the clear, so the clear still wins over it. The cycle counter steps by a
  // constant and needs no such stage.
  logic [NUM_COUNTERS-1:0][STEP_W-1:0] step_q;
  logic [NUM_COUNTERS-1:0][STEP_W-1:0] step_add;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= clear ? '0 : step;
    end
  end

  always_comb begin
    step_add             = step_q;
    step_add[SLOT_CYCLE] = step[SLOT_CYCLE];
  end

  // Each counter wraps at 32 bits.
  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_counter
    logic count_en;

    assign count_en = clear || step_add[n] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[n] <= '0;
      end else if (count_en) begin
        count_q[n] <= clear ? '0 : count_q[n] + STAT_W'(step_add[n]);
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign symbol_count    = count_q[SLOT_SYMBOL];
  assign malformed_count = count_q[SLOT_MALFORMED];
  assign overrun_count   = count_q[SLOT_OVERRUN];
  assign pass_count      = count_q[SLOT_PASS];
  assign lane_busy_count = count_q[SLOT_LANE_BUSY];
  assign cycle_count     = count_q[SLOT_CYCLE];
  assign sat_count       = count_q[SLOT_SAT];

endmodule
