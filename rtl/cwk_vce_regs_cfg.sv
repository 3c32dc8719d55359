// ============================================================================
// cwk_vce_regs_cfg.sv : configuration registers of the register unit
// ============================================================================

module cwk_vce_regs_cfg
  import cwk_vce_pkg::*;
#(
  parameter int STEP_EXP_REGS   = 4,
  parameter int TONE_SCALE_REGS = 16
) (
  input logic clk,
  input logic rst_n,

  // accepted writes
  input logic        wr_ctrl,
  input logic        wr_tone_count,
  input logic        wr_sync_period,
  input logic        wr_pilot_shift,
  input logic        wr_pilot_seed,
  input logic        wr_step_exp,
  input logic        wr_update_ctrl,
  input logic        wr_clip_track,
  input logic        wr_clip_join,
  input logic        wr_gate,
  input logic        wr_collapse_thresh,
  input logic        wr_tone_scale,
  input logic [ 1:0] array_index,
  input logic [ 3:0] scale_index,
  input logic [31:0] pwdata,
  input logic [ 3:0] pstrb,
  input logic [31:0] strobe_mask,

  // values written that the register map refuses
  output logic tone_count_invalid,
  output logic sync_period_invalid,
  output logic pilot_shift_invalid,
  output logic pilot_seed_invalid,
  output logic gate_invalid,

  // register values as read, reserved bits zero
  output logic [               31:0]       value_ctrl,
  output logic [               31:0]       value_tone_count,
  output logic [               31:0]       value_sync_period,
  output logic [               31:0]       value_pilot_shift,
  output logic [               31:0]       value_pilot_seed,
  output logic [               31:0]       value_update_ctrl,
  output logic [               31:0]       value_clip_track,
  output logic [               31:0]       value_clip_join,
  output logic [               31:0]       value_gate,
  output logic [               31:0]       value_collapse_thresh,
  output logic [  STEP_EXP_REGS-1:0][31:0] step_exp_words,
  output logic [TONE_SCALE_REGS-1:0][31:0] scale_words,

  // configuration of the other units
  output cfg_t         reg_all_cfg,
  output scale_table_t reg_all_scales
);

  // ==========================================================================
  // Fields and reset values
  // ==========================================================================
  // verilog_format: off
  localparam int          SHIFT_W             = 4;
  localparam int          CLIP_W              = 15;
  localparam int          MARGIN_W            = 8;
  localparam int          SEED_W              = 23;
  localparam int          SCALES_PER_REG      = 8;
  localparam int          SCALE_FIELD_W       = 4;

  localparam logic [3:0]  SYNC_LOG2_MIN       = 4'd4;
  localparam logic [3:0]  SYNC_LOG2_MAX       = 4'd12;
  localparam logic [3:0]  PILOT_SHIFT_REFUSED = 4'd15;

  localparam logic [3:0]  PILOT_SHIFT_RESET   = 4'd12;
  localparam logic [22:0] PILOT_SEED_RESET    = 23'h7F_FFFF;
  localparam logic [4:0]  STEP_EXP_RESET      = 5'd20;
  localparam logic [3:0]  BATCH_SHIFT_RESET   = 4'd4;
  localparam logic [3:0]  LEAK_SHIFT_RESET    = 4'd0;
  localparam logic [3:0]  FEQ_MU_SHIFT_RESET  = 4'd8;
  localparam logic [14:0] CLIP_TRACK_RESET    = 15'h0400;
  localparam logic [14:0] CLIP_JOIN_RESET     = 15'h3FFF;
  localparam logic [7:0]  GATE_MARGIN_RESET   = 8'h10;
  localparam logic [3:0]  GATE_PERSIST_RESET  = 4'd4;
  localparam logic [31:0] COLLAPSE_RESET      = 32'h0001_0000;
  // verilog_format: on

  function automatic logic [31:0] merge(input logic [31:0] current, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (current & ~mask) | (data & mask);
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic                                          feq_en_q;
  logic         [TONE_CNT_W-1:0]                 tone_count_q;
  logic         [           3:0]                 sync_log2_q;
  logic         [           3:0]                 pilot_shift_q;
  logic         [    SEED_W-1:0]                 pilot_seed_q;
  logic         [ NUM_LINES-1:0][STEP_EXP_W-1:0] step_exp_q;
  logic         [   SHIFT_W-1:0]                 batch_shift_q;
  logic         [   SHIFT_W-1:0]                 leak_shift_q;
  logic         [   SHIFT_W-1:0]                 feq_mu_shift_q;
  logic         [    CLIP_W-1:0]                 clip_track_q;
  logic         [    CLIP_W-1:0]                 clip_join_q;
  logic         [  MARGIN_W-1:0]                 gate_margin_q;
  logic         [           3:0]                 gate_persist_q;
  logic         [          31:0]                 collapse_thresh_q;
  scale_table_t                                  scale_q;

  assign value_ctrl            = 32'(feq_en_q);
  assign value_tone_count      = 32'(tone_count_q);
  assign value_sync_period     = 32'(sync_log2_q);
  assign value_pilot_shift     = 32'(pilot_shift_q);
  assign value_pilot_seed      = 32'(pilot_seed_q);
  assign value_update_ctrl     = {12'd0, feq_mu_shift_q, 4'd0, leak_shift_q, 4'd0, batch_shift_q};
  assign value_clip_track      = 32'(clip_track_q);
  assign value_clip_join       = 32'(clip_join_q);
  assign value_gate            = {20'd0, gate_persist_q, gate_margin_q};
  assign value_collapse_thresh = collapse_thresh_q;

  // Step exponents of lines 4n to 4n+3 and scales of tone groups 8n to 8n+7,
  // absent lines and groups read 0
  always_comb begin
    step_exp_words = '0;
    for (int line = 0; line < NUM_LINES; line++) begin
      step_exp_words[line/4][8*(line%4)+:STEP_EXP_W] = step_exp_q[line];
    end
    scale_words = '0;
    for (int group = 0; group < NUM_SCALE_GROUPS; group++) begin
      scale_words[group/SCALES_PER_REG][SCALE_FIELD_W*(group%SCALES_PER_REG)+:SCALE_W] =
          scale_q[group];
    end
  end

  // ==========================================================================
  // Merged values and their checks
  // ==========================================================================
  // Each register merges the enabled bytes into its own value. Bits outside
  // the fields are merged too and left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] merged_ctrl;
  logic [31:0] merged_tone_count;
  logic [31:0] merged_sync_period;
  logic [31:0] merged_pilot_shift;
  logic [31:0] merged_pilot_seed;
  logic [31:0] merged_update_ctrl;
  logic [31:0] merged_clip_track;
  logic [31:0] merged_clip_join;
  logic [31:0] merged_gate;
  logic [31:0] merged_collapse;
  /* verilator lint_on UNUSEDSIGNAL */

  assign merged_ctrl = merge(value_ctrl, pwdata, strobe_mask);
  assign merged_tone_count = merge(value_tone_count, pwdata, strobe_mask);
  assign merged_sync_period = merge(value_sync_period, pwdata, strobe_mask);
  assign merged_pilot_shift = merge(value_pilot_shift, pwdata, strobe_mask);
  assign merged_pilot_seed = merge(value_pilot_seed, pwdata, strobe_mask);
  assign merged_update_ctrl = merge(value_update_ctrl, pwdata, strobe_mask);
  assign merged_clip_track = merge(value_clip_track, pwdata, strobe_mask);
  assign merged_clip_join = merge(value_clip_join, pwdata, strobe_mask);
  assign merged_gate = merge(value_gate, pwdata, strobe_mask);
  assign merged_collapse = merge(collapse_thresh_q, pwdata, strobe_mask);

  assign tone_count_invalid  = merged_tone_count[11:0] == 12'd0 ||
                               int'(merged_tone_count[11:0]) > MAX_TONES;
  assign sync_period_invalid = merged_sync_period[3:0] < SYNC_LOG2_MIN ||
                               merged_sync_period[3:0] > SYNC_LOG2_MAX;
  assign pilot_shift_invalid = merged_pilot_shift[3:0] == PILOT_SHIFT_REFUSED;
  assign pilot_seed_invalid = merged_pilot_seed[SEED_W-1:0] == '0;
  assign gate_invalid = merged_gate[11:8] == 4'd0;

  // ==========================================================================
  // Control and pilot
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feq_en_q <= 1'b0;
    end else if (wr_ctrl) begin
      feq_en_q <= merged_ctrl[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_count_q <= TONE_CNT_W'(MAX_TONES);
    end else if (wr_tone_count) begin
      tone_count_q <= merged_tone_count[TONE_CNT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_log2_q <= SYNC_LOG2_RESET;
    end else if (wr_sync_period) begin
      sync_log2_q <= merged_sync_period[3:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_shift_q <= PILOT_SHIFT_RESET;
    end else if (wr_pilot_shift) begin
      pilot_shift_q <= merged_pilot_shift[3:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_seed_q <= PILOT_SEED_RESET;
    end else if (wr_pilot_seed) begin
      pilot_seed_q <= merged_pilot_seed[SEED_W-1:0];
    end
  end

  // ==========================================================================
  // Update, gate and collapse settings
  // ==========================================================================
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_step_exp
    logic wr_line;

    assign wr_line = wr_step_exp && int'(array_index) == line / 4 && pstrb[line%4];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        step_exp_q[line] <= STEP_EXP_RESET;
      end else if (wr_line) begin
        step_exp_q[line] <= pwdata[8*(line%4)+:STEP_EXP_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_shift_q  <= BATCH_SHIFT_RESET;
      leak_shift_q   <= LEAK_SHIFT_RESET;
      feq_mu_shift_q <= FEQ_MU_SHIFT_RESET;
    end else if (wr_update_ctrl) begin
      batch_shift_q  <= merged_update_ctrl[3:0];
      leak_shift_q   <= merged_update_ctrl[11:8];
      feq_mu_shift_q <= merged_update_ctrl[19:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_track_q <= CLIP_TRACK_RESET;
    end else if (wr_clip_track) begin
      clip_track_q <= merged_clip_track[CLIP_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_join_q <= CLIP_JOIN_RESET;
    end else if (wr_clip_join) begin
      clip_join_q <= merged_clip_join[CLIP_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_margin_q  <= GATE_MARGIN_RESET;
      gate_persist_q <= GATE_PERSIST_RESET;
    end else if (wr_gate) begin
      gate_margin_q  <= merged_gate[7:0];
      gate_persist_q <= merged_gate[11:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collapse_thresh_q <= COLLAPSE_RESET;
    end else if (wr_collapse_thresh) begin
      collapse_thresh_q <= merged_collapse;
    end
  end

  // ==========================================================================
  // Tone-group scales
  // ==========================================================================
  for (genvar group = 0; group < NUM_SCALE_GROUPS; group++) begin : g_scale
    logic wr_group;

    assign wr_group = wr_tone_scale && int'(scale_index) == group / SCALES_PER_REG &&
                      pstrb[(group % SCALES_PER_REG) / 2];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scale_q[group] <= '0;
      end else if (wr_group) begin
        scale_q[group] <= pwdata[SCALE_FIELD_W*(group%SCALES_PER_REG)+:SCALE_W];
      end
    end
  end

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================
  always_comb begin
    reg_all_cfg                 = '0;
    reg_all_cfg.feq_en          = feq_en_q;
    reg_all_cfg.tone_count      = tone_count_q;
    reg_all_cfg.sync_log2       = sync_log2_q;
    reg_all_cfg.pilot_shift     = pilot_shift_q;
    reg_all_cfg.pilot_seed      = pilot_seed_q;
    reg_all_cfg.batch_shift     = batch_shift_q;
    reg_all_cfg.leak_shift      = leak_shift_q;
    reg_all_cfg.clip_track      = clip_track_q;
    reg_all_cfg.clip_join       = clip_join_q;
    reg_all_cfg.gate_margin     = gate_margin_q;
    reg_all_cfg.gate_persist    = gate_persist_q;
    reg_all_cfg.collapse_thresh = collapse_thresh_q;
    reg_all_cfg.feq_mu_shift    = feq_mu_shift_q;
    for (int line = 0; line < NUM_LINES; line++) begin
      reg_all_cfg.step_exp[STEP_EXP_W*line+:STEP_EXP_W] = step_exp_q[line];
    end
  end

  assign reg_all_scales = scale_q;

endmodule
