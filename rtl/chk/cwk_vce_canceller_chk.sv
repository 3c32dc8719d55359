// ============================================================================
// cwk_vce_canceller_chk.sv : canceller schedule and record assertions
// ============================================================================

module cwk_vce_canceller_chk
  import cwk_vce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ports
    input logic                         feq_canc_valid,
    input slot_meta_t                   feq_canc_meta,
    input logic                         canc_store_rd_en,
    input logic       [COEF_ADDR_W-1:0] canc_store_rd_addr,
    input logic                         canc_store_flight_end,
    input logic       [     TONE_W-1:0] canc_store_flight_tone,
    input logic                         ing_canc_tone_admit,
    input logic                         canc_ing_lanes_free,
    input logic                         canc_all_res_valid,
    input result_t                      canc_all_res,
    input logic                         canc_reg_busy,
    input logic       [            2:0] canc_reg_sat_count,

    // result stage
    input logic out_tone_start,
    input logic out_tone_more,
    input logic out_mark_push,
    input logic out_mark_full,
    input logic out_mark_empty
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int WORD_W = LANE_CYCLE_W + 1;
  localparam int AVAIL_W = 4;
  localparam int OWED_W = 4;

  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_BEATS - 1);

  // ==========================================================================
  // Shadow of the open tone
  // ==========================================================================
  logic               slot_beat;
  logic               slot_first;
  logic               slot_abort;
  logic               slot_sym_end;
  logic               open_q;
  logic [ TONE_W-1:0] tone_q;
  logic [ WORD_W-1:0] word_q;
  logic [AVAIL_W-1:0] avail_q;
  logic               expect_q;
  logic               open_now;
  logic [ TONE_W-1:0] tone_now;
  logic [ WORD_W-1:0] word_now;
  logic [AVAIL_W-1:0] avail_now;
  logic [ WORD_W-1:0] words_ready;
  logic [ TONE_W-1:0] rd_tone;
  logic [ WORD_W-1:0] rd_word;
  logic               last_read;

  assign slot_beat    = feq_canc_valid && feq_canc_meta.has_beat;
  assign slot_first   = slot_beat && ((NUM_BEATS == 1) || (feq_canc_meta.group == '0));
  assign slot_abort   = feq_canc_valid && feq_canc_meta.abort;
  assign slot_sym_end = feq_canc_valid && feq_canc_meta.sym_end;

  assign open_now     = open_q || slot_first;
  assign tone_now     = slot_first ? feq_canc_meta.tone : tone_q;
  assign word_now     = slot_first ? '0 : word_q;
  assign avail_now    = slot_first ? AVAIL_W'(1) : avail_q + AVAIL_W'(slot_beat);
  assign words_ready  = WORD_W'(32'(avail_now) * PAIRS_PER_BEAT);

  assign rd_tone      = canc_store_rd_addr[COEF_STRIDE_LOG2+:TONE_W];
  assign rd_word      = WORD_W'(canc_store_rd_addr[COEF_STRIDE_LOG2-1:0]);
  assign last_read    = canc_store_rd_en && (word_now == WORD_W'(COEF_WORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      tone_q   <= '0;
      word_q   <= '0;
      avail_q  <= '0;
      expect_q <= 1'b0;
    end else begin
      open_q   <= open_now && !canc_store_flight_end;
      tone_q   <= tone_now;
      word_q   <= word_now + WORD_W'(canc_store_rd_en);
      avail_q  <= avail_now;
      expect_q <= open_now && !canc_store_flight_end && (avail_now != AVAIL_W'(NUM_BEATS));
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================
  a_first_beat_idle :
  assert property (slot_first |-> !open_q);

  a_first_beat_after_free :
  assert property (canc_store_flight_end && canc_store_rd_en |=> !slot_first);

  a_beat_in_order :
  assert property (
    slot_beat && !slot_first |-> open_q && (32'(feq_canc_meta.group) == 32'(avail_q)));

  a_abort_open_tone :
  assert property (slot_abort |-> expect_q && !slot_beat);

  a_sym_end_after_tone :
  assert property (
    slot_sym_end |-> (slot_beat && (feq_canc_meta.group == LAST_GROUP)) || (!slot_beat && !expect_q)
                     || slot_abort);

  a_lanes_free_closed :
  assert property (canc_ing_lanes_free |-> !expect_q);

  // free lanes stay free until a tone is admitted
  a_lanes_free_held :
  assert property (canc_ing_lanes_free && !ing_canc_tone_admit |=> canc_ing_lanes_free);

  a_admit_when_free :
  assert property (ing_canc_tone_admit |-> canc_ing_lanes_free);

  // ==========================================================================
  // Coefficient reads
  // ==========================================================================
  a_read_known :
  assert property (!$isunknown(canc_store_rd_en) && !$isunknown(canc_store_flight_end));

  a_read_open_tone :
  assert property (
    canc_store_rd_en |-> open_now && !slot_abort && (rd_tone == tone_now) && (rd_word == word_now));

  a_read_beat_arrived :
  assert property (canc_store_rd_en |-> word_now < words_ready);

  a_read_no_gap :
  assert property (open_now && !slot_abort && (word_now < words_ready) |-> canc_store_rd_en);

  a_last_read_ends_flight :
  assert property (last_read |-> canc_store_flight_end && (canc_store_flight_tone == tone_now));

  a_flight_end_cause :
  assert property (
    canc_store_flight_end |-> open_q && (canc_store_flight_tone == tone_q)
                              && (last_read || slot_abort));

  a_free_cycle :
  assert property (canc_store_flight_end |=> !canc_store_rd_en);

  // reads issued before a reset never reach the lanes
  logic [RAM_RD_LAT:0] read_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hist_q <= '0;
    end else begin
      read_hist_q <= {read_hist_q[RAM_RD_LAT-1:0], canc_store_rd_en};
    end
  end

  a_busy_follows_read :
  assert property (canc_reg_busy == read_hist_q[RAM_RD_LAT]);

  // ==========================================================================
  // Result records
  // ==========================================================================
  logic [OWED_W-1:0] tones_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tones_owed_q <= '0;
    end else begin
      tones_owed_q <= tones_owed_q + OWED_W'(last_read)
                    - OWED_W'(canc_all_res_valid && canc_all_res.has_beat && (canc_all_res.group == '0));
    end
  end

  a_res_kind :
  assert property (canc_all_res_valid |-> $onehot(
      {canc_all_res.has_beat, canc_all_res.aborted, canc_all_res.sym_end}
  ));

  a_res_tone_owed :
  assert property (
    canc_all_res_valid && canc_all_res.has_beat && (canc_all_res.group == '0) |-> tones_owed_q != '0);

  a_res_last :
  assert property (
    canc_all_res_valid && canc_all_res.has_beat |-> canc_all_res.last == (canc_all_res.group == LAST_GROUP));

  a_res_groups_run :
  assert property (
    canc_all_res_valid && canc_all_res.has_beat && !canc_all_res.last
    |=> canc_all_res_valid && canc_all_res.has_beat
        && (canc_all_res.group == $past(
      canc_all_res.group
  ) + GROUP_W'(1)) && (canc_all_res.tone == $past(
      canc_all_res.tone
  )));

  a_res_groups_start :
  assert property (
    canc_all_res_valid && canc_all_res.has_beat && (canc_all_res.group != '0)
    |-> $past(
      canc_all_res_valid && canc_all_res.has_beat && !canc_all_res.last
  ));

  a_sat_count :
  assert property (
    (canc_reg_sat_count <= 3'd4)
    && ((canc_all_res_valid && canc_all_res.has_beat) || (canc_reg_sat_count == '0)));

  // ==========================================================================
  // Result stage ordering
  // ==========================================================================
  a_mark_room :
  assert property (out_mark_push |-> !out_mark_full);

  a_tone_after_marks :
  assert property (out_tone_start |-> out_mark_empty && !out_tone_more);

endmodule

bind cwk_vce_canceller cwk_vce_canceller_chk u_canceller_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .feq_canc_valid        (feq_canc_valid),
    .feq_canc_meta         (feq_canc_meta),
    .canc_store_rd_en      (canc_store_rd_en),
    .canc_store_rd_addr    (canc_store_rd_addr),
    .canc_store_flight_end (canc_store_flight_end),
    .canc_store_flight_tone(canc_store_flight_tone),
    .ing_canc_tone_admit   (ing_canc_tone_admit),
    .canc_ing_lanes_free   (canc_ing_lanes_free),
    .canc_all_res_valid    (canc_all_res_valid),
    .canc_all_res          (canc_all_res),
    .canc_reg_busy         (canc_reg_busy),
    .canc_reg_sat_count    (canc_reg_sat_count),
    .out_tone_start        (u_out.tone_start),
    .out_tone_more         (u_out.tone_more_q),
    .out_mark_push         (u_out.mark_push),
    .out_mark_full         (u_out.mark_full),
    .out_mark_empty        (u_out.mark_empty)
);
