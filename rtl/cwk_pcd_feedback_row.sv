// ============================================================================
// cwk_pcd_feedback_row.sv : feedback row rounding, subtraction and modulo
// ============================================================================

module cwk_pcd_feedback_row
  import cwk_pcd_pkg::*;
#(
    localparam int CTX_W = $clog2(FB_CONTEXTS)
) (
    input logic clk,
    input logic rst_n,

    // row sum from the lanes
    input logic                     sum_valid,
    input logic        [ CTX_W-1:0] sum_ctx,
    input logic        [LINE_W-1:0] sum_line,
    input logic signed [ ACC_W-1:0] sum_re,
    input logic signed [ ACC_W-1:0] sum_im,

    // context of the row, looked up by the parent from sum_ctx and sum_line
    input sample_t               row_u,
    input logic    [ CODE_W-1:0] row_code,
    input logic                  row_effective,
    input logic                  row_linear,
    input logic    [SCALE_W-1:0] row_scale_b,
    input logic    [ SLOT_W-1:0] row_slot,

    // final v of the row
    output logic                  v_valid,
    output logic     [ CTX_W-1:0] v_ctx,
    output logic     [SLOT_W-1:0] v_slot,
    output logic     [LINE_W-1:0] v_line,
    output vsample_t              v_value
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // The rounded sum keeps ACC_W - COEF_FRAC bits, and four times u and one
  // carry add two more.
  localparam int W_W = ACC_W - COEF_FRAC + 2;
  localparam int SHIFT_W = $clog2(COEF_FRAC + (1 << SCALE_W));
  localparam int POS_W = $clog2(V_W);

  // ==========================================================================
  // Rounding and subtraction
  // ==========================================================================
  // 4u - round(sum, 15 + s) as one add: the rounded quotient q + r is
  // subtracted as ~q with a carry of 1 - r.
  function automatic logic signed [W_W-1:0] row_residual(input logic signed [ACC_W-1:0] sum,
                                                         input logic [SCALE_W-1:0] scale,
                                                         input logic signed [SAMPLE_W-1:0] u);
    logic        [SHIFT_W-1:0] shift;
    logic signed [    W_W-1:0] quotient;
    logic        [  ACC_W-1:0] half_mask;
    logic        [  ACC_W-1:0] sticky_mask;
    logic                      round_up;

    shift       = SHIFT_W'(COEF_FRAC) + SHIFT_W'(scale);
    quotient    = W_W'(sum >>> shift);
    half_mask   = ACC_W'(1) << (shift - SHIFT_W'(1));
    sticky_mask = half_mask - ACC_W'(1);
    round_up    = |(sum & half_mask) && (|(sum & sticky_mask) || quotient[0]);
    return (W_W'(u) <<< V_FRAC) + ~quotient + W_W'(!round_up);
  endfunction

  // ==========================================================================
  // Modulo wrap or saturation
  // ==========================================================================
  // A wrap into 2^(n+9) quarter LSB is a sign extension from bit n+8, so the
  // modulo needs no compare.
  function automatic logic signed [V_W-1:0] row_wrap(
      input logic signed [W_W-1:0] w, input logic saturate, input logic [POS_W-1:0] sign_pos);
    logic signed [V_W-1:0] result;
    logic                  sign;
    logic                  over;

    over = (w[W_W-1:V_W-1] != '0) && (w[W_W-1:V_W-1] != '1);
    sign = w[sign_pos];
    for (int bit_index = 0; bit_index < V_W; bit_index++) begin
      result[bit_index] = (POS_W'(bit_index) <= sign_pos) ? w[bit_index] : sign;
    end

    if (!saturate) begin
      return result;
    end else if (over) begin
      return w[W_W-1] ? {1'b1, {(V_W - 1) {1'b0}}} : {1'b0, {(V_W - 1) {1'b1}}};
    end else begin
      return w[V_W-1:0];
    end
  endfunction

  // ==========================================================================
  // Row stage
  // ==========================================================================
  logic            saturate;
  logic [CODE_W:0] half_re;
  logic [CODE_W:0] half_im;

  // A line that is not effective arrives with a zero sum and passes unwrapped.
  assign saturate = row_linear || (row_code < CODE_W'(2)) || !row_effective;
  assign half_re  = ({1'b0, row_code} + (CODE_W + 1)'(1)) >> 1;
  assign half_im  = {1'b0, row_code} >> 1;

  logic                     valid_s6;
  logic        [ CTX_W-1:0] ctx_s6;
  logic        [SLOT_W-1:0] slot_s6;
  logic        [LINE_W-1:0] line_s6;
  logic                     saturate_s6;
  logic        [ POS_W-1:0] sign_re_s6;
  logic        [ POS_W-1:0] sign_im_s6;
  logic signed [   W_W-1:0] w_re_s6;
  logic signed [   W_W-1:0] w_im_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      ctx_s6      <= sum_ctx;
      slot_s6     <= row_slot;
      line_s6     <= sum_line;
      saturate_s6 <= saturate;
      sign_re_s6  <= POS_W'(half_re) + POS_W'(MOD_BASE);
      sign_im_s6  <= POS_W'(half_im) + POS_W'(MOD_BASE);
      w_re_s6     <= row_residual(sum_re, row_scale_b, row_u.re);
      w_im_s6     <= row_residual(sum_im, row_scale_b, row_u.im);
    end
  end

  // ==========================================================================
  // Final v, written and forwarded in the same cycle
  // ==========================================================================
  assign v_valid    = valid_s6;
  assign v_ctx      = ctx_s6;
  assign v_slot     = slot_s6;
  assign v_line     = line_s6;
  assign v_value.re = row_wrap(w_re_s6, saturate_s6, sign_re_s6);
  assign v_value.im = row_wrap(w_im_s6, saturate_s6, sign_im_s6);

endmodule
