// ============================================================================
// cwk_vce_upd_word_pos.sv : position of the updater's stage-0 word
// ============================================================================

module cwk_vce_upd_word_pos
  import cwk_vce_pkg::*;
#(
    parameter int SWEEPS  = 1,
    parameter int CYCLE_W = (PAIRS_PER_BEAT > 1) ? $clog2(PAIRS_PER_BEAT) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic         start,
    input logic         advance,
    input scale_table_t scales,

    output logic                      slot,
    output logic   [LANE_CYCLE_W-1:0] word,
    output logic                      sweep,
    output logic   [     GROUP_W-1:0] beat,
    output logic   [     CYCLE_W-1:0] cycle,
    output scale_t                    scale
);

  localparam logic [LANE_CYCLE_W-1:0] LAST_WORD = LANE_CYCLE_W'(COEF_WORDS - 1);
  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(PAIRS_PER_BEAT - 1);
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_BEATS - 1);

  // ==========================================================================
  // Counters
  // ==========================================================================
  // The counters name the word in stage 0 and advance on the registered read
  // valid. With two sweeps each tone arrives twice and the tone steps after
  // the second.
  logic [      TONE_W-1:0] tone_q;
  logic [LANE_CYCLE_W-1:0] word_q;
  logic                    sweep_q;
  logic [     GROUP_W-1:0] beat_q;
  logic [     CYCLE_W-1:0] cycle_q;
  logic [      TONE_W-1:0] tone_d;
  logic [LANE_CYCLE_W-1:0] word_d;
  logic                    sweep_d;
  logic [     GROUP_W-1:0] beat_d;
  logic [     CYCLE_W-1:0] cycle_d;
  logic                    tone_last_sweep;

  assign tone_last_sweep = (SWEEPS == 1) || sweep_q;

  always_comb begin
    tone_d  = tone_q;
    word_d  = word_q;
    sweep_d = sweep_q;
    beat_d  = beat_q;
    cycle_d = cycle_q;
    if (start) begin
      tone_d  = '0;
      word_d  = '0;
      sweep_d = 1'b0;
      beat_d  = '0;
      cycle_d = '0;
    end else if (advance) begin
      if (word_q == LAST_WORD) begin
        word_d  = '0;
        sweep_d = (SWEEPS > 1) && !sweep_q;
        tone_d  = tone_last_sweep ? tone_q + TONE_W'(1) : tone_q;
      end else begin
        word_d = word_q + LANE_CYCLE_W'(1);
      end
      if (cycle_q == LAST_CYCLE) begin
        cycle_d = '0;
        beat_d  = (beat_q == LAST_GROUP) ? '0 : beat_q + GROUP_W'(1);
      end else begin
        cycle_d = cycle_q + CYCLE_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_q  <= '0;
      word_q  <= '0;
      sweep_q <= 1'b0;
      beat_q  <= '0;
      cycle_q <= '0;
    end else begin
      tone_q  <= tone_d;
      word_q  <= word_d;
      sweep_q <= sweep_d;
      beat_q  <= beat_d;
      cycle_q <= cycle_d;
    end
  end

  // ==========================================================================
  // Group scale
  // ==========================================================================
  // Looked up from the next position, so it is ready with the word.
  logic [SCALE_GROUP_W-1:0] scale_group;

  if (TONE_W > SCALE_TONES_LOG2) begin : g_scale_group
    assign scale_group = tone_d[TONE_W-1:SCALE_TONES_LOG2];
  end else begin : g_scale_single
    assign scale_group = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale <= '0;
    end else begin
      scale <= scales[scale_group];
    end
  end

  assign slot  = tone_q[0];
  assign word  = word_q;
  assign sweep = sweep_q;
  assign beat  = beat_q;
  assign cycle = cycle_q;

endmodule
