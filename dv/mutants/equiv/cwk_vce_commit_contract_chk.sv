// ============================================================================
// cwk_vce_commit_contract_chk.sv : no update result before a pass start
// ============================================================================

module cwk_vce_commit_contract_chk (
    input logic clk,
    input logic rst_n,
    input logic ctl_cmt_start,
    input logic lms_cmt_valid
);

  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (ctl_cmt_start) begin
      started_q <= 1'b1;
    end
  end

  // the input mask of cwk_vce_upd_commit_env, as a property of the block
  always_comb begin
    assert (started_q || ctl_cmt_start || !lms_cmt_valid);
  end

endmodule

bind cwk_vce_upd_commit cwk_vce_commit_contract_chk u_commit_contract_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctl_cmt_start(ctl_cmt_start),
    .lms_cmt_valid(lms_cmt_valid)
);
