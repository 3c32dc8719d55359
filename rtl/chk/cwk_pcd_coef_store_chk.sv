// ============================================================================
// cwk_pcd_coef_store_chk.sv : coefficient store assertions
// ============================================================================

module cwk_pcd_coef_store_chk
  import cwk_pcd_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // coefficient stream
  input logic s_coef_tvalid,
  input logic s_coef_tready,
  input logic s_coef_tlast,

  // RAM ports
  input logic                 fb_ram_rd_en,
  input logic [FB_ADDR_W-1:0] fb_ram_rd_addr,
  input logic                 fb_ram_wr_en,
  input logic [FB_ADDR_W-1:0] fb_ram_wr_addr,
  input logic                 ff_ram_rd_en,
  input logic [FF_ADDR_W-1:0] ff_ram_rd_addr,
  input logic                 ff_ram_wr_en,
  input logic [FF_ADDR_W-1:0] ff_ram_wr_addr,

  // datapath reads
  input logic                 fb_store_rd_en,
  input logic [FB_ADDR_W-1:0] fb_store_rd_addr,
  input logic                 store_fb_rd_valid,
  input logic                 ff_store_rd_en,
  input logic [FF_ADDR_W-1:0] ff_store_rd_addr,
  input logic                 store_ff_rd_valid,

  // tone flight
  input logic                      ing_all_start_valid,
  input tone_start_t               ing_all_start,
  input logic                      ing_all_abort_valid,
  input tone_abort_t               ing_all_abort,
  input logic                      ff_store_flight_end,
  input logic         [SLOT_W-1:0] ff_store_flight_slot,
  input pending_set_t              store_ing_pending,
  input logic                      store_all_fill_busy,

  // register unit
  input logic       reg_store_host_valid,
  input logic       store_reg_host_done,
  input logic       store_reg_packet_ok,
  input logic       store_reg_packet_drop,
  input logic       store_reg_commit,
  input logic       store_reg_fill_done,
  input logic [1:0] store_reg_stage_count,
  input logic       store_reg_commit_pending,

  // internal state
  input logic                              host_fb_issue,
  input logic                              host_ff_issue,
  input logic [TONE_SLOTS-1:0]             flight_valid,
  input logic [TONE_SLOTS-1:0][TONE_W-1:0] flight_tone,
  input logic                              intake_packet_ok,
  input logic                              intake_packet_drop,
  input logic [    TONE_W-1:0]             intake_packet_tone,
  input logic                              commit_start,
  input logic [    TONE_W-1:0]             commit_tone
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int COMMIT_CYCLES = FILL_TONE_CYCLES;

  // ==========================================================================
  // Derived state
  // ==========================================================================
  // Functions take every signal they read as an argument, so that a
  // property samples them all in the same region.
  function automatic logic in_flight(input logic [TONE_SLOTS-1:0] valid,
                                     input logic [TONE_SLOTS-1:0][TONE_W-1:0] tones,
                                     input logic [TONE_W-1:0] tone);
    logic hit;
    hit = 1'b0;
    for (int slot = 0; slot < TONE_SLOTS; slot++) begin
      hit |= valid[slot] && tones[slot] == tone;
    end
    return hit;
  endfunction

  function automatic logic pending_hit(input pending_set_t pending, input logic [TONE_W-1:0] tone);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b < STAGE_PKTS; b++) begin
      hit |= pending[b].valid && pending[b].tone == tone;
    end
    return hit;
  endfunction

  // The RAM addresses are taken apart by the strides; simulation only.
  logic [TONE_W-1:0] fb_write_tone;
  logic [TONE_W-1:0] ff_write_tone;
  logic              fb_write_used;
  logic              fb_write_open;
  logic              ff_write_open;

  assign fb_write_tone = TONE_W'(int'(fb_ram_wr_addr) / FB_STRIDE);
  assign ff_write_tone = TONE_W'(int'(ff_ram_wr_addr) / FF_STRIDE);
  assign fb_write_used = int'(fb_ram_wr_addr) % FB_STRIDE < FB_WORDS;
  assign fb_write_open = !in_flight(
    flight_valid, flight_tone, fb_write_tone
  ) && !(ing_all_start_valid && ing_all_start.tone == fb_write_tone);
  assign ff_write_open = !in_flight(
    flight_valid, flight_tone, ff_write_tone
  ) && !(ing_all_start_valid && ing_all_start.tone == ff_write_tone);

  // Packets taken and commits ended before this cycle
  int unsigned ok_total_q;
  int unsigned commit_total_q;
  logic        host_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_total_q     <= 0;
      commit_total_q <= 0;
    end else begin
      ok_total_q     <= ok_total_q + int'(store_reg_packet_ok);
      commit_total_q <= commit_total_q + int'(store_reg_commit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open_q <= 1'b0;
    end else if (reg_store_host_valid || store_reg_host_done) begin
      host_open_q <= reg_store_host_valid;
    end
  end

  // Cycles since the last commit was decided, which blocks the next one
  // until its last staging read
  int unsigned commit_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_age_q <= COMMIT_CYCLES;
    end else if (commit_start) begin
      commit_age_q <= 1;
    end else if (commit_age_q < COMMIT_CYCLES) begin
      commit_age_q <= commit_age_q + 1;
    end
  end

  // Tones of the checked packets in arrival order
  logic        [STAGE_PKTS-1:0][TONE_W-1:0] order_q;
  int unsigned                              order_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_count_q <= 0;
    end else begin
      automatic int unsigned count = order_count_q;
      automatic logic [STAGE_PKTS-1:0][TONE_W-1:0] order = order_q;
      if (commit_start && count > 0) begin
        order[0] = order[1];
        count--;
      end
      if (intake_packet_ok && count < STAGE_PKTS) begin
        order[count] = intake_packet_tone;
        count++;
      end
      order_q       <= order;
      order_count_q <= count;
    end
  end

  // verilog_format: off
  // ==========================================================================
  // Reset
  // ==========================================================================
  // Checked from the second edge in reset, because a reset that is low from
  // time zero has no falling edge and clears the flops at the first one.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
    !rst_n ##1 !rst_n
    |-> !fb_ram_rd_en && !fb_ram_wr_en && !ff_ram_rd_en && !ff_ram_wr_en && !s_coef_tready
        && !store_ing_pending[0].valid && !store_ing_pending[1].valid && !store_reg_host_done)
  else $error("RAM enable, ready or pending set active in reset");
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Fill and stream
  // ==========================================================================
  a_ready_when_free :
  assert property (!store_all_fill_busy && store_reg_stage_count < 2'd2 |-> s_coef_tready)
  else $error("coefficient stream not ready with a staging buffer free");

  a_not_ready_in_fill :
  assert property (store_all_fill_busy |-> !s_coef_tready)
  else $error("coefficient beat taken during the fill");

  a_fill_once :
  assert property (!store_all_fill_busy |=> !store_all_fill_busy)
  else $error("fill busy raised again without a reset");

  a_fill_done_at_end :
  assert property (store_reg_fill_done |-> $past(store_all_fill_busy) && !store_all_fill_busy)
  else $error("FILL_DONE not at the end of the fill");

  a_fill_done_pulse :
  assert property ($fell(store_all_fill_busy) |-> store_reg_fill_done)
  else $error("fill ended without FILL_DONE");

  a_verdict_once :
  assert property (!(intake_packet_ok && intake_packet_drop))
  else $error("packet both taken and dropped");

  a_verdict_at_beat :
  assert property (intake_packet_ok || intake_packet_drop |-> s_coef_tvalid && s_coef_tready)
  else $error("packet verdict without a beat");

  a_ok_at_last :
  assert property (intake_packet_ok |-> s_coef_tlast)
  else $error("packet taken without TLAST on its last beat");

  a_pulses_follow :
  assert property (store_reg_packet_ok == $past(intake_packet_ok)
                   && store_reg_packet_drop == $past(intake_packet_drop))
  else $error("packet counter pulse lost");

  // ==========================================================================
  // Staging and commits
  // ==========================================================================
  a_ok_with_room :
  assert property (intake_packet_ok |-> order_count_q < STAGE_PKTS)
  else $error("packet taken with both buffers held");

  a_pending_listed :
  assert property (intake_packet_ok |=> pending_hit(store_ing_pending, $past(intake_packet_tone)))
  else $error("taken packet not listed as pending in the next cycle");

  a_held_count :
  assert property (int'(store_reg_stage_count)
                   == int'(ok_total_q + int'(store_reg_packet_ok) - commit_total_q))
  else $error("staged packets differ from packets taken less commits");

  a_stage_count_pending :
  assert property (int'(store_reg_stage_count)
                   == int'(store_ing_pending[0].valid) + int'(store_ing_pending[1].valid)
                   && store_reg_commit_pending == (store_reg_stage_count != '0))
  else $error("stage count does not match the pending set");

  a_commit_in_order :
  assert property (commit_start |-> order_count_q > 0 && commit_tone == order_q[0])
  else $error("commit out of arrival order");

  a_commit_not_in_flight :
  assert property (commit_start |-> !in_flight(flight_valid, flight_tone, commit_tone)
                                    && !(ing_all_start_valid && ing_all_start.tone == commit_tone))
  else $error("commit started for a tone in flight or being admitted");

  a_commit_first_free :
  assert property (order_count_q > 0 && commit_age_q >= COMMIT_CYCLES && !in_flight(flight_valid, flight_tone, order_q[0])
                   && !(ing_all_start_valid && ing_all_start.tone == order_q[0])
                   |-> commit_start)
  else $error("oldest packet not committed in the first cycle it may");

  a_commit_fb_words :
  assert property (commit_start |-> ##3 fb_ram_wr_en [*FB_WORDS])
  else $error("feedback words of a commit not written back to back");

  a_commit_ff_words :
  assert property (commit_start |-> ##3 ff_ram_wr_en [*FF_WORDS])
  else $error("feedforward words of a commit not written back to back");

  a_commit_held :
  assert property (commit_start |-> store_reg_commit_pending [*COMMIT_CYCLES+3])
  else $error("commit lock dropped before the last write");

  a_commit_done :
  assert property (commit_start |-> ##(COMMIT_CYCLES+2) store_reg_commit)
  else $error("commit did not end on time");

  a_write_not_in_flight_fb :
  assert property (fb_ram_wr_en |-> fb_write_open && fb_write_used)
  else $error("feedback RAM word of a tone in flight written");

  a_write_not_in_flight_ff :
  assert property (ff_ram_wr_en |-> ff_write_open)
  else $error("feedforward RAM word of a tone in flight written");

  // ==========================================================================
  // In-flight set and the ingress contract
  // ==========================================================================
  a_start_slot_free :
  assert property (ing_all_start_valid |-> !flight_valid[ing_all_start.slot])
  else $error("tone started on a slot still in flight");

  a_start_not_pending :
  assert property (ing_all_start_valid |-> !pending_hit($past(store_ing_pending),
                                                        ing_all_start.tone))
  else $error("first beat admitted for a tone whose packet was pending");

  a_start_after_fill :
  assert property (ing_all_start_valid |-> !$past(store_all_fill_busy))
  else $error("tone admitted during the fill");

  a_start_abort_apart :
  assert property (!(ing_all_start_valid && ing_all_abort_valid))
  else $error("start and abort in one cycle");

  a_end_abort_apart :
  assert property (!(ff_store_flight_end && ing_all_abort_valid
                     && ff_store_flight_slot == ing_all_abort.slot))
  else $error("flight end and abort of one slot in one cycle");

  a_end_known :
  assert property (ff_store_flight_end |-> flight_valid[ff_store_flight_slot])
  else $error("flight end of a slot not in flight");

  a_abort_known :
  assert property (ing_all_abort_valid |-> flight_valid[ing_all_abort.slot])
  else $error("abort of a slot not in flight");

  a_flight_enter :
  assert property (ing_all_start_valid
                   |=> flight_valid[$past(ing_all_start.slot)]
                       && flight_tone[$past(ing_all_start.slot)] == $past(ing_all_start.tone))
  else $error("started tone not in the flight set");

  a_flight_leave_end :
  assert property (ff_store_flight_end
                   && !(ing_all_start_valid && ing_all_start.slot == ff_store_flight_slot)
                   |=> !flight_valid[$past(ff_store_flight_slot)])
  else $error("tone kept in flight after its end");

  a_flight_leave_abort :
  assert property (ing_all_abort_valid |=> !flight_valid[$past(ing_all_abort.slot)])
  else $error("aborted tone kept in flight");

  // ==========================================================================
  // Read ports
  // ==========================================================================
  a_fb_read_issued :
  assert property (fb_store_rd_en |=> fb_ram_rd_en && fb_ram_rd_addr == $past(fb_store_rd_addr))
  else $error("feedback read not issued in its cycle");

  a_ff_read_issued :
  assert property (ff_store_rd_en |=> ff_ram_rd_en && ff_ram_rd_addr == $past(ff_store_rd_addr))
  else $error("feedforward read not issued in its cycle");

  a_fb_valid :
  assert property (fb_store_rd_en |-> ##(RAM_RD_LAT) store_fb_rd_valid)
  else $error("feedback read data not valid RAM_RD_LAT after the request");

  a_fb_valid_only :
  assert property (store_fb_rd_valid |-> $past(fb_store_rd_en, RAM_RD_LAT))
  else $error("feedback read data valid without a request RAM_RD_LAT before");

  a_ff_valid :
  assert property (ff_store_rd_en |-> ##(RAM_RD_LAT) store_ff_rd_valid)
  else $error("feedforward read data not valid RAM_RD_LAT after the request");

  a_ff_valid_only :
  assert property (store_ff_rd_valid |-> $past(ff_store_rd_en, RAM_RD_LAT))
  else $error("feedforward read data valid without a request RAM_RD_LAT before");

  a_host_fb_free :
  assert property (host_fb_issue |-> !fb_store_rd_en && !host_ff_issue)
  else $error("host read took a feedback datapath slot");

  a_host_ff_free :
  assert property (host_ff_issue |-> !ff_store_rd_en)
  else $error("host read took a feedforward datapath slot");

  a_host_req_idle :
  assert property (reg_store_host_valid |-> !host_open_q)
  else $error("host read posted while one is open");

  a_host_done_open :
  assert property (store_reg_host_done |-> host_open_q)
  else $error("host done without an open read");

  a_host_done_after_issue :
  assert property (host_fb_issue || host_ff_issue |-> ##(RAM_RD_LAT+1) store_reg_host_done)
  else $error("host read data not returned on time");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_commit_race :
  cover property (ing_all_start_valid && store_ing_pending[0].valid != store_ing_pending[1].valid
                  && $rose(store_reg_commit_pending)
                  && pending_hit(store_ing_pending, ing_all_start.tone));

  c_commit_waits :
  cover property (store_reg_commit_pending && !commit_start && in_flight(flight_valid, flight_tone, order_q[0]));

  c_both_held :
  cover property (store_reg_stage_count == 2'd2);

  c_beat_offered_in_fill :
  cover property (store_all_fill_busy && s_coef_tvalid);

  c_host_waits :
  cover property (host_open_q && fb_store_rd_en && ff_store_rd_en);
  // verilog_format: on

endmodule

bind cwk_pcd_coef_store cwk_pcd_coef_store_chk u_coef_store_chk (
  .clk                     (clk),
  .rst_n                   (rst_n),
  .s_coef_tvalid           (s_coef_tvalid),
  .s_coef_tready           (s_coef_tready),
  .s_coef_tlast            (s_coef_tlast),
  .fb_ram_rd_en            (fb_ram_rd_en),
  .fb_ram_rd_addr          (fb_ram_rd_addr),
  .fb_ram_wr_en            (fb_ram_wr_en),
  .fb_ram_wr_addr          (fb_ram_wr_addr),
  .ff_ram_rd_en            (ff_ram_rd_en),
  .ff_ram_rd_addr          (ff_ram_rd_addr),
  .ff_ram_wr_en            (ff_ram_wr_en),
  .ff_ram_wr_addr          (ff_ram_wr_addr),
  .fb_store_rd_en          (fb_store_rd_en),
  .fb_store_rd_addr        (fb_store_rd_addr),
  .store_fb_rd_valid       (store_fb_rd_valid),
  .ff_store_rd_en          (ff_store_rd_en),
  .ff_store_rd_addr        (ff_store_rd_addr),
  .store_ff_rd_valid       (store_ff_rd_valid),
  .ing_all_start_valid     (ing_all_start_valid),
  .ing_all_start           (ing_all_start),
  .ing_all_abort_valid     (ing_all_abort_valid),
  .ing_all_abort           (ing_all_abort),
  .ff_store_flight_end     (ff_store_flight_end),
  .ff_store_flight_slot    (ff_store_flight_slot),
  .store_ing_pending       (store_ing_pending),
  .store_all_fill_busy     (store_all_fill_busy),
  .reg_store_host_valid    (reg_store_host_valid),
  .store_reg_host_done     (store_reg_host_done),
  .store_reg_packet_ok     (store_reg_packet_ok),
  .store_reg_packet_drop   (store_reg_packet_drop),
  .store_reg_commit        (store_reg_commit),
  .store_reg_fill_done     (store_reg_fill_done),
  .store_reg_stage_count   (store_reg_stage_count),
  .store_reg_commit_pending(store_reg_commit_pending),
  .host_fb_issue           (host_fb_issue),
  .host_ff_issue           (host_ff_issue),
  .flight_valid            (flight_valid),
  .flight_tone             (flight_tone),
  .intake_packet_ok        (intake_packet_ok),
  .intake_packet_drop      (intake_packet_drop),
  .intake_packet_tone      (intake_packet_tone),
  .commit_start            (commit_start),
  .commit_tone             (commit_tone)
);
