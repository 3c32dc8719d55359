// ============================================================================
// cwk_vce_ingress_chk.sv : ingress stream and admission assertions
// ============================================================================

// Checkers read single fields of the shared records
/* verilator lint_off UNUSEDSIGNAL */

module cwk_vce_ingress_chk
  import cwk_vce_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_axis_tvalid,
    input logic                        s_axis_tready,
    input logic       [    DATA_W-1:0] s_axis_tdata,
    input logic       [TUSER_IN_W-1:0] s_axis_tuser,
    input logic                        s_axis_tlast,
    input logic                        store_ing_commit_pending,
    input logic       [    TONE_W-1:0] store_ing_commit_tone,
    input logic                        canc_ing_lanes_free,
    input logic       [ EGR_CNT_W-1:0] egr_ing_free,
    input logic                        lc_ing_sym_ready,
    input logic                        ing_store_rd_en,
    input logic       [TAP_ADDR_W-1:0] ing_store_rd_addr,
    input logic                        ing_feq_valid,
    input slot_meta_t                  ing_feq_meta,
    input logic                        ing_store_flight_start,
    input logic       [    TONE_W-1:0] ing_store_flight_tone,
    input logic                        ing_egr_push,
    input egr_entry_t                  ing_egr_entry,
    input logic                        ing_lc_sym_start,
    input logic       [           3:0] ing_all_sym_sync_log2,
    input logic                        ing_reg_malformed
);

  // Flops that start random and find the reset already low see no edge, so
  // they clear only at the first clock edge. Reset checks start after it.
  logic clock_seen;

  initial clock_seen = 1'b0;

  always @(posedge clk) clock_seen <= 1'b1;

  // --------------------------------------------------------------------------
  // Stream rules
  // --------------------------------------------------------------------------
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n && clock_seen |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  a_source_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("source dropped s_axis_tvalid before ready");

  a_source_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  ) && $stable(
      s_axis_tlast
  ))
  else $error("source changed a stalled beat");

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  a_order_credit :
  assert property (@(posedge clk) disable iff (!rst_n) ing_egr_push |-> egr_ing_free != '0)
  else $error("order entry pushed without a free entry");

  a_tone_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_store_flight_start |-> (egr_ing_free >= EGR_CNT_W'(NUM_BEATS)) && canc_ing_lanes_free)
  else $error("tone admitted without order entries or free lanes");

  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_store_flight_start |->
      !(store_ing_commit_pending && (store_ing_commit_tone == ing_store_flight_tone)))
  else $error("first beat of tone %0d admitted during its commit", ing_store_flight_tone);

  a_symbol_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ing_lc_sym_start |-> lc_ing_sym_ready)
  else $error("symbol started while the line controller was not ready");

  // --------------------------------------------------------------------------
  // Holds at the port
  // --------------------------------------------------------------------------
  // The stream as the port sees it: whether the last accepted beat ended a
  // tone or a symbol, and the index of the open symbol.
  tuser_in_t           port_user;
  logic                port_accept;
  logic                port_zero;
  logic                port_start;
  logic                port_opener;
  logic                after_tone_q;
  logic                after_last_q;
  logic [SYMBOL_W-1:0] open_symbol_q;

  assign port_user   = tuser_in_t'(s_axis_tuser);
  assign port_accept = s_axis_tvalid && s_axis_tready;
  assign port_zero   = (port_user.tone == '0) && (port_user.group == '0);
  assign port_start  = after_last_q || (port_zero && (port_user.symbol != open_symbol_q));

  // beats that can open a tone for the lanes
  assign port_opener = (port_user.group == '0) && (port_zero || (after_tone_q && !after_last_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_tone_q  <= 1'b1;
      after_last_q  <= 1'b1;
      open_symbol_q <= '0;
    end else if (port_accept) begin
      after_tone_q <= s_axis_tlast || (port_user.group == GROUP_W'(NUM_BEATS - 1));
      after_last_q <= s_axis_tlast;
      if (port_start) open_symbol_q <= port_user.symbol;
    end
  end

  a_first_beat_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_accept && port_opener
    |-> !(store_ing_commit_pending && (store_ing_commit_tone == port_user.tone[TONE_W-1:0])))
  else $error("first beat of tone %0d accepted while its commit is pending", port_user.tone);

  // A symbol cut short inside a tone is left out: its first beat is accepted
  // before the port can see it.
  a_symbol_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_accept && port_start && after_tone_q |-> $past(lc_ing_sym_ready))
  else $error("symbol start accepted while the line controller was not ready");

  a_read_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_store_rd_en |-> ing_egr_push && !ing_egr_entry.bypass)
  else $error("tap read without a lanes order entry");

  a_entry_with_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_egr_push && !ing_egr_entry.bypass |-> ing_store_rd_en)
  else $error("lanes order entry without a tap read");

  a_flight_first_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_store_flight_start |-> ing_store_rd_en && (ing_egr_entry.user.group == '0)
                               && (ing_egr_entry.user.tone[TONE_W-1:0] == ing_store_flight_tone))
  else $error("flight start on a beat that does not open a tone");

  // --------------------------------------------------------------------------
  // Slot alignment with the tap word
  // --------------------------------------------------------------------------
  // tap reads seen RAM_RD_LAT cycles ago
  logic                  read_line_q     [RAM_RD_LAT];
  logic [TAP_ADDR_W-1:0] read_addr_line_q[RAM_RD_LAT];
  logic                  read_due;
  logic [TAP_ADDR_W-1:0] read_due_addr;
  logic [TAP_ADDR_W-1:0] slot_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < RAM_RD_LAT; stage++) begin
        read_line_q[stage] <= 1'b0;
      end
    end else begin
      read_line_q[0]      <= ing_store_rd_en;
      read_addr_line_q[0] <= ing_store_rd_addr;
      for (int stage = 1; stage < RAM_RD_LAT; stage++) begin
        read_line_q[stage]      <= read_line_q[stage-1];
        read_addr_line_q[stage] <= read_addr_line_q[stage-1];
      end
    end
  end

  assign read_due      = read_line_q[RAM_RD_LAT-1];
  assign read_due_addr = read_addr_line_q[RAM_RD_LAT-1];
  assign slot_addr     = {1'b0, ing_feq_meta.tone, ing_feq_meta.group};

  a_slot_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_due |-> ing_feq_valid && ing_feq_meta.has_beat && (slot_addr == read_due_addr))
  else $error("slot not aligned with its tap word");

  a_beat_has_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_feq_valid && ing_feq_meta.has_beat |-> read_due)
  else $error("slot carries a beat without a tap read");

  a_abort_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_feq_valid && ing_feq_meta.abort |-> !ing_feq_meta.has_beat)
  else $error("abort marker shares a slot with a beat");

  // --------------------------------------------------------------------------
  // Malformed pulse at most once per symbol
  // --------------------------------------------------------------------------
  // A cut-short symbol is counted at its end marker, before the next start,
  // so two pulses always have a symbol start between them.
  logic counted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q <= 1'b0;
    end else if (ing_lc_sym_start || ing_reg_malformed) begin
      counted_q <= ing_reg_malformed;
    end
  end

  a_sync_period_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    $changed(ing_all_sym_sync_log2) |-> ing_lc_sym_start)
  else $error("sync period of the symbol changed outside a boundary");

  a_malformed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_reg_malformed && counted_q |-> ing_lc_sym_start)
  else $error("malformed symbol counted twice");

