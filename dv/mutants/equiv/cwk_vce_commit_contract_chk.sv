// ============================================================================
// cwk_vce_commit_contract_chk.sv : no update result before a pass start
// ============================================================================

module cwk_vce_commit_contract_chk (
    input logic clk,
    input logic rst_n,
    input logic pass_start,
    input logic lms_cmt_valid
);

  // Formal only: the initial value marks the first cycle, which is taken in
  // reset
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic started_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (pass_start) begin
      started_q <= 1'b1;
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assert (started_q || pass_start || !lms_cmt_valid);
    end
  end

endmodule

bind cwk_vce_updater cwk_vce_commit_contract_chk u_commit_contract_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pass_start   (pass_start),
    .lms_cmt_valid(lms_cmt_valid)
);
