// ============================================================================
// cwk_pcd_feedforward_chk.sv : feedforward order, reads and release assertions
// ============================================================================

module cwk_pcd_feedforward_chk
  import cwk_pcd_pkg::*;
#(
    parameter int OUT_DEPTH  = 2,
    parameter int OUT_CNT_W  = 2,
    parameter int PIPE_CNT_W = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        fb_ff_done_valid,
    input tone_done_t                  fb_ff_done,
    input logic                        ff_fb_v_rd_en,
    input logic       [    SLOT_W-1:0] ff_fb_v_rd_slot,
    input logic                        ff_store_rd_en,
    input logic                        store_ff_rd_valid,
    input logic                        ff_store_flight_end,
    input logic       [    SLOT_W-1:0] ff_store_flight_slot,
    input logic                        ff_ing_slot_release,
    input logic       [      SLOT_W:0] ff_ing_waiting,
    input logic                        ff_egr_valid,
    input logic                        egr_ff_ready,
    input tone_out_t                   ff_egr_tone,
    input logic                        queue_full,
    input logic                        bus_valid,
    input logic       [PIPE_CNT_W-1:0] in_pipe_q,
    input logic       [ OUT_CNT_W-1:0] out_count
);

  // --------------------------------------------------------------------------
  // Queue and record handshakes
  // --------------------------------------------------------------------------
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) fb_ff_done_valid |-> !queue_full)
  else $error("done record arrived at a full queue");

  a_waiting_range :
  assert property (@(posedge clk) disable iff (!rst_n) ff_ing_waiting <= (SLOT_W + 1)'(TONE_SLOTS))
  else $error("waiting count %0d out of range", ff_ing_waiting);

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ff_egr_valid && !egr_ff_ready |=> ff_egr_valid && $stable(
      ff_egr_tone
  ))
  else $error("tone record changed before the egress took it");

  a_output_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(in_pipe_q) + 32'(out_count) <= OUT_DEPTH)
  else $error("more tones in the lanes and output queue than the queue holds");

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) store_ff_rd_valid == bus_valid)
  else $error("coefficient word and lane pair out of step");

  a_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ff_store_flight_end |=> !ff_store_rd_en)
  else $error("no free read cycle after a tone");

  // --------------------------------------------------------------------------
  // One record per tone, in order
  // --------------------------------------------------------------------------
  // Slots and abort flags of the done records, in arrival order. The flight
  // end, the slot release and the egress record follow each in that order.
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic                  aborted;
    logic [BEAT_CNT_W-1:0] beats;
  } tone_rec_t;

  tone_rec_t                  flight_q [$];
  tone_rec_t                  release_q[$];
  tone_rec_t                  record_q [$];
  tone_rec_t                  done_rec;
  logic      [TONE_SLOTS-1:0] v_live_q;

  assign done_rec = '{
          slot: fb_ff_done.slot,
          aborted: fb_ff_done.aborted,
          beats: fb_ff_done.beats
      };

  always @(posedge clk or negedge rst_n) begin
    automatic tone_rec_t head;
    if (!rst_n) begin
      flight_q.delete();
      release_q.delete();
      record_q.delete();
      v_live_q <= '0;
    end else begin
      if (fb_ff_done_valid) begin
        if (!fb_ff_done.aborted) begin
          flight_q.push_back(done_rec);
        end
        release_q.push_back(done_rec);
        record_q.push_back(done_rec);
        v_live_q[fb_ff_done.slot] <= 1'b1;
      end

      if (ff_store_flight_end) begin
        if (flight_q.size() == 0) begin
          $error("flight end without a tone");
        end else begin
          head = flight_q.pop_front();
          if (head.slot != ff_store_flight_slot) begin
            $error("flight end of slot %0d, expected slot %0d", ff_store_flight_slot, head.slot);
          end
        end
      end

      if (ff_ing_slot_release) begin
        if (release_q.size() == 0) begin
          $error("slot release without a tone");
        end else begin
          head = release_q.pop_front();
          if (!(fb_ff_done_valid && (fb_ff_done.slot == head.slot))) begin
            v_live_q[head.slot] <= 1'b0;
          end
        end
      end

      if (ff_egr_valid && egr_ff_ready) begin
        if (record_q.size() == 0) begin
          $error("tone record without a tone");
        end else begin
          head = record_q.pop_front();
          if (head.aborted != ff_egr_tone.aborted) begin
            $error("tone record out of order: aborted %0b, expected %0b", ff_egr_tone.aborted,
                   head.aborted);
          end
          if (head.aborted && (head.beats != ff_egr_tone.beats)) begin
            $error("aborted record names %0d beats, expected %0d", ff_egr_tone.beats, head.beats);
          end
          if (!head.aborted && (ff_egr_tone.beats != BEAT_CNT_W'(NUM_BEATS))) begin
            $error("tone record names %0d beats", ff_egr_tone.beats);
          end
        end
      end
    end
  end

  a_v_read_live :
  assert property (@(posedge clk) disable iff (!rst_n) ff_fb_v_rd_en |-> v_live_q[ff_fb_v_rd_slot])
  else $error("v read of slot %0d after its release", ff_fb_v_rd_slot);

endmodule

bind cwk_pcd_feedforward cwk_pcd_feedforward_chk #(
    .OUT_DEPTH (OUT_DEPTH),
    .OUT_CNT_W (OUT_CNT_W),
    .PIPE_CNT_W(PIPE_CNT_W)
) u_feedforward_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fb_ff_done_valid    (fb_ff_done_valid),
    .fb_ff_done          (fb_ff_done),
    .ff_fb_v_rd_en       (ff_fb_v_rd_en),
    .ff_fb_v_rd_slot     (ff_fb_v_rd_slot),
    .ff_store_rd_en      (ff_store_rd_en),
    .store_ff_rd_valid   (store_ff_rd_valid),
    .ff_store_flight_end (ff_store_flight_end),
    .ff_store_flight_slot(ff_store_flight_slot),
    .ff_ing_slot_release (ff_ing_slot_release),
    .ff_ing_waiting      (ff_ing_waiting),
    .ff_egr_valid        (ff_egr_valid),
    .egr_ff_ready        (egr_ff_ready),
    .ff_egr_tone         (ff_egr_tone),
    .queue_full          (queue_full),
    .bus_valid           (bus_valid),
    .in_pipe_q           (in_pipe_q),
    .out_count           (out_count)
);
