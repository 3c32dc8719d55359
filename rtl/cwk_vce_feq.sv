// ============================================================================
// cwk_vce_feq.sv : one-tap frequency equalizer for four lanes
// ============================================================================

module cwk_vce_feq
  import cwk_vce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot from the ingress, aligned with its tap word
    input logic                    ing_feq_valid,
    input slot_meta_t              ing_feq_meta,
    input beat_t                   ing_feq_beat,
    input logic       [DATA_W-1:0] ram_feq_taps,

    // equalized slot to the canceller
    output logic       feq_canc_valid,
    output slot_meta_t feq_canc_meta,
    output zbeat_t     feq_canc_beat
);

  // ==========================================================================
  // Stage widths
  // ==========================================================================
  localparam int PROD_W = SAMPLE_W + TAP_MANT_W + 1;
  localparam int SHIFT_W = 5;
  localparam int UNITY_EXP = 24;
  localparam int STAGES = 4;

  // stage indices
  localparam int ST_IN = 0;
  localparam int ST_PROD = 1;
  localparam int ST_SUM = 2;
  localparam int ST_ROUND = 3;

  // ==========================================================================
  // Slot metadata and valid pipeline
  // ==========================================================================
  logic       valid_q[STAGES];
  slot_meta_t meta_q [STAGES];

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_meta
    logic       valid_in;
    slot_meta_t meta_in;

    if (stage == 0) begin : g_first
      assign valid_in = ing_feq_valid;
      assign meta_in  = ing_feq_meta;
    end else begin : g_next
      assign valid_in = valid_q[stage-1];
      assign meta_in  = meta_q[stage-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[stage] <= 1'b0;
      end else begin
        valid_q[stage] <= valid_in;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_in) begin
        meta_q[stage] <= meta_in;
      end
    end
  end

  // ==========================================================================
  // Input registers
  // ==========================================================================
  beat_t     beat_in_q;
  tap_word_t taps_in_q;

  always_ff @(posedge clk) begin
    if (ing_feq_valid) begin
      beat_in_q <= ing_feq_beat;
      taps_in_q <= tap_word_t'(ram_feq_taps);
    end
  end

  // multiplier enable while a slot is inside it
  logic mul_en;

  assign mul_en = valid_q[ST_IN] || valid_q[ST_PROD];

  // ==========================================================================
  // Lanes
  // ==========================================================================
  zbeat_t round_beat_q;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane

    // ------------------------------------------------------------------------
    // Complex product
    // ------------------------------------------------------------------------
    logic signed [PROD_W-1:0] prod_re;
    logic signed [PROD_W-1:0] prod_im;

    cwk_cmul #(
        .A_W(SAMPLE_W),
        .B_W(TAP_MANT_W)
    ) u_cmul (
        .clk (clk),
        .en  (mul_en),
        .a_re(beat_in_q[lane].re),
        .a_im(beat_in_q[lane].im),
        .b_re(taps_in_q[lane].re),
        .b_im(taps_in_q[lane].im),
        .p_re(prod_re),
        .p_im(prod_im)
    );

    // ------------------------------------------------------------------------
    // Shift and pass-through sample alongside the multiplier
    // ------------------------------------------------------------------------
    logic    [SHIFT_W-1:0] shift_prod_q;
    logic    [SHIFT_W-1:0] shift_sum_q;
    sample_t               raw_prod_q;
    sample_t               raw_sum_q;

    always_ff @(posedge clk) begin
      if (mul_en) begin
        shift_prod_q <= SHIFT_W'(UNITY_EXP) - SHIFT_W'(taps_in_q[lane].exponent);
        shift_sum_q  <= shift_prod_q;
        raw_prod_q   <= beat_in_q[lane];
        raw_sum_q    <= raw_prod_q;
      end
    end

    // ------------------------------------------------------------------------
    // Convergent rounding to the guard-bit format
    // ------------------------------------------------------------------------
    logic signed [Z_W-1:0] round_re;
    logic signed [Z_W-1:0] round_im;
    logic                  unused_sat_re;
    logic                  unused_sat_im;

    cwk_round_sat #(
        .IN_W   (PROD_W),
        .SHIFT_W(SHIFT_W),
        .ADD_W  (1),
        .OUT_W  (Z_W)
    ) u_round_re (
        .value    (prod_re),
        .shift    (shift_sum_q),
        .addend   (1'b0),
        .result   (round_re),
        .saturated(unused_sat_re)
    );

    cwk_round_sat #(
        .IN_W   (PROD_W),
        .SHIFT_W(SHIFT_W),
        .ADD_W  (1),
        .OUT_W  (Z_W)
    ) u_round_im (
        .value    (prod_im),
        .shift    (shift_sum_q),
        .addend   (1'b0),
        .result   (round_im),
        .saturated(unused_sat_im)
    );

    always_ff @(posedge clk) begin
      if (valid_q[ST_SUM]) begin
        if (meta_q[ST_SUM].feq_en) begin
          round_beat_q[lane].re <= round_re;
          round_beat_q[lane].im <= round_im;
        end else begin
          round_beat_q[lane].re <= Z_W'(raw_sum_q.re);
          round_beat_q[lane].im <= Z_W'(raw_sum_q.im);
        end
      end
    end

  end

  assign feq_canc_valid = valid_q[ST_ROUND];
  assign feq_canc_meta  = meta_q[ST_ROUND];
  assign feq_canc_beat  = round_beat_q;

endmodule
