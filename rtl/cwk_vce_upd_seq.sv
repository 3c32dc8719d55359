// ============================================================================
// cwk_vce_upd_seq.sv : update pass read issue
// ============================================================================

module cwk_vce_upd_seq
  import cwk_vce_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // pass control
  input logic                  ctl_seq_start,
  input logic                  ctl_seq_run,
  input logic                  ctl_seq_fold,
  input logic [TONE_CNT_W-1:0] ctl_seq_tone_count,
  input logic [TONE_CNT_W-1:0] cmt_seq_granted,

  // coefficient reads
  output logic                   upd_store_coef_rd_req,
  output logic [COEF_ADDR_W-1:0] upd_store_coef_rd_addr,
  input  logic                   store_upd_coef_rd_gnt,

  // error and tap reads
  output logic                  upd_store_tap_rd_req,
  output logic [TAP_ADDR_W-1:0] upd_store_tap_rd_addr,
  input  logic                  store_upd_tap_rd_gnt,

  // progress
  output logic [TONE_CNT_W-1:0] upd_store_read_below
);

  localparam int COUNT_EXT_W = TONE_CNT_W + 1;

  localparam logic [LANE_CYCLE_W-1:0] LAST_WORD = LANE_CYCLE_W'(COEF_WORDS - 1);
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_BEATS - 1);
  localparam logic LAST_PHASE = FEQ_TRACK_EN;

  // ==========================================================================
  // Issue state
  // ==========================================================================
  // The tone counters count tones whose reads have all been issued. The
  // error reads run up to two tones ahead of the coefficient reads, and these
  // up to two tones ahead of the commit grants, to match the two error slots
  // and the two commit buffer slots.
  //
  // A tone's tap reads run in two phases: its error words, then with FEQ
  // tracking its tap words.
  //
  // A fold pass reads no tap word and sweeps each tone's coefficient words
  // twice, first to capture row and column L, then to compute.
  logic [  TONE_CNT_W-1:0] coef_tone_q;
  logic [LANE_CYCLE_W-1:0] coef_word_q;
  logic                    coef_sweep_q;
  logic [  TONE_CNT_W-1:0] tap_tone_q;
  logic [     GROUP_W-1:0] tap_group_q;
  logic                    tap_phase_q;
  logic [  TONE_CNT_W-1:0] read_below_q;
  logic                    coef_req_q;
  logic                    tap_req_q;

  logic                    coef_fire;
  logic                    tap_fire;
  logic [  TONE_CNT_W-1:0] coef_tone_d;
  logic [LANE_CYCLE_W-1:0] coef_word_d;
  logic                    coef_sweep_d;
  logic [  TONE_CNT_W-1:0] tap_tone_d;
  logic [     GROUP_W-1:0] tap_group_d;
  logic                    tap_phase_d;
  logic                    coef_req_d;
  logic                    tap_req_d;

  assign coef_fire = coef_req_q && store_upd_coef_rd_gnt;
  assign tap_fire  = tap_req_q && store_upd_tap_rd_gnt;

  always_comb begin
    coef_tone_d  = coef_tone_q;
    coef_word_d  = coef_word_q;
    coef_sweep_d = coef_sweep_q;
    if (coef_fire) begin
      if (coef_word_q == LAST_WORD && ctl_seq_fold && !coef_sweep_q) begin
        coef_word_d  = '0;
        coef_sweep_d = 1'b1;
      end else if (coef_word_q == LAST_WORD) begin
        coef_word_d  = '0;
        coef_sweep_d = 1'b0;
        coef_tone_d  = coef_tone_q + TONE_CNT_W'(1);
      end else begin
        coef_word_d = coef_word_q + LANE_CYCLE_W'(1);
      end
    end
  end

  always_comb begin
    tap_tone_d  = tap_tone_q;
    tap_group_d = tap_group_q;
    tap_phase_d = tap_phase_q;
    if (tap_fire) begin
      if (tap_group_q == LAST_GROUP) begin
        tap_group_d = '0;
        if (tap_phase_q == LAST_PHASE) begin
          tap_phase_d = 1'b0;
          tap_tone_d  = tap_tone_q + TONE_CNT_W'(1);
        end else begin
          tap_phase_d = 1'b1;
        end
      end else begin
        tap_group_d = tap_group_q + GROUP_W'(1);
      end
    end
  end

  // The requests are registered and formed for the tone that issues next.
  // Each comparison takes the other counter as it is in this cycle, one
  // cycle older than needed, which can only delay a request.
  //
  // A coefficient read waits until the tone's error reads were all issued,
  // so its errors arrive first, and until the commit of the tone two back
  // was granted, so that burst reads the buffer slot ahead of the new results.
  assign coef_req_d = ctl_seq_run
                   && (coef_tone_d < ctl_seq_tone_count)
                   && (ctl_seq_fold || tap_tone_q > coef_tone_d)
                   && (COUNT_EXT_W'(coef_tone_d) < COUNT_EXT_W'(cmt_seq_granted) + COUNT_EXT_W'(2));

  // An error read waits until the coefficient reads of the tone two back were
  // all issued, so the last use of the error slot precedes the new data.
  assign tap_req_d = ctl_seq_run && !ctl_seq_fold
                  && (tap_tone_d < ctl_seq_tone_count)
                  && (COUNT_EXT_W'(tap_tone_d) < COUNT_EXT_W'(coef_tone_q) + COUNT_EXT_W'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_tone_q  <= '0;
      coef_word_q  <= '0;
      coef_sweep_q <= 1'b0;
      tap_tone_q   <= '0;
      tap_group_q  <= '0;
      tap_phase_q  <= 1'b0;
      read_below_q <= '0;
      coef_req_q   <= 1'b0;
      tap_req_q    <= 1'b0;
    end else if (ctl_seq_start) begin
      coef_tone_q  <= '0;
      coef_word_q  <= '0;
      coef_sweep_q <= 1'b0;
      tap_tone_q   <= '0;
      tap_group_q  <= '0;
      tap_phase_q  <= 1'b0;
      read_below_q <= '0;
      coef_req_q   <= 1'b0;
      tap_req_q    <= 1'b0;
    end else begin
      coef_tone_q  <= coef_tone_d;
      coef_word_q  <= coef_word_d;
      coef_sweep_q <= coef_sweep_d;
      tap_tone_q   <= tap_tone_d;
      tap_group_q  <= tap_group_d;
      tap_phase_q  <= tap_phase_d;
      coef_req_q   <= coef_req_d;
      tap_req_q    <= tap_req_d;
      if (coef_fire && coef_word_q == '0 && !coef_sweep_q) begin
        read_below_q <= coef_tone_q + TONE_CNT_W'(1);
      end
    end
  end

  assign upd_store_coef_rd_req  = coef_req_q;
  assign upd_store_coef_rd_addr = {coef_tone_q[TONE_W-1:0], coef_word_q};
  assign upd_store_tap_rd_req   = tap_req_q;
  assign upd_store_tap_rd_addr  = {!tap_phase_q, tap_tone_q[TONE_W-1:0], tap_group_q};
  assign upd_store_read_below   = read_below_q;

endmodule
