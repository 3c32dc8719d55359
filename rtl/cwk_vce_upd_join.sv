// ============================================================================
// cwk_vce_upd_join.sv : joining estimator row records and pass flags
// ============================================================================

module cwk_vce_upd_join
  import cwk_vce_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // pass control
  input logic ctl_join_capture,
  input logic ctl_join_busy,
  input logic ctl_join_setup,

  // verdict of the pass
  input line_set_t             ctl_join_accepted,
  input line_set_t             ctl_join_effective,
  input line_set_t             ctl_join_joining,
  input line_set_t             ctl_join_batch,
  input logic      [      3:0] ctl_join_walsh,
  input logic                  ctl_join_malformed,
  input logic                  ctl_join_live,
  input logic [TONE_CNT_W-1:0] ctl_join_tone_count,

  // zero fill of the coefficient store
  input logic store_upd_fill_busy,

  // batch start from the line controller
  input logic lc_upd_batch_start,

  // per-row flags of the pass
  output line_set_t join_lms_contrib,
  output line_set_t join_lms_final,
  output line_set_t join_lms_empty,
  output line_set_t join_lms_zero,
  output logic      join_ctl_batch_done
);

  localparam int WALSH_LEN = 16;
  localparam line_set_t LINE_MASK = line_set_t'((1 << NUM_LINES) - 1);

  // three Walsh periods of record-updating passes
  localparam int PASS_LIMIT = 48;
  localparam int PASS_CNT_W = $clog2(PASS_LIMIT + 1);

  typedef logic [WALSH_LEN-1:0] record_t;

  // ==========================================================================
  // Row records
  // ==========================================================================
  // A record holds the Walsh indices its row has summed in this batch.
  record_t   [MAX_LINES-1:0] record_q;
  record_t   [MAX_LINES-1:0] record_base;
  record_t   [MAX_LINES-1:0] record_after;
  record_t                   walsh_bit;
  line_set_t                 member;
  line_set_t                 batch_rows;
  logic                      all_present;
  logic                      adding;
  logic                      restart;
  line_set_t                 contrib;
  line_set_t                 full_after;
  line_set_t                 empty_now;

  assign walsh_bit   = record_t'(1) << ctl_join_walsh;
  assign member      = (ctl_join_effective | ctl_join_joining) & LINE_MASK;

  // A JOINING line left out of the sync symbol's sets still needs its record
  assign batch_rows  = member | (ctl_join_batch & LINE_MASK);

  // A symbol whose line-valid mask leaves out a JOINING line adds to no
  // record, so that no row sums a Walsh index without that line's column.
  assign all_present = (ctl_join_batch & ~ctl_join_joining & LINE_MASK) == '0;
  assign adding      = ctl_join_live && !ctl_join_malformed && all_present;

  // Restart of the estimates
  // A pass that adds to the records takes them as empty when the batch's last
  // adding pass covered another tone count, or when a zero fill has run since
  // that pass started, because the tones outside one of the two passes, or
  // the tones filled, no longer hold the sums of the recorded indices.
  logic [TONE_CNT_W-1:0] last_tones_q;
  logic                  have_last_q;
  logic                  fill_seen_q;

  assign restart     = adding && have_last_q &&
                       (ctl_join_tone_count != last_tones_q || fill_seen_q);
  assign record_base = restart ? '0 : record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tones_q <= '0;
      have_last_q  <= 1'b0;
      fill_seen_q  <= 1'b0;
    end else if (lc_upd_batch_start) begin
      have_last_q <= 1'b0;
      fill_seen_q <= 1'b0;
    end else if (ctl_join_setup && adding) begin
      last_tones_q <= ctl_join_tone_count;
      have_last_q  <= 1'b1;
      fill_seen_q  <= store_upd_fill_busy;
    end else if (store_upd_fill_busy) begin
      fill_seen_q <= 1'b1;
    end
  end

  always_comb begin
    for (int row = 0; row < MAX_LINES; row++) begin
      contrib[row]      = all_present && ctl_join_accepted[row] && member[row] &&
                          !record_base[row][ctl_join_walsh];
      record_after[row] = record_base[row] | (contrib[row] ? walsh_bit : '0);
      full_after[row]   = &record_after[row];
      empty_now[row]    = record_base[row] == '0;
    end
  end

  // The pass's own indices are entered at its setup, so a batch that starts
  // during the pass finds every record empty. A pass whose batch has no line
  // left leaves the records alone, because a new batch may already have
  // cleared them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (lc_upd_batch_start) begin
      record_q <= '0;
    end else if (ctl_join_setup && ctl_join_live) begin
      record_q <= record_after;
    end
  end

  // ==========================================================================
  // Batch pass count
  // ==========================================================================
  // Only the passes that can update the records are counted. A batch start
  // clears the count with the records, also in the cycle of a setup, and the
  // count holds at the limit so that only the 48th such pass completes.
  logic [PASS_CNT_W-1:0] pass_count_q;
  logic                  counted;
  logic                  last_pass;

  assign counted   = ctl_join_live && !ctl_join_malformed;
  assign last_pass = pass_count_q == PASS_CNT_W'(PASS_LIMIT - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_count_q <= '0;
    end else if (lc_upd_batch_start) begin
      pass_count_q <= '0;
    end else if (ctl_join_setup && counted && pass_count_q != PASS_CNT_W'(PASS_LIMIT)) begin
      pass_count_q <= pass_count_q + PASS_CNT_W'(1);
    end
  end

  // ==========================================================================
  // Pass flags
  // ==========================================================================
  // Row flags are registered in the setup cycle, the batch completion and the
  // rows to zero one cycle later, well before the first word arrives. A
  // completing pass zeroes the joining entries of every row whose record is
  // not complete, whether or not the row took part in the batch, because its
  // slots may hold a partial sum or a word from before the batch.
  line_set_t contrib_q;
  line_set_t final_q;
  line_set_t empty_q;
  line_set_t member_done_q;
  line_set_t partial_q;
  logic      limit_q;
  logic      settle_q;
  logic      complete_q;
  line_set_t zero_q;
  logic      stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contrib_q     <= '0;
      final_q       <= '0;
      empty_q       <= '0;
      member_done_q <= '0;
      partial_q     <= '0;
      limit_q       <= 1'b0;
    end else if (ctl_join_setup) begin
      contrib_q     <= contrib;
      final_q       <= contrib & full_after;
      empty_q       <= empty_now;
      member_done_q <= ~batch_rows | full_after;
      partial_q     <= ~full_after & LINE_MASK;
      limit_q       <= counted && last_pass;
    end
  end

  // A malformed symbol's pass only clears, and never completes a batch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q   <= 1'b0;
      complete_q <= 1'b0;
      zero_q     <= '0;
    end else begin
      settle_q <= ctl_join_setup;
      if (ctl_join_setup) begin
        complete_q <= 1'b0;
        zero_q     <= '0;
      end else if (settle_q) begin
        complete_q <= counted && ((&member_done_q) || limit_q);
        zero_q     <= (counted && ((&member_done_q) || limit_q)) ? partial_q : '0;
      end
    end
  end

  // A batch that starts after the sync symbol ended is not the one this pass
  // completes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else if (lc_upd_batch_start && (ctl_join_busy || ctl_join_capture)) begin
      stale_q <= 1'b1;
    end else if (ctl_join_capture) begin
      stale_q <= 1'b0;
    end
  end

  assign join_lms_contrib    = contrib_q;
  assign join_lms_final      = final_q;
  assign join_lms_empty      = empty_q;
  assign join_lms_zero       = zero_q;
  assign join_ctl_batch_done = complete_q && !stale_q;

endmodule
