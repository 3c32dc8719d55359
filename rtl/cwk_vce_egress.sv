// ============================================================================
// cwk_vce_egress.sv : order and result FIFOs, stream master
// ============================================================================

module cwk_vce_egress
  import cwk_vce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // order entries from the ingress
    input  logic                       ing_egr_push,
    input  egr_entry_t                 ing_egr_entry,
    output logic       [EGR_CNT_W-1:0] egr_ing_free,

    // canceller results
    input logic    canc_egr_res_valid,
    input result_t canc_egr_res,

    // egress stream
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [     DATA_W-1:0] m_axis_tdata,
    output logic [TUSER_OUT_W-1:0] m_axis_tuser,
    output logic                   m_axis_tlast
);

  // ==========================================================================
  // Local types
  // ==========================================================================
  typedef struct packed {
    logic  aborted;
    beat_t y;
  } res_entry_t;

  localparam int ENTRY_W = $bits(egr_entry_t);
  localparam int RES_W = $bits(res_entry_t);

  // ==========================================================================
  // Order FIFO
  // ==========================================================================
  egr_entry_t                 order_head;
  logic       [  ENTRY_W-1:0] order_head_bits;
  logic                       order_empty;
  logic                       order_full;
  logic       [EGR_CNT_W-1:0] order_count;
  logic                       order_pop;

  cwk_fifo_sync #(
      .WIDTH(ENTRY_W),
      .DEPTH(EGR_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ing_egr_push),
      .push_data(ing_egr_entry),
      .pop      (order_pop),
      .pop_data (order_head_bits),
      .empty    (order_empty),
      .full     (order_full),
      .count    (order_count)
  );

  assign order_head = egr_entry_t'(order_head_bits);

  // ==========================================================================
  // Result FIFO
  // ==========================================================================
  // Only beats and aborted records are kept. A bare symbol-end marker has no
  // order entry, so it is dropped here to keep the FIFO within its credit.
  // A record that finds the FIFO empty can be taken in its own cycle and is
  // then not written.
  res_entry_t                 res_in;
  res_entry_t                 res_cur;
  logic                       res_in_valid;
  logic                       res_avail;
  logic                       res_take;
  res_entry_t                 res_head;
  logic       [    RES_W-1:0] res_head_bits;
  logic                       res_push;
  logic                       res_pop;
  logic                       res_empty;
  logic                       res_full;
  logic       [EGR_CNT_W-1:0] res_count;

  assign res_in_valid   = canc_egr_res_valid && (canc_egr_res.has_beat || canc_egr_res.aborted);
  assign res_in.aborted = canc_egr_res.aborted;
  assign res_in.y       = canc_egr_res.y;

  cwk_fifo_sync #(
      .WIDTH(RES_W),
      .DEPTH(EGR_DEPTH)
  ) u_result_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (res_push),
      .push_data(res_in),
      .pop      (res_pop),
      .pop_data (res_head_bits),
      .empty    (res_empty),
      .full     (res_full),
      .count    (res_count)
  );

  assign res_head  = res_head_bits;
  assign res_avail = !res_empty || res_in_valid;
  assign res_cur   = res_empty ? res_in : res_head;
  assign res_push  = res_in_valid && !(res_take && res_empty);
  assign res_pop   = res_take && !res_empty;

  // ==========================================================================
  // Head rules
  // ==========================================================================
  logic  abort_done_q;
  logic  need_abort;
  logic  drop_abort;
  logic  head_ready;
  logic  head_bypass;
  logic  out_free;
  logic  emit;
  beat_t cancelled;

  assign need_abort  = !order_empty && order_head.abort_before && !abort_done_q;
  assign drop_abort  = need_abort && res_avail;

  // a lanes entry leaves bypassed on an aborted record, which stays
  assign head_ready  = !order_empty && !need_abort && (order_head.bypass || res_avail);
  assign head_bypass = order_head.bypass || res_cur.aborted;

  assign out_free    = !m_axis_tvalid || m_axis_tready;
  assign emit        = head_ready && out_free;

  assign order_pop   = emit;
  assign res_take    = drop_abort || (emit && !order_head.bypass && !res_cur.aborted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_done_q <= 1'b0;
    end else if (drop_abort || order_pop) begin
      abort_done_q <= !order_pop;
    end
  end

  // samples of missing lines leave as zero
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      cancelled[lane] = (lane < NUM_LINES) ? res_cur.y[lane] : '0;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  tuser_out_t out_user;

  assign out_user.epoch  = order_head.epoch;
  assign out_user.bypass = head_bypass;
  assign out_user.in     = order_head.user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
    end else if (out_free) begin
      m_axis_tvalid <= head_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      m_axis_tdata <= head_bypass ? order_head.data : DATA_W'(cancelled);
      m_axis_tuser <= out_user;
      m_axis_tlast <= order_head.last;
    end
  end

  // levels and the record's sideband are read by the checker only
  logic unused_egress;

  assign unused_egress = ^{order_full, order_count, res_full, res_count, canc_egr_res.has_beat,
                           canc_egr_res.sym_end, canc_egr_res.malformed, canc_egr_res.tone,
                           canc_egr_res.group, canc_egr_res.last, canc_egr_res.sync,
                           canc_egr_res.symbol};

  // ==========================================================================
  // Free order entries
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_ing_free <= EGR_CNT_W'(EGR_DEPTH);
    end else if (ing_egr_push ^ order_pop) begin
      egr_ing_free <= ing_egr_push ? egr_ing_free - EGR_CNT_W'(1) : egr_ing_free + EGR_CNT_W'(1);
    end
  end

endmodule
