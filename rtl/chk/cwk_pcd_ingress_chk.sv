// ============================================================================
// cwk_pcd_ingress_chk.sv : ingress admission and framing assertions
// ============================================================================

module cwk_pcd_ingress_chk
  import cwk_pcd_pkg::*;
#(
    parameter int CREDIT_W   = 7,
    parameter int CTX_W      = 2,
    parameter int SLOT_CNT_W = 3
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_axis_tvalid,
    input logic                          s_axis_tready,
    input logic         [    DATA_W-1:0] s_axis_tdata,
    input logic         [TUSER_IN_W-1:0] s_axis_tuser,
    input logic                          s_axis_tlast,
    input logic                          store_all_fill_busy,
    input pending_set_t                  store_ing_pending,
    input logic                          fb_ing_ctx_release,
    input logic                          ff_ing_slot_release,
    input logic         [      SLOT_W:0] ff_ing_waiting,
    input logic                          ing_all_start_valid,
    input tone_start_t                   ing_all_start,
    input logic                          ing_fb_beat_valid,
    input tone_beat_t                    ing_fb_beat,
    input logic                          ing_all_abort_valid,
    input tone_abort_t                   ing_all_abort,
    input logic                          ing_egr_push,
    input egr_entry_t                    ing_egr_entry,
    input logic                          ing_reg_symbol,
    input logic                          ing_reg_malformed,
    input logic                          admit,
    input logic                          tone_start,
    input logic                          cut_take,
    input logic                          replay_valid_q,
    input tuser_base_t                   in_user,
    input logic         [    DATA_W-1:0] in_data,
    input logic                          in_last,
    input logic                          tone_open_q,
    input logic         [  CREDIT_W-1:0] credit_q,
    input logic         [     CTX_W-1:0] ctx_used_q,
    input logic         [SLOT_CNT_W-1:0] slot_used_q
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

  a_no_ready_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) store_all_fill_busy |-> !s_axis_tready)
  else $error("s_axis_tready high during the identity fill");

  // The admission looks at a waiting beat one cycle ahead, so the source
  // must keep to the stream rule.
  a_source_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  ) && $stable(
      s_axis_tlast
  ))
  else $error("data stream source changed a waiting beat");

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  logic pending_hit;

  always_comb begin
    pending_hit = 1'b0;
    for (int entry = 0; entry < STAGE_PKTS; entry++) begin
      if (store_ing_pending[entry].valid
          && (store_ing_pending[entry].tone == in_user.tone[TONE_W-1:0])) begin
        pending_hit = 1'b1;
      end
    end
  end

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    tone_start |-> (ctx_used_q < CTX_W'(FB_CONTEXTS)) && (slot_used_q < SLOT_CNT_W'(TONE_SLOTS))
                   && (credit_q >= CREDIT_W'(NUM_BEATS)) && !store_all_fill_busy)
  else $error("tone admitted without a context, a slot or its egress credits");

  a_start_backlog :
  assert property (@(posedge clk) disable iff (!rst_n)
    tone_start |-> ff_ing_waiting <= (SLOT_W + 1)'(FF_BACKLOG))
  else $error("tone admitted with %0d tones waiting for the feedforward", ff_ing_waiting);

  a_start_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) tone_start |-> !pending_hit)
  else $error("first beat of tone %0d admitted while its packet is pending", in_user.tone);

  a_start_abort_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ing_all_start_valid && ing_all_abort_valid))
  else $error("tone start and abort in one cycle");

  // a beat that cuts the open symbol waits in the replay entry alone
  a_cut_replayed :
  assert property (@(posedge clk) disable iff (!rst_n) cut_take |=> replay_valid_q)
  else $error("symbol cut without its beat in the replay entry");

  a_replay_alone :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid_q |-> !s_axis_tready)
  else $error("port ready while a beat waits in the replay entry");

  // --------------------------------------------------------------------------
  // Resources
  // --------------------------------------------------------------------------
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CREDIT_W'(EGR_DEPTH))
  else $error("egress credits %0d out of range", credit_q);

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot_used_q <= SLOT_CNT_W'(TONE_SLOTS))
  else $error("tone slots in use %0d out of range", slot_used_q);

  a_ctx_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fb_ing_ctx_release |-> (ctx_used_q != '0) || tone_start)
  else $error("feedback context released with none in use");

  a_slot_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ff_ing_slot_release |-> (slot_used_q != '0) || tone_start)
  else $error("tone slot released with none in use");

  // slots are handed out in ring order
  logic [SLOT_W-1:0] ring_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
    end else if (ing_all_start_valid) begin
      ring_q <= ring_q + SLOT_W'(1);
    end
  end

  a_slot_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_all_start_valid |-> ing_all_start.slot == ring_q)
  else $error("tone slot %0d out of ring order", ing_all_start.slot);

  line_set_t built_lines;

  always_comb begin
    for (int line = 0; line < MAX_LINES; line++) begin
      built_lines[line] = line < NUM_LINES;
    end
  end

  a_effective_built :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_all_start_valid |-> (ing_all_start.effective & ~built_lines) == '0)
  else $error("line at or above NUM_LINES marked effective");

  a_abort_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_all_abort_valid |-> (ing_all_abort.beats != '0)
                            && (ing_all_abort.beats < BEAT_CNT_W'(NUM_BEATS)))
  else $error("abort names %0d beats", ing_all_abort.beats);

  a_abort_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (admit || cut_take) && !tone_open_q |=> !ing_all_abort_valid)
  else $error("abort without an open tone");

  // --------------------------------------------------------------------------
  // Order entries
  // --------------------------------------------------------------------------
  // Every admitted beat is pushed once, in the next cycle, as it came in.
  a_push_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ing_egr_push == $past(admit))
  else $error("order push does not follow the admitted beat");

  a_push_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_egr_push |-> (ing_egr_entry.data == $past(
      in_data
  )) && (ing_egr_entry.user == $past(
      in_user
  )) && (ing_egr_entry.last == $past(
      in_last
  )))
  else $error("order entry differs from its input beat");

  // every port beat is admitted once, directly or from the replay entry
  int unsigned accepted_q;
  int unsigned admitted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 0;
      admitted_q <= 0;
    end else begin
      accepted_q <= accepted_q + 32'(s_axis_tvalid && s_axis_tready);
      admitted_q <= admitted_q + 32'(admit);
    end
  end

  a_beats_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
    accepted_q - admitted_q == 32'(replay_valid_q))
  else $error("accepted and admitted beats differ by %0d", accepted_q - admitted_q);

  a_beat_precoded :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_fb_beat_valid |-> ing_egr_push && !ing_egr_entry.bypass)
  else $error("feedback beat without a precoded order entry");

  // --------------------------------------------------------------------------
  // Symbol events
  // --------------------------------------------------------------------------
  logic malformed_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      malformed_seen_q <= 1'b0;
    end else if (ing_reg_symbol) begin
      malformed_seen_q <= ing_reg_malformed;
    end else if (ing_reg_malformed) begin
      malformed_seen_q <= 1'b1;
    end
  end

  a_malformed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_reg_malformed && !ing_reg_symbol |-> !malformed_seen_q)
  else $error("one symbol counted malformed twice");

