// ============================================================================
// tb_cwk_vce_ctrl.sv : register unit and line controller testbench
// ============================================================================

// Checks pass fields of every width through one 128-bit comparison
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// The reference model steps on the clock with blocking assignments
/* verilator lint_off BLKSEQ */
// Tasks return outputs that some callers do not need
/* verilator lint_off UNUSEDSIGNAL */

module tb_cwk_vce_ctrl;
  import cwk_vce_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_BUILD = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_COUNTER_CLEAR = 12'h00C;
  localparam logic [11:0] A_TONE_COUNT = 12'h010;
  localparam logic [11:0] A_STATUS = 12'h014;
  localparam logic [11:0] A_TONE_COUNT_CUR = 12'h018;
  localparam logic [11:0] A_SYNC_PERIOD = 12'h01C;
  localparam logic [11:0] A_PILOT_SHIFT = 12'h020;
  localparam logic [11:0] A_PILOT_SEED = 12'h024;
  localparam logic [11:0] A_LINE_CMD = 12'h028;
  localparam logic [11:0] A_LINE_STATE = 12'h02C;
  localparam logic [11:0] A_LINE_MASK = 12'h030;
  localparam logic [11:0] A_LINE_EFFECTIVE = 12'h034;
  localparam logic [11:0] A_LINE_PENDING = 12'h038;
  localparam logic [11:0] A_LINE_FOLD = 12'h03C;
  localparam logic [11:0] A_EVENT_STATUS = 12'h040;
  localparam logic [11:0] A_EVENT_ENABLE = 12'h044;
  localparam logic [11:0] A_HOST_ADDR = 12'h060;
  localparam logic [11:0] A_HOST_CMD = 12'h064;
  localparam logic [11:0] A_HOST_STATUS = 12'h068;
  localparam logic [11:0] A_HOST_WDATA = 12'h070;
  localparam logic [11:0] A_HOST_RDATA = 12'h080;
  localparam logic [11:0] A_SYMBOL_COUNT = 12'h0A0;
  localparam logic [11:0] A_MALFORMED_COUNT = 12'h0A4;
  localparam logic [11:0] A_OVERRUN_COUNT = 12'h0A8;
  localparam logic [11:0] A_PASS_COUNT = 12'h0AC;
  localparam logic [11:0] A_LANE_BUSY_COUNT = 12'h0B0;
  localparam logic [11:0] A_CYCLE_COUNT = 12'h0B4;
  localparam logic [11:0] A_SAT_COUNT = 12'h0B8;
  localparam logic [11:0] A_EPOCH = 12'h0BC;
  localparam logic [11:0] A_STEP_EXP = 12'h0C0;
  localparam logic [11:0] A_UPDATE_CTRL = 12'h0D0;
  localparam logic [11:0] A_CLIP_TRACK = 12'h0D4;
  localparam logic [11:0] A_CLIP_JOIN = 12'h0D8;
  localparam logic [11:0] A_GATE = 12'h0DC;
  localparam logic [11:0] A_COLLAPSE_THRESH = 12'h0E0;
  localparam logic [11:0] A_TONE_SCALE = 12'h100;
  localparam logic [11:0] A_LINE_STATS = 12'h200;

  localparam int NUM_COUNTERS = 7;
  localparam int C_SYMBOL = 0;
  localparam int C_MALFORMED = 1;
  localparam int C_OVERRUN = 2;
  localparam int C_PASS = 3;
  localparam int C_LANE_BUSY = 4;
  localparam int C_CYCLE = 5;
  localparam int C_SAT = 6;


  localparam logic [1:0] S_IDLE = 2'd0;
  localparam logic [1:0] S_JOINING = 2'd1;
  localparam logic [1:0] S_ACTIVE = 2'd2;
  localparam logic [1:0] S_FROZEN = 2'd3;

  localparam logic [2:0] OP_JOIN = 3'd0;
  localparam logic [2:0] OP_REJOIN = 3'd1;
  localparam logic [2:0] OP_LEAVE = 3'd2;
  localparam logic [2:0] OP_MASK = 3'd3;
  localparam logic [2:0] OP_UNMASK = 3'd4;

  localparam logic [15:0] BUILT = 16'((32'd1 << NUM_LINES) - 1);
  localparam int SCALE_GROUPS = (MAX_TONES / 16 > 0) ? MAX_TONES / 16 : 1;
  localparam longint COEF_WORDS_ALL = longint'(MAX_TONES) * COEF_STRIDE;
  localparam longint TAP_WORDS_ALL = longint'(MAX_TONES) * 8;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors = 0;
  int     checks = 0;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic expect_eq(input string what, input logic [127:0] seen, input logic [127:0] want);
    checks++;
    if (seen !== want) begin
      fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, want));
    end
  endtask

  // ==========================================================================
  // Devices
  // ==========================================================================
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic         [           11:0] paddr;
  logic         [           31:0] pwdata;
  logic         [            3:0] pstrb;
  logic         [            2:0] pprot;
  logic         [           31:0] prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           irq;

  cfg_t                           reg_all_cfg;
  scale_table_t                   reg_all_scales;
  logic                           reg_lc_cmd_valid;
  line_cmd_e                      reg_lc_cmd_op;
  line_set_t                      reg_lc_cmd_lines;
  logic         [2*MAX_LINES-1:0] lc_reg_state;
  line_set_t                      lc_reg_mask;
  line_set_t                      lc_reg_pending;
  line_set_t                      lc_all_effective;
  line_set_t                      lc_all_joining;
  logic                           lc_all_batch;
  logic                           lc_reg_scale_lock;
  logic                           lc_ing_sym_ready;
  logic                           lc_reg_cmd_error;
  logic                           lc_reg_leave_disorder;
  logic                           lc_reg_join_done;
  logic                           reg_store_host_req;
  logic                           reg_store_host_write;
  logic                           reg_store_host_ram;
  logic         [           16:0] reg_store_host_addr;
  logic         [     DATA_W-1:0] reg_store_host_wdata;

  // driven by the testbench
  logic                           cfg_feq_en_unused;
  logic                           ing_lc_sym_start;
  line_set_t                      ing_lc_sym_valid;
  logic                           mon_lc_counts_final;
  logic                           mon_lc_verdict_wait;
  line_set_t                      mon_lc_collapse;
  logic                           upd_lc_pass_done;
  line_set_t                      upd_lc_cleared;
  logic                           upd_lc_batch_done;
  line_set_t                      lc_mon_clear;
  line_set_t                      lc_mon_batch_lines;
  logic                           lc_upd_batch_start;
  logic         [ TONE_CNT_W-1:0] ing_lc_sym_tone_count;
  logic         [   SYMBOL_W-1:0] ing_lc_sym_index;
  logic                           upd_lc_busy;
  logic                           ing_lc_pass_seen;
  line_set_t                      lc_reg_fold;
  logic                           lc_upd_fold_start;
  logic         [     LINE_W-1:0] lc_upd_fold_line;
  line_set_t                      lc_upd_fold_active;
  logic         [ TONE_CNT_W-1:0] lc_upd_fold_tone_count;
  logic         [ TONE_CNT_W-1:0] store_reg_tone_count;
  logic         [    EPOCH_W-1:0] store_reg_epoch_value;
  logic                           store_reg_fill_busy;
  logic                           upd_reg_pass_active;
  logic                           store_reg_host_done;
  logic         [     DATA_W-1:0] store_reg_host_rdata;
  line_stats_t  [  MAX_LINES-1:0] mon_reg_stats;
  logic                           ing_reg_symbol;
  logic                           ing_reg_malformed;
  logic                           ef_reg_overrun;
  logic                           store_reg_epoch;
  logic                           canc_reg_busy;
  logic         [            2:0] canc_reg_sat_count;

  cwk_vce_regs u_regs (
    .clk                  (clk),
    .rst_n                (rst_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .pstrb                (pstrb),
    .pprot                (pprot),
    .prdata               (prdata),
    .pready               (pready),
    .pslverr              (pslverr),
    .irq                  (irq),
    .reg_all_cfg          (reg_all_cfg),
    .reg_all_scales       (reg_all_scales),
    .reg_lc_cmd_valid     (reg_lc_cmd_valid),
    .reg_lc_cmd_op        (reg_lc_cmd_op),
    .reg_lc_cmd_lines     (reg_lc_cmd_lines),
    .lc_reg_state         (lc_reg_state),
    .lc_reg_mask          (lc_reg_mask),
    .lc_reg_pending       (lc_reg_pending),
    .lc_reg_fold          (lc_reg_fold),
    .lc_reg_effective     (lc_all_effective),
    .lc_reg_scale_lock    (lc_reg_scale_lock),
    .store_reg_tone_count (store_reg_tone_count),
    .store_reg_epoch_value(store_reg_epoch_value),
    .store_reg_fill_busy  (store_reg_fill_busy),
    .upd_reg_pass_active  (upd_reg_pass_active),
    .lc_reg_batch         (lc_all_batch),
    .reg_store_host_req   (reg_store_host_req),
    .reg_store_host_write (reg_store_host_write),
    .reg_store_host_ram   (reg_store_host_ram),
    .reg_store_host_addr  (reg_store_host_addr),
    .reg_store_host_wdata (reg_store_host_wdata),
    .store_reg_host_done  (store_reg_host_done),
    .store_reg_host_rdata (store_reg_host_rdata),
    .mon_reg_stats        (mon_reg_stats),
    .ing_reg_symbol       (ing_reg_symbol),
    .ing_reg_malformed    (ing_reg_malformed),
    .ef_reg_overrun       (ef_reg_overrun),
    .store_reg_epoch      (store_reg_epoch),
    .canc_reg_busy        (canc_reg_busy),
    .canc_reg_sat_count   (canc_reg_sat_count),
    .lc_reg_cmd_error     (lc_reg_cmd_error),
    .lc_reg_leave_disorder(lc_reg_leave_disorder),
    .lc_reg_join_done     (lc_reg_join_done)
  );

  // Every first beat is taken to reach its boundary with the epoch of that
  // cycle, so a finished pass always acts at the next boundary here.
  logic [EPOCH_W-1:0] epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (upd_lc_pass_done) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  cwk_vce_line_ctrl u_line_ctrl (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg_feq_en            (reg_all_cfg.feq_en),
    .reg_lc_cmd_valid      (reg_lc_cmd_valid),
    .reg_lc_cmd_op         (reg_lc_cmd_op),
    .reg_lc_cmd_lines      (reg_lc_cmd_lines),
    .ing_lc_sym_start      (ing_lc_sym_start),
    .ing_lc_sym_valid      (ing_lc_sym_valid),
    .ing_lc_sym_tone_count (ing_lc_sym_tone_count),
    .ing_lc_sym_index      (ing_lc_sym_index),
    .ing_lc_sym_sync_log2  (reg_all_cfg.sync_log2),
    .ing_lc_sym_epoch      (epoch_q),
    .store_lc_epoch        (epoch_q),
    .mon_lc_counts_final   (mon_lc_counts_final),
    .mon_lc_verdict_wait   (mon_lc_verdict_wait),
    .mon_lc_collapse       (mon_lc_collapse),
    .upd_lc_pass_done      (upd_lc_pass_done),
    .upd_lc_cleared        (upd_lc_cleared),
    .upd_lc_batch_done     (upd_lc_batch_done),
    .upd_lc_busy           (upd_lc_busy),
    .ing_lc_pass_seen      (ing_lc_pass_seen),
    .lc_reg_state          (lc_reg_state),
    .lc_reg_mask           (lc_reg_mask),
    .lc_reg_pending        (lc_reg_pending),
    .lc_reg_fold           (lc_reg_fold),
    .lc_all_effective      (lc_all_effective),
    .lc_all_joining        (lc_all_joining),
    .lc_all_batch          (lc_all_batch),
    .lc_reg_scale_lock     (lc_reg_scale_lock),
    .lc_ing_sym_ready      (lc_ing_sym_ready),
    .lc_mon_clear          (lc_mon_clear),
    .lc_mon_batch_lines    (lc_mon_batch_lines),
    .lc_upd_batch_start    (lc_upd_batch_start),
    .lc_upd_fold_start     (lc_upd_fold_start),
    .lc_upd_fold_line      (lc_upd_fold_line),
    .lc_upd_fold_active    (lc_upd_fold_active),
    .lc_upd_fold_tone_count(lc_upd_fold_tone_count),
    .lc_reg_cmd_error      (lc_reg_cmd_error),
    .lc_reg_leave_disorder (lc_reg_leave_disorder),
    .lc_reg_join_done      (lc_reg_join_done)
  );

  // ==========================================================================
  // Reference model state, as seen in the current cycle
  // ==========================================================================
  bit                    m_ready;
  bit                    m_feq_en;
  logic [          11:0] m_tone_count;
  logic [           3:0] m_sync_log2;
  logic [           3:0] m_pilot_shift;
  logic [          22:0] m_pilot_seed;
  logic [           4:0] m_step_exp      [   MAX_LINES];
  logic [           3:0] m_batch_shift;
  logic [           3:0] m_leak_shift;
  logic [           3:0] m_feq_mu_shift;
  logic [          14:0] m_clip_track;
  logic [          14:0] m_clip_join;
  logic [           7:0] m_gate_margin;
  logic [           3:0] m_gate_persist;
  logic [          31:0] m_collapse;
  logic [           2:0] m_scale         [SCALE_GROUPS];
  logic [           7:0] m_ev_status;
  logic [           7:0] m_ev_enable;
  bit                    m_irq;
  logic [          16:0] m_host_addr;
  bit                    m_host_ram;
  logic [          31:0] m_host_wdata    [           4];
  logic [          31:0] m_host_rdata    [           4];
  bit                    m_host_busy;
  bit                    m_host_done;
  bit                    m_host_req;
  bit                    m_req_write;
  bit                    m_req_ram;
  logic [          16:0] m_req_addr;
  logic [    DATA_W-1:0] m_req_wdata;
  logic [          31:0] m_count         [NUM_COUNTERS];
  logic [           2:0] m_count_step    [NUM_COUNTERS];
  bit                    m_tone_pending;
  bit                    m_cap_mapped;
  bit                    m_cap_read_only;
  bit                    m_cap_refused;
  bit                    m_cap_write;
  logic [          31:0] m_cap_value;

  // line model
  logic [           1:0] l_state         [   MAX_LINES];
  bit                    l_mask          [   MAX_LINES];
  bit                    l_pend_s        [   MAX_LINES];
  logic [           1:0] l_pend_target   [   MAX_LINES];
  bit                    l_pend_m        [   MAX_LINES];
  bit                    l_pend_mask     [   MAX_LINES];
  logic [          15:0] l_effective;
  logic [          15:0] l_joining;
  bit                    l_batch;
  logic [          15:0] l_clear;
  logic [          15:0] l_activate;
  bit                    l_batch_done;
  bit                    l_join_done;
  bit                    l_batch_start;
  bit                    l_cmd_error;
  bit                    l_disorder;
  bit                    l_cmd_valid;
  logic [           2:0] l_cmd_op;
  logic [          15:0] l_cmd_lines;

  // fold model: the fold set, the noted fold, the start request and the
  // line being folded
  logic [          15:0] l_fold;
  bit                    l_fold_wait;
  bit                    l_fold_pair;
  bit                    l_fold_start;
  logic [    LINE_W-1:0] l_fold_line;
  logic [          15:0] l_fold_active;
  logic [TONE_CNT_W-1:0] l_fold_tones;
  logic [          15:0] l_folding;

  bit                    model_on = 1'b1;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    return mask;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    return (old & ~strobe_mask(strobe)) | (data & strobe_mask(strobe));
  endfunction

  function automatic bit in_service();
    for (int i = 0; i < MAX_LINES; i++) begin
      if (l_state[i] == S_ACTIVE || l_state[i] == S_JOINING) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [15:0] batch_lines();
    logic [15:0] lines = '0;
    for (int i = 0; i < MAX_LINES; i++) lines[i] = l_state[i] == S_JOINING;
    return lines;
  endfunction

  function automatic logic [31:0] line_state_word();
    logic [31:0] word = '0;
    for (int i = 0; i < MAX_LINES; i++) word[2*i+:2] = l_state[i];
    return word;
  endfunction

  function automatic logic [15:0] line_mask_word();
    logic [15:0] word = '0;
    for (int i = 0; i < MAX_LINES; i++) word[i] = l_mask[i];
    return word;
  endfunction

  function automatic logic [15:0] line_pending_word();
    logic [15:0] word = '0;
    for (int i = 0; i < MAX_LINES; i++) word[i] = l_pend_s[i] | l_pend_m[i];
    return word;
  endfunction

  function automatic logic [31:0] build_word();
    return (32'(FEQ_TRACK_EN) << 25) | (32'(JOIN_EN) << 24) | (32'(MAX_TONES) << 8) |
           32'(NUM_LINES);
  endfunction

  function automatic bit host_outside(input logic [16:0] address, input bit tap_ram);
    return tap_ram ? longint'(address) >= TAP_WORDS_ALL : longint'(address) >= COEF_WORDS_ALL;
  endfunction

  // Expected access type and read value of an address
  function automatic void model_read(input logic [11:0] address, output bit mapped,
                                     output bit read_only, output logic [31:0] value);
    int index;
    mapped    = 1'b1;
    read_only = 1'b0;
    value     = '0;
    if (address[1:0] != 2'd0) begin
      mapped = 1'b0;
    end else if (address >= A_LINE_STATS && address < 12'h400) begin
      int line = int'(address[8:5]);
      int word = int'(address[4:2]);
      read_only = 1'b1;
      if (word >= 6) begin
        mapped = 1'b0;
      end else if (line < NUM_LINES) begin
        value = mon_reg_stats[line][32*word+:32];
      end
    end else if (address >= A_TONE_SCALE && address < A_TONE_SCALE + 12'h40) begin
      index = int'(address[5:2]);
      for (int g = 0; g < 8; g++) begin
        if (8 * index + g < SCALE_GROUPS) value[4*g+:3] = m_scale[8*index+g];
      end
    end else if (address >= A_STEP_EXP && address < A_STEP_EXP + 12'h10) begin
      index = int'(address[3:2]);
      for (int q = 0; q < 4; q++) begin
        if (4 * index + q < NUM_LINES) value[8*q+:5] = m_step_exp[4*index+q];
      end
    end else if (address >= A_HOST_WDATA && address < A_HOST_WDATA + 12'h10) begin
      value = m_host_wdata[address[3:2]];
    end else if (address >= A_HOST_RDATA && address < A_HOST_RDATA + 12'h10) begin
      value     = m_host_rdata[address[3:2]];
      read_only = 1'b1;
    end else if (address >= A_SYMBOL_COUNT && address < A_EPOCH) begin
      value     = m_count[(address-A_SYMBOL_COUNT)>>2];
      read_only = 1'b1;
    end else begin
      case (address)
        A_ID: begin
          value     = 32'h5643_4531;
          read_only = 1'b1;
        end
        A_BUILD: begin
          value     = build_word();
          read_only = 1'b1;
        end
        A_CTRL:            value = 32'(m_feq_en);
        A_COUNTER_CLEAR:   value = '0;
        A_TONE_COUNT:      value = 32'(m_tone_count);
        A_STATUS: begin
          value     = {28'd0, lc_all_batch, m_host_busy, upd_reg_pass_active, store_reg_fill_busy};
          read_only = 1'b1;
        end
        A_TONE_COUNT_CUR: begin
          value     = 32'(store_reg_tone_count);
          read_only = 1'b1;
        end
        A_SYNC_PERIOD:     value = 32'(m_sync_log2);
        A_PILOT_SHIFT:     value = 32'(m_pilot_shift);
        A_PILOT_SEED:      value = 32'(m_pilot_seed);
        A_LINE_CMD:        value = '0;
        A_LINE_STATE: begin
          value     = line_state_word();
          read_only = 1'b1;
        end
        A_LINE_MASK: begin
          value     = 32'(line_mask_word());
          read_only = 1'b1;
        end
        A_LINE_EFFECTIVE: begin
          value     = 32'(l_effective);
          read_only = 1'b1;
        end
        A_LINE_PENDING: begin
          value     = 32'(line_pending_word());
          read_only = 1'b1;
        end
        A_LINE_FOLD: begin
          value     = 32'(l_fold);
          read_only = 1'b1;
        end
        A_EVENT_STATUS:    value = 32'(m_ev_status);
        A_EVENT_ENABLE:    value = 32'(m_ev_enable);
        A_HOST_ADDR:       value = {m_host_ram, 14'd0, m_host_addr};
        A_HOST_CMD:        value = '0;
        A_HOST_STATUS: begin
          value     = {30'd0, m_host_done, m_host_busy};
          read_only = 1'b1;
        end
        A_EPOCH: begin
          value     = 32'(store_reg_epoch_value);
          read_only = 1'b1;
        end
        A_UPDATE_CTRL:     value = {12'd0, m_feq_mu_shift, 4'd0, m_leak_shift, 4'd0, m_batch_shift};
        A_CLIP_TRACK:      value = 32'(m_clip_track);
        A_CLIP_JOIN:       value = 32'(m_clip_join);
        A_GATE:            value = {20'd0, m_gate_persist, m_gate_margin};
        A_COLLAPSE_THRESH: value = m_collapse;
        default:           mapped = 1'b0;
      endcase
    end
  endfunction

  // Refusals of Section 9.3, checked on the value after the byte merge
  function automatic bit model_refused(input logic [11:0] address, input logic [31:0] data,
                                       input logic [3:0] strobe);
    bit          mapped;
    bit          read_only;
    logic [31:0] old;
    logic [31:0] merged;
    model_read(address, mapped, read_only, old);
    merged = merge(old, data, strobe);
    case (address)
      A_TONE_COUNT:  return merged[11:0] == 0 || int'(merged[11:0]) > MAX_TONES;
      A_SYNC_PERIOD: return merged[3:0] < 4 || merged[3:0] > 12;
      A_PILOT_SHIFT: return merged[3:0] == 4'd15;
      A_PILOT_SEED:  return merged[22:0] == '0;
      A_LINE_CMD:    return strobe != 4'hF || data[18:16] > 3'd4;
      A_HOST_CMD:    return strobe != 4'hF || host_outside(m_host_addr, m_host_ram);
      A_GATE:        return merged[11:8] == 4'd0;
      default:       return 1'b0;
    endcase
  endfunction

  // Refusals on state that may change between the setup and the access phase,
  // decided in the access phase. A raised tone count is pending until the
  // count offered in the cycle before reaches it.
  function automatic bit model_state_refused(input logic [11:0] address);
    if (address >= A_TONE_SCALE && address < A_TONE_SCALE + 12'h40) return in_service();
    case (address)
      A_TONE_COUNT: return store_reg_fill_busy || m_tone_pending;
      A_HOST_CMD:   return m_host_busy;
      default:      return 1'b0;
    endcase
  endfunction

  // Accepted write to a storage register
  function automatic void model_write(input logic [11:0] address, input logic [31:0] data,
                                      input logic [3:0] strobe);
    bit          mapped;
    bit          read_only;
    logic [31:0] old;
    logic [31:0] value;
    model_read(address, mapped, read_only, old);
    value = merge(old, data, strobe);
    if (address >= A_TONE_SCALE && address < A_TONE_SCALE + 12'h40) begin
      for (int g = 0; g < 8; g++) begin
        if (8 * int'(address[5:2]) + g < SCALE_GROUPS) begin
          m_scale[8*int'(address[5:2])+g] = value[4*g+:3];
        end
      end
    end else if (address >= A_STEP_EXP && address < A_STEP_EXP + 12'h10) begin
      for (int q = 0; q < 4; q++) begin
        if (4 * int'(address[3:2]) + q < NUM_LINES)
          m_step_exp[4*int'(address[3:2])+q] = value[8*q+:5];
      end
    end else if (address >= A_HOST_WDATA && address < A_HOST_WDATA + 12'h10) begin
      m_host_wdata[address[3:2]] = value;
    end else begin
      case (address)
        A_CTRL:            m_feq_en = value[0];
        A_TONE_COUNT:      m_tone_count = value[11:0];
        A_SYNC_PERIOD:     m_sync_log2 = value[3:0];
        A_PILOT_SHIFT:     m_pilot_shift = value[3:0];
        A_PILOT_SEED:      m_pilot_seed = value[22:0];
        A_EVENT_ENABLE:    m_ev_enable = value[7:0];
        A_HOST_ADDR: begin
          m_host_addr = value[16:0];
          m_host_ram  = value[31];
        end
        A_UPDATE_CTRL: begin
          m_batch_shift  = value[3:0];
          m_leak_shift   = value[11:8];
          m_feq_mu_shift = value[19:16];
        end
        A_CLIP_TRACK:      m_clip_track = value[14:0];
        A_CLIP_JOIN:       m_clip_join = value[14:0];
        A_GATE: begin
          m_gate_margin  = value[7:0];
          m_gate_persist = value[11:8];
        end
        A_COLLAPSE_THRESH: m_collapse = value;
        default:           ;
      endcase
    end
  endfunction

  function automatic void model_reset();
    m_ready       = 1'b0;
    m_feq_en      = 1'b0;
    m_tone_count  = 12'(MAX_TONES);
    m_sync_log2   = 4'd8;
    m_pilot_shift = 4'd12;
    m_pilot_seed  = 23'h7F_FFFF;
    foreach (m_step_exp[i]) m_step_exp[i] = 5'd20;
    m_batch_shift  = 4'd4;
    m_leak_shift   = 4'd0;
    m_feq_mu_shift = 4'd8;
    m_clip_track   = 15'h0400;
    m_clip_join    = 15'h3FFF;
    m_gate_margin  = 8'h10;
    m_gate_persist = 4'd4;
    m_collapse     = 32'h0001_0000;
    foreach (m_scale[g]) m_scale[g] = '0;
    m_ev_status = '0;
    m_ev_enable = '0;
    m_irq       = 1'b0;
    m_host_addr = '0;
    m_host_ram  = 1'b0;
    foreach (m_host_wdata[n]) m_host_wdata[n] = '0;
    foreach (m_host_rdata[n]) m_host_rdata[n] = '0;
    m_host_busy = 1'b0;
    m_host_done = 1'b0;
    m_host_req  = 1'b0;
    m_req_write = 1'b0;
    m_req_ram   = 1'b0;
    m_req_addr  = '0;
    m_req_wdata = '0;
    foreach (m_count[n]) m_count[n] = '0;
    foreach (m_count_step[n]) m_count_step[n] = '0;
    m_tone_pending  = 1'b0;
    m_cap_mapped    = 1'b0;
    m_cap_read_only = 1'b0;
    m_cap_refused   = 1'b0;
    m_cap_write     = 1'b0;
    m_cap_value     = '0;
    for (int i = 0; i < MAX_LINES; i++) begin
      l_state[i]       = S_IDLE;
      l_mask[i]        = 1'b0;
      l_pend_s[i]      = 1'b0;
      l_pend_target[i] = S_IDLE;
      l_pend_m[i]      = 1'b0;
      l_pend_mask[i]   = 1'b0;
    end
    l_effective   = '0;
    l_joining     = '0;
    l_batch       = 1'b0;
    l_clear       = '0;
    l_activate    = '0;
    l_batch_done  = 1'b0;
    l_join_done   = 1'b0;
    l_batch_start = 1'b0;
    l_cmd_error   = 1'b0;
    l_disorder    = 1'b0;
    l_cmd_valid   = 1'b0;
    l_cmd_op      = '0;
    l_cmd_lines   = '0;
    l_fold        = '0;
    l_fold_wait   = 1'b0;
    l_fold_pair   = 1'b0;
    l_fold_start  = 1'b0;
    l_fold_line   = '0;
    l_fold_active = '0;
    l_fold_tones  = '0;
    l_folding     = '0;
  endfunction

  // --------------------------------------------------------------------------
  // Outputs of the current cycle against the model
  // --------------------------------------------------------------------------
  task automatic model_compare();
    expect_eq("pready", pready, m_ready);
    expect_eq("irq", irq, m_irq);
    expect_eq("LINE_STATE wires", lc_reg_state, line_state_word());
    expect_eq("LINE_MASK wires", lc_reg_mask, line_mask_word());
    expect_eq("LINE_PENDING wires", lc_reg_pending, line_pending_word());
    expect_eq("effective set", lc_all_effective, l_effective);
    expect_eq("scale lock", lc_reg_scale_lock, in_service());
    expect_eq("cmd error pulse", lc_reg_cmd_error, l_cmd_error);
    expect_eq("leave disorder pulse", lc_reg_leave_disorder, l_disorder);
    expect_eq("sym ready", lc_ing_sym_ready, mon_lc_counts_final);
    expect_eq("joining set", lc_all_joining, l_joining);
    expect_eq("batch", lc_all_batch, l_batch);
    expect_eq("join done", lc_reg_join_done, l_join_done);
    expect_eq("clear set", lc_mon_clear, l_clear);
    expect_eq("batch lines", lc_mon_batch_lines, batch_lines());
    expect_eq("batch start", lc_upd_batch_start, l_batch_start);
    expect_eq("fold set", lc_reg_fold, l_fold);
    expect_eq("fold start", lc_upd_fold_start, l_fold_start);
    if (l_fold_start) begin
      expect_eq("fold line", lc_upd_fold_line, l_fold_line);
      expect_eq("fold active set", lc_upd_fold_active, l_fold_active);
      expect_eq("fold tone count", lc_upd_fold_tone_count, l_fold_tones);
    end
    expect_eq("line command valid", reg_lc_cmd_valid, l_cmd_valid);
    if (l_cmd_valid) begin
      expect_eq("line command op", reg_lc_cmd_op, l_cmd_op);
      expect_eq("line command lines", reg_lc_cmd_lines, l_cmd_lines);
    end
    expect_eq("host request", reg_store_host_req, m_host_req);
    if (m_host_req || m_host_busy) begin
      expect_eq("host write", reg_store_host_write, m_req_write);
      expect_eq("host ram", reg_store_host_ram, m_req_ram);
      expect_eq("host address", reg_store_host_addr, m_req_addr);
      expect_eq("host wdata", reg_store_host_wdata, m_req_wdata);
    end

    // configuration record
    expect_eq("cfg feq_en", reg_all_cfg.feq_en, m_feq_en);
    expect_eq("cfg tone_count", reg_all_cfg.tone_count, TONE_CNT_W'(m_tone_count));
    expect_eq("cfg sync_log2", reg_all_cfg.sync_log2, m_sync_log2);
    expect_eq("cfg pilot_shift", reg_all_cfg.pilot_shift, m_pilot_shift);
    expect_eq("cfg pilot_seed", reg_all_cfg.pilot_seed, m_pilot_seed);
    expect_eq("cfg batch_shift", reg_all_cfg.batch_shift, m_batch_shift);
    expect_eq("cfg leak_shift", reg_all_cfg.leak_shift, m_leak_shift);
    expect_eq("cfg feq_mu_shift", reg_all_cfg.feq_mu_shift, m_feq_mu_shift);
    expect_eq("cfg clip_track", reg_all_cfg.clip_track, m_clip_track);
    expect_eq("cfg clip_join", reg_all_cfg.clip_join, m_clip_join);
    expect_eq("cfg gate_margin", reg_all_cfg.gate_margin, m_gate_margin);
    expect_eq("cfg gate_persist", reg_all_cfg.gate_persist, m_gate_persist);
    expect_eq("cfg collapse_thresh", reg_all_cfg.collapse_thresh, m_collapse);
    for (int line = 0; line < NUM_LINES; line++) begin
      expect_eq($sformatf("cfg step_exp %0d", line),
                reg_all_cfg.step_exp[STEP_EXP_W*line+:STEP_EXP_W], m_step_exp[line]);
    end
    for (int g = 0; g < SCALE_GROUPS; g++) begin
      expect_eq($sformatf("scale %0d", g), reg_all_scales[g], m_scale[g]);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b0 && pready !== 1'b0) fail("PREADY high in reset");
  end

  // --------------------------------------------------------------------------
  // Model step, one clock edge
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else if (model_on) begin : step
      bit          access;
      bit          error;
      bit          write_ok;
      logic [ 7:0] raise;
      logic [ 7:0] clear;
      logic [ 1:0] state_next    [MAX_LINES];
      bit          mask_next     [MAX_LINES];
      bit          pend_s_next   [MAX_LINES];
      bit          pend_m_next   [MAX_LINES];
      bit          cmd_refused;
      bit          disorder;
      logic [15:0] cmd_lines;
      logic [15:0] clear_next;
      logic [15:0] activate_next;
      logic [15:0] activated;
      logic [15:0] cleared;
      bit          batch_running;
      bit          batch_start;
      logic [15:0] fold_after;
      logic [15:0] fold_held;
      logic [15:0] fold_set_a;
      int          fold_offset;
      int          fold_line;
      bit          fold_go;

      model_compare();

      // APB access of this cycle, answered from the cycle before
      access = psel && penable && m_ready;
      error  = 1'b0;
      if (access) begin
        error = !m_cap_mapped ||
                (m_cap_write && (m_cap_read_only || m_cap_refused || model_state_refused(paddr)));
        expect_eq($sformatf("PSLVERR at 0x%03h", paddr), pslverr, error);
        if (!m_cap_write && !error) begin
          expect_eq($sformatf("PRDATA at 0x%03h", paddr), prdata, m_cap_value);
        end
      end else begin
        expect_eq("PSLVERR outside access", pslverr, 1'b0);
      end
      write_ok = access && pwrite && !error;

      // response of the next cycle, from this cycle's state
      if (psel && !access) begin
        model_read(paddr, m_cap_mapped, m_cap_read_only, m_cap_value);
        m_cap_write = pwrite;
        m_cap_refused = pwrite && m_cap_mapped && !m_cap_read_only &&
            model_refused(paddr, pwdata, pstrb);
      end


      // events and interrupt
      raise = {
        canc_reg_sat_count != 3'd0,
        store_reg_host_done && m_host_busy,
        l_join_done,
        l_disorder,
        store_reg_epoch,
        ef_reg_overrun,
        l_cmd_error,
        ing_reg_malformed
      };
      clear = (write_ok && paddr == A_EVENT_STATUS) ? pwdata[7:0] & {8{pstrb[0]}} : '0;
      m_irq = |(m_ev_status & m_ev_enable);
      m_ev_status = (m_ev_status & ~clear) | raise;

      // counters, a clear wins over the increments
      if (write_ok && paddr == A_COUNTER_CLEAR && pstrb[0] && pwdata[0]) begin
        foreach (m_count[n]) m_count[n] = '0;
      end else begin
        foreach (m_count[n]) m_count[n] += 32'(m_count_step[n]);
        m_count[C_CYCLE] += 32'd1;
      end

      // source counters see an increment one cycle late
      if (write_ok && paddr == A_COUNTER_CLEAR && pstrb[0] && pwdata[0]) begin
        foreach (m_count_step[n]) m_count_step[n] = '0;
      end else begin
        m_count_step[C_SYMBOL]    = 3'(ing_reg_symbol);
        m_count_step[C_MALFORMED] = 3'(ing_reg_malformed);
        m_count_step[C_OVERRUN]   = 3'(ef_reg_overrun);
        m_count_step[C_PASS]      = 3'(store_reg_epoch);
        m_count_step[C_LANE_BUSY] = 3'(canc_reg_busy);
        m_count_step[C_CYCLE]     = 3'd0;
        m_count_step[C_SAT]       = canc_reg_sat_count;
      end

      // host window
      m_host_req = write_ok && paddr == A_HOST_CMD;
      if (m_host_req) begin
        m_req_write = pwdata[0];
        m_req_ram   = m_host_ram;
        m_req_addr  = m_host_addr;
        m_req_wdata = {m_host_wdata[3], m_host_wdata[2], m_host_wdata[1], m_host_wdata[0]};
        m_host_busy = 1'b1;
        m_host_done = 1'b0;
      end else if (m_host_busy && store_reg_host_done) begin
        m_host_busy = 1'b0;
        m_host_done = 1'b1;
        if (!m_req_write) begin
          for (int n = 0; n < 4; n++) m_host_rdata[n] = store_reg_host_rdata[32*n+:32];
        end
      end

      // line states: boundary first, then a finished batch or cleared lines
      // become ACTIVE, then collapses, then the command
      clear_next    = l_clear;
      activate_next = l_activate;
      activated     = '0;
      batch_start   = 1'b0;
      for (int i = 0; i < MAX_LINES; i++) begin
        state_next[i]  = l_state[i];
        mask_next[i]   = l_mask[i];
        pend_s_next[i] = l_pend_s[i];
        pend_m_next[i] = l_pend_m[i];
        if (ing_lc_sym_start) begin
          if (l_pend_s[i] && l_pend_target[i] == S_JOINING && !JOIN_EN) begin
            clear_next[i] = BUILT[i];
          end else if (l_pend_s[i]) begin
            state_next[i] = l_pend_target[i];
          end
          if (l_pend_s[i] && l_pend_target[i] == S_JOINING && JOIN_EN && BUILT[i]) begin
            batch_start = 1'b1;
          end
          if (l_pend_m[i]) mask_next[i] = l_pend_mask[i];
          pend_s_next[i] = 1'b0;
          pend_m_next[i] = 1'b0;
          if (JOIN_EN && l_batch_done && l_state[i] == S_JOINING &&
              state_next[i] == S_JOINING) begin
            state_next[i] = S_ACTIVE;
            activated[i]  = 1'b1;
          end
          if (!JOIN_EN && l_activate[i]) begin
            state_next[i] = S_ACTIVE;
            activated[i]  = 1'b1;
          end
        end
      end
      if (ing_lc_sym_start) begin
        activate_next = '0;
      end
      disorder = 1'b0;
      for (int i = 0; i < NUM_LINES; i++) begin
        if (mon_lc_collapse[i] && l_state[i] == S_ACTIVE) begin
          state_next[i] = S_FROZEN;
          disorder      = 1'b1;
        end
        if (mon_lc_collapse[i] && l_state[i] == S_JOINING) begin
          state_next[i] = S_IDLE;
          activated[i]  = 1'b0;
        end
      end
      for (int i = 0; i < MAX_LINES; i++) begin
        if (l_state[i] == S_JOINING && state_next[i] == S_IDLE) clear_next[i] = 1'b1;
      end

      // fold set: entered from ACTIVE to FROZEN. A fold boundary notes its
      // lowest line and the other ACTIVE and FROZEN lines. Once no verdict is
      // on its way the line is taken, unless a pass has been seen since the
      // boundary's first beat or runs now, and folded when the other lines
      // are two or more. The command check of the decision cycle still sees
      // the taken line in the set.
      fold_after = l_fold;
      for (int i = 0; i < NUM_LINES; i++) begin
        if (l_state[i] == S_ACTIVE && state_next[i] == S_FROZEN) fold_after[i] = 1'b1;
      end
      fold_offset = int'(ing_lc_sym_index) % (1 << m_sync_log2);
      fold_go     = 1'b0;
      fold_held   = '0;
      if (l_fold_wait && !mon_lc_verdict_wait) begin
        l_fold_wait = 1'b0;
        if (!ing_lc_pass_seen && !upd_lc_busy) begin
          fold_after[l_fold_line] = 1'b0;
          fold_held[l_fold_line]  = 1'b1;
          fold_go                 = l_fold_pair;
        end
      end
      fold_held = fold_held | fold_after | l_folding;
      if (fold_go) begin
        l_folding = 16'(1) << l_fold_line;
      end else if (upd_lc_pass_done) begin
        l_folding = '0;
      end
      if (ing_lc_sym_start && fold_offset != 0 && fold_offset % 8 == 0 && fold_after != '0) begin
        fold_line  = 0;
        fold_set_a = '0;
        while (!fold_after[fold_line]) fold_line++;
        for (int i = 0; i < NUM_LINES; i++) begin
          if (i != fold_line && (state_next[i] == S_ACTIVE || state_next[i] == S_FROZEN)) begin
            fold_set_a[i] = 1'b1;
          end
        end
        l_fold_wait   = 1'b1;
        l_fold_pair   = $countones(fold_set_a) >= 2;
        l_fold_line   = LINE_W'(fold_line);
        l_fold_active = fold_set_a;
        l_fold_tones  = ing_lc_sym_tone_count;
      end
      l_fold_start = fold_go;
      l_fold       = fold_after;
      if (ing_lc_sym_start) begin
        l_batch = 1'b0;
        for (int i = 0; i < MAX_LINES; i++) begin
          l_effective[i] = state_next[i] == S_ACTIVE && !mask_next[i] && ing_lc_sym_valid[i] &&
                           BUILT[i];
          l_joining[i] = state_next[i] == S_JOINING && ing_lc_sym_valid[i] && BUILT[i];
          if (state_next[i] == S_JOINING) l_batch = 1'b1;
        end
      end
      l_join_done   = ing_lc_sym_start && activated != '0;
      l_batch_start = batch_start;
      if (ing_lc_sym_start) l_batch_done = 1'b0;
      if (upd_lc_pass_done && upd_lc_batch_done && JOIN_EN) l_batch_done = 1'b1;

      // JOIN and REJOIN wait while a batch runs, and for lines being cleared,
      // waiting for their fold or being folded
      batch_running = 1'b0;
      for (int i = 0; i < MAX_LINES; i++) begin
        if (state_next[i] == S_JOINING) batch_running = 1'b1;
      end
      cmd_refused = 1'b0;
      cmd_lines   = l_cmd_lines & BUILT;
      if (l_cmd_valid) begin
        for (int i = 0; i < MAX_LINES; i++) begin
          if (cmd_lines[i]) begin
            case (l_cmd_op)
              OP_JOIN, OP_REJOIN:
              if (pend_s_next[i] || !(state_next[i] == S_IDLE || state_next[i] == S_FROZEN) ||
                  clear_next[i] || (!ing_lc_sym_start && l_activate[i]) || fold_held[i])
                cmd_refused = 1'b1;
              OP_LEAVE:
              if (pend_s_next[i] || !(state_next[i] == S_ACTIVE || state_next[i] == S_JOINING))
                cmd_refused = 1'b1;
              OP_MASK, OP_UNMASK: if (pend_m_next[i]) cmd_refused = 1'b1;
              default: cmd_refused = 1'b1;
            endcase
          end
        end
        if (l_cmd_op == OP_JOIN && !m_feq_en) cmd_refused = 1'b1;
        if ((l_cmd_op == OP_JOIN || l_cmd_op == OP_REJOIN) && batch_running) cmd_refused = 1'b1;
        if (l_cmd_op > 3'd4) cmd_refused = 1'b1;
        if (!cmd_refused) begin
          for (int i = 0; i < MAX_LINES; i++) begin
            if (cmd_lines[i]) begin
              case (l_cmd_op)
                OP_JOIN: begin
                  pend_s_next[i]   = 1'b1;
                  l_pend_target[i] = S_JOINING;
                end
                OP_REJOIN: begin
                  pend_s_next[i]   = 1'b1;
                  l_pend_target[i] = S_ACTIVE;
                end
                OP_LEAVE: begin
                  pend_s_next[i]   = 1'b1;
                  l_pend_target[i] = (state_next[i] == S_JOINING) ? S_IDLE : S_FROZEN;
                end
                OP_MASK: begin
                  pend_m_next[i] = 1'b1;
                  l_pend_mask[i] = 1'b1;
                end
                OP_UNMASK: begin
                  pend_m_next[i] = 1'b1;
                  l_pend_mask[i] = 1'b0;
                end
                default: ;
              endcase
            end
          end
        end
      end
      for (int i = 0; i < MAX_LINES; i++) begin
        l_state[i]  = state_next[i];
        l_mask[i]   = mask_next[i];
        l_pend_s[i] = pend_s_next[i];
        l_pend_m[i] = pend_m_next[i];
      end

      // a clearing pass ends: its lines leave the clear set, and without the
      // estimator become ACTIVE at the next boundary
      cleared     = upd_lc_pass_done ? (upd_lc_cleared & l_clear) : '0;
      l_clear     = (clear_next & ~cleared) | (clear_next & ~l_clear);
      l_activate  = JOIN_EN ? '0 : (activate_next | cleared);
      l_cmd_error = l_cmd_valid && cmd_refused;
      l_disorder  = disorder;
      l_cmd_valid = write_ok && paddr == A_LINE_CMD;
      if (l_cmd_valid) begin
        l_cmd_op    = pwdata[18:16];
        l_cmd_lines = pwdata[15:0];
      end

      // storage registers
      m_ready        = psel && !access;
      m_tone_pending = m_tone_count > 12'(store_reg_tone_count);
      if (write_ok) model_write(paddr, pwdata, pstrb);
    end
  end

  // ==========================================================================
  // Host RAM side of the coefficient store
  // ==========================================================================
  int          host_latency = 3;
  bit          host_hold = 1'b0;
  int          host_wait;
  logic [16:0] host_seen_addr;
  bit          host_seen_ram;
  int          host_requests;

  initial begin
    host_wait     = -1;
    host_requests = 0;
  end

  function automatic logic [DATA_W-1:0] ram_word(input logic [16:0] address, input bit tap_ram);
    return {4{tap_ram, 15'h2A5A, address[15:0]}} ^ {DATA_W / 32{32'(address) * 32'h9E37_79B9}};
  endfunction

  always @(posedge clk) begin
    if (rst_n && reg_store_host_req) begin
      host_seen_addr = reg_store_host_addr;
      host_seen_ram  = reg_store_host_ram;
      host_requests++;
    end
  end

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait           = -1;
      store_reg_host_done = 1'b0;
    end else begin
      store_reg_host_done = 1'b0;
      if (reg_store_host_req) begin
        host_wait = host_latency;
      end else if (host_wait > 0 && !host_hold) begin
        host_wait--;
      end else if (host_wait == 0 && !host_hold) begin
        host_wait            = -1;
        store_reg_host_done  = 1'b1;
        store_reg_host_rdata = ram_word(host_seen_addr, host_seen_ram);
      end
      if (!store_reg_host_done) store_reg_host_rdata = {4{$urandom}};
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================
  longint last_setup;
  longint last_access;

  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    @(negedge clk);
    last_setup = cycle;
    psel       = 1'b1;
    penable    = 1'b0;
    pwrite     = write;
    paddr      = address;
    pwdata     = write ? data : $urandom;
    pstrb      = write ? strobe : 4'h0;
    pprot      = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (pready !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    last_access = cycle;
    read_data   = prdata;
    error       = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] ignored;
    bit          error;
    apb(1'b1, address, data, strobe, ignored, error);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    apb(1'b0, address, '0, 4'h0, data, error);
  endtask

  // Accesses with an outcome fixed by the register map
  task automatic write_ok(input logic [11:0] address, input logic [31:0] data,
                          input logic [3:0] strobe = 4'hF);
    logic [31:0] ignored;
    bit          error;
    apb(1'b1, address, data, strobe, ignored, error);
    expect_eq($sformatf("write 0x%03h = 0x%08h accepted", address, data), error, 1'b0);
  endtask

  task automatic write_refused(input logic [11:0] address, input logic [31:0] data,
                               input logic [3:0] strobe = 4'hF);
    logic [31:0] ignored;
    bit          error;
    apb(1'b1, address, data, strobe, ignored, error);
    expect_eq($sformatf("write 0x%03h = 0x%08h refused", address, data), error, 1'b1);
  endtask

  task automatic read_expect(input logic [11:0] address, input logic [31:0] want);
    logic [31:0] data;
    bit          error;
    apb(1'b0, address, '0, 4'h0, data, error);
    expect_eq($sformatf("read 0x%03h error", address), error, 1'b0);
    expect_eq($sformatf("read 0x%03h", address), data, want);
  endtask

  task automatic read_value(input logic [11:0] address, output logic [31:0] data);
    bit error;
    apb(1'b0, address, '0, 4'h0, data, error);
    expect_eq($sformatf("read 0x%03h error", address), error, 1'b0);
  endtask

  // ==========================================================================
  // Environment of the other units
  // ==========================================================================
  task automatic goto_cycle(input longint target);
    do @(negedge clk); while (cycle < target);
    if (cycle != target) fail($sformatf("stimulus late for cycle %0d", target));
  endtask

  task automatic boundary_at(input longint target, input line_set_t valid = '1);
    goto_cycle(target);
    if (!lc_ing_sym_ready) fail("boundary driven while not ready");
    ing_lc_sym_start = 1'b1;
    ing_lc_sym_valid = valid;
    @(negedge clk);
    ing_lc_sym_start    = 1'b0;
    mon_lc_counts_final = 1'b0;
    repeat (3) @(negedge clk);
    mon_lc_counts_final = 1'b1;
  endtask

  task automatic boundary(input line_set_t valid = '1);
    boundary_at(cycle + 1, valid);
  endtask

  task automatic collapse_at(input longint target, input line_set_t lines);
    goto_cycle(target);
    mon_lc_collapse = lines;
    @(negedge clk);
    mon_lc_collapse = '0;
  endtask

  task automatic idle(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic init_inputs();
    psel                  = 1'b0;
    penable               = 1'b0;
    pwrite                = 1'b0;
    paddr                 = '0;
    pwdata                = '0;
    pstrb                 = '0;
    pprot                 = '0;
    ing_lc_sym_start      = 1'b0;
    ing_lc_sym_valid      = '1;
    mon_lc_counts_final   = 1'b1;
    mon_lc_verdict_wait   = 1'b0;
    mon_lc_collapse       = '0;
    upd_lc_pass_done      = 1'b0;
    upd_lc_cleared        = '0;
    upd_lc_batch_done     = 1'b0;
    upd_lc_busy           = 1'b0;
    ing_lc_pass_seen      = 1'b0;
    ing_lc_sym_tone_count = TONE_CNT_W'(MAX_TONES);
    ing_lc_sym_index      = 16'd8;
    store_reg_tone_count  = TONE_CNT_W'(MAX_TONES);
    store_reg_epoch_value = '0;
    store_reg_fill_busy   = 1'b0;
    upd_reg_pass_active   = 1'b0;
    ing_reg_symbol        = 1'b0;
    ing_reg_malformed     = 1'b0;
    ef_reg_overrun        = 1'b0;
    store_reg_epoch       = 1'b0;
    canc_reg_busy         = 1'b0;
    canc_reg_sat_count    = '0;
    for (int i = 0; i < MAX_LINES; i++) begin
      mon_reg_stats[i] = '{
          power_est: 32'h5000_0000 | 32'(i),
          collapse_count: 32'h4000_0000 | 32'(i),
          accepted_count: 32'h3000_0000 | 32'(i),
          gated_count: 32'h2000_0000 | 32'(i),
          energy_avg: 32'h1000_0000 | 32'(i),
          energy_last: 32'h0F00_0000 | 32'(i)
      };
    end
  endtask

  // Reset released at a clock edge, as the reset synchronizer's flop does
  task automatic apply_reset(input int length = 3);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    #1;
  endtask

  `include "tb_cwk_vce_ctrl_tests.svh"

endmodule
