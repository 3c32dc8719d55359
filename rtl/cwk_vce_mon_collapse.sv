// ============================================================================
// cwk_vce_mon_collapse.sv : per-line count of collapsed tones
// ============================================================================

module cwk_vce_mon_collapse
  import cwk_vce_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic      [          31:0]             cfg_collapse_thresh,
  input  line_set_t                              mon_coll_effective,
  input  line_set_t                              mon_coll_joining,
  input  logic                                   mon_coll_sym_start,
  input  logic      [TONE_CNT_W-1:0]             mon_coll_tone_count,
  input  logic                                   mon_coll_res_valid,
  input  result_t                                mon_coll_res,
  output line_set_t                              coll_mon_collapse,
  output logic                                   coll_mon_sym_end,
  output logic      [ MAX_LINES-1:0][STAT_W-1:0] coll_mon_count
);

  // ==========================================================================
  // Sizes and records
  // ==========================================================================
  // verilog_format: off
  localparam int SQUARE_W   = 2 * SAMPLE_W - 1;
  localparam int POWER_W    = 2 * SAMPLE_W;
  localparam int LINE_LANES = (NUM_LINES < NUM_LANES) ? NUM_LINES : NUM_LANES;
  // verilog_format: on

  typedef struct packed {
    logic               valid;
    logic               beat;
    logic               first;
    logic               sym_end;
    logic [GROUP_W-1:0] group;
  } stage_ctrl_t;

  // ==========================================================================
  // Quarter of the symbol's tone count
  // ==========================================================================
  // The count of a line reaches ceil(N/4) in the tone that finds it at
  // floor((N-1)/4), so one equality test per line replaces 4 x count >= N.
  logic [TONE_CNT_W-1:0] quarter_less_one_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarter_less_one_q <= '0;
    end else if (mon_coll_sym_start) begin
      quarter_less_one_q <= (mon_coll_tone_count - 1'b1) >> 2;
    end
  end

  // ==========================================================================
  // Stage 0: symbol tracking and lines counted
  // ==========================================================================
  logic                        in_symbol_q;
  stage_ctrl_t                 ctrl_s0;
  stage_ctrl_t                 ctrl_s1;
  logic        [NUM_LINES-1:0] counted_s0;
  logic        [NUM_LINES-1:0] counted_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_symbol_q <= 1'b0;
    end else if (mon_coll_res_valid) begin
      in_symbol_q <= !mon_coll_res.sym_end;
    end
  end

  assign ctrl_s0.valid = mon_coll_res_valid;
  assign ctrl_s0.beat = mon_coll_res_valid && mon_coll_res.has_beat;
  assign ctrl_s0.first = mon_coll_res_valid && !in_symbol_q;
  assign ctrl_s0.sym_end = mon_coll_res_valid && mon_coll_res.sym_end;
  assign ctrl_s0.group = mon_coll_res.group;

  // Joining lines are judged on sync symbols only
  assign counted_s0 = NUM_LINES'(mon_coll_effective |
                                 (mon_coll_res.sync ? mon_coll_joining : line_set_t'(0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s1 <= '0;
    end else begin
      ctrl_s1 <= ctrl_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_s0.beat) begin
      counted_s1 <= counted_s0;
    end
  end

  // ==========================================================================
  // Stages 0 and 1: squares, then the threshold compare
  // ==========================================================================
  logic [NUM_LANES-1:0] below_s1;

  for (genvar k = 0; k < LINE_LANES; k++) begin : g_lane
    logic [SQUARE_W-1:0] re_sq_s1;
    logic [SQUARE_W-1:0] im_sq_s1;
    logic [ POWER_W-1:0] power_s1;

    always_ff @(posedge clk) begin
      if (ctrl_s0.beat) begin
        re_sq_s1 <= SQUARE_W'(mon_coll_res.y[k].re * mon_coll_res.y[k].re);
        im_sq_s1 <= SQUARE_W'(mon_coll_res.y[k].im * mon_coll_res.y[k].im);
      end
    end

    assign power_s1    = POWER_W'(re_sq_s1) + POWER_W'(im_sq_s1);
    assign below_s1[k] = power_s1 < cfg_collapse_thresh;
  end

  for (genvar k = LINE_LANES; k < NUM_LANES; k++) begin : g_no_lane
    logic unused_sample;

    assign unused_sample = ^mon_coll_res.y[k];
    assign below_s1[k]   = 1'b0;
  end

  // ==========================================================================
  // Stage 1: per-line counts and the quarter crossing
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coll_mon_sym_end <= 1'b0;
    end else begin
      coll_mon_sym_end <= ctrl_s1.sym_end;
    end
  end

  for (genvar line = 0; line < MAX_LINES; line++) begin : g_line
    if (line < NUM_LINES) begin : g_used
      localparam int Lane = line % NUM_LANES;
      localparam int Beat = line / NUM_LANES;

      logic [TONE_CNT_W-1:0] count_q;
      logic [TONE_CNT_W-1:0] base;
      logic [TONE_CNT_W-1:0] count_d;
      logic                  hit;
      logic                  collapse_q;
      logic [TONE_CNT_W-1:0] last_count_q;

      assign base = ctrl_s1.first ? '0 : count_q;
      assign hit     = ctrl_s1.beat && ctrl_s1.group == GROUP_W'(Beat) && below_s1[Lane] &&
                       counted_s1[line];
      assign count_d = base + TONE_CNT_W'(hit);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else if (ctrl_s1.valid) begin
          count_q <= count_d;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          collapse_q <= 1'b0;
        end else begin
          collapse_q <= hit && base == quarter_less_one_q;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_count_q <= '0;
        end else if (ctrl_s1.sym_end) begin
          last_count_q <= count_d;
        end
      end

      assign coll_mon_collapse[line] = collapse_q;
      assign coll_mon_count[line]    = STAT_W'(last_count_q);
    end else begin : g_unused
      assign coll_mon_collapse[line] = 1'b0;
      assign coll_mon_count[line]    = '0;
    end
  end

  // ==========================================================================
  // Fields used by other units
  // ==========================================================================
  logic unused_fields;

  assign unused_fields = ^{mon_coll_res.aborted, mon_coll_res.malformed, mon_coll_res.tone,
                           mon_coll_res.last, mon_coll_res.symbol};

endmodule
