// ============================================================================
// cwk_pcd_coef_store_flight.sv : in-flight tones by slot
// ============================================================================

module cwk_pcd_coef_store_flight
  import cwk_pcd_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // entry at admission, exit at the last feedforward read or the abort
  // only the slot and tone fields of the records are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                     ing_all_start_valid,
  input tone_start_t              ing_all_start,
  input logic                     ing_all_abort_valid,
  input tone_abort_t              ing_all_abort,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                     ff_store_flight_end,
  input logic        [SLOT_W-1:0] ff_store_flight_slot,

  // in-flight set
  output logic [TONE_SLOTS-1:0]             flight_valid,
  output logic [TONE_SLOTS-1:0][TONE_W-1:0] flight_tone
);

  // ==========================================================================
  // Slots
  // ==========================================================================
  // A slot is started again only after its tone has left, so a start wins
  // over an exit of the same slot in the same cycle.
  logic [TONE_SLOTS-1:0]             valid_q;
  logic [TONE_SLOTS-1:0][TONE_W-1:0] tone_q;

  for (genvar slot = 0; slot < TONE_SLOTS; slot++) begin : g_slot
    logic slot_start;
    logic slot_exit;

    assign slot_start = ing_all_start_valid && ing_all_start.slot == SLOT_W'(slot);
    assign slot_exit  = (ff_store_flight_end && ff_store_flight_slot == SLOT_W'(slot))
                     || (ing_all_abort_valid && ing_all_abort.slot == SLOT_W'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[slot] <= 1'b0;
      end else if (slot_start || slot_exit) begin
        valid_q[slot] <= slot_start;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tone_q[slot] <= '0;
      end else if (slot_start) begin
        tone_q[slot] <= ing_all_start.tone;
      end
    end
  end

  assign flight_valid = valid_q;
  assign flight_tone  = tone_q;

endmodule
