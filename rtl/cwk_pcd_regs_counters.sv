// ============================================================================
// cwk_pcd_regs_counters.sv : block counters of the precoder registers
// ============================================================================

module cwk_pcd_regs_counters
  import cwk_pcd_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // clear from COUNTER_CLEAR, wins over every increment
  input logic clear,

  // increments
  input logic            ing_reg_symbol,
  input logic            ing_reg_malformed,
  input logic            store_reg_packet_ok,
  input logic            store_reg_packet_drop,
  input logic            store_reg_commit,
  input logic [LINE_W:0] ff_reg_sat_count,
  input logic            ff_reg_busy,
  input logic            fb_reg_busy,

  // values
  output logic [STAT_W-1:0] symbol_count,
  output logic [STAT_W-1:0] malformed_count,
  output logic [STAT_W-1:0] packet_count,
  output logic [STAT_W-1:0] drop_count,
  output logic [STAT_W-1:0] commit_count,
  output logic [STAT_W-1:0] sat_count,
  output logic [STAT_W-1:0] ff_busy_count,
  output logic [STAT_W-1:0] fb_busy_count,
  output logic [STAT_W-1:0] cycle_count
);

  // ==========================================================================
  // Counter slots
  // ==========================================================================
  // verilog_format: off
  localparam int SLOT_SYMBOL    = 0;
  localparam int SLOT_MALFORMED = 1;
  localparam int SLOT_PACKET    = 2;
  localparam int SLOT_DROP      = 3;
  localparam int SLOT_COMMIT    = 4;
  localparam int SLOT_SAT       = 5;
  localparam int SLOT_FF_BUSY   = 6;
  localparam int SLOT_FB_BUSY   = 7;
  localparam int SLOT_CYCLE     = 8;
  localparam int NUM_COUNTERS   = 9;

  localparam int STEP_W         = LINE_W + 1;
  // verilog_format: on

  logic [NUM_COUNTERS-1:0][STEP_W-1:0] step;
  logic [NUM_COUNTERS-1:0][STAT_W-1:0] count_q;

  assign step[SLOT_SYMBOL]    = STEP_W'(ing_reg_symbol);
  assign step[SLOT_MALFORMED] = STEP_W'(ing_reg_malformed);
  assign step[SLOT_PACKET]    = STEP_W'(store_reg_packet_ok);
  assign step[SLOT_DROP]      = STEP_W'(store_reg_packet_drop);
  assign step[SLOT_COMMIT]    = STEP_W'(store_reg_commit);
  assign step[SLOT_SAT]       = ff_reg_sat_count;
  assign step[SLOT_FF_BUSY]   = STEP_W'(ff_reg_busy);
  assign step[SLOT_FB_BUSY]   = STEP_W'(fb_reg_busy);
  assign step[SLOT_CYCLE]     = STEP_W'(1);

  // ==========================================================================
  // Counters
  // ==========================================================================
  // The increments are registered first to keep the sources' paths short. A
  // clear also drops the increment in flight, which a counter without the
  // stage would have taken in the cycle of the clear, so the clear still
  // wins over it. The cycle counter steps by a constant and needs no stage.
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
  assign packet_count    = count_q[SLOT_PACKET];
  assign drop_count      = count_q[SLOT_DROP];
  assign commit_count    = count_q[SLOT_COMMIT];
  assign sat_count       = count_q[SLOT_SAT];
  assign ff_busy_count   = count_q[SLOT_FF_BUSY];
  assign fb_busy_count   = count_q[SLOT_FB_BUSY];
  assign cycle_count     = count_q[SLOT_CYCLE];

endmodule
