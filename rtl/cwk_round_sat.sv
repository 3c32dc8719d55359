// ============================================================================
// cwk_round_sat.sv : convergent rounding, offset add and saturation
// ============================================================================

module cwk_round_sat #(
    parameter int IN_W    = 40,
    parameter int SHIFT_W = 5,
    parameter int ADD_W   = 17,
    parameter int OUT_W   = 16
) (
    input  logic signed [   IN_W-1:0] value,
    input  logic        [SHIFT_W-1:0] shift,
    input  logic signed [  ADD_W-1:0] addend,
    output logic signed [  OUT_W-1:0] result,
    output logic                      saturated
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int EXT_W = IN_W + 1;
  localparam int SUM_W = ((IN_W > ADD_W) ? IN_W : ADD_W) + 2;
  localparam int MAX_SHIFT = (1 << SHIFT_W) - 1;

  // --------------------------------------------------------------------------
  // Shift amount
  // --------------------------------------------------------------------------
  // Shifts of IN_W and more all round to zero, so larger amounts are clamped
  // to IN_W to keep the masks inside the extended width.
  logic [SHIFT_W-1:0] shift_amount;

  if (MAX_SHIFT > IN_W) begin : g_clamp
    assign shift_amount = (shift > SHIFT_W'(IN_W)) ? SHIFT_W'(IN_W) : shift;
  end else begin : g_no_clamp
    assign shift_amount = shift;
  end

  // --------------------------------------------------------------------------
  // Quotient, half and sticky bits
  // --------------------------------------------------------------------------
  logic signed [EXT_W-1:0] value_ext;
  logic signed [EXT_W-1:0] quotient;
  logic        [EXT_W-1:0] half_mask;
  logic        [EXT_W-1:0] sticky_mask;
  logic                    half_bit;
  logic                    sticky_bit;
  logic                    round_up;

  assign value_ext   = EXT_W'(value);
  assign quotient    = value_ext >>> shift_amount;
  assign half_mask   = (EXT_W'(1) << shift_amount) >> 1;
  assign sticky_mask = half_mask - EXT_W'(1);
  assign half_bit    = |(value_ext & half_mask);
  assign sticky_bit  = |(value_ext & sticky_mask);

  // Ties go to the even quotient. With a zero shift the half mask is empty.
  assign round_up    = half_bit & (sticky_bit | quotient[0]);

  // --------------------------------------------------------------------------
  // Offset add with the rounding carry
  // --------------------------------------------------------------------------
  logic signed [SUM_W-1:0] sum;

  assign sum = SUM_W'(quotient) + SUM_W'(addend) + SUM_W'({1'b0, round_up});

  // --------------------------------------------------------------------------
  // Saturation
  // --------------------------------------------------------------------------
  if (SUM_W > OUT_W) begin : g_sat
    localparam logic signed [SUM_W-1:0] OUT_MAX = (SUM_W'(1) << (OUT_W - 1)) - SUM_W'(1);
    localparam logic signed [SUM_W-1:0] OUT_MIN = -(SUM_W'(1) << (OUT_W - 1));

    logic over_max;
    logic under_min;

    assign over_max  = sum > OUT_MAX;
    assign under_min = sum < OUT_MIN;
    assign saturated = over_max | under_min;

    always_comb begin
      if (over_max) begin
        result = OUT_MAX[OUT_W-1:0];
      end else if (under_min) begin
        result = OUT_MIN[OUT_W-1:0];
      end else begin
        result = sum[OUT_W-1:0];
      end
    end
  end else begin : g_no_sat
    assign saturated = 1'b0;
    assign result    = OUT_W'(sum);
  end

endmodule
