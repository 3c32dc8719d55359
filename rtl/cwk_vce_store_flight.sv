// ============================================================================
// cwk_vce_store_flight.sv : in-flight tone set and commit lock
// ============================================================================

module cwk_vce_store_flight
  import cwk_vce_pkg::*;
#(
  parameter int FLIGHT_SLOTS = 3
) (
  input logic clk,
  input logic rst_n,

  // flight entry and exit
  input logic              ing_store_flight_start,
  input logic [TONE_W-1:0] ing_store_flight_tone,
  input logic              canc_store_flight_end,
  input logic [TONE_W-1:0] canc_store_flight_tone,

  // commit handshake
  input  logic              upd_store_commit_req,
  input  logic [TONE_W-1:0] upd_store_commit_tone,
  input  logic              ing_store_commit_hold,
  output logic              store_upd_commit_gnt,

  // lock state
  output logic                                flight_all_commit_pending,
  output logic [      TONE_W-1:0]             flight_all_commit_tone,
  output logic                                flight_all_commit_burst,
  output logic                                flight_all_commit_last,
  output logic [FLIGHT_SLOTS-1:0]             flight_all_valid,
  output logic [FLIGHT_SLOTS-1:0][TONE_W-1:0] flight_all_tone
);

  // ==========================================================================
  // In-flight table
  // ==========================================================================
  logic [FLIGHT_SLOTS-1:0]             valid_q;
  logic [FLIGHT_SLOTS-1:0][TONE_W-1:0] tone_q;
  logic [FLIGHT_SLOTS-1:0]             end_hit;
  logic [FLIGHT_SLOTS-1:0]             end_clear;
  logic [FLIGHT_SLOTS-1:0]             kept;
  logic [FLIGHT_SLOTS-1:0]             start_set;
  logic [FLIGHT_SLOTS-1:0]             pending_hit;

  // first matching slot leaves
  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int slot = 0; slot < FLIGHT_SLOTS; slot++) begin
      end_hit[slot]   = valid_q[slot] && (tone_q[slot] == canc_store_flight_tone);
      end_clear[slot] = canc_store_flight_end && end_hit[slot] && !taken;
      taken           = taken || end_hit[slot];
    end
  end

  assign kept = valid_q & ~end_clear;

  // first free slot after the exit takes the start
  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int slot = 0; slot < FLIGHT_SLOTS; slot++) begin
      start_set[slot] = ing_store_flight_start && !kept[slot] && !taken;
      taken           = taken || !kept[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= kept | start_set;
    end
  end

  for (genvar slot = 0; slot < FLIGHT_SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tone_q[slot] <= '0;
      end else if (start_set[slot]) begin
        tone_q[slot] <= ing_store_flight_tone;
      end
    end

    assign pending_hit[slot] = valid_q[slot] && (tone_q[slot] == flight_all_commit_tone);
  end

  assign flight_all_valid = valid_q;
  assign flight_all_tone  = tone_q;

  // ==========================================================================
  // Commit lock
  // ==========================================================================
  logic                    pending_q;
  logic [      TONE_W-1:0] pending_tone_q;
  logic                    burst_q;
  logic [LANE_CYCLE_W-1:0] burst_word_q;
  logic                    pending_load;
  logic                    pending_in_flight;
  logic                    burst_last;

  // The grant counts a flight start of the pending tone in its own cycle, so
  // a first beat that races the request is let through and the commit waits.
  assign pending_in_flight = (|pending_hit)
                          || (ing_store_flight_start && (ing_store_flight_tone == pending_tone_q));
  assign store_upd_commit_gnt = pending_q && !burst_q && !pending_in_flight;

  // A request waits while the ingress holds a first beat of its tone that
  // was accepted before the commit could hold it at the port.
  assign pending_load = upd_store_commit_req && !pending_q && !ing_store_commit_hold;
  assign burst_last = burst_q && (burst_word_q == LANE_CYCLE_W'(COEF_WORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (pending_load || burst_last) begin
      pending_q <= pending_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_tone_q <= '0;
    end else if (pending_load) begin
      pending_tone_q <= upd_store_commit_tone;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q <= 1'b0;
    end else if (store_upd_commit_gnt || burst_last) begin
      burst_q <= store_upd_commit_gnt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_word_q <= '0;
    end else if (store_upd_commit_gnt || burst_q) begin
      burst_word_q <= store_upd_commit_gnt ? '0 : burst_word_q + 1'b1;
    end
  end

  assign flight_all_commit_pending = pending_q;
  assign flight_all_commit_tone    = pending_tone_q;
  assign flight_all_commit_burst   = burst_q;
  assign flight_all_commit_last    = burst_last;

endmodule
