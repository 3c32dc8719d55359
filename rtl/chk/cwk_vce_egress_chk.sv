// ============================================================================
// cwk_vce_egress_chk.sv : egress stream and ordering assertions
// ============================================================================

// Checkers read single fields of the shared records
/* verilator lint_off UNUSEDSIGNAL */

module cwk_vce_egress_chk
  import cwk_vce_pkg::*;
#(
    parameter int WAIT_LIMIT = 512
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ing_egr_push,
    input egr_entry_t                   ing_egr_entry,
    input logic       [  EGR_CNT_W-1:0] egr_ing_free,
    input logic                         canc_egr_res_valid,
    input result_t                      canc_egr_res,
    input logic                         m_axis_tvalid,
    input logic                         m_axis_tready,
    input logic       [     DATA_W-1:0] m_axis_tdata,
    input logic       [TUSER_OUT_W-1:0] m_axis_tuser,
    input logic                         m_axis_tlast,
    input egr_entry_t                   order_head,
    input logic                         order_empty,
    input logic                         order_full,
    input logic                         order_pop,
    input logic       [  EGR_CNT_W-1:0] order_count,
    input logic                         res_avail,
    input logic       [  EGR_CNT_W-1:0] res_count,
    input logic                         res_pop,
    input logic                         drop_abort,
    input logic                         need_abort,
    input logic                         res_cur_aborted
);

  // Flops that start random and find the reset already low see no edge, so
  // they clear only at the first clock edge. Reset checks start after it.
  logic clock_seen;

  initial clock_seen = 1'b0;

  always @(posedge clk) clock_seen <= 1'b1;

  // --------------------------------------------------------------------------
  // Stream rules
  // --------------------------------------------------------------------------
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n && clock_seen |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("m_axis_tvalid dropped before ready");

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ))
  else $error("stalled egress beat changed");

  // --------------------------------------------------------------------------
  // Order credit
  // --------------------------------------------------------------------------
  a_entries_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) ing_egr_push |-> !order_full)
  else $error("order entries exceed EGR_DEPTH");

  a_free_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    egr_ing_free == EGR_CNT_W'(EGR_DEPTH) - order_count)
  else $error("egr_ing_free disagrees with the order FIFO");

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  a_abort_record :
  assert property (@(posedge clk) disable iff (!rst_n) drop_abort |-> res_cur_aborted)
  else $error("abort_before entry met a result that is not aborted");

  a_result_beat_or_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    canc_egr_res_valid |-> !(canc_egr_res.has_beat && canc_egr_res.aborted))
  else $error("result record is both a beat and an abort");

  // Lanes entries waiting in the order FIFO bound the results held. One more
  // is an aborted record whose abort_before entry has not reached the head.
  logic [EGR_CNT_W:0] lanes_entries_q;
  logic               lanes_push;
  logic               lanes_pop;

  assign lanes_push = ing_egr_push && !ing_egr_entry.bypass;
  assign lanes_pop  = order_pop && !order_head.bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_entries_q <= '0;
    end else begin
      lanes_entries_q <= lanes_entries_q + (EGR_CNT_W + 1)'(lanes_push)
                         - (EGR_CNT_W + 1)'(lanes_pop);
    end
  end

  a_results_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (EGR_CNT_W + 1)'(res_count) <= lanes_entries_q + (EGR_CNT_W + 1)'(1))
  else $error("result FIFO holds %0d records for %0d lanes entries", res_count, lanes_entries_q);

  // Entries of the youngest tone while its last group is still to come. They
  // are the youngest entries of the order FIFO, so the head is one of them
  // when the FIFO holds no other.
  logic [EGR_CNT_W-1:0] open_entries_q;
  logic                 push_opens;
  logic                 push_extends;
  logic                 head_open;
  logic                 pop_open;

  assign push_opens   = lanes_push && (ing_egr_entry.user.group == GROUP_W'(0));
  assign push_extends = lanes_push && (ing_egr_entry.user.group != GROUP_W'(NUM_BEATS - 1));
  assign head_open    = (open_entries_q != '0) && (order_count == open_entries_q);
  assign pop_open     = order_pop && head_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_entries_q <= '0;
    end else if (ing_egr_push) begin
      open_entries_q <= !push_extends ? '0 :
                        push_opens ? EGR_CNT_W'(1) :
                        open_entries_q - EGR_CNT_W'(pop_open) + EGR_CNT_W'(1);
    end else if (pop_open) begin
      open_entries_q <= open_entries_q - EGR_CNT_W'(1);
    end
  end

  // A lanes entry at the head never waits forever for its result. Cycles in
  // which its tone still lacks beats are not counted, because the source may
  // hold TVALID low between the beats of a tone for any time.
  logic [$clog2(WAIT_LIMIT+1)-1:0] wait_q;
  logic                            waiting;

  assign waiting = !order_empty && !res_avail && (need_abort || !order_head.bypass);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!waiting) begin
      wait_q <= '0;
    end else if ((need_abort || !head_open)
                 && (wait_q != WAIT_LIMIT[$clog2(WAIT_LIMIT+1)-1:0])) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  a_result_comes :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q != WAIT_LIMIT[$clog2(
      WAIT_LIMIT+1
  )-1:0])
  else $error("egress head waited %0d cycles for a result", WAIT_LIMIT);

endmodule

bind cwk_vce_egress cwk_vce_egress_chk u_egress_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ing_egr_push      (ing_egr_push),
    .ing_egr_entry     (ing_egr_entry),
    .egr_ing_free      (egr_ing_free),
    .canc_egr_res_valid(canc_egr_res_valid),
    .canc_egr_res      (canc_egr_res),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tuser      (m_axis_tuser),
    .m_axis_tlast      (m_axis_tlast),
    .order_head        (order_head),
    .order_empty       (order_empty),
    .order_full        (order_full),
    .order_pop         (order_pop),
    .order_count       (order_count),
    .res_avail         (res_avail),
    .res_count         (res_count),
    .res_pop           (res_pop),
    .drop_abort        (drop_abort),
    .need_abort        (need_abort),
    .res_cur_aborted   (res_cur.aborted)
);

/* verilator lint_on UNUSEDSIGNAL */
