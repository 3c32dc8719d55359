// ============================================================================
// cwk_vce_upd_step.sv : update of one coefficient part
// ============================================================================

module cwk_vce_upd_step
  import cwk_vce_pkg::*;
#(
  parameter int SHIFT_W = 8,
  parameter int CLIP_W  = 15
) (
  input logic clk,

  // stage enables, bit 0 loads stage 2
  input logic [3:0] lms_step_en,

  // stage 1 operands
  input upd_op_e                    lms_step_op,
  input logic                       lms_step_empty,
  input logic                       lms_step_negate,
  input logic        [ SHIFT_W-1:0] lms_step_base,
  input scale_t                     lms_step_scale,
  input logic signed [SAMPLE_W-1:0] lms_step_error,
  input logic signed [  COEF_W-1:0] lms_step_coef,

  // pass settings
  input logic [CLIP_W+1:0] lms_step_clip_pos,
  input logic [CLIP_W+1:0] lms_step_clip_neg,
  input logic [       3:0] lms_step_leak_shift,

  // stage 5 result
  output logic signed [COEF_W-1:0] step_lms_result
);

  // Shifts past these limits give the same result: a left shift by 17 of a
  // non-zero step already saturates any coefficient, and a right shift by 16
  // rounds every clipped error to zero.
  localparam int LEFT_MAX = 17;
  localparam int RIGHT_MAX = 16;
  localparam int AMOUNT_W = 5;
  localparam int ERR_W = SAMPLE_W + 1;
  localparam int WIDE_W = COEF_W + LEFT_MAX;
  localparam int DELTA_W = COEF_W + 2;
  localparam int SUM_W = DELTA_W + 1;

  localparam logic signed [DELTA_W-1:0] DELTA_MAX = {1'b0, {(DELTA_W - 1) {1'b1}}};
  localparam logic signed [DELTA_W-1:0] DELTA_MIN = {1'b1, {(DELTA_W - 1) {1'b0}}};
  localparam logic signed [COEF_W-1:0] COEF_MAX = {1'b0, {(COEF_W - 1) {1'b1}}};
  localparam logic signed [COEF_W-1:0] COEF_MIN = {1'b1, {(COEF_W - 1) {1'b0}}};

  // ==========================================================================
  // Stage 2: Walsh sign, total shift, leakage term, join sum
  // ==========================================================================
  // The join sum S' = S + w r wraps at 16 bits. It is formed with the Walsh
  // sign as an inversion and a carry, so the stage holds one adder for it.
  upd_op_e                   op_s2;
  logic signed [  ERR_W-1:0] signed_error_s2;
  logic signed [ COEF_W-1:0] join_sum_s2;
  logic signed [ COEF_W-1:0] join_base;
  logic signed [ COEF_W-1:0] join_term;
  logic signed [SHIFT_W-1:0] shift_s2;
  logic signed [ COEF_W-1:0] leak_s2;
  logic signed [ COEF_W-1:0] coef_s2;
  logic signed [ COEF_W-1:0] leak_term;

  // floor(C / 2^LEAK_SHIFT), absent when the shift is zero
  always_comb begin
    leak_term = lms_step_coef >>> lms_step_leak_shift;
    if (lms_step_leak_shift == '0) begin
      leak_term = '0;
    end
  end

  assign join_base = lms_step_empty ? '0 : lms_step_coef;
  assign join_term = lms_step_error ^ {COEF_W{lms_step_negate}};

  always_ff @(posedge clk) begin
    if (lms_step_en[0]) begin
      op_s2           <= lms_step_op;
      join_sum_s2     <= join_base + join_term + COEF_W'(lms_step_negate);
      signed_error_s2 <= lms_step_negate ? -ERR_W'(lms_step_error) : ERR_W'(lms_step_error);
      shift_s2        <= $signed(lms_step_base) + $signed(SHIFT_W'(lms_step_scale));
      leak_s2         <= leak_term;
      coef_s2         <= lms_step_coef;
    end
  end

  // ==========================================================================
  // Stage 3: clip, shift direction, leaked coefficient
  // ==========================================================================
  // A join estimate runs the step path with S' as the step and zero as the
  // leaked coefficient, which gives sat(-S' shifted). A partial sum, a zero
  // and an unchanged entry ride on the coefficient and leave as they are.
  logic                       change_s3;
  logic signed [SAMPLE_W-1:0] step_s3;
  logic                       left_s3;
  logic        [AMOUNT_W-1:0] left_amount_s3;
  logic        [AMOUNT_W-1:0] right_amount_s3;
  logic signed [  COEF_W-1:0] leaked_s3;
  logic signed [  COEF_W-1:0] coef_s3;

  logic signed [ SHIFT_W-1:0] right_shift;
  logic signed [SAMPLE_W-1:0] clipped;

  assign right_shift = -shift_s2;

  always_comb begin
    if (signed_error_s2 > $signed(lms_step_clip_pos)) begin
      clipped = SAMPLE_W'($signed(lms_step_clip_pos));
    end else if (signed_error_s2 < $signed(lms_step_clip_neg)) begin
      clipped = SAMPLE_W'($signed(lms_step_clip_neg));
    end else begin
      clipped = SAMPLE_W'(signed_error_s2);
    end
  end

  logic final_s2;

  assign final_s2 = op_s2 == UPD_FINAL;

  always_ff @(posedge clk) begin
    if (lms_step_en[1]) begin
      change_s3 <= op_s2 == UPD_TRACK || final_s2;
      step_s3 <= final_s2 ? join_sum_s2 : clipped;
      left_s3 <= !shift_s2[SHIFT_W-1];
      left_amount_s3 <= (shift_s2 > SHIFT_W'(LEFT_MAX)) ? AMOUNT_W'(LEFT_MAX) : AMOUNT_W'(shift_s2);
      right_amount_s3 <= (right_shift > SHIFT_W'(RIGHT_MAX)) ? AMOUNT_W'(RIGHT_MAX) : AMOUNT_W'(right_shift);
      leaked_s3 <= final_s2 ? '0 : coef_s2 - leak_s2;
      case (op_s2)
        UPD_ACCUM: coef_s3 <= join_sum_s2;
        UPD_ZERO:  coef_s3 <= '0;
        default:   coef_s3 <= coef_s2;
      endcase
    end
  end

  // ==========================================================================
  // Stage 4: shift and rounding decision
  // ==========================================================================
  // The delta is subtracted as leaked + ~delta + carry. A right shift takes
  // floor(u / 2^m) as the delta and folds the convergent round-up into the
  // carry, so the stage holds no adder.
  logic                         change_s4;
  logic signed [   DELTA_W-1:0] delta_s4;
  logic                         carry_s4;
  logic signed [    COEF_W-1:0] leaked_s4;
  logic signed [    COEF_W-1:0] coef_s4;

  logic signed [    WIDE_W-1:0] left_wide;
  logic signed [   DELTA_W-1:0] left_delta;
  logic signed [2*SAMPLE_W-1:0] right_wide;
  logic signed [  SAMPLE_W-1:0] right_floor;
  logic                         right_guard;
  logic                         right_sticky;
  logic                         round_up;

  assign left_wide = WIDE_W'(step_s3) <<< left_amount_s3;
  assign left_delta = (left_wide > WIDE_W'(DELTA_MAX)) ? DELTA_MAX
                    : (left_wide < WIDE_W'(DELTA_MIN)) ? DELTA_MIN
                    : DELTA_W'(left_wide);

  assign right_wide = $signed({step_s3, {SAMPLE_W{1'b0}}}) >>> right_amount_s3;
  assign right_floor = right_wide[2*SAMPLE_W-1:SAMPLE_W];
  assign right_guard = right_wide[SAMPLE_W-1];
  assign right_sticky = |right_wide[SAMPLE_W-2:0];
  assign round_up = right_guard && (right_sticky || right_floor[0]);

  always_ff @(posedge clk) begin
    if (lms_step_en[2]) begin
      change_s4 <= change_s3;
      delta_s4  <= left_s3 ? left_delta : DELTA_W'(right_floor);
      carry_s4  <= left_s3 ? 1'b1 : !round_up;
      leaked_s4 <= leaked_s3;
      coef_s4   <= coef_s3;
    end
  end

  // ==========================================================================
  // Stage 5: subtract and saturate
  // ==========================================================================
  logic signed [SUM_W-1:0] sum;

  assign sum = SUM_W'(leaked_s4) + ~SUM_W'(delta_s4) + $signed(SUM_W'(carry_s4));

  always_ff @(posedge clk) begin
    if (lms_step_en[3]) begin
      if (!change_s4) begin
        step_lms_result <= coef_s4;
      end else if (sum > SUM_W'(COEF_MAX)) begin
        step_lms_result <= COEF_MAX;
      end else if (sum < SUM_W'(COEF_MIN)) begin
        step_lms_result <= COEF_MIN;
      end else begin
        step_lms_result <= COEF_W'(sum);
      end
    end
  end

endmodule
