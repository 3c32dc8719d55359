// ============================================================================
// cwk_pcd_feedforward_lane.sv : one complex MAC lane of the feedforward
// ============================================================================

module cwk_pcd_feedforward_lane
  import cwk_pcd_pkg::*;
#(
    parameter  int LANE    = 0,
    localparam int CYCLE_W = (FF_CYCLES > 1) ? $clog2(FF_CYCLES) : 1,
    localparam int SUM_W   = ACC_W + 1
) (
    input logic clk,
    input logic rst_n,

    // pair, with the coefficient word and the v beat on their buses
    input logic                    seq_lane_valid,
    input logic      [ BEAT_W-1:0] seq_lane_beat,
    input logic      [CYCLE_W-1:0] seq_lane_cycle,
    input line_set_t               seq_lane_effective,
    input logic      [SCALE_W-1:0] seq_lane_scale,
    input vbeat_t                  seq_lane_v,
    input coef_t                   ram_lane_coef,

    // accumulator read for rounding
    input  logic        [BEAT_W-1:0] out_lane_beat,
    output logic signed [ SUM_W-1:0] lane_out_acc_re,
    output logic signed [ SUM_W-1:0] lane_out_acc_im
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int PAIR_W = $clog2(NUM_LANES * NUM_BEATS);

  // ==========================================================================
  // Pair decode
  // ==========================================================================
  logic [PAIR_W-1:0] diagonal;
  logic [PAIR_W-1:0] pair;
  logic [BEAT_W-1:0] pair_out_beat;
  logic [       1:0] pair_in_lane;
  logic [LINE_W-1:0] out_line;
  logic [LINE_W-1:0] in_line;
  logic              pair_apply;
  logic              pair_first;
  logic              pair_diagonal;
  logic [       1:0] first_in_lane;

  // the lane's own diagonal is skipped, so later pairs move up by one
  assign diagonal = PAIR_W'(NUM_LANES * 32'(seq_lane_beat) + LANE);
  assign pair          = (PAIR_W'(seq_lane_cycle) < diagonal) ? PAIR_W'(seq_lane_cycle)
                                                              : PAIR_W'(seq_lane_cycle) + PAIR_W'(1);
  assign pair_out_beat = (NUM_BEATS > 1) ? BEAT_W'(pair >> 2) : '0;
  assign pair_in_lane = pair[1:0];
  assign out_line = LINE_W'(NUM_LANES * 32'(pair_out_beat) + LANE);
  assign in_line = LINE_W'(NUM_LANES * 32'(seq_lane_beat) + 32'(pair_in_lane));
  assign pair_apply = seq_lane_effective[out_line] && seq_lane_effective[in_line];

  // Lane 0 has its diagonal at the first pair of its own beat, so the first
  // pair of that output comes one input later.
  assign first_in_lane = (LANE == 0) ? 2'd1 : 2'd0;

  // The first pair of an output in a tone loads its accumulator. The unit
  // diagonal joins the first pair of the output in its own input group.
  assign pair_first = (seq_lane_beat == '0)
                      && (pair_in_lane == (((LANE == 0) && (pair_out_beat == '0)) ? 2'd1 : 2'd0));
  assign pair_diagonal = (pair_out_beat == seq_lane_beat) && (pair_in_lane == first_in_lane);

  // ==========================================================================
  // Multiplier input registers
  // ==========================================================================
  logic                      mac_valid_q;
  coef_t                     coef_q;
  vsample_t                  v_q;
  logic signed [    V_W-1:0] diag_re_q;
  logic signed [    V_W-1:0] diag_im_q;
  logic        [ BEAT_W-1:0] mul_beat_q;
  logic                      mul_first_q;
  logic        [SCALE_W-1:0] mul_scale_q;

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
      v_q         <= seq_lane_v[pair_in_lane];
      diag_re_q   <= pair_diagonal ? seq_lane_v[LANE].re : '0;
      diag_im_q   <= pair_diagonal ? seq_lane_v[LANE].im : '0;
      mul_beat_q  <= pair_out_beat;
      mul_first_q <= pair_first;
      mul_scale_q <= seq_lane_scale;
    end
  end

  // ==========================================================================
  // Complex multiplier and diagonal term
  // ==========================================================================
  logic                        prod_valid_q;
  logic                        sum_valid_q;
  logic        [   BEAT_W-1:0] prod_beat_q;
  logic                        prod_first_q;
  logic        [NUM_BEATS-1:0] sum_write_q;
  logic        [NUM_BEATS-1:0] sum_base_q;
  logic signed [    SUM_W-1:0] term_re;
  logic signed [    SUM_W-1:0] term_im;
  logic signed [    SUM_W-1:0] diag_re_s1;
  logic signed [    SUM_W-1:0] diag_im_s1;
  logic        [          4:0] diag_shift;

  // The diagonal term joins the products in the multiplier's combine stage.
  cwk_pcd_cmul #(
      .A_W(COEF_W),
      .B_W(V_W),
      .C_W(SUM_W),
      .P_W(SUM_W)
  ) u_cmul (
      .clk (clk),
      .en  (mac_valid_q || prod_valid_q),
      .a_re(coef_q.re),
      .a_im(coef_q.im),
      .b_re(v_q.re),
      .b_im(v_q.im),
      .c_re(diag_re_s1),
      .c_im(diag_im_s1),
      .p_re(term_re),
      .p_im(term_im)
  );

  // v_i in units of the products, P_ii = 2^(15+s)
  assign diag_shift = 5'(COEF_FRAC) + 5'(mul_scale_q);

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
      diag_re_s1   <= SUM_W'(diag_re_q) <<< diag_shift;
      diag_im_s1   <= SUM_W'(diag_im_q) <<< diag_shift;
    end
    if (prod_valid_q) begin
      for (int beat = 0; beat < NUM_BEATS; beat++) begin
        sum_write_q[beat] <= beat_slot(prod_beat_q) == beat;
        sum_base_q[beat]  <= (beat_slot(prod_beat_q) == beat) && !prod_first_q;
      end
    end
  end

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  // The accumulators are one bit wider than the products' sum, because the
  // diagonal term alone reaches 2^39 at s_P = 7.
  function automatic int beat_slot(input logic [BEAT_W-1:0] beat);
    return (NUM_BEATS > 1) ? int'(beat) : 0;
  endfunction

  logic signed [SUM_W-1:0] acc_re_q[NUM_BEATS];
  logic signed [SUM_W-1:0] acc_im_q[NUM_BEATS];
  logic signed [SUM_W-1:0] acc_re_base;
  logic signed [SUM_W-1:0] acc_im_base;
  logic signed [SUM_W-1:0] acc_re_sum;
  logic signed [SUM_W-1:0] acc_im_sum;

  // The accumulator of the pair is named one-hot a stage ahead, so the base
  // is an AND-OR of flops. A first pair selects none and starts from zero.
  always_comb begin
    acc_re_base = '0;
    acc_im_base = '0;
    for (int beat = 0; beat < NUM_BEATS; beat++) begin
      acc_re_base |= sum_base_q[beat] ? acc_re_q[beat] : '0;
      acc_im_base |= sum_base_q[beat] ? acc_im_q[beat] : '0;
    end
  end

  assign acc_re_sum = acc_re_base + term_re;
  assign acc_im_sum = acc_im_base + term_im;

  always_ff @(posedge clk) begin
    for (int beat = 0; beat < NUM_BEATS; beat++) begin
      if (sum_valid_q && sum_write_q[beat]) begin
        acc_re_q[beat] <= acc_re_sum;
        acc_im_q[beat] <= acc_im_sum;
      end
    end
  end

  assign lane_out_acc_re = acc_re_q[beat_slot(out_lane_beat)];
  assign lane_out_acc_im = acc_im_q[beat_slot(out_lane_beat)];

endmodule