endmodule

bind cwk_pcd_ingress cwk_pcd_ingress_chk #(
    .CREDIT_W  (CREDIT_W),
    .CTX_W     (CTX_W),
    .SLOT_CNT_W(SLOT_CNT_W)
) u_ingress_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_tvalid      (s_axis_tvalid),
    .s_axis_tready      (s_axis_tready),
    .s_axis_tdata       (s_axis_tdata),
    .s_axis_tuser       (s_axis_tuser),
    .s_axis_tlast       (s_axis_tlast),
    .store_all_fill_busy(store_all_fill_busy),
    .store_ing_pending  (store_ing_pending),
    .fb_ing_ctx_release (fb_ing_ctx_release),
    .ff_ing_slot_release(ff_ing_slot_release),
    .ff_ing_waiting     (ff_ing_waiting),
    .ing_all_start_valid(ing_all_start_valid),
    .ing_all_start      (ing_all_start),
    .ing_fb_beat_valid  (ing_fb_beat_valid),
    .ing_fb_beat        (ing_fb_beat),
    .ing_all_abort_valid(ing_all_abort_valid),
    .ing_all_abort      (ing_all_abort),
    .ing_egr_push       (ing_egr_push),
    .ing_egr_entry      (ing_egr_entry),
    .ing_reg_symbol     (ing_reg_symbol),
    .ing_reg_malformed  (ing_reg_malformed),
    .admit              (admit),
    .tone_start         (tone_start),
    .cut_take           (cut_take),
    .replay_valid_q     (replay_valid_q),
    .in_user            (in_user),
    .in_data            (in_beat.data),
    .in_last            (in_beat.last),
    .tone_open_q        (tone_open_q),
    .credit_q           (credit_q),
    .ctx_used_q         (ctx_used_q),
    .slot_used_q        (slot_used_q)
);
