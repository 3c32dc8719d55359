// ============================================================================
// cwk_vce_canc_lane.sv : one complex MAC lane of the canceller
// ============================================================================

module cwk_vce_canc_lane
  import cwk_vce_pkg::*;
#(
    parameter  int LANE   = 0,
    localparam int BEAT_W = (NUM_BEATS > 1) ? $clog2(NUM_BEATS) : 1
) (
    input logic      clk,
    input logic      rst_n,
    input line_set_t effective,

    // pair from the sequencer, with the coefficient word on the RAM bus
    input logic                      seq_lane_valid,
    input logic   [      BEAT_W-1:0] seq_lane_beat,
    input logic   [LANE_CYCLE_W-1:0] seq_lane_cycle,
    input zbeat_t                    seq_lane_z,
    input coef_t                     ram_lane_coef,

    // accumulator read for rounding
    input  logic        [BEAT_W-1:0] out_lane_beat,
    output logic signed [ ACC_W-1:0] lane_out_acc_re,
    output logic signed [ ACC_W-1:0] lane_out_acc_im
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int PAIR_W = $clog2(NUM_LANES * NUM_BEATS);
  localparam int PROD_W = COEF_W + Z_W + 1;

  // ==========================================================================
  // Pair decode
  // ==========================================================================
  logic [PAIR_W-1:0] pair;
  logic [BEAT_W-1:0] pair_out_beat;
  logic [       1:0] pair_in_lane;
  logic [       3:0] out_line;
  logic [       3:0] in_line;
  logic              pair_apply;
  logic              pair_first;

  assign pair = PAIR_W'(pair_index(32'(seq_lane_beat), LANE, 32'(seq_lane_cycle)));
  assign pair_out_beat = (NUM_BEATS > 1) ? BEAT_W'(pair >> 2) : '0;
  assign pair_in_lane = pair[1:0];
  assign out_line = 4'(NUM_LANES * 32'(pair_out_beat) + LANE);
  assign in_line = 4'(NUM_LANES * 32'(seq_lane_beat) + 32'(pair_in_lane));
  assign pair_apply = effective[out_line] && effective[in_line];

  // The first pair of an output in a tone loads its accumulator. Lane 0
  // skips its diagonal at pair 0, so its first output starts at pair 1.
  assign pair_first    = (seq_lane_beat == '0)
                      && (pair_in_lane == (((LANE == 0) && (pair_out_beat == '0)) ? 2'd1 : 2'd0));

  // ==========================================================================
  // Multiplier input registers
  // ==========================================================================
  logic                  mac_valid_q;
  coef_t                 coef_q;
  zsample_t              z_q;
  logic     [BEAT_W-1:0] mul_beat_q;
  logic                  mul_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_valid_q <= 1'b0;
    end else begin
      mac_valid_q <= seq_lane_valid;
    end
  end

  // a pair between lines that are not both effective adds zero
  always_ff @(posedge clk) begin
    if (seq_lane_valid) begin
      coef_q      <= pair_apply ? ram_lane_coef : '0;
      z_q         <= seq_lane_z[pair_in_lane];
      mul_beat_q  <= pair_out_beat;
      mul_first_q <= pair_first;
    end
  end

  // ==========================================================================
  // Complex multiplier
  // ==========================================================================
  logic                     prod_valid_q;
  logic                     sum_valid_q;
  logic        [BEAT_W-1:0] prod_beat_q;
  logic                     prod_first_q;
  logic        [BEAT_W-1:0] sum_beat_q;
  logic                     sum_first_q;
  logic signed [PROD_W-1:0] prod_re;
  logic signed [PROD_W-1:0] prod_im;

  cwk_cmul #(
      .A_W(COEF_W),
      .B_W(Z_W)
  ) u_cmul (
      .clk (clk),
      .en  (mac_valid_q || prod_valid_q),
      .a_re(coef_q.re),
      .a_im(coef_q.im),
      .b_re(z_q.re),
      .b_im(z_q.im),
      .p_re(prod_re),
      .p_im(prod_im)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
      sum_valid_q  <= 1'b0;
    end else begin
      prod_valid_q <= mac_valid_q;
      sum_valid_q  <= prod_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_valid_q) begin
      prod_beat_q  <= mul_beat_q;
      prod_first_q <= mul_first_q;
    end
    if (prod_valid_q) begin
      sum_beat_q  <= prod_beat_q;
      sum_first_q <= prod_first_q;
    end
  end

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  // a one-beat build indexes its single accumulator with a constant
  function automatic int beat_slot(input logic [BEAT_W-1:0] beat);
    return (NUM_BEATS > 1) ? int'(beat) : 0;
  endfunction

  logic signed [ACC_W-1:0] acc_re_q[NUM_BEATS];
  logic signed [ACC_W-1:0] acc_im_q[NUM_BEATS];
  logic signed [ACC_W-1:0] acc_re_base;
  logic signed [ACC_W-1:0] acc_im_base;
  logic signed [ACC_W-1:0] acc_re_sum;
  logic signed [ACC_W-1:0] acc_im_sum;

  assign acc_re_base = sum_first_q ? '0 : acc_re_q[beat_slot(sum_beat_q)];
  assign acc_im_base = sum_first_q ? '0 : acc_im_q[beat_slot(sum_beat_q)];
  assign acc_re_sum  = acc_re_base + ACC_W'(prod_re);
  assign acc_im_sum  = acc_im_base + ACC_W'(prod_im);

  always_ff @(posedge clk) begin
    for (int beat = 0; beat < NUM_BEATS; beat++) begin
      if (sum_valid_q && (sum_beat_q == BEAT_W'(beat))) begin
        acc_re_q[beat] <= acc_re_sum;
        acc_im_q[beat] <= acc_im_sum;
      end
    end
  end

  assign lane_out_acc_re = acc_re_q[beat_slot(out_lane_beat)];
  assign lane_out_acc_im = acc_im_q[beat_slot(out_lane_beat)];

endmodule
