// ============================================================================
// cwk_vce_feq_chk.sv : equalizer latency assertions
// ============================================================================

// Checkers read single fields of the shared records
/* verilator lint_off UNUSEDSIGNAL */

module cwk_vce_feq_chk
  import cwk_vce_pkg::*;
#(
    localparam int FEQ_LAT = CANC_LEAD - RAM_RD_LAT
) (
    input logic       clk,
    input logic       rst_n,
    input logic       ing_feq_valid,
    input slot_meta_t ing_feq_meta,
    input logic       feq_canc_valid,
    input slot_meta_t feq_canc_meta
);

  // Flops that start random and find the reset already low see no edge, so
  // they clear only at the first clock edge. Reset checks start after it.
  logic clock_seen;

  initial clock_seen = 1'b0;

  always @(posedge clk) clock_seen <= 1'b1;

  // --------------------------------------------------------------------------
  // Fixed latency
  // --------------------------------------------------------------------------
  logic       slot_line_q[FEQ_LAT];
  slot_meta_t meta_line_q[FEQ_LAT];
  logic       slot_due;
  slot_meta_t meta_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < FEQ_LAT; stage++) begin
        slot_line_q[stage] <= 1'b0;
      end
    end else begin
      slot_line_q[0] <= ing_feq_valid;
      meta_line_q[0] <= ing_feq_meta;
      for (int stage = 1; stage < FEQ_LAT; stage++) begin
        slot_line_q[stage] <= slot_line_q[stage-1];
        meta_line_q[stage] <= meta_line_q[stage-1];
      end
    end
  end

  assign slot_due = slot_line_q[FEQ_LAT-1];
  assign meta_due = meta_line_q[FEQ_LAT-1];

  a_slot_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_due |-> feq_canc_valid && (feq_canc_meta == meta_due))
  else $error("slot left the equalizer at the wrong cycle or changed");

  a_slot_origin :
  assert property (@(posedge clk) disable iff (!rst_n) feq_canc_valid |-> slot_due)
  else $error("equalizer emitted a slot it was not given");

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n && clock_seen |-> !feq_canc_valid)
  else $error("equalizer slot valid in reset");

endmodule

bind cwk_vce_feq cwk_vce_feq_chk u_feq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ing_feq_valid (ing_feq_valid),
    .ing_feq_meta  (ing_feq_meta),
    .feq_canc_valid(feq_canc_valid),
    .feq_canc_meta (feq_canc_meta)
);

/* verilator lint_on UNUSEDSIGNAL */
