// ============================================================================
// cwk_vce_ef_pilot.sv : pilot PRBS and Walsh signs
// ============================================================================

module cwk_vce_ef_pilot
  import cwk_vce_pkg::*;
#(
  localparam int SEED_W  = 23,
  localparam int WALSH_W = 4
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic [   SEED_W-1:0] cfg_pilot_seed,
  input  logic                 beat_valid,
  input  logic                 beat_last,
  input  logic [   TONE_W-1:0] beat_tone,
  input  logic [  GROUP_W-1:0] beat_group,
  input  logic [  WALSH_W-1:0] walsh_index,
  output logic                 q_re_negative,
  output logic                 q_im_negative,
  output logic [NUM_LANES-1:0] walsh_negative_lane
);

  // --------------------------------------------------------------------------
  // PRBS x^23 + x^18 + 1, two steps per tone
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int TAP_HIGH = 22;
  localparam int TAP_LOW  = 17;
  // verilog_format: on

  logic [SEED_W-1:0] prbs_q;
  logic [SEED_W-1:0] prbs_tone;
  logic [SEED_W-1:0] prbs_next;

  // Tone 0 takes the seed straight from the register, so a seed written
  // between symbols is used without a load cycle.
  assign prbs_tone     = (beat_tone == '0) ? cfg_pilot_seed : prbs_q;

  assign q_re_negative = prbs_tone[TAP_HIGH] ^ prbs_tone[TAP_LOW];
  assign q_im_negative = prbs_tone[TAP_HIGH-1] ^ prbs_tone[TAP_LOW-1];
  assign prbs_next     = {prbs_tone[SEED_W-3:0], q_re_negative, q_im_negative};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_q <= '0;
    end else if (beat_valid && beat_last) begin
      prbs_q <= prbs_next;
    end
  end

  // --------------------------------------------------------------------------
  // Walsh signs of the beat's lines
  // --------------------------------------------------------------------------
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    logic [WALSH_W-1:0] line;

    assign line                   = {beat_group, 2'(k)};
    assign walsh_negative_lane[k] = walsh_negative(line, walsh_index);
  end

endmodule
