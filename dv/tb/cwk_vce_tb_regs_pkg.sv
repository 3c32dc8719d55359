// ============================================================================
// cwk_vce_tb_regs_pkg.sv : register offsets and fields for the tests
// ============================================================================

package cwk_vce_tb_regs_pkg;

  // --------------------------------------------------------------------------
  // Offsets
  // --------------------------------------------------------------------------
  // Names follow the register header, with REG_ in place of CWK_VCE_.
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_COUNTER_CLEAR = 12'h00C;
  localparam logic [11:0] REG_TONE_COUNT = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_TONE_COUNT_CUR = 12'h018;
  localparam logic [11:0] REG_SYNC_PERIOD = 12'h01C;
  localparam logic [11:0] REG_PILOT_SHIFT = 12'h020;
  localparam logic [11:0] REG_PILOT_SEED = 12'h024;
  localparam logic [11:0] REG_LINE_CMD = 12'h028;
  localparam logic [11:0] REG_LINE_STATE = 12'h02C;
  localparam logic [11:0] REG_LINE_MASK = 12'h030;
  localparam logic [11:0] REG_LINE_EFFECTIVE = 12'h034;
  localparam logic [11:0] REG_LINE_PENDING = 12'h038;
  localparam logic [11:0] REG_LINE_FOLD = 12'h03C;
  localparam logic [11:0] REG_EVENT_STATUS = 12'h040;
  localparam logic [11:0] REG_EVENT_ENABLE = 12'h044;
  localparam logic [11:0] REG_HOST_ADDR = 12'h060;
  localparam logic [11:0] REG_HOST_CMD = 12'h064;
  localparam logic [11:0] REG_HOST_STATUS = 12'h068;
  localparam logic [11:0] REG_HOST_WDATA0 = 12'h070;
  localparam logic [11:0] REG_HOST_RDATA0 = 12'h080;
  localparam logic [11:0] REG_SYMBOL_COUNT = 12'h0A0;
  localparam logic [11:0] REG_MALFORMED_COUNT = 12'h0A4;
  localparam logic [11:0] REG_OVERRUN_COUNT = 12'h0A8;
  localparam logic [11:0] REG_PASS_COUNT = 12'h0AC;
  localparam logic [11:0] REG_LANE_BUSY_COUNT = 12'h0B0;
  localparam logic [11:0] REG_CYCLE_COUNT = 12'h0B4;
  localparam logic [11:0] REG_SAT_COUNT = 12'h0B8;
  localparam logic [11:0] REG_EPOCH = 12'h0BC;
  localparam logic [11:0] REG_STEP_EXP0 = 12'h0C0;
  localparam logic [11:0] REG_UPDATE_CTRL = 12'h0D0;
  localparam logic [11:0] REG_CLIP_TRACK = 12'h0D4;
  localparam logic [11:0] REG_CLIP_JOIN = 12'h0D8;
  localparam logic [11:0] REG_GATE = 12'h0DC;
  localparam logic [11:0] REG_COLLAPSE_THRESH = 12'h0E0;
  localparam logic [11:0] REG_TONE_SCALE0 = 12'h100;
  localparam logic [11:0] REG_LINE_STATS = 12'h200;
  localparam int LINE_STATS_STRIDE = 'h20;

  localparam int NUM_STEP_EXP_REGS = 4;
  localparam int NUM_HOST_DATA_REGS = 4;
  localparam int NUM_TONE_SCALE_REGS = 16;
  localparam int NUM_LINE_STAT_REGS = 6;

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'h5643_4531;
  localparam int CTRL_FEQ_EN = 0;
  localparam int STATUS_ZERO_FILL = 0;
  localparam int STATUS_PASS = 1;
  localparam int STATUS_HOST_BUSY = 2;
  localparam int STATUS_BATCH = 3;
  localparam int HOST_STATUS_BUSY = 0;
  localparam int HOST_STATUS_DONE = 1;
  localparam int HOST_ADDR_TAP = 31;
  localparam int LINE_CMD_OP_LSB = 16;

  localparam int EVENT_MALFORMED = 0;
  localparam int EVENT_CMD_ERROR = 1;
  localparam int EVENT_SYNC_OVERRUN = 2;
  localparam int EVENT_EPOCH = 3;
  localparam int EVENT_LEAVE_DISORDER = 4;
  localparam int EVENT_JOIN_DONE = 5;
  localparam int EVENT_HOST_DONE = 6;
  localparam int EVENT_OUTPUT_SAT = 7;

  localparam int STAT_ENERGY_LAST = 'h00;
  localparam int STAT_ENERGY_AVG = 'h04;
  localparam int STAT_GATED_COUNT = 'h08;
  localparam int STAT_ACCEPTED_COUNT = 'h0C;
  localparam int STAT_COLLAPSE_COUNT = 'h10;
  localparam int STAT_POWER_EST = 'h14;

  // --------------------------------------------------------------------------
  // Access types, for the reset and access test
  // --------------------------------------------------------------------------
  typedef enum int {
    ACC_RO  = 0,
    ACC_RW  = 1,
    ACC_WO  = 2,
    ACC_W1C = 3
  } access_e;

endpackage
