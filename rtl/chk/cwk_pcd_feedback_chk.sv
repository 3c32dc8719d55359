// ============================================================================
// cwk_pcd_feedback_chk.sv : feedback handshake, order and chain assertions
// ============================================================================

module cwk_pcd_feedback_chk
  import cwk_pcd_pkg::*;
#(
    parameter int CTX_W     = 2,
    parameter int CTX_CNT_W = 2,
    parameter int PF_DEPTH  = 4,
    parameter int PF_CNT_W  = 3
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic                        ing_all_start_valid,
    input logic        [   SLOT_W-1:0] start_slot,
    input line_set_t                   start_effective,
    input logic                        ing_fb_beat_valid,
    input logic        [   SLOT_W-1:0] beat_slot,
    input logic        [   BEAT_W-1:0] beat_index,
    input logic                        ing_all_abort_valid,
    input tone_abort_t                 ing_all_abort,
    input logic                        fb_store_rd_en,
    input logic        [FB_ADDR_W-1:0] fb_store_rd_addr,
    input logic                        store_fb_rd_valid,
    input logic                        fb_ing_ctx_release,
    input logic                        fb_ff_done_valid,
    input tone_done_t                  fb_ff_done,
    input logic                        ff_fb_v_rd_en,
    input logic        [   SLOT_W-1:0] ff_fb_v_rd_slot,
    input logic                        fb_reg_busy,

    // contexts
    input logic [      CTX_W-1:0]                 head_q,
    input logic [  CTX_CNT_W-1:0]                 count_q,
    input logic [      CTX_W-1:0]                 tail,
    input logic [FB_CONTEXTS-1:0]                 ctx_valid,
    input logic [FB_CONTEXTS-1:0]                 ctx_aborted,
    input logic [FB_CONTEXTS-1:0][    SLOT_W-1:0] ctx_slot,
    input logic [FB_CONTEXTS-1:0][BEAT_CNT_W-1:0] ctx_beats,
    input logic                                   beat_hit,
    input logic [      CTX_W-1:0]                 beat_ctx,
    input logic                                   abort_hit,
    input logic [      CTX_W-1:0]                 abort_ctx,
    input logic                                   done_pop,

    // reads and prefetch
    input logic                   rd_issue,
    input logic                   rd_start,
    input logic [      CTX_W-1:0] rd_ctx,
    input logic [FB_CONTEXTS-1:0] rd_pending,
    input logic [   PF_CNT_W-1:0] rd_words_pending[FB_CONTEXTS],
    input logic [   PF_CNT_W-1:0] fifo_count      [FB_CONTEXTS],
    input logic [FB_CONTEXTS-1:0] fifo_push,

    // lanes and rows
    input logic                               issue_valid,
    input logic [      CTX_W-1:0]             issue_ctx,
    input logic                               issue_row0,
    input logic                               issue_first,
    input logic                               issue_last,
    input logic [     LINE_W-1:0]             issue_line,
    input logic [  NUM_LANES-1:0]             issue_lane_en,
    input logic [  NUM_LANES-1:0][LINE_W-1:0] issue_lane_line,
    input logic [FB_CONTEXTS-1:0]             mac_ctx_busy,
    input logic                               row_v_valid,
    input logic [      CTX_W-1:0]             row_v_ctx,
    input logic [     LINE_W-1:0]             row_v_line
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic [CTX_W-1:0] ring_prev(input logic [CTX_W-1:0] ctx);
    return (ctx == '0) ? CTX_W'(FB_CONTEXTS - 1) : ctx - CTX_W'(1);
  endfunction

  // ==========================================================================
  // Lines outside the effective set
  // ==========================================================================
  // A lane word is enabled only when both its own line and the line of its
  // row are effective for the tone, so a line outside the set neither
  // contributes to another row nor receives from one.
  line_set_t [TONE_SLOTS-1:0] slot_effective_q;
  line_set_t                  issue_effective;

  always_ff @(posedge clk) begin
    if (ing_all_start_valid) slot_effective_q[start_slot] <= start_effective;
  end

  assign issue_effective = slot_effective_q[ctx_slot[issue_ctx]];

  a_lane_effective_source :
  assert property (issue_valid |-> (issue_lane_en & ~lane_line_effective(issue_lane_line,
                                                                          issue_effective)) == '0)
  else $error("lane word enabled for a line outside the effective set (lanes %b)", issue_lane_en);

  a_lane_effective_row :
  assert property (issue_valid && !issue_effective[issue_line] |-> issue_lane_en == '0)
  else $error("row of line %0d outside the effective set takes lane terms", issue_line);

  function automatic logic [NUM_LANES-1:0] lane_line_effective(
      input logic [NUM_LANES-1:0][LINE_W-1:0] lines, input line_set_t effective);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_line_effective[lane] = effective[lines[lane]];
    end
  endfunction

  // ==========================================================================
  // Ingress contract
  // ==========================================================================
  logic [SLOT_W-1:0] start_slot_q;
  logic [SLOT_W-1:0] done_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_slot_q <= '0;
      done_slot_q  <= '0;
    end else begin
      if (ing_all_start_valid) begin
        start_slot_q <= start_slot_q + SLOT_W'(1);
      end
      if (fb_ff_done_valid) begin
        done_slot_q <= done_slot_q + SLOT_W'(1);
      end
    end
  end

  a_start_ctx_free :
  assert property (ing_all_start_valid |-> count_q < CTX_CNT_W'(FB_CONTEXTS))
  else $error("tone started with every feedback context taken");

  a_start_with_beat0 :
  assert property (ing_all_start_valid |-> ing_fb_beat_valid && (beat_index == '0)
                   && (beat_slot == start_slot))
  else $error("tone start without its first beat");

  a_start_slot_order :
  assert property (ing_all_start_valid |-> start_slot == start_slot_q)
  else $error("tone start on slot %0d, expected %0d", start_slot, start_slot_q);

  a_start_not_abort :
  assert property (!(ing_all_start_valid && ing_all_abort_valid))
  else $error("tone start and abort in one cycle");

  a_beat_has_ctx :
  assert property (ing_fb_beat_valid |-> beat_hit)
  else $error("beat for slot %0d matches no live context", beat_slot);

  a_beat_in_order :
  assert property (ing_fb_beat_valid && !ing_all_start_valid
                   |-> BEAT_CNT_W'(beat_index) == ctx_beats[beat_ctx])
  else $error("beat %0d out of order", beat_index);

  a_beat_youngest :
  assert property (ing_fb_beat_valid && !ing_all_start_valid |-> beat_ctx == ring_prev(tail))
  else $error("beat for a context other than the youngest");

  a_abort_youngest :
  assert property (ing_all_abort_valid |-> abort_hit && (abort_ctx == ring_prev(tail)))
  else $error("abort for slot %0d does not name the youngest live context", ing_all_abort.slot);

  a_abort_beats :
  assert property (ing_all_abort_valid |-> (ing_all_abort.beats != '0)
                   && (ing_all_abort.beats == ctx_beats[abort_ctx]))
  else $error("abort beat count %0d disagrees with the beats received", ing_all_abort.beats);

  // ==========================================================================
  // Feedback RAM reads
  // ==========================================================================
  a_rd_port :
  assert property (fb_store_rd_en == (rd_issue || rd_start));

  a_rd_start :
  assert property (rd_start |-> ing_all_start_valid && !rd_issue)
  else $error("header read of a starting tone without its start");

  a_rd_live_ctx :
  assert property (rd_issue |-> ctx_valid[rd_ctx] && !ctx_aborted[rd_ctx])
  else $error("read issued for a free or aborted context");

  a_rd_addr_known :
  assert property (fb_store_rd_en |-> !$isunknown(fb_store_rd_addr));

  a_rd_return_latency :
  assert property (fb_store_rd_en |-> ##RAM_RD_LAT store_fb_rd_valid)
  else $error("feedback RAM read not returned after RAM_RD_LAT cycles");

  a_rd_return_requested :
  assert property (store_fb_rd_valid |-> $past(fb_store_rd_en, RAM_RD_LAT))
  else $error("feedback RAM data without a read");

  for (genvar ctx = 0; ctx < FB_CONTEXTS; ctx++) begin : g_ctx_reads
    a_prefetch_credit :
    assert property (fifo_count[ctx] + rd_words_pending[ctx] <= PF_CNT_W'(PF_DEPTH))
    else $error("context %0d has more words requested than prefetch room", ctx);

    a_rd_pending_live :
    assert property (rd_pending[ctx] |-> ctx_valid[ctx])
    else $error("read outstanding for freed context %0d", ctx);

    a_push_live :
    assert property (fifo_push[ctx] |-> ctx_valid[ctx] && !ctx_aborted[ctx])
    else $error("word pushed for a free or aborted context %0d", ctx);
  end

  // ==========================================================================
  // Lanes and the row chain
  // ==========================================================================
  // Shadow of the final v of every context, in line coordinates
  logic [FB_CONTEXTS-1:0][MAX_LINES-1:0] final_q;
  logic [FB_CONTEXTS-1:0]                row0_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_q     <= '0;
      row0_done_q <= '0;
    end else begin
      for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
        if (ing_all_start_valid && (tail == CTX_W'(ctx))) begin
          final_q[ctx]     <= '0;
          row0_done_q[ctx] <= 1'b0;
        end else begin
          if (row_v_valid && (row_v_ctx == CTX_W'(ctx))) begin
            final_q[ctx][row_v_line] <= 1'b1;
          end
          if (issue_valid && issue_row0 && (issue_ctx == CTX_W'(ctx))) begin
            row0_done_q[ctx] <= 1'b1;
          end
        end
      end
    end
  end

  logic [NUM_LANES-1:0] lane_written;
  logic [NUM_LANES-1:0] lane_forwarded;
  logic [NUM_LANES-1:0] lane_final;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_written[lane] = final_q[issue_ctx][issue_lane_line[lane]];
      lane_forwarded[lane] = row_v_valid && (row_v_ctx == issue_ctx)
                          && (row_v_line == issue_lane_line[lane]);
    end
  end

  assign lane_final = lane_written | lane_forwarded;

  a_issue_live_ctx :
  assert property (issue_valid |-> ctx_valid[issue_ctx] && !ctx_aborted[issue_ctx])
  else $error("lanes took a word of a free or aborted context");

  a_issue_v_final :
  assert property (issue_valid |-> (lane_final | ~issue_lane_en) == '1)
  else
    $error(
        "lane word issued before its v are final (lanes %b, final %b)", issue_lane_en, lane_final
    );

  a_issue_u_arrived :
  assert property (issue_valid |-> BEAT_CNT_W'(issue_line >> 2) < ctx_beats[issue_ctx])
  else $error("row of line %0d issued before its beat arrived", issue_line);

  a_issue_row_open :
  assert property (issue_valid |-> !final_q[issue_ctx][issue_line])
  else $error("word issued for a row that is already final");

  a_row0_once :
  assert property (issue_valid && issue_row0 |-> !row0_done_q[issue_ctx] && issue_first
                   && issue_last && (issue_lane_en == '0))
  else $error("row 0 of a tone issued twice or with lanes");

  a_row_after_row0 :
  assert property (issue_valid && !issue_row0 |-> row0_done_q[issue_ctx])
  else $error("B word issued before row 0 of its tone");

  a_row_written_once :
  assert property (row_v_valid |-> !final_q[row_v_ctx][row_v_line])
  else $error("row v of line %0d written twice", row_v_line);

  a_busy :
  assert property (fb_reg_busy == $past(issue_valid && !issue_row0));

  // ==========================================================================
  // Finished tones
  // ==========================================================================
  logic [CTX_CNT_W:0] open_tones_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_tones_q <= '0;
    end else begin
      open_tones_q <= open_tones_q + (CTX_CNT_W + 1)'(ing_all_start_valid)
                    - (CTX_CNT_W + 1)'(fb_ff_done_valid);
    end
  end

  a_done_once :
  assert property (fb_ff_done_valid |-> open_tones_q != '0)
  else $error("done record without an open tone");

  a_done_release :
  assert property (fb_ff_done_valid == fb_ing_ctx_release)
  else $error("context release apart from the done record");

  a_done_slot_order :
  assert property (fb_ff_done_valid |-> fb_ff_done.slot == done_slot_q)
  else $error("done record of slot %0d, expected %0d", fb_ff_done.slot, done_slot_q);

  a_done_beats :
  assert property (fb_ff_done_valid |-> fb_ff_done.aborted
                   ? (fb_ff_done.beats <= BEAT_CNT_W'(NUM_BEATS))
                   : (fb_ff_done.beats == BEAT_CNT_W'(NUM_BEATS)))
  else $error("done record beat count %0d", fb_ff_done.beats);

  a_done_head :
  assert property (done_pop |-> ctx_valid[head_q] && !mac_ctx_busy[head_q] && !rd_pending[head_q])
  else $error("context freed with work in flight");

  a_done_complete :
  assert property (done_pop && !ctx_aborted[head_q]
                   |-> (final_q[head_q] | ~line_set_t'((1 << NUM_LINES) - 1)) == '1)
  else $error("tone done with rows missing");

  // the done record follows the context's release by one cycle
  a_ctx_count :
  assert property (open_tones_q == (CTX_CNT_W + 1)'(count_q) + (CTX_CNT_W + 1)'(fb_ff_done_valid))
  else $error("open tones %0d disagree with contexts %0d", open_tones_q, count_q);

  // ==========================================================================
  // Progress
  // ==========================================================================
  // The oldest tone has the read port and the lanes first, so once all its
  // beats are in it leaves within its chain, and an aborted one within the
  // RAM and lane latencies.
  localparam int HEAD_BOUND = 8 * NUM_LINES + 32;
  localparam int ABORT_BOUND = 16;

  a_head_progress :
  assert property ((count_q != '0) && ctx_valid[head_q] && !ctx_aborted[head_q]
                   && (ctx_beats[head_q] == BEAT_CNT_W'(NUM_BEATS))
                   |-> ##[1:HEAD_BOUND] fb_ff_done_valid)
  else $error("oldest tone not done within %0d cycles of its last beat", HEAD_BOUND);

  a_abort_progress :
  assert property ((count_q != '0) && ctx_valid[head_q] && ctx_aborted[head_q]
                   |-> ##[1:ABORT_BOUND] fb_ff_done_valid)
  else $error("aborted oldest tone not released within %0d cycles", ABORT_BOUND);

  // ==========================================================================
  // v buffer reads
  // ==========================================================================
  logic [FB_CONTEXTS-1:0] rd_slot_live;

  always_comb begin
    for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
      rd_slot_live[ctx] = ctx_valid[ctx] && (ctx_slot[ctx] == ff_fb_v_rd_slot);
    end
  end

  a_v_read_final :
  assert property (ff_fb_v_rd_en |-> rd_slot_live == '0)
  else $error("v of slot %0d read while its tone is in a context", ff_fb_v_rd_slot);

  // ==========================================================================
  // Known outputs
  // ==========================================================================
  a_outputs_known :
  assert property (!$isunknown(
      {fb_store_rd_en, fb_ing_ctx_release, fb_ff_done_valid, fb_reg_busy}
  ));

  a_done_known :
  assert property (fb_ff_done_valid |-> !$isunknown(fb_ff_done));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_three_contexts :
  cover property (count_q == CTX_CNT_W'(FB_CONTEXTS));

  c_abort_reads_in_flight :
  cover property (ing_all_abort_valid && rd_pending[abort_ctx]);

  c_abort_words_in_lanes :
  cover property (ing_all_abort_valid && mac_ctx_busy[abort_ctx]);

  c_forwarded_operand :
  cover property (issue_valid && ((issue_lane_en & lane_forwarded) != '0));

  c_younger_done_waits :
  cover property ((count_q > CTX_CNT_W'(1)) && !done_pop && ctx_valid[head_q]
                  && !ctx_aborted[head_q] && ctx_aborted[ring_prev(
      tail
  )]);

endmodule

bind cwk_pcd_feedback cwk_pcd_feedback_chk #(
    .CTX_W    (CTX_W),
    .CTX_CNT_W(CTX_CNT_W),
    .PF_DEPTH (PREFETCH_DEPTH),
    .PF_CNT_W (PREFETCH_CNT_W)
) u_feedback_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ing_all_start_valid(ing_all_start_valid),
    .start_slot         (ing_all_start.slot),
    .start_effective    (ing_all_start.effective),
    .ing_fb_beat_valid  (ing_fb_beat_valid),
    .beat_slot          (ing_fb_beat.slot),
    .beat_index         (ing_fb_beat.beat),
    .ing_all_abort_valid(ing_all_abort_valid),
    .ing_all_abort      (ing_all_abort),
    .fb_store_rd_en     (fb_store_rd_en),
    .fb_store_rd_addr   (fb_store_rd_addr),
    .store_fb_rd_valid  (store_fb_rd_valid),
    .fb_ing_ctx_release (fb_ing_ctx_release),
    .fb_ff_done_valid   (fb_ff_done_valid),
    .fb_ff_done         (fb_ff_done),
    .ff_fb_v_rd_en      (ff_fb_v_rd_en),
    .ff_fb_v_rd_slot    (ff_fb_v_rd_slot),
    .fb_reg_busy        (fb_reg_busy),
    .head_q             (head_q),
    .count_q            (count_q),
    .tail               (tail),
    .ctx_valid          (ctx_valid),
    .ctx_aborted        (ctx_aborted),
    .ctx_slot           (ctx_slot),
    .ctx_beats          (ctx_beats),
    .beat_hit           (beat_hit),
    .beat_ctx           (beat_ctx),
    .abort_hit          (abort_hit),
    .abort_ctx          (abort_ctx),
    .done_pop           (done_pop),
    .rd_issue           (rd_issue),
    .rd_start           (rd_start),
    .rd_ctx             (rd_ctx),
    .rd_pending         (rd_pending),
    .rd_words_pending   (rd_words_pending),
    .fifo_count         (fifo_count),
    .fifo_push          (fifo_push),
    .issue_valid        (issue_valid),
    .issue_ctx          (issue_ctx),
    .issue_row0         (issue_row0),
    .issue_first        (issue_first),
    .issue_last         (issue_last),
    .issue_line         (issue_line),
    .issue_lane_en      (issue_lane_en),
    .issue_lane_line    (issue_lane_line),
    .mac_ctx_busy       (mac_ctx_busy),
    .row_v_valid        (row_v_valid),
    .row_v_ctx          (row_v_ctx),
    .row_v_line         (row_v_line)
);
