// ============================================================================
// cwk_vce_pkg.sv : sizes, formats and records of the block
// ============================================================================

`ifndef CWK_VCE_NUM_LINES
  `define CWK_VCE_NUM_LINES 16
`endif
`ifndef CWK_VCE_MAX_TONES
  `define CWK_VCE_MAX_TONES 2048
`endif
`ifndef CWK_VCE_JOIN_EN
  `define CWK_VCE_JOIN_EN 1
`endif
`ifndef CWK_VCE_FEQ_TRACK_EN
  `define CWK_VCE_FEQ_TRACK_EN 1
`endif

package cwk_vce_pkg;

  // --------------------------------------------------------------------------
  // Build options
  // --------------------------------------------------------------------------
  localparam int NUM_LINES    = `CWK_VCE_NUM_LINES;
  localparam int MAX_TONES    = `CWK_VCE_MAX_TONES;
  localparam bit JOIN_EN      = 1'(`CWK_VCE_JOIN_EN);
  localparam bit FEQ_TRACK_EN = 1'(`CWK_VCE_FEQ_TRACK_EN);

  // --------------------------------------------------------------------------
  // Derived sizes
  // --------------------------------------------------------------------------
  localparam int MAX_LINES        = 16;
  localparam int LINE_W           = $clog2(MAX_LINES);
  localparam int NUM_LANES        = 4;
  localparam int NUM_BEATS        = (NUM_LINES + NUM_LANES - 1) / NUM_LANES;
  localparam int PAIRS_PER_BEAT   = NUM_LANES * NUM_BEATS - 1;
  localparam int COEF_WORDS       = NUM_BEATS * PAIRS_PER_BEAT;
  localparam int COEF_STRIDE_LOG2 = $clog2(COEF_WORDS);
  localparam int COEF_STRIDE      = 1 << COEF_STRIDE_LOG2;
  localparam int LANE_CYCLE_W     = (COEF_STRIDE_LOG2 > 0) ? COEF_STRIDE_LOG2 : 1;
  localparam int TONE_W           = $clog2(MAX_TONES);
  localparam int TONE_CNT_W       = TONE_W + 1;
  localparam int GROUP_W          = 2;
  localparam int COEF_ADDR_W      = TONE_W + COEF_STRIDE_LOG2;
  localparam int TAP_ADDR_W       = 1 + TONE_W + GROUP_W;
  localparam int SCALE_TONES_LOG2 = 4;
  localparam int NUM_SCALE_GROUPS = (MAX_TONES >> SCALE_TONES_LOG2) > 0 ?
                                    (MAX_TONES >> SCALE_TONES_LOG2) : 1;
  localparam int SCALE_GROUP_W    = (NUM_SCALE_GROUPS > 1) ? $clog2(NUM_SCALE_GROUPS) : 1;

  // --------------------------------------------------------------------------
  // Widths of the formats
  // --------------------------------------------------------------------------
  localparam int DATA_W        = 128;
  localparam int SAMPLE_W      = 16;
  localparam int Z_W           = 17;
  localparam int COEF_W        = 16;
  localparam int SCALE_W       = 3;
  localparam int TAP_MANT_W    = 14;
  localparam int TAP_EXP_W     = 4;
  localparam int ACC_W         = 40;
  localparam int SYMBOL_W      = 16;
  localparam int TUSER_TONE_W  = 11;
  localparam int EPOCH_W       = 8;
  localparam int TUSER_IN_W    = 46;
  localparam int TUSER_OUT_W   = 55;
  localparam int ENERGY_W      = 48;
  localparam int STAT_W        = 32;
  localparam int STEP_EXP_W    = 5;

  // --------------------------------------------------------------------------
  // Pipeline timing shared by the units
  // --------------------------------------------------------------------------
  // Cycles from a client's RAM request to its data on the RAM read bus:
  // one port register in the coefficient store and the SRAM's two cycles.
  localparam int RAM_RD_LAT      = 3;
  // Cycles from the admission of a beat at the ingress to the cycle in
  // which its equalized slot is valid at the canceller input.
  localparam int CANC_LEAD       = 7;
  // Depth of the egress order FIFO, which is also the ingress credit.
  localparam int EGR_DEPTH       = 16;
  localparam int EGR_CNT_W       = $clog2(EGR_DEPTH + 1);

  // Sync period after reset, as SYNC_LOG2
  localparam logic [3:0] SYNC_LOG2_RESET = 4'd8;

  // --------------------------------------------------------------------------
  // Samples, taps and coefficients
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } sample_t;

  typedef struct packed {
    logic signed [Z_W-1:0] im;
    logic signed [Z_W-1:0] re;
  } zsample_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] im;
    logic signed [COEF_W-1:0] re;
  } coef_t;

  typedef struct packed {
    logic        [TAP_EXP_W-1:0]  exponent;
    logic signed [TAP_MANT_W-1:0] im;
    logic signed [TAP_MANT_W-1:0] re;
  } tap_t;

  typedef sample_t [NUM_LANES-1:0]  beat_t;
  typedef zsample_t [NUM_LANES-1:0] zbeat_t;
  typedef coef_t [NUM_LANES-1:0]    coef_word_t;
  typedef tap_t [NUM_LANES-1:0]     tap_word_t;
  typedef sample_t [NUM_LANES-1:0]  error_word_t;

  // --------------------------------------------------------------------------
  // Stream sideband
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [GROUP_W-1:0]      group;
    logic [TUSER_TONE_W-1:0] tone;
    logic [MAX_LINES-1:0]    line_valid;
    logic                    sync;
    logic [SYMBOL_W-1:0]     symbol;
  } tuser_in_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic               bypass;
    tuser_in_t          in;
  } tuser_out_t;

  // --------------------------------------------------------------------------
  // Slot from the ingress through the FEQ to the canceller
  // --------------------------------------------------------------------------
  // A slot carries a beat for the lanes, a marker, or both. An abort marker
  // ends the tone that is open in the lanes before the slot's own beat; an
  // end marker closes the symbol after it.
  typedef struct packed {
    logic                feq_en;
    logic                has_beat;
    logic                abort;
    logic                sym_end;
    logic                malformed;
    logic [TONE_W-1:0]   tone;
    logic [GROUP_W-1:0]  group;
    logic                last;
    logic                sync;
    logic [SYMBOL_W-1:0] symbol;
  } slot_meta_t;

  // --------------------------------------------------------------------------
  // Canceller results, one beat of four outputs per record
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                has_beat;
    logic                aborted;
    logic                sym_end;
    logic                malformed;
    logic [TONE_W-1:0]   tone;
    logic [GROUP_W-1:0]  group;
    logic                last;
    logic                sync;
    logic [SYMBOL_W-1:0] symbol;
    beat_t               y;
  } result_t;

  // --------------------------------------------------------------------------
  // Egress order entry, pushed at admission
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic               abort_before;
    logic               bypass;
    logic [EPOCH_W-1:0] epoch;
    logic               last;
    tuser_in_t          user;
    logic [DATA_W-1:0]  data;
  } egr_entry_t;

  // --------------------------------------------------------------------------
  // Line states and commands
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LINE_IDLE    = 2'd0,
    LINE_JOINING = 2'd1,
    LINE_ACTIVE  = 2'd2,
    LINE_FROZEN  = 2'd3
  } line_state_e;

  typedef enum logic [2:0] {
    CMD_JOIN   = 3'd0,
    CMD_REJOIN = 3'd1,
    CMD_LEAVE  = 3'd2,
    CMD_MASK   = 3'd3,
    CMD_UNMASK = 3'd4
  } line_cmd_e;

  typedef logic [MAX_LINES-1:0] line_set_t;

  // --------------------------------------------------------------------------
  // Events, in EVENT_STATUS bit order
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic output_sat;
    logic host_done;
    logic join_done;
    logic leave_disorder;
    logic epoch;
    logic sync_overrun;
    logic cmd_error;
    logic malformed;
  } events_t;

  localparam int NUM_EVENTS = $bits(events_t);

  // --------------------------------------------------------------------------
  // Configuration held by the register unit
  // --------------------------------------------------------------------------
  typedef logic [SCALE_W-1:0] scale_t;

  typedef struct packed {
    logic                     feq_en;
    logic [TONE_CNT_W-1:0]    tone_count;
    logic [3:0]               sync_log2;
    logic [3:0]               pilot_shift;
    logic [22:0]              pilot_seed;
    logic [MAX_LINES*STEP_EXP_W-1:0] step_exp;
    logic [3:0]               batch_shift;
    logic [3:0]               leak_shift;
    logic [14:0]              clip_track;
    logic [14:0]              clip_join;
    logic [7:0]               gate_margin;
    logic [3:0]               gate_persist;
    logic [31:0]              collapse_thresh;
    logic [3:0]               feq_mu_shift;
  } cfg_t;

  typedef scale_t [NUM_SCALE_GROUPS-1:0] scale_table_t;

  // --------------------------------------------------------------------------
  // Per-line statistics
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [STAT_W-1:0] power_est;
    logic [STAT_W-1:0] collapse_count;
    logic [STAT_W-1:0] accepted_count;
    logic [STAT_W-1:0] gated_count;
    logic [STAT_W-1:0] energy_avg;
    logic [STAT_W-1:0] energy_last;
  } line_stats_t;

  // --------------------------------------------------------------------------
  // Sync-symbol summary and verdict
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                         malformed;
    logic                         overrun;
    line_set_t                    effective;
    line_set_t                    joining;
    logic [3:0]                   walsh;
    logic [TONE_CNT_W-1:0]        tone_count;
    logic [MAX_LINES*ENERGY_W-1:0] energy;
    logic [MAX_LINES*ENERGY_W-1:0] power;
  } sync_summary_t;

  // The clear set and the batch lines (JOINING lines) are taken at the end
  // of the sync symbol. A malformed symbol sends a verdict only to clear rows.
  typedef struct packed {
    line_set_t                   clear;
    logic                        malformed;
    line_set_t                   batch_lines;
    line_set_t                   accepted;
    line_set_t                   effective;
    line_set_t                   joining;
    logic                        batch;
    logic [3:0]                  walsh;
    logic [TONE_CNT_W-1:0]       tone_count;
    logic [MAX_LINES*STAT_W-1:0] power_est;
  } verdict_t;

  // --------------------------------------------------------------------------
  // Update of one coefficient entry in a pass
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    UPD_KEEP  = 3'd0,
    UPD_TRACK = 3'd1,
    UPD_ACCUM = 3'd2,
    UPD_FINAL = 3'd3,
    UPD_ZERO  = 3'd4
  } upd_op_e;

  // --------------------------------------------------------------------------
  // Canceller pair schedule
  // --------------------------------------------------------------------------
  // Lane cycle c of beat b pairs output 4m+k with input 4b+n of lane k,
  // where p = m*4+n counts the lane's pairs with its diagonal skipped.
  function automatic int unsigned pair_index(input int unsigned beat,
                                             input int unsigned lane,
                                             input int unsigned cycle);
    int unsigned diagonal;
    diagonal = beat * NUM_LANES + lane;
    return (cycle < diagonal) ? cycle : cycle + 1;
  endfunction

  // Walsh sign of row line at index k, 1 for -1
  function automatic logic walsh_negative(input logic [3:0] line,
                                          input logic [3:0] k);
    return ^(line & k);
  endfunction

endpackage
