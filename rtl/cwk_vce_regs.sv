// ============================================================================
// cwk_vce_regs.sv : APB4 register decode, events and interrupt
// ============================================================================

module cwk_vce_regs
  import cwk_vce_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // APB4 slave
  input  logic        psel,
  input  logic        penable,
  input  logic        pwrite,
  input  logic [11:0] paddr,
  input  logic [31:0] pwdata,
  input  logic [ 3:0] pstrb,
  // The protection type is ignored by the block
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [ 2:0] pprot,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [31:0] prdata,
  output logic        pready,
  output logic        pslverr,
  output logic        irq,

  // configuration
  output cfg_t         reg_all_cfg,
  output scale_table_t reg_all_scales,

  // line commands
  output logic      reg_lc_cmd_valid,
  output line_cmd_e reg_lc_cmd_op,
  output line_set_t reg_lc_cmd_lines,

  // line view
  input logic      [2*MAX_LINES-1:0] lc_reg_state,
  input line_set_t                   lc_reg_mask,
  input line_set_t                   lc_reg_pending,
  input line_set_t                   lc_reg_fold,
  input line_set_t                   lc_reg_effective,
  input logic                        lc_reg_scale_lock,

  // status
  input logic [TONE_CNT_W-1:0] store_reg_tone_count,
  input logic [   EPOCH_W-1:0] store_reg_epoch_value,
  input logic                  store_reg_fill_busy,
  input logic                  upd_reg_pass_active,
  input logic                  lc_reg_batch,

  // host RAM access
  output logic              reg_store_host_req,
  output logic              reg_store_host_write,
  output logic              reg_store_host_ram,
  output logic [      16:0] reg_store_host_addr,
  output logic [DATA_W-1:0] reg_store_host_wdata,
  input  logic              store_reg_host_done,
  input  logic [DATA_W-1:0] store_reg_host_rdata,

  // statistics
  input line_stats_t [MAX_LINES-1:0] mon_reg_stats,

  // counter and event sources
  input logic       ing_reg_symbol,
  input logic       ing_reg_malformed,
  input logic       ef_reg_overrun,
  input logic       store_reg_epoch,
  input logic       canc_reg_busy,
  input logic [2:0] canc_reg_sat_count,
  input logic       lc_reg_cmd_error,
  input logic       lc_reg_leave_disorder,
  input logic       lc_reg_join_done
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  // verilog_format: off
  localparam logic [11:0] ADDR_ID              = 12'h000;
  localparam logic [11:0] ADDR_BUILD           = 12'h004;
  localparam logic [11:0] ADDR_CTRL            = 12'h008;
  localparam logic [11:0] ADDR_COUNTER_CLEAR   = 12'h00C;
  localparam logic [11:0] ADDR_TONE_COUNT      = 12'h010;
  localparam logic [11:0] ADDR_STATUS          = 12'h014;
  localparam logic [11:0] ADDR_TONE_COUNT_CUR  = 12'h018;
  localparam logic [11:0] ADDR_SYNC_PERIOD     = 12'h01C;
  localparam logic [11:0] ADDR_PILOT_SHIFT     = 12'h020;
  localparam logic [11:0] ADDR_PILOT_SEED      = 12'h024;
  localparam logic [11:0] ADDR_LINE_CMD        = 12'h028;
  localparam logic [11:0] ADDR_LINE_STATE      = 12'h02C;
  localparam logic [11:0] ADDR_LINE_MASK       = 12'h030;
  localparam logic [11:0] ADDR_LINE_EFFECTIVE  = 12'h034;
  localparam logic [11:0] ADDR_LINE_PENDING    = 12'h038;
  localparam logic [11:0] ADDR_LINE_FOLD       = 12'h03C;
  localparam logic [11:0] ADDR_EVENT_STATUS    = 12'h040;
  localparam logic [11:0] ADDR_EVENT_ENABLE    = 12'h044;
  localparam logic [11:0] ADDR_HOST_ADDR       = 12'h060;
  localparam logic [11:0] ADDR_HOST_CMD        = 12'h064;
  localparam logic [11:0] ADDR_HOST_STATUS     = 12'h068;
  localparam logic [11:0] ADDR_HOST_WDATA      = 12'h070;
  localparam logic [11:0] ADDR_HOST_RDATA      = 12'h080;
  localparam logic [11:0] ADDR_SYMBOL_COUNT    = 12'h0A0;
  localparam logic [11:0] ADDR_MALFORMED_COUNT = 12'h0A4;
  localparam logic [11:0] ADDR_OVERRUN_COUNT   = 12'h0A8;
  localparam logic [11:0] ADDR_PASS_COUNT      = 12'h0AC;
  localparam logic [11:0] ADDR_LANE_BUSY_COUNT = 12'h0B0;
  localparam logic [11:0] ADDR_CYCLE_COUNT     = 12'h0B4;
  localparam logic [11:0] ADDR_SAT_COUNT       = 12'h0B8;
  localparam logic [11:0] ADDR_EPOCH           = 12'h0BC;
  localparam logic [11:0] ADDR_STEP_EXP        = 12'h0C0;
  localparam logic [11:0] ADDR_UPDATE_CTRL     = 12'h0D0;
  localparam logic [11:0] ADDR_CLIP_TRACK      = 12'h0D4;
  localparam logic [11:0] ADDR_CLIP_JOIN       = 12'h0D8;
  localparam logic [11:0] ADDR_GATE            = 12'h0DC;
  localparam logic [11:0] ADDR_COLLAPSE_THRESH = 12'h0E0;

  // Pages of register arrays, selected by the address bits above the index
  localparam logic [7:0]  PAGE_HOST_WDATA      = 8'h07;
  localparam logic [7:0]  PAGE_STEP_EXP        = 8'h0C;
  localparam logic [5:0]  PAGE_TONE_SCALE      = 6'h04;
  localparam logic [2:0]  PAGE_LINE_STATS      = 3'h1;

  // Table sizes
  localparam int          LOW_WORDS            = 64;
  localparam int          HOST_WORDS           = DATA_W / 32;
  localparam int          STEP_EXP_REGS        = 4;
  localparam int          TONE_SCALE_REGS      = 16;
  localparam int          STATS_WORDS          = 6;
  localparam int          STATS_SLOTS          = 8 * MAX_LINES;

  // ==========================================================================
  // Fields
  // ==========================================================================
  localparam int          HOST_ADDR_W          = 17;
  localparam logic [2:0]  LINE_CMD_OP_MAX      = 3'(CMD_UNMASK);
  localparam logic [31:0] BLOCK_ID             = 32'h5643_4531;
  localparam logic [31:0] BUILD_VALUE          = {6'd0, FEQ_TRACK_EN, JOIN_EN, 3'd0,
                                                  13'(MAX_TONES), 3'd0, 5'(NUM_LINES)};
  // verilog_format: on

  // ==========================================================================
  // APB access
  // ==========================================================================
  // The response is decoded in the cycle before the access completes and
  // registered, so no path runs from the APB inputs to its outputs. PREADY
  // follows one cycle in which PSEL was high without a completing access,
  // which is the setup phase, or the first cycle after reset for an access
  // phase that was already waiting.
  logic response_valid_q;
  logic apb_complete;
  logic response_load;
  logic response_error;
  logic write_ok;

  assign apb_complete  = psel && penable && response_valid_q;
  assign response_load = psel && !apb_complete;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= response_load;
    end
  end

  // Byte lanes of a write
  logic [31:0] strobe_mask;
  logic        strobe_full;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobe_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  assign strobe_full = &pstrb;

  // ==========================================================================
  // Register storage
  // ==========================================================================
  events_t                             event_status_q;
  events_t                             event_enable_q;

  // Configuration, held in its own module
  logic                                tone_count_invalid;
  logic                                sync_period_invalid;
  logic                                pilot_shift_invalid;
  logic                                pilot_seed_invalid;
  logic                                gate_invalid;
  logic    [               31:0]       value_ctrl;
  logic    [               31:0]       value_tone_count;
  logic    [               31:0]       value_sync_period;
  logic    [               31:0]       value_pilot_shift;
  logic    [               31:0]       value_pilot_seed;
  logic    [               31:0]       value_update_ctrl;
  logic    [               31:0]       value_clip_track;
  logic    [               31:0]       value_clip_join;
  logic    [               31:0]       value_gate;
  logic    [               31:0]       value_collapse_thresh;
  logic    [  STEP_EXP_REGS-1:0][31:0] step_exp_words;
  logic    [TONE_SCALE_REGS-1:0][31:0] scale_words;

  // Host window, held in its own module
  logic    [               31:0]       host_addr_value;
  logic    [     HOST_WORDS-1:0][31:0] host_wdata;
  logic    [     HOST_WORDS-1:0][31:0] host_rdata;
  logic                                host_busy;
  logic                                host_done;
  logic                                host_addr_outside;
  logic                                host_finish;

  // Status words
  logic    [               31:0]       value_status;
  logic    [               31:0]       value_host_status;

  assign value_status = {28'd0, lc_reg_batch, host_busy, upd_reg_pass_active, store_reg_fill_busy};
  assign value_host_status = {30'd0, host_done, host_busy};

  // ==========================================================================
  // Block counters
  // ==========================================================================
  logic        counter_clear;
  logic [31:0] symbol_count;
  logic [31:0] malformed_count;
  logic [31:0] overrun_count;
  logic [31:0] pass_count;
  logic [31:0] lane_busy_count;
  logic [31:0] cycle_count;
  logic [31:0] sat_count;

  cwk_vce_regs_counters u_counters (
    .clk               (clk),
    .rst_n             (rst_n),
    .clear             (counter_clear),
    .ing_reg_symbol    (ing_reg_symbol),
    .ing_reg_malformed (ing_reg_malformed),
    .ef_reg_overrun    (ef_reg_overrun),
    .store_reg_epoch   (store_reg_epoch),
    .canc_reg_busy     (canc_reg_busy),
    .canc_reg_sat_count(canc_reg_sat_count),
    .symbol_count      (symbol_count),
    .malformed_count   (malformed_count),
    .overrun_count     (overrun_count),
    .pass_count        (pass_count),
    .lane_busy_count   (lane_busy_count),
    .cycle_count       (cycle_count),
    .sat_count         (sat_count)
  );

  // ==========================================================================
  // Address decode
  // ==========================================================================
  // Reads select from three word tables by address bits, so the read path is
  // a balanced multiplexer from PADDR to the response register.
  logic       addr_aligned;
  logic       page_low;
  logic       page_tone_scale;
  logic       page_line_stats;
  logic       page_host_wdata;
  logic       page_step_exp;
  logic [5:0] low_index;
  logic [1:0] array_index;
  logic [3:0] scale_index;
  logic [6:0] stats_index;

  assign addr_aligned    = paddr[1:0] == 2'd0;
  assign page_low        = addr_aligned && paddr[11:8] == 4'h0;
  assign page_tone_scale = addr_aligned && paddr[11:6] == PAGE_TONE_SCALE;
  assign page_line_stats = addr_aligned && paddr[11:9] == PAGE_LINE_STATS;
  assign page_host_wdata = addr_aligned && paddr[11:4] == PAGE_HOST_WDATA;
  assign page_step_exp   = addr_aligned && paddr[11:4] == PAGE_STEP_EXP;
  assign low_index       = paddr[7:2];
  assign array_index     = paddr[3:2];
  assign scale_index     = paddr[5:2];
  assign stats_index     = paddr[8:2];

  // --------------------------------------------------------------------------
  // Registers below 0x100
  // --------------------------------------------------------------------------
  // Every register address is word aligned, so its byte offset is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int word_of(input logic [11:0] address);
    return int'(address[11:2]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LOW_WORDS-1:0] low_map(input bit read_only_only);
    logic [LOW_WORDS-1:0] map;
    map                               = '0;
    map[word_of(ADDR_ID)]             = 1'b1;
    map[word_of(ADDR_BUILD)]          = 1'b1;
    map[word_of(ADDR_STATUS)]         = 1'b1;
    map[word_of(ADDR_TONE_COUNT_CUR)] = 1'b1;
    map[word_of(ADDR_LINE_STATE)]     = 1'b1;
    map[word_of(ADDR_LINE_MASK)]      = 1'b1;
    map[word_of(ADDR_LINE_EFFECTIVE)] = 1'b1;
    map[word_of(ADDR_LINE_PENDING)]   = 1'b1;
    map[word_of(ADDR_LINE_FOLD)]      = 1'b1;
    map[word_of(ADDR_HOST_STATUS)]    = 1'b1;
    for (int n = 0; n < HOST_WORDS; n++) begin
      map[word_of(ADDR_HOST_RDATA)+n] = 1'b1;
    end
    for (int n = word_of(ADDR_SYMBOL_COUNT); n <= word_of(ADDR_EPOCH); n++) begin
      map[n] = 1'b1;
    end
    if (!read_only_only) begin
      map[word_of(ADDR_CTRL)]            = 1'b1;
      map[word_of(ADDR_COUNTER_CLEAR)]   = 1'b1;
      map[word_of(ADDR_TONE_COUNT)]      = 1'b1;
      map[word_of(ADDR_SYNC_PERIOD)]     = 1'b1;
      map[word_of(ADDR_PILOT_SHIFT)]     = 1'b1;
      map[word_of(ADDR_PILOT_SEED)]      = 1'b1;
      map[word_of(ADDR_LINE_CMD)]        = 1'b1;
      map[word_of(ADDR_EVENT_STATUS)]    = 1'b1;
      map[word_of(ADDR_EVENT_ENABLE)]    = 1'b1;
      map[word_of(ADDR_HOST_ADDR)]       = 1'b1;
      map[word_of(ADDR_HOST_CMD)]        = 1'b1;
      map[word_of(ADDR_UPDATE_CTRL)]     = 1'b1;
      map[word_of(ADDR_CLIP_TRACK)]      = 1'b1;
      map[word_of(ADDR_CLIP_JOIN)]       = 1'b1;
      map[word_of(ADDR_GATE)]            = 1'b1;
      map[word_of(ADDR_COLLAPSE_THRESH)] = 1'b1;
      for (int n = 0; n < HOST_WORDS; n++) begin
        map[word_of(ADDR_HOST_WDATA)+n] = 1'b1;
      end
      for (int n = 0; n < STEP_EXP_REGS; n++) begin
        map[word_of(ADDR_STEP_EXP)+n] = 1'b1;
      end
    end
    return map;
  endfunction

  localparam logic [LOW_WORDS-1:0] LOW_MAPPED = low_map(1'b0);
  localparam logic [LOW_WORDS-1:0] LOW_READ_ONLY = low_map(1'b1);

  // Write-only registers read 0
  logic [LOW_WORDS-1:0][31:0] low_words;

  always_comb begin
    low_words                                = '0;
    low_words[word_of(ADDR_ID)]              = BLOCK_ID;
    low_words[word_of(ADDR_BUILD)]           = BUILD_VALUE;
    low_words[word_of(ADDR_CTRL)]            = value_ctrl;
    low_words[word_of(ADDR_TONE_COUNT)]      = value_tone_count;
    low_words[word_of(ADDR_STATUS)]          = value_status;
    low_words[word_of(ADDR_TONE_COUNT_CUR)]  = 32'(store_reg_tone_count);
    low_words[word_of(ADDR_SYNC_PERIOD)]     = value_sync_period;
    low_words[word_of(ADDR_PILOT_SHIFT)]     = value_pilot_shift;
    low_words[word_of(ADDR_PILOT_SEED)]      = value_pilot_seed;
    low_words[word_of(ADDR_LINE_STATE)]      = lc_reg_state;
    low_words[word_of(ADDR_LINE_MASK)]       = 32'(lc_reg_mask);
    low_words[word_of(ADDR_LINE_EFFECTIVE)]  = 32'(lc_reg_effective);
    low_words[word_of(ADDR_LINE_PENDING)]    = 32'(lc_reg_pending);
    low_words[word_of(ADDR_LINE_FOLD)]       = 32'(lc_reg_fold);
    low_words[word_of(ADDR_EVENT_STATUS)]    = 32'(event_status_q);
    low_words[word_of(ADDR_EVENT_ENABLE)]    = 32'(event_enable_q);
    low_words[word_of(ADDR_HOST_ADDR)]       = host_addr_value;
    low_words[word_of(ADDR_HOST_STATUS)]     = value_host_status;
    low_words[word_of(ADDR_SYMBOL_COUNT)]    = symbol_count;
    low_words[word_of(ADDR_MALFORMED_COUNT)] = malformed_count;
    low_words[word_of(ADDR_OVERRUN_COUNT)]   = overrun_count;
    low_words[word_of(ADDR_PASS_COUNT)]      = pass_count;
    low_words[word_of(ADDR_LANE_BUSY_COUNT)] = lane_busy_count;
    low_words[word_of(ADDR_CYCLE_COUNT)]     = cycle_count;
    low_words[word_of(ADDR_SAT_COUNT)]       = sat_count;
    low_words[word_of(ADDR_EPOCH)]           = 32'(store_reg_epoch_value);
    low_words[word_of(ADDR_UPDATE_CTRL)]     = value_update_ctrl;
    low_words[word_of(ADDR_CLIP_TRACK)]      = value_clip_track;
    low_words[word_of(ADDR_CLIP_JOIN)]       = value_clip_join;
    low_words[word_of(ADDR_GATE)]            = value_gate;
    low_words[word_of(ADDR_COLLAPSE_THRESH)] = value_collapse_thresh;
    for (int n = 0; n < HOST_WORDS; n++) begin
      low_words[word_of(ADDR_HOST_WDATA)+n] = host_wdata[n];
      low_words[word_of(ADDR_HOST_RDATA)+n] = host_rdata[n];
    end
    for (int n = 0; n < STEP_EXP_REGS; n++) begin
      low_words[word_of(ADDR_STEP_EXP)+n] = step_exp_words[n];
    end
  end

  // --------------------------------------------------------------------------
  // Line statistics, eight word slots a line
  // --------------------------------------------------------------------------
  logic [STATS_SLOTS-1:0][31:0] stats_words;

  always_comb begin
    stats_words = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      stats_words[8*line+0] = mon_reg_stats[line].energy_last;
      stats_words[8*line+1] = mon_reg_stats[line].energy_avg;
      stats_words[8*line+2] = mon_reg_stats[line].gated_count;
      stats_words[8*line+3] = mon_reg_stats[line].accepted_count;
      stats_words[8*line+4] = mon_reg_stats[line].collapse_count;
      stats_words[8*line+5] = mon_reg_stats[line].power_est;
    end
  end

  // --------------------------------------------------------------------------
  // Read value and access type
  // --------------------------------------------------------------------------
  logic [31:0] read_value;
  logic        reg_mapped;
  logic        reg_read_only;

  assign read_value    = (page_low ? low_words[low_index] : '0) |
                         (page_tone_scale ? scale_words[scale_index] : '0) |
                         (page_line_stats ? stats_words[stats_index] : '0);
  assign reg_mapped    = (page_low && LOW_MAPPED[low_index]) || page_tone_scale ||
                         (page_line_stats && int'(paddr[4:2]) < STATS_WORDS);
  assign reg_read_only = (page_low && LOW_READ_ONLY[low_index]) || page_line_stats;

  // ==========================================================================
  // Refused writes
  // ==========================================================================
  // Value checks apply to the register as it would be after the byte merge.
  logic write_refused;
  logic access_error;

  always_comb begin
    write_refused = 1'b0;
    if (!page_tone_scale) begin
      case (paddr)
        ADDR_TONE_COUNT: begin
          write_refused = tone_count_invalid;
        end
        ADDR_SYNC_PERIOD: begin
          write_refused = sync_period_invalid;
        end
        ADDR_PILOT_SHIFT: write_refused = pilot_shift_invalid;
        ADDR_PILOT_SEED:  write_refused = pilot_seed_invalid;
        ADDR_LINE_CMD:    write_refused = !strobe_full || pwdata[18:16] > LINE_CMD_OP_MAX;
        ADDR_HOST_CMD:    write_refused = !strobe_full || host_addr_outside;
        ADDR_GATE:        write_refused = gate_invalid;
        default:          write_refused = 1'b0;
      endcase
    end
  end

  assign access_error = !reg_mapped || (pwrite && (reg_read_only || write_refused));

  // ==========================================================================
  // APB response
  // ==========================================================================
  logic        error_q;
  logic        write_q;
  logic        sel_tone_count_q;
  logic        sel_host_cmd_q;
  logic        sel_tone_scale_q;
  logic [31:0] read_data_q;
  logic        tone_count_pending_q;
  logic        state_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q          <= 1'b0;
      write_q          <= 1'b0;
      sel_tone_count_q <= 1'b0;
      sel_host_cmd_q   <= 1'b0;
      sel_tone_scale_q <= 1'b0;
      read_data_q      <= '0;
    end else if (response_load) begin
      error_q          <= access_error;
      write_q          <= pwrite;
      sel_tone_count_q <= pwrite && paddr == ADDR_TONE_COUNT;
      sel_host_cmd_q   <= pwrite && paddr == ADDR_HOST_CMD;
      sel_tone_scale_q <= pwrite && page_tone_scale;
      read_data_q      <= pwrite ? '0 : read_value;
    end
  end

  // Refusals that depend on state which may change between the setup and the
  // access phase are decided in the access phase. A raised tone count counts
  // as a zero fill until the store offers it, compared one cycle early to keep
  // the comparator off the path to PSLVERR.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_count_pending_q <= 1'b0;
    end else begin
      tone_count_pending_q <= value_tone_count > 32'(store_reg_tone_count);
    end
  end

  assign state_refused      = (sel_tone_count_q && (store_reg_fill_busy || tone_count_pending_q)) ||
                              (sel_host_cmd_q && host_busy) ||
                              (sel_tone_scale_q && lc_reg_scale_lock);
  assign response_error = error_q || state_refused;

  assign pready = response_valid_q;
  assign pslverr = response_valid_q && response_error;
  assign prdata = read_data_q;
  assign write_ok = apb_complete && write_q && !response_error;

  // ==========================================================================
  // Writes
  // ==========================================================================
  events_t merged_event_enable;

  assign merged_event_enable = (event_enable_q & ~strobe_mask[NUM_EVENTS-1:0]) |
                               (pwdata[NUM_EVENTS-1:0] & strobe_mask[NUM_EVENTS-1:0]);

  logic wr_ctrl;
  logic wr_tone_count;
  logic wr_sync_period;
  logic wr_pilot_shift;
  logic wr_pilot_seed;
  logic wr_line_cmd;
  logic wr_event_status;
  logic wr_event_enable;
  logic wr_host_addr;
  logic wr_host_cmd;
  logic wr_host_wdata;
  logic wr_step_exp;
  logic wr_update_ctrl;
  logic wr_clip_track;
  logic wr_clip_join;
  logic wr_gate;
  logic wr_collapse_thresh;
  logic wr_tone_scale;

  assign wr_ctrl            = write_ok && paddr == ADDR_CTRL;
  assign wr_tone_count      = write_ok && paddr == ADDR_TONE_COUNT;
  assign wr_sync_period     = write_ok && paddr == ADDR_SYNC_PERIOD;
  assign wr_pilot_shift     = write_ok && paddr == ADDR_PILOT_SHIFT;
  assign wr_pilot_seed      = write_ok && paddr == ADDR_PILOT_SEED;
  assign wr_line_cmd        = write_ok && paddr == ADDR_LINE_CMD;
  assign wr_event_status    = write_ok && paddr == ADDR_EVENT_STATUS;
  assign wr_event_enable    = write_ok && paddr == ADDR_EVENT_ENABLE;
  assign wr_host_addr       = write_ok && paddr == ADDR_HOST_ADDR;
  assign wr_host_cmd        = write_ok && paddr == ADDR_HOST_CMD;
  assign wr_host_wdata      = write_ok && page_host_wdata;
  assign wr_step_exp        = write_ok && page_step_exp;
  assign wr_update_ctrl     = write_ok && paddr == ADDR_UPDATE_CTRL;
  assign wr_clip_track      = write_ok && paddr == ADDR_CLIP_TRACK;
  assign wr_clip_join       = write_ok && paddr == ADDR_CLIP_JOIN;
  assign wr_gate            = write_ok && paddr == ADDR_GATE;
  assign wr_collapse_thresh = write_ok && paddr == ADDR_COLLAPSE_THRESH;
  assign wr_tone_scale      = write_ok && page_tone_scale;
  assign counter_clear      = write_ok && paddr == ADDR_COUNTER_CLEAR && pstrb[0] && pwdata[0];

  // --------------------------------------------------------------------------
  // Configuration registers
  // --------------------------------------------------------------------------
  cwk_vce_regs_cfg #(
    .STEP_EXP_REGS  (STEP_EXP_REGS),
    .TONE_SCALE_REGS(TONE_SCALE_REGS)
  ) u_cfg (
    .clk                  (clk),
    .rst_n                (rst_n),
    .wr_ctrl              (wr_ctrl),
    .wr_tone_count        (wr_tone_count),
    .wr_sync_period       (wr_sync_period),
    .wr_pilot_shift       (wr_pilot_shift),
    .wr_pilot_seed        (wr_pilot_seed),
    .wr_step_exp          (wr_step_exp),
    .wr_update_ctrl       (wr_update_ctrl),
    .wr_clip_track        (wr_clip_track),
    .wr_clip_join         (wr_clip_join),
    .wr_gate              (wr_gate),
    .wr_collapse_thresh   (wr_collapse_thresh),
    .wr_tone_scale        (wr_tone_scale),
    .array_index          (array_index),
    .scale_index          (scale_index),
    .pwdata               (pwdata),
    .pstrb                (pstrb),
    .strobe_mask          (strobe_mask),
    .tone_count_invalid   (tone_count_invalid),
    .sync_period_invalid  (sync_period_invalid),
    .pilot_shift_invalid  (pilot_shift_invalid),
    .pilot_seed_invalid   (pilot_seed_invalid),
    .gate_invalid         (gate_invalid),
    .value_ctrl           (value_ctrl),
    .value_tone_count     (value_tone_count),
    .value_sync_period    (value_sync_period),
    .value_pilot_shift    (value_pilot_shift),
    .value_pilot_seed     (value_pilot_seed),
    .value_update_ctrl    (value_update_ctrl),
    .value_clip_track     (value_clip_track),
    .value_clip_join      (value_clip_join),
    .value_gate           (value_gate),
    .value_collapse_thresh(value_collapse_thresh),
    .step_exp_words       (step_exp_words),
    .scale_words          (scale_words),
    .reg_all_cfg          (reg_all_cfg),
    .reg_all_scales       (reg_all_scales)
  );

  // ==========================================================================
  // Line commands
  // ==========================================================================
  logic      cmd_valid_q;
  line_cmd_e cmd_op_q;
  line_set_t cmd_lines_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else begin
      cmd_valid_q <= wr_line_cmd;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op_q    <= CMD_JOIN;
      cmd_lines_q <= '0;
    end else if (wr_line_cmd) begin
      cmd_op_q    <= line_cmd_e'(pwdata[18:16]);
      cmd_lines_q <= pwdata[MAX_LINES-1:0];
    end
  end

  assign reg_lc_cmd_valid = cmd_valid_q;
  assign reg_lc_cmd_op    = cmd_op_q;
  assign reg_lc_cmd_lines = cmd_lines_q;

  // ==========================================================================
  // Host RAM window
  // ==========================================================================
  logic [HOST_WORDS-1:0] wr_host_words;

  for (genvar word = 0; word < HOST_WORDS; word++) begin : g_wr_host_wdata
    assign wr_host_words[word] = wr_host_wdata && int'(array_index) == word;
  end

  cwk_vce_regs_host #(
    .HOST_WORDS (HOST_WORDS),
    .HOST_ADDR_W(HOST_ADDR_W)
  ) u_host (
    .clk                 (clk),
    .rst_n               (rst_n),
    .wr_host_addr        (wr_host_addr),
    .wr_host_wdata       (wr_host_words),
    .wr_host_cmd         (wr_host_cmd),
    .pwdata              (pwdata),
    .strobe_mask         (strobe_mask),
    .host_addr_value     (host_addr_value),
    .host_wdata          (host_wdata),
    .host_rdata          (host_rdata),
    .host_busy           (host_busy),
    .host_done           (host_done),
    .host_addr_outside   (host_addr_outside),
    .host_finish         (host_finish),
    .reg_store_host_req  (reg_store_host_req),
    .reg_store_host_write(reg_store_host_write),
    .reg_store_host_ram  (reg_store_host_ram),
    .reg_store_host_addr (reg_store_host_addr),
    .reg_store_host_wdata(reg_store_host_wdata),
    .store_reg_host_done (store_reg_host_done),
    .store_reg_host_rdata(store_reg_host_rdata)
  );

  // ==========================================================================
  // Events and interrupt
  // ==========================================================================
  events_t event_raise;
  events_t event_clear;
  logic    irq_q;

  assign event_raise = '{
          output_sat: canc_reg_sat_count != 3'd0,
          host_done: host_finish,
          join_done: lc_reg_join_done,
          leave_disorder: lc_reg_leave_disorder,
          epoch: store_reg_epoch,
          sync_overrun: ef_reg_overrun,
          cmd_error: lc_reg_cmd_error,
          malformed: ing_reg_malformed
      };

  // A clear never removes an event raised in the same cycle
  assign event_clear = wr_event_status ? events_t'(pwdata[NUM_EVENTS-1:0] &
                                                   strobe_mask[NUM_EVENTS-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_status_q <= '0;
    end else begin
      event_status_q <= (event_status_q & ~event_clear) | event_raise;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_enable_q <= '0;
    end else if (wr_event_enable) begin
      event_enable_q <= merged_event_enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(event_status_q & event_enable_q);
    end
  end

  assign irq = irq_q;

endmodule
