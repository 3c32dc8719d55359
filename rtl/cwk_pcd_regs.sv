// ============================================================================
// cwk_pcd_regs.sv : APB4 registers, events and interrupt of the precoder
// ============================================================================

module cwk_pcd_regs
  import cwk_pcd_pkg::*;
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
  // the protection type is ignored by the block
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [ 2:0] pprot,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [31:0] prdata,
  output logic        pready,
  output logic        pslverr,
  output logic        irq,

  // configuration
  output cfg_t reg_ing_cfg,

  // host RAM read
  output logic                   reg_store_host_valid,
  output host_req_t              reg_store_host_req,
  input  logic                   store_reg_host_done,
  input  logic      [DATA_W-1:0] store_reg_host_rdata,

  // status
  input logic       store_all_fill_busy,
  input logic [1:0] store_reg_stage_count,
  input logic       store_reg_commit_pending,

  // counter and event sources
  input logic                       store_reg_packet_ok,
  input logic                       store_reg_packet_drop,
  input logic                       store_reg_commit,
  input logic                       store_reg_fill_done,
  input logic                       ing_reg_symbol,
  input logic                       ing_reg_malformed,
  input line_set_t                  ing_reg_effective,
  input logic      [TONE_CNT_W-1:0] ing_reg_tone_count,
  input logic                       ff_reg_busy,
  input logic      [      LINE_W:0] ff_reg_sat_count,
  input logic                       fb_reg_busy
);

  // ==========================================================================
  // Fields
  // ==========================================================================
  // verilog_format: off
  localparam int          LOW_WORDS      = 64;
  localparam int          HOST_WORDS     = DATA_W / 32;
  localparam int          HOST_FIELD_W   = 17;
  localparam int          TONE_FIELD_W   = 12;
  localparam logic [31:0] BUILD_VALUE    = {11'd0, 13'(MAX_TONES), 3'd0, 5'(NUM_LINES)};
  localparam logic [31:0] LINE_MASK      = 32'((64'd1 << NUM_LINES) - 1);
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

  function automatic logic [31:0] merge(input logic [31:0] current, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (current & ~mask) | (data & mask);
  endfunction

  // ==========================================================================
  // Register storage
  // ==========================================================================
  logic                             linear_q;
  line_set_t                        line_enable_q;
  logic      [TONE_CNT_W-1:0]       tone_count_q;
  events_t                          event_status_q;
  events_t                          event_enable_q;

  logic      [          31:0]       value_ctrl;
  logic      [          31:0]       value_tone_count;
  logic      [          31:0]       value_line_enable;
  logic      [          31:0]       value_status;
  logic      [          31:0]       value_host_status;

  // Host window, held in its own module
  logic      [          31:0]       host_addr_value;
  logic      [HOST_WORDS-1:0][31:0] host_rdata;
  logic                             host_busy;
  logic                             host_done;
  logic                             host_addr_outside;
  logic                             host_finish;

  assign value_ctrl = 32'(linear_q);
  assign value_tone_count = 32'(tone_count_q);
  assign value_line_enable = 32'(line_enable_q) & LINE_MASK;
  assign value_status = {
    27'd0, host_busy, store_reg_commit_pending, store_reg_stage_count, store_all_fill_busy
  };
  assign value_host_status = {30'd0, host_done, host_busy};

  // ==========================================================================
  // Block counters
  // ==========================================================================
  logic        counter_clear;
  logic [31:0] symbol_count;
  logic [31:0] malformed_count;
  logic [31:0] packet_count;
  logic [31:0] drop_count;
  logic [31:0] commit_count;
  logic [31:0] sat_count;
  logic [31:0] ff_busy_count;
  logic [31:0] fb_busy_count;
  logic [31:0] cycle_count;

  cwk_pcd_regs_counters u_counters (
    .clk                  (clk),
    .rst_n                (rst_n),
    .clear                (counter_clear),
    .ing_reg_symbol       (ing_reg_symbol),
    .ing_reg_malformed    (ing_reg_malformed),
    .store_reg_packet_ok  (store_reg_packet_ok),
    .store_reg_packet_drop(store_reg_packet_drop),
    .store_reg_commit     (store_reg_commit),
    .ff_reg_sat_count     (ff_reg_sat_count),
    .ff_reg_busy          (ff_reg_busy),
    .fb_reg_busy          (fb_reg_busy),
    .symbol_count         (symbol_count),
    .malformed_count      (malformed_count),
    .packet_count         (packet_count),
    .drop_count           (drop_count),
    .commit_count         (commit_count),
    .sat_count            (sat_count),
    .ff_busy_count        (ff_busy_count),
    .fb_busy_count        (fb_busy_count),
    .cycle_count          (cycle_count)
  );

  // ==========================================================================
  // Address decode
  // ==========================================================================
  // Every register sits below 0x100, so a read is one multiplexer over the
  // word index.
  logic       addr_aligned;
  logic       page_low;
  logic [5:0] low_index;

  assign addr_aligned = paddr[1:0] == 2'd0;
  assign page_low     = addr_aligned && paddr[11:8] == 4'h0;
  assign low_index    = paddr[7:2];

  function automatic int word_of(input logic [11:0] address);
    return int'(address) / 4;
  endfunction

  function automatic logic [LOW_WORDS-1:0] low_map(input bit read_only_only);
    logic [LOW_WORDS-1:0] map;
    map                              = '0;
    map[word_of(REG_ID)]             = 1'b1;
    map[word_of(REG_BUILD)]          = 1'b1;
    map[word_of(REG_STATUS)]         = 1'b1;
    map[word_of(REG_TONE_COUNT_CUR)] = 1'b1;
    map[word_of(REG_LINE_EFFECTIVE)] = 1'b1;
    map[word_of(REG_HOST_STATUS)]    = 1'b1;
    for (int n = 0; n < HOST_WORDS; n++) begin
      map[word_of(REG_HOST_RDATA0)+n] = 1'b1;
    end
    for (int n = word_of(REG_SYMBOL_COUNT); n <= word_of(REG_CYCLE_COUNT); n++) begin
      map[n] = 1'b1;
    end
    if (!read_only_only) begin
      map[word_of(REG_CTRL)]          = 1'b1;
      map[word_of(REG_COUNTER_CLEAR)] = 1'b1;
      map[word_of(REG_TONE_COUNT)]    = 1'b1;
      map[word_of(REG_LINE_ENABLE)]   = 1'b1;
      map[word_of(REG_EVENT_STATUS)]  = 1'b1;
      map[word_of(REG_EVENT_ENABLE)]  = 1'b1;
      map[word_of(REG_HOST_ADDR)]     = 1'b1;
      map[word_of(REG_HOST_CMD)]      = 1'b1;
    end
    return map;
  endfunction

  localparam logic [LOW_WORDS-1:0] LOW_MAPPED = low_map(1'b0);
  localparam logic [LOW_WORDS-1:0] LOW_READ_ONLY = low_map(1'b1);

  // Write-only registers read 0
  logic [LOW_WORDS-1:0][31:0] low_words;

  always_comb begin
    low_words                               = '0;
    low_words[word_of(REG_ID)]              = PCD_ID;
    low_words[word_of(REG_BUILD)]           = BUILD_VALUE;
    low_words[word_of(REG_CTRL)]            = value_ctrl;
    low_words[word_of(REG_TONE_COUNT)]      = value_tone_count;
    low_words[word_of(REG_STATUS)]          = value_status;
    low_words[word_of(REG_TONE_COUNT_CUR)]  = 32'(ing_reg_tone_count);
    low_words[word_of(REG_LINE_ENABLE)]     = value_line_enable;
    low_words[word_of(REG_LINE_EFFECTIVE)]  = 32'(ing_reg_effective) & LINE_MASK;
    low_words[word_of(REG_EVENT_STATUS)]    = 32'(event_status_q);
    low_words[word_of(REG_EVENT_ENABLE)]    = 32'(event_enable_q);
    low_words[word_of(REG_HOST_ADDR)]       = host_addr_value;
    low_words[word_of(REG_HOST_STATUS)]     = value_host_status;
    low_words[word_of(REG_SYMBOL_COUNT)]    = symbol_count;
    low_words[word_of(REG_MALFORMED_COUNT)] = malformed_count;
    low_words[word_of(REG_PACKET_COUNT)]    = packet_count;
    low_words[word_of(REG_DROP_COUNT)]      = drop_count;
    low_words[word_of(REG_COMMIT_COUNT)]    = commit_count;
    low_words[word_of(REG_SAT_COUNT)]       = sat_count;
    low_words[word_of(REG_FF_BUSY_COUNT)]   = ff_busy_count;
    low_words[word_of(REG_FB_BUSY_COUNT)]   = fb_busy_count;
    low_words[word_of(REG_CYCLE_COUNT)]     = cycle_count;
    for (int n = 0; n < HOST_WORDS; n++) begin
      low_words[word_of(REG_HOST_RDATA0)+n] = host_rdata[n];
    end
  end

  logic [31:0] read_value;
  logic        reg_mapped;
  logic        reg_read_only;

  assign read_value    = page_low ? low_words[low_index] : '0;
  assign reg_mapped    = page_low && LOW_MAPPED[low_index];
  assign reg_read_only = page_low && LOW_READ_ONLY[low_index];

  // ==========================================================================
  // Refused writes
  // ==========================================================================
  // Value checks apply to the register as it would be after the byte merge,
  // whose reserved bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [            31:0] merged_tone_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TONE_FIELD_W-1:0] tone_field;
  logic                    tone_count_invalid;
  logic                    write_refused;
  logic                    access_error;

  assign merged_tone_count  = merge(value_tone_count, pwdata, strobe_mask);
  assign tone_field         = merged_tone_count[TONE_FIELD_W-1:0];
  assign tone_count_invalid = tone_field == '0 || tone_field > TONE_FIELD_W'(MAX_TONES);

  always_comb begin
    case (paddr)
      REG_TONE_COUNT: write_refused = tone_count_invalid;
      REG_HOST_CMD:   write_refused = !strobe_full || host_addr_outside;
      default:        write_refused = 1'b0;
    endcase
  end

  assign access_error = !reg_mapped || (pwrite && (reg_read_only || write_refused));

  // ==========================================================================
  // APB response
  // ==========================================================================
  logic        error_q;
  logic        write_q;
  logic        sel_host_cmd_q;
  logic [31:0] read_data_q;
  logic        state_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q        <= 1'b0;
      write_q        <= 1'b0;
      sel_host_cmd_q <= 1'b0;
      read_data_q    <= '0;
    end else if (response_load) begin
      error_q        <= access_error;
      write_q        <= pwrite;
      sel_host_cmd_q <= pwrite && paddr == REG_HOST_CMD;
      read_data_q    <= pwrite ? '0 : read_value;
    end
  end

  // A host read may complete between the setup and the access phase, so the
  // busy refusal is decided in the access phase.
  assign state_refused = sel_host_cmd_q && host_busy;
  assign response_error = error_q || state_refused;

  assign pready = response_valid_q;
  assign pslverr = response_valid_q && response_error;
  assign prdata = read_data_q;
  assign write_ok = apb_complete && write_q && !response_error;

  // ==========================================================================
  // Writes
  // ==========================================================================
  logic wr_ctrl;
  logic wr_tone_count;
  logic wr_line_enable;
  logic wr_event_status;
  logic wr_event_enable;
  logic wr_host_addr;
  logic wr_host_cmd;

  assign wr_ctrl         = write_ok && paddr == REG_CTRL;
  assign wr_tone_count   = write_ok && paddr == REG_TONE_COUNT;
  assign wr_line_enable  = write_ok && paddr == REG_LINE_ENABLE;
  assign wr_event_status = write_ok && paddr == REG_EVENT_STATUS;
  assign wr_event_enable = write_ok && paddr == REG_EVENT_ENABLE;
  assign wr_host_addr    = write_ok && paddr == REG_HOST_ADDR;
  assign wr_host_cmd     = write_ok && paddr == REG_HOST_CMD;
  assign counter_clear   = write_ok && paddr == REG_COUNTER_CLEAR && pstrb[0] && pwdata[0];

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  // reserved bits of the merged words are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] merged_ctrl;
  logic [31:0] merged_line_enable;
  /* verilator lint_on UNUSEDSIGNAL */

  assign merged_ctrl        = merge(value_ctrl, pwdata, strobe_mask);
  assign merged_line_enable = merge(value_line_enable, pwdata, strobe_mask) & LINE_MASK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linear_q <= 1'b0;
    end else if (wr_ctrl) begin
      linear_q <= merged_ctrl[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_enable_q <= '0;
    end else if (wr_line_enable) begin
      line_enable_q <= merged_line_enable[MAX_LINES-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_count_q <= TONE_CNT_W'(MAX_TONES);
    end else if (wr_tone_count) begin
      tone_count_q <= TONE_CNT_W'(tone_field);
    end
  end

  assign reg_ing_cfg.linear      = linear_q;
  assign reg_ing_cfg.line_enable = line_enable_q;
  assign reg_ing_cfg.tone_count  = tone_count_q;

  // ==========================================================================
  // Host RAM window
  // ==========================================================================
  cwk_pcd_regs_host #(
    .HOST_WORDS  (HOST_WORDS),
    .HOST_FIELD_W(HOST_FIELD_W)
  ) u_host (
    .clk                 (clk),
    .rst_n               (rst_n),
    .wr_host_addr        (wr_host_addr),
    .wr_host_cmd         (wr_host_cmd),
    .pwdata              (pwdata),
    .strobe_mask         (strobe_mask),
    .host_addr_value     (host_addr_value),
    .host_rdata          (host_rdata),
    .host_busy           (host_busy),
    .host_done           (host_done),
    .host_addr_outside   (host_addr_outside),
    .host_finish         (host_finish),
    .reg_store_host_valid(reg_store_host_valid),
    .reg_store_host_req  (reg_store_host_req),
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
      host_done: host_finish,
      fill_done: store_reg_fill_done,
      output_sat: ff_reg_sat_count != '0,
      packet_drop: store_reg_packet_drop,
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
      event_enable_q <= events_t'(pwdata[NUM_EVENTS-1:0] & strobe_mask[NUM_EVENTS-1:0]
                                  | event_enable_q & ~strobe_mask[NUM_EVENTS-1:0]);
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
