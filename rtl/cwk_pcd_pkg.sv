// ============================================================================
// cwk_pcd_pkg.sv : sizes, formats and records of the precoder
// ============================================================================

`ifndef CWK_PCD_NUM_LINES
  `define CWK_PCD_NUM_LINES 16
`endif
`ifndef CWK_PCD_MAX_TONES
  `define CWK_PCD_MAX_TONES 2048
`endif

package cwk_pcd_pkg;

  // --------------------------------------------------------------------------
  // Build parameters
  // --------------------------------------------------------------------------
  localparam int NUM_LINES = `CWK_PCD_NUM_LINES;
  localparam int MAX_TONES = `CWK_PCD_MAX_TONES;

  // --------------------------------------------------------------------------
  // Derived sizes
  // --------------------------------------------------------------------------
  localparam int MAX_LINES  = 16;
  localparam int LINE_W     = $clog2(MAX_LINES);
  localparam int NUM_LANES  = 4;
  localparam int NUM_BEATS  = (NUM_LINES + NUM_LANES - 1) / NUM_LANES;
  localparam int BEAT_W     = 2;
  localparam int BEAT_CNT_W = 3;
  localparam int TONE_W     = $clog2(MAX_TONES);
  localparam int TONE_CNT_W = TONE_W + 1;
  localparam int GROUP_W    = 2;

  // Feedback words of order row k, and the first word of row k after the
  // header word of the tone
  function automatic int fb_row_words(input int row);
    return (row + NUM_LANES - 1) / NUM_LANES;
  endfunction

  function automatic int fb_row_base(input int row);
    int base;
    base = 1;
    for (int r = 1; r < row; r++) begin
      base += fb_row_words(r);
    end
    return base;
  endfunction

  // Feedback RAM: a header word and the B words of rows 1 to NUM_LINES-1,
  // at a stride rounded up to a multiple of eight words
  localparam int FB_B_WORDS   = fb_row_base(NUM_LINES) - 1;
  localparam int FB_WORDS     = 1 + FB_B_WORDS;
  localparam int FB_STRIDE    = ((FB_WORDS + 7) / 8) * 8;
  localparam int FB_WORD_W    = $clog2(FB_STRIDE);
  localparam int FB_ADDR_W    = $clog2(MAX_TONES * FB_STRIDE);

  // Feedforward RAM: 4G-1 lane cycles after each of the G input groups
  localparam int FF_CYCLES    = NUM_LANES * NUM_BEATS - 1;
  localparam int FF_WORDS     = NUM_BEATS * FF_CYCLES;
  localparam int FF_STRIDE_LOG2 = $clog2(FF_WORDS);
  localparam int FF_STRIDE    = 1 << FF_STRIDE_LOG2;
  localparam int FF_WORD_W    = (FF_STRIDE_LOG2 > 0) ? FF_STRIDE_LOG2 : 1;
  localparam int FF_ADDR_W    = TONE_W + FF_STRIDE_LOG2;

  // Coefficient packet: header beat, B words, P words
  localparam int PKT_BEATS    = FB_WORDS + FF_WORDS;
  localparam int PKT_BEAT_W   = $clog2(PKT_BEATS + 1);

  // Cycles of the identity fill of one tone, and of the whole fill
  localparam int FILL_TONE_CYCLES = (FB_WORDS > FF_WORDS) ? FB_WORDS : FF_WORDS;

  // --------------------------------------------------------------------------
  // Widths of the formats
  // --------------------------------------------------------------------------
  localparam int DATA_W       = 128;
  localparam int SAMPLE_W     = 16;
  localparam int V_W          = 18;
  localparam int V_FRAC       = 2;
  localparam int COEF_W       = 16;
  localparam int SCALE_W      = 3;
  localparam int COEF_FRAC    = 15;
  localparam int ACC_W        = 40;
  localparam int CODE_W       = 4;
  localparam int TAG_W        = 8;
  localparam int SYMBOL_W     = 16;
  localparam int TUSER_TONE_W = 11;
  localparam int HDR_TONE_W   = 16;
  localparam int TUSER_IN_W   = 62;
  localparam int TUSER_OUT_W  = 55;
  localparam int STAT_W       = 32;

  // Modulo half-range exponent base: a range of 2^n constellation steps of
  // d = 64 LSB spans 2^(n+8) units of the v grid
  localparam int MOD_BASE     = 8;

  // --------------------------------------------------------------------------
  // Pipeline sizes shared by the units
  // --------------------------------------------------------------------------
  // Cycles from a client's RAM read request to its data at the client: one
  // port register in the coefficient store and the SRAM's two cycles.
  localparam int RAM_RD_LAT   = 3;
  // Tones that the feedback works on at once
  localparam int FB_CONTEXTS  = 3;
  // Tone slots (v buffers), allocated in order at admission and freed when
  // the feedforward has issued the tone's last read
  localparam int TONE_SLOTS   = 4;
  localparam int SLOT_W       = $clog2(TONE_SLOTS);
  // Tones that may wait for the feedforward at an admission
  localparam int FF_BACKLOG   = 1;
  // Egress order FIFO in beats, which is also the ingress credit
  localparam int EGR_DEPTH    = TONE_SLOTS * NUM_BEATS + 8;
  localparam int EGR_CNT_W    = $clog2(EGR_DEPTH + 1);
  // Coefficient packets staged ahead of their commit
  localparam int STAGE_PKTS   = 2;

  // --------------------------------------------------------------------------
  // Samples, coefficients and feedback values
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } sample_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] im;
    logic signed [COEF_W-1:0] re;
  } coef_t;

  typedef struct packed {
    logic signed [V_W-1:0] im;
    logic signed [V_W-1:0] re;
  } vsample_t;

  typedef sample_t  [NUM_LANES-1:0] beat_t;
  typedef coef_t    [NUM_LANES-1:0] coef_word_t;
  typedef vsample_t [NUM_LANES-1:0] vbeat_t;
  typedef logic     [NUM_LANES-1:0][CODE_W-1:0] code_beat_t;
  typedef logic     [MAX_LINES-1:0] line_set_t;

  // --------------------------------------------------------------------------
  // Header word of a coefficient set
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0]                     reserved_hi;
    logic [HDR_TONE_W-1:0]           tone;
    logic                            reserved_p;
    logic [SCALE_W-1:0]              scale_p;
    logic                            reserved_b;
    logic [SCALE_W-1:0]              scale_b;
    logic [TAG_W-1:0]                tag;
    logic [MAX_LINES-1:0][LINE_W-1:0] order;
  } header_t;

  // --------------------------------------------------------------------------
  // Stream sideband
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [GROUP_W-1:0]      group;
    logic [TUSER_TONE_W-1:0] tone;
    logic [MAX_LINES-1:0]    line_valid;
    logic                    sync;
    logic [SYMBOL_W-1:0]     symbol;
  } tuser_base_t;

  typedef struct packed {
    code_beat_t  codes;
    tuser_base_t base;
  } tuser_in_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             bypass;
    tuser_base_t      base;
  } tuser_out_t;

  // --------------------------------------------------------------------------
  // Ingress to feedback: tone start, beats and abort
  // --------------------------------------------------------------------------
  // A tone starts with the admission of its first beat. Its effective set and
  // linear flag are fixed there and travel with the tone.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TONE_W-1:0] tone;
    line_set_t         effective;
    logic              linear;
  } tone_start_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] beat;
    code_beat_t        codes;
    beat_t             data;
  } tone_beat_t;

  // The abort names the tone in progress at a framing error and how many of
  // its beats were admitted.
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [BEAT_CNT_W-1:0] beats;
  } tone_abort_t;

  // --------------------------------------------------------------------------
  // Feedback to feedforward: tone whose v are final
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [TONE_W-1:0]     tone;
    line_set_t             effective;
    logic [SCALE_W-1:0]    scale_p;
    logic [TAG_W-1:0]      tag;
    logic                  aborted;
    logic [BEAT_CNT_W-1:0] beats;
  } tone_done_t;

  // --------------------------------------------------------------------------
  // Feedforward to egress: one tone of outputs
  // --------------------------------------------------------------------------
  // An aborted tone carries no outputs; its admitted beats leave with their
  // ingress data and the bypass flag.
  typedef struct packed {
    logic                  aborted;
    logic [BEAT_CNT_W-1:0] beats;
    logic [TAG_W-1:0]      tag;
    beat_t [NUM_BEATS-1:0] x;
  } tone_out_t;

  // --------------------------------------------------------------------------
  // Egress order entry, pushed at acceptance of every beat
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic              bypass;
    logic              last;
    tuser_base_t       user;
    logic [DATA_W-1:0] data;
  } egr_entry_t;

  // --------------------------------------------------------------------------
  // Commit lock: packets checked and waiting for, or in, their commit
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic [TONE_W-1:0] tone;
  } pending_t;

  typedef pending_t [STAGE_PKTS-1:0] pending_set_t;

  // --------------------------------------------------------------------------
  // Host RAM read
  // --------------------------------------------------------------------------
  localparam int HOST_ADDR_W = (FB_ADDR_W > FF_ADDR_W) ? FB_ADDR_W : FF_ADDR_W;

  typedef struct packed {
    logic                   ff_ram;
    logic [HOST_ADDR_W-1:0] addr;
  } host_req_t;

  // --------------------------------------------------------------------------
  // Configuration from the registers
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  linear;
    line_set_t             line_enable;
    logic [TONE_CNT_W-1:0] tone_count;
  } cfg_t;

  // --------------------------------------------------------------------------
  // Events, in EVENT_STATUS bit order
  // --------------------------------------------------------------------------
  localparam int NUM_EVENTS = 5;

  typedef struct packed {
    logic host_done;
    logic fill_done;
    logic output_sat;
    logic packet_drop;
    logic malformed;
  } events_t;

  // --------------------------------------------------------------------------
  // Register map, byte offsets
  // --------------------------------------------------------------------------
  localparam logic [11:0] REG_ID              = 12'h000;
  localparam logic [11:0] REG_BUILD           = 12'h004;
  localparam logic [11:0] REG_CTRL            = 12'h008;
  localparam logic [11:0] REG_COUNTER_CLEAR   = 12'h00C;
  localparam logic [11:0] REG_TONE_COUNT      = 12'h010;
  localparam logic [11:0] REG_STATUS          = 12'h014;
  localparam logic [11:0] REG_TONE_COUNT_CUR  = 12'h018;
  localparam logic [11:0] REG_LINE_ENABLE     = 12'h01C;
  localparam logic [11:0] REG_LINE_EFFECTIVE  = 12'h020;
  localparam logic [11:0] REG_EVENT_STATUS    = 12'h040;
  localparam logic [11:0] REG_EVENT_ENABLE    = 12'h044;
  localparam logic [11:0] REG_HOST_ADDR       = 12'h060;
  localparam logic [11:0] REG_HOST_CMD        = 12'h064;
  localparam logic [11:0] REG_HOST_STATUS     = 12'h068;
  localparam logic [11:0] REG_HOST_RDATA0     = 12'h080;
  localparam logic [11:0] REG_SYMBOL_COUNT    = 12'h0A0;
  localparam logic [11:0] REG_MALFORMED_COUNT = 12'h0A4;
  localparam logic [11:0] REG_PACKET_COUNT    = 12'h0A8;
  localparam logic [11:0] REG_DROP_COUNT      = 12'h0AC;
  localparam logic [11:0] REG_COMMIT_COUNT    = 12'h0B0;
  localparam logic [11:0] REG_SAT_COUNT       = 12'h0B4;
  localparam logic [11:0] REG_FF_BUSY_COUNT   = 12'h0B8;
  localparam logic [11:0] REG_FB_BUSY_COUNT   = 12'h0BC;
  localparam logic [11:0] REG_CYCLE_COUNT     = 12'h0C0;

  localparam logic [31:0] PCD_ID = 32'h5043_4431;

endpackage
