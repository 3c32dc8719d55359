// ============================================================================
// cwk_vce_upd_commit_env.sv : commit unit under its pass-start contract
// ============================================================================

// Results reach the commit unit only after the pass that produced them has
// started, so a result before the first start after reset is masked here.
// The contract tasks of row22.sby prove that order on the whole block.
module cwk_vce_upd_commit_env
  import cwk_vce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // pass control
    input logic                  ctl_cmt_start,
    input logic [TONE_CNT_W-1:0] ctl_cmt_tone_count,

    // results
    input logic                          lms_cmt_valid,
    input logic                          lms_cmt_slot,
    input logic       [LANE_CYCLE_W-1:0] lms_cmt_word_index,
    input logic                          lms_cmt_last,
    input coef_word_t                    lms_cmt_word,

    // commit handshake and burst
    output logic                   upd_store_commit_req,
    output logic [     TONE_W-1:0] upd_store_commit_tone,
    input  logic                   store_upd_commit_gnt,
    output logic                   upd_store_coef_wr_en,
    output logic [COEF_ADDR_W-1:0] upd_store_coef_wr_addr,
    output logic [     DATA_W-1:0] upd_store_coef_wr_data,

    // progress
    output logic [TONE_CNT_W-1:0] upd_store_commit_below,
    output logic [TONE_CNT_W-1:0] cmt_seq_granted,
    output logic                  cmt_ctl_pass_end
);

  // ==========================================================================
  // Pass started since reset
  // ==========================================================================
  logic started_q;
  logic result_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (ctl_cmt_start) begin
      started_q <= 1'b1;
    end
  end

  assign result_valid = lms_cmt_valid && (started_q || ctl_cmt_start);

  cwk_vce_upd_commit u_commit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_cmt_start         (ctl_cmt_start),
      .ctl_cmt_tone_count    (ctl_cmt_tone_count),
      .lms_cmt_valid         (result_valid),
      .lms_cmt_slot          (lms_cmt_slot),
      .lms_cmt_word_index    (lms_cmt_word_index),
      .lms_cmt_last          (lms_cmt_last),
      .lms_cmt_word          (lms_cmt_word),
      .upd_store_commit_req  (upd_store_commit_req),
      .upd_store_commit_tone (upd_store_commit_tone),
      .store_upd_commit_gnt  (store_upd_commit_gnt),
      .upd_store_coef_wr_en  (upd_store_coef_wr_en),
      .upd_store_coef_wr_addr(upd_store_coef_wr_addr),
      .upd_store_coef_wr_data(upd_store_coef_wr_data),
      .upd_store_commit_below(upd_store_commit_below),
      .cmt_seq_granted       (cmt_seq_granted),
      .cmt_ctl_pass_end      (cmt_ctl_pass_end)
  );

endmodule