endmodule

bind cwk_vce_ingress cwk_vce_ingress_chk u_ingress_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_axis_tvalid           (s_axis_tvalid),
    .s_axis_tready           (s_axis_tready),
    .s_axis_tdata            (s_axis_tdata),
    .s_axis_tuser            (s_axis_tuser),
    .s_axis_tlast            (s_axis_tlast),
    .store_ing_commit_pending(store_ing_commit_pending),
    .store_ing_commit_tone   (store_ing_commit_tone),
    .canc_ing_lanes_free     (canc_ing_lanes_free),
    .egr_ing_free            (egr_ing_free),
    .lc_ing_sym_ready        (lc_ing_sym_ready),
    .ing_store_rd_en         (ing_store_rd_en),
    .ing_store_rd_addr       (ing_store_rd_addr),
    .ing_feq_valid           (ing_feq_valid),
    .ing_feq_meta            (ing_feq_meta),
    .ing_store_flight_start  (ing_store_flight_start),
    .ing_store_flight_tone   (ing_store_flight_tone),
    .ing_egr_push            (ing_egr_push),
    .ing_egr_entry           (ing_egr_entry),
    .ing_lc_sym_start        (ing_lc_sym_start),
    .ing_all_sym_sync_log2   (ing_all_sym_sync_log2),
    .ing_reg_malformed       (ing_reg_malformed)
);

/* verilator lint_on UNUSEDSIGNAL */
