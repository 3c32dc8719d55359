// ============================================================================
// cwk_pcd_egress.sv : order FIFO and output stream master
// ============================================================================

module cwk_pcd_egress
  import cwk_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // order entries from the ingress
    input  logic       ing_egr_push,
    input  egr_entry_t ing_egr_entry,
    output logic       egr_ing_pop,

    // tone records from the feedforward
    input  logic      ff_egr_valid,
    output logic      egr_ff_ready,
    input  tone_out_t ff_egr_tone,

    // data stream master
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [     DATA_W-1:0] m_axis_tdata,
    output logic [TUSER_OUT_W-1:0] m_axis_tuser,
    output logic                   m_axis_tlast
);

  // ==========================================================================
  // Order FIFO
  // ==========================================================================
  // The entries are kept in two FIFOs that move together, data and sideband,
  // because one array of the whole entry exceeds the largest flop memory that
  // synthesis accepts.
  typedef struct packed {
    logic        bypass;
    logic        last;
    tuser_base_t user;
  } side_t;

  localparam int SIDE_W = $bits(side_t);

  egr_entry_t                 order_head;
  side_t                      side_in;
  logic       [   SIDE_W-1:0] side_head_bits;
  side_t                      side_head;
  logic       [   DATA_W-1:0] data_head;
  logic                       order_empty;
  logic                       order_full;
  logic       [EGR_CNT_W-1:0] order_count;
  logic                       order_pop;

  // the data FIFO's level follows the sideband's
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       data_empty;
  logic                       data_full;
  logic       [EGR_CNT_W-1:0] data_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign side_in.bypass = ing_egr_entry.bypass;
  assign side_in.last   = ing_egr_entry.last;
  assign side_in.user   = ing_egr_entry.user;

  cwk_fifo_sync #(
      .WIDTH(SIDE_W),
      .DEPTH(EGR_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ing_egr_push),
      .push_data(side_in),
      .pop      (order_pop),
      .pop_data (side_head_bits),
      .empty    (order_empty),
      .full     (order_full),
      .count    (order_count)
  );

  cwk_fifo_sync #(
      .WIDTH(DATA_W),
      .DEPTH(EGR_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ing_egr_push),
      .push_data(ing_egr_entry.data),
      .pop      (order_pop),
      .pop_data (data_head),
      .empty    (data_empty),
      .full     (data_full),
      .count    (data_count)
  );

  assign side_head         = side_t'(side_head_bits);
  assign order_head.bypass = side_head.bypass;
  assign order_head.last   = side_head.last;
  assign order_head.user   = side_head.user;
  assign order_head.data   = data_head;

  // ==========================================================================
  // Head rules
  // ==========================================================================
  // A precoded entry waits for the head tone record. The record is taken
  // back after as many entries as it names, and an aborted record returns
  // its entries unprecoded.
  logic [BEAT_CNT_W-1:0] rec_used_q;
  logic                  rec_empty;
  logic                  rec_done;
  logic                  head_ready;
  logic                  head_bypass;
  logic                  out_free;
  logic                  emit;
  logic                  emit_tone;

  assign rec_empty    = ff_egr_valid && (ff_egr_tone.beats == '0);
  assign head_ready   = !order_empty && (order_head.bypass || (ff_egr_valid && !rec_empty));
  assign head_bypass  = order_head.bypass || ff_egr_tone.aborted;

  assign out_free     = !m_axis_tvalid || m_axis_tready;
  assign emit         = head_ready && out_free;
  assign emit_tone    = emit && !order_head.bypass;
  assign rec_done     = emit_tone && ((rec_used_q + BEAT_CNT_W'(1)) == ff_egr_tone.beats);

  assign order_pop    = emit;
  assign egr_ing_pop  = emit;
  assign egr_ff_ready = rec_done || rec_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_used_q <= '0;
    end else if (emit_tone) begin
      rec_used_q <= rec_done ? '0 : rec_used_q + BEAT_CNT_W'(1);
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  beat_t      head_x;
  tuser_out_t out_user;

  // a one-beat build takes its single beat whatever the group field says
  if (NUM_BEATS > 1) begin : g_beat_select
    assign head_x = ff_egr_tone.x[order_head.user.group[$clog2(NUM_BEATS)-1:0]];
  end else begin : g_beat_one
    assign head_x = ff_egr_tone.x[0];
  end

  assign out_user.tag    = head_bypass ? '0 : ff_egr_tone.tag;
  assign out_user.bypass = head_bypass;
  assign out_user.base   = order_head.user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
    end else if (out_free) begin
      m_axis_tvalid <= head_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      m_axis_tdata <= head_bypass ? order_head.data : DATA_W'(head_x);
      m_axis_tuser <= out_user;
      m_axis_tlast <= order_head.last;
    end
  end

  // levels are read by the bound checker only
  logic unused_egress;

  assign unused_egress = ^{order_full, order_count};

endmodule
