// ============================================================================
// cwk_vce_canceller.sv : crosstalk canceller with four MAC lanes
// ============================================================================

module cwk_vce_canceller
  import cwk_vce_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input scale_table_t scales,
    input line_set_t    lc_canc_effective,

    // slots from the FEQ
    input logic       feq_canc_valid,
    input slot_meta_t feq_canc_meta,
    input zbeat_t     feq_canc_beat,

    // coefficient RAM
    output logic                   canc_store_rd_en,
    output logic [COEF_ADDR_W-1:0] canc_store_rd_addr,
    input  logic [     DATA_W-1:0] ram_canc_coef,
    output logic                   canc_store_flight_end,
    output logic [     TONE_W-1:0] canc_store_flight_tone,

    // admission
    input  logic ing_canc_tone_admit,
    output logic canc_ing_lanes_free,

    // results
    output logic          canc_all_res_valid,
    output result_t       canc_all_res,
    output logic          canc_reg_busy,
    output logic    [2:0] canc_reg_sat_count
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // A tone keeps its samples until its last group is rounded, while the
  // next tones arrive. First beats arrive at least TONE_SPACING cycles
  // apart, because the lanes free flag waits a full lead after each rise.
  localparam int ACC_VISIBLE = RAM_RD_LAT + 4;
  localparam int TONE_SPACING = (COEF_WORDS > CANC_LEAD) ? COEF_WORDS + 1 : CANC_LEAD + 1;
  localparam int ZBUF_COUNT = (2 + TONE_SPACING >= ACC_VISIBLE) ? 2 : 4;
  localparam int ZBUF_W = $clog2(ZBUF_COUNT);
  localparam int BEAT_W = (NUM_BEATS > 1) ? $clog2(NUM_BEATS) : 1;

  localparam line_set_t LINES_PRESENT = line_set_t'((32'd1 << NUM_LINES) - 1);

  // ==========================================================================
  // Effective set
  // ==========================================================================
  line_set_t effective_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      effective_q <= '0;
    end else begin
      effective_q <= lc_canc_effective & LINES_PRESENT;
    end
  end

  // ==========================================================================
  // Sequencer and tone buffer
  // ==========================================================================
  logic                      seq_lane_valid;
  logic   [      BEAT_W-1:0] seq_lane_beat;
  logic   [LANE_CYCLE_W-1:0] seq_lane_cycle;
  zbeat_t                    seq_lane_z;

  logic                      seq_out_push;
  logic                      seq_out_tone_done;
  logic                      seq_out_aborted;
  logic                      seq_out_sym_end;
  logic                      seq_out_malformed;
  logic   [      TONE_W-1:0] seq_out_tone;
  logic   [     GROUP_W-1:0] seq_out_group;
  logic                      seq_out_sync;
  logic   [    SYMBOL_W-1:0] seq_out_symbol;
  logic   [      ZBUF_W-1:0] seq_out_zbuf;
  scale_t                    seq_out_scale;
  zbeat_t                    seq_out_z;

  logic   [      ZBUF_W-1:0] out_seq_zbuf;
  logic   [      BEAT_W-1:0] out_seq_beat;

  cwk_vce_canc_seq #(
      .ZBUF_COUNT(ZBUF_COUNT)
  ) u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .scales                (scales),
      .feq_canc_valid        (feq_canc_valid),
      .feq_canc_meta         (feq_canc_meta),
      .feq_canc_beat         (feq_canc_beat),
      .canc_store_rd_en      (canc_store_rd_en),
      .canc_store_rd_addr    (canc_store_rd_addr),
      .canc_store_flight_end (canc_store_flight_end),
      .canc_store_flight_tone(canc_store_flight_tone),
      .ing_canc_tone_admit   (ing_canc_tone_admit),
      .canc_ing_lanes_free   (canc_ing_lanes_free),
      .canc_reg_busy         (canc_reg_busy),
      .seq_lane_valid        (seq_lane_valid),
      .seq_lane_beat         (seq_lane_beat),
      .seq_lane_cycle        (seq_lane_cycle),
      .seq_lane_z            (seq_lane_z),
      .seq_out_push          (seq_out_push),
      .seq_out_tone_done     (seq_out_tone_done),
      .seq_out_aborted       (seq_out_aborted),
      .seq_out_sym_end       (seq_out_sym_end),
      .seq_out_malformed     (seq_out_malformed),
      .seq_out_tone          (seq_out_tone),
      .seq_out_group         (seq_out_group),
      .seq_out_sync          (seq_out_sync),
      .seq_out_symbol        (seq_out_symbol),
      .seq_out_zbuf          (seq_out_zbuf),
      .seq_out_scale         (seq_out_scale),
      .out_seq_zbuf          (out_seq_zbuf),
      .out_seq_beat          (out_seq_beat),
      .seq_out_z             (seq_out_z)
  );

  // ==========================================================================
  // MAC lanes
  // ==========================================================================
  // builds under four lines leave the upper lanes of the word unread
  /* verilator lint_off UNUSEDSIGNAL */
  coef_word_t                             ram_lane_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [NUM_LANES-1:0][ACC_W-1:0] lane_out_acc_re;
  logic signed [NUM_LANES-1:0][ACC_W-1:0] lane_out_acc_im;

  assign ram_lane_word = coef_word_t'(ram_canc_coef);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    if (lane < NUM_LINES) begin : g_mac
      cwk_vce_canc_lane #(
          .LANE(lane)
      ) u_lane (
          .clk            (clk),
          .rst_n          (rst_n),
          .effective      (effective_q),
          .seq_lane_valid (seq_lane_valid),
          .seq_lane_beat  (seq_lane_beat),
          .seq_lane_cycle (seq_lane_cycle),
          .seq_lane_z     (seq_lane_z),
          .ram_lane_coef  (ram_lane_word[lane]),
          .out_lane_beat  (out_seq_beat),
          .lane_out_acc_re(lane_out_acc_re[lane]),
          .lane_out_acc_im(lane_out_acc_im[lane])
      );
    end else begin : g_absent
      // lanes without an output line in this build
      assign lane_out_acc_re[lane] = '0;
      assign lane_out_acc_im[lane] = '0;
    end
  end

  // ==========================================================================
  // Rounding and results
  // ==========================================================================
  cwk_vce_canc_out #(
      .ZBUF_W(ZBUF_W)
  ) u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_out_push      (seq_out_push),
      .seq_out_tone_done (seq_out_tone_done),
      .seq_out_aborted   (seq_out_aborted),
      .seq_out_sym_end   (seq_out_sym_end),
      .seq_out_malformed (seq_out_malformed),
      .seq_out_tone      (seq_out_tone),
      .seq_out_group     (seq_out_group),
      .seq_out_sync      (seq_out_sync),
      .seq_out_symbol    (seq_out_symbol),
      .seq_out_zbuf      (seq_out_zbuf),
      .seq_out_scale     (seq_out_scale),
      .out_seq_zbuf      (out_seq_zbuf),
      .out_seq_beat      (out_seq_beat),
      .seq_out_z         (seq_out_z),
      .lane_out_acc_re   (lane_out_acc_re),
      .lane_out_acc_im   (lane_out_acc_im),
      .canc_all_res_valid(canc_all_res_valid),
      .canc_all_res      (canc_all_res),
      .canc_reg_sat_count(canc_reg_sat_count)
  );

endmodule
