// ============================================================================
// cwk_equiv_reset.sv : reset held in the first cycle of a miter
// ============================================================================

module cwk_equiv_reset (
    input logic clk,
    input logic rst_n
);

  // Formal only: the initial value marks the first cycle
  /* verilator lint_off PROCASSINIT */
  logic first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

endmodule

bind `CWK_EQUIV_TOP cwk_equiv_reset u_equiv_reset (
    .clk  (clk),
    .rst_n(rst_n)
);
