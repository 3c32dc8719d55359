// ============================================================================
// cwk_pcd_coef_store_fv.sv : proof harness of the precoder coefficient store
// ============================================================================

module cwk_pcd_coef_store_fv
  import cwk_pcd_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // coefficient stream, free
  input logic              s_coef_tvalid,
  input logic [DATA_W-1:0] s_coef_tdata,
  input logic              s_coef_tlast,

  // RAM read data and datapath reads, free
  input logic [   DATA_W-1:0] fb_ram_rd_data,
  input logic [   DATA_W-1:0] ff_ram_rd_data,
  input logic                 fb_store_rd_en,
  input logic [FB_ADDR_W-1:0] fb_store_rd_addr,
  input logic                 ff_store_rd_en,
  input logic [FF_ADDR_W-1:0] ff_store_rd_addr,

  // tone flight, bound by the ingress and feedforward contracts
  input logic                     ing_all_start_valid,
  input tone_start_t              ing_all_start,
  input logic                     ing_all_abort_valid,
  input tone_abort_t              ing_all_abort,
  input logic                     ff_store_flight_end,
  input logic        [SLOT_W-1:0] ff_store_flight_slot,

  // host reads, one at a time
  input logic      reg_store_host_valid,
  input host_req_t reg_store_host_req,

  // choice of the watched packet beat and data bit, taken in reset
  input logic [PKT_BEAT_W-1:0] watch_beat,
  input logic [$clog2(DATA_W)-1:0] watch_bit
);

  // outputs that no property reads stay open
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int COMMIT_CYCLES = FILL_TONE_CYCLES;
  // A commit decided in cycle s reads the staging RAMs from s+1 and writes
  // the RAM ports from s+3, and its packet stays pending through s+C+2.
  localparam int WRITE_AGE = 3;
  localparam int LAST_AGE = COMMIT_CYCLES + 2;
  localparam int AGE_W = $clog2(LAST_AGE + 1);

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                         s_coef_tready;
  logic                         fb_ram_rd_en;
  logic         [FB_ADDR_W-1:0] fb_ram_rd_addr;
  logic                         fb_ram_wr_en;
  logic         [FB_ADDR_W-1:0] fb_ram_wr_addr;
  logic         [   DATA_W-1:0] fb_ram_wr_data;
  logic                         ff_ram_rd_en;
  logic         [FF_ADDR_W-1:0] ff_ram_rd_addr;
  logic                         ff_ram_wr_en;
  logic         [FF_ADDR_W-1:0] ff_ram_wr_addr;
  logic         [   DATA_W-1:0] ff_ram_wr_data;
  logic                         store_fb_rd_valid;
  logic         [   DATA_W-1:0] store_fb_rd_data;
  logic                         store_ff_rd_valid;
  logic         [   DATA_W-1:0] store_ff_rd_data;
  pending_set_t                 store_ing_pending;
  logic                         store_all_fill_busy;
  logic                         store_reg_host_done;
  logic         [   DATA_W-1:0] store_reg_host_rdata;
  logic                         store_reg_packet_ok;
  logic                         store_reg_packet_drop;
  logic                         store_reg_commit;
  logic                         store_reg_fill_done;
  logic         [          1:0] store_reg_stage_count;
  logic                         store_reg_commit_pending;

  cwk_pcd_coef_store u_dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_coef_tvalid           (s_coef_tvalid),
    .s_coef_tready           (s_coef_tready),
    .s_coef_tdata            (s_coef_tdata),
    .s_coef_tlast            (s_coef_tlast),
    .fb_ram_rd_en            (fb_ram_rd_en),
    .fb_ram_rd_addr          (fb_ram_rd_addr),
    .fb_ram_rd_data          (fb_ram_rd_data),
    .fb_ram_wr_en            (fb_ram_wr_en),
    .fb_ram_wr_addr          (fb_ram_wr_addr),
    .fb_ram_wr_data          (fb_ram_wr_data),
    .ff_ram_rd_en            (ff_ram_rd_en),
    .ff_ram_rd_addr          (ff_ram_rd_addr),
    .ff_ram_rd_data          (ff_ram_rd_data),
    .ff_ram_wr_en            (ff_ram_wr_en),
    .ff_ram_wr_addr          (ff_ram_wr_addr),
    .ff_ram_wr_data          (ff_ram_wr_data),
    .fb_store_rd_en          (fb_store_rd_en),
    .fb_store_rd_addr        (fb_store_rd_addr),
    .store_fb_rd_valid       (store_fb_rd_valid),
    .store_fb_rd_data        (store_fb_rd_data),
    .ff_store_rd_en          (ff_store_rd_en),
    .ff_store_rd_addr        (ff_store_rd_addr),
    .store_ff_rd_valid       (store_ff_rd_valid),
    .store_ff_rd_data        (store_ff_rd_data),
    .ing_all_start_valid     (ing_all_start_valid),
    .ing_all_start           (ing_all_start),
    .ing_all_abort_valid     (ing_all_abort_valid),
    .ing_all_abort           (ing_all_abort),
    .ff_store_flight_end     (ff_store_flight_end),
    .ff_store_flight_slot    (ff_store_flight_slot),
    .store_ing_pending       (store_ing_pending),
    .store_all_fill_busy     (store_all_fill_busy),
    .reg_store_host_valid    (reg_store_host_valid),
    .reg_store_host_req      (reg_store_host_req),
    .store_reg_host_done     (store_reg_host_done),
    .store_reg_host_rdata    (store_reg_host_rdata),
    .store_reg_packet_ok     (store_reg_packet_ok),
    .store_reg_packet_drop   (store_reg_packet_drop),
    .store_reg_commit        (store_reg_commit),
    .store_reg_fill_done     (store_reg_fill_done),
    .store_reg_stage_count   (store_reg_stage_count),
    .store_reg_commit_pending(store_reg_commit_pending)
  );

  logic              commit_start;
  logic [TONE_W-1:0] commit_tone;

  assign commit_start = u_dut.commit_start;
  assign commit_tone  = u_dut.commit_tone;

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is asserted in the first cycle only. The harness flag is the one
  // register with an initial value, because the proof needs a first cycle to
  // hang the reset on.
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // The watched beat and bit hold from the first cycle on, so the data
  // properties cover every beat and bit of every packet.
  logic [    PKT_BEAT_W-1:0] watch_beat_q;
  logic [$clog2(DATA_W)-1:0] watch_bit_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      watch_beat_q <= watch_beat;
      watch_bit_q  <= watch_bit;
    end
  end

  always_comb begin
    if (!init_q) assume (int'(watch_beat_q) < PKT_BEATS);
  end

  // ==========================================================================
  // Shadow flight set
  // ==========================================================================
  logic         [TONE_SLOTS-1:0]             shadow_flight_q;
  logic         [TONE_SLOTS-1:0][TONE_W-1:0] shadow_tone_q;
  logic                                      fill_busy_q;
  pending_set_t                              pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_flight_q <= '0;
      shadow_tone_q   <= '0;
    end else begin
      if (ff_store_flight_end) shadow_flight_q[ff_store_flight_slot] <= 1'b0;
      if (ing_all_abort_valid) shadow_flight_q[ing_all_abort.slot] <= 1'b0;
      if (ing_all_start_valid) begin
        shadow_flight_q[ing_all_start.slot] <= 1'b1;
        shadow_tone_q[ing_all_start.slot]   <= ing_all_start.tone;
      end
    end
  end

  // the fill flag and the pending set as the ingress saw them one cycle ago
  always_ff @(posedge clk) begin
    fill_busy_q <= !rst_n || store_all_fill_busy;
    pending_q   <= rst_n ? store_ing_pending : '0;
  end

  function automatic logic shadow_in_flight(input logic [TONE_W-1:0] tone);
    logic hit;
    hit = 1'b0;
    for (int slot = 0; slot < TONE_SLOTS; slot++) begin
      hit |= shadow_flight_q[slot] && shadow_tone_q[slot] == tone;
    end
    return hit || (ing_all_start_valid && ing_all_start.tone == tone);
  endfunction

  function automatic logic was_pending(input logic [TONE_W-1:0] tone);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b < STAGE_PKTS; b++) begin
      hit |= pending_q[b].valid && pending_q[b].tone == tone;
    end
    return hit;
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic host_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_open_q <= 1'b0;
    end else if (reg_store_host_valid || store_reg_host_done) begin
      host_open_q <= reg_store_host_valid;
    end
  end

  always_comb begin
    if (rst_n) begin
      // the ingress admits a tone on a free slot, after the fill, and not
      // while a packet for it was pending in the cycle of the decision
      assume (!ing_all_start_valid || !shadow_flight_q[ing_all_start.slot]);
      assume (!ing_all_start_valid || !fill_busy_q);
      assume (!ing_all_start_valid || !was_pending(ing_all_start.tone));

      // flights end or abort only for slots in flight, and an abort never
      // meets a start
      assume (!ff_store_flight_end || shadow_flight_q[ff_store_flight_slot]);
      assume (!ing_all_abort_valid || shadow_flight_q[ing_all_abort.slot]);
      assume (!(ing_all_abort_valid && ing_all_start_valid));
      assume (!(ing_all_abort_valid && ff_store_flight_end
                && ing_all_abort.slot == ff_store_flight_slot));

      // one host read at a time
      assume (!(reg_store_host_valid && host_open_q));
    end
  end

  // ==========================================================================
  // Shadow packet checks
  // ==========================================================================
  // The harness takes every packet apart by the interface rules, on its own
  // counters, and keeps the tones of the packets taken in arrival order.
  logic                     beat_take;
  logic    [PKT_BEAT_W-1:0] shadow_beat_q;
  logic                     shadow_discard_q;
  logic    [      TONE_W:0] shadow_hdr_tone_q;
  logic                     shadow_hdr_order_ok_q;
  logic                     packet_done;
  logic                     packet_good;
  logic                     packet_bad;
  logic                     hdr_order_ok;
  header_t                  hdr_in;

  assign beat_take = s_coef_tvalid && s_coef_tready;
  assign hdr_in    = header_t'(s_coef_tdata);

  always_comb begin
    logic [NUM_LINES-1:0] seen;
    seen = '0;
    for (int position = 0; position < NUM_LINES; position++) begin
      if (int'(hdr_in.order[position]) < NUM_LINES) seen[hdr_in.order[position]] = 1'b1;
    end
    hdr_order_ok = &seen;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_beat_q         <= '0;
      shadow_discard_q      <= 1'b0;
      shadow_hdr_tone_q     <= '0;
      shadow_hdr_order_ok_q <= 1'b0;
    end else if (beat_take) begin
      if (shadow_discard_q) begin
        shadow_discard_q <= !s_coef_tlast;
      end else begin
        if (shadow_beat_q == '0) begin
          shadow_hdr_tone_q     <= (hdr_in.tone >= HDR_TONE_W'(MAX_TONES)) ? '1 :
                                   (TONE_W + 1)'(hdr_in.tone);
          shadow_hdr_order_ok_q <= hdr_order_ok;
        end
        if (s_coef_tlast || shadow_beat_q == PKT_BEAT_W'(PKT_BEATS - 1)) begin
          shadow_beat_q    <= '0;
          shadow_discard_q <= !s_coef_tlast;
        end else begin
          shadow_beat_q <= shadow_beat_q + 1'b1;
        end
      end
    end
  end

  logic watch_data_q;
  logic watch_data;

  always_ff @(posedge clk) begin
    if (beat_take && !shadow_discard_q && shadow_beat_q == watch_beat_q) begin
      watch_data_q <= s_coef_tdata[watch_bit_q];
    end
  end

  assign watch_data = (shadow_beat_q == watch_beat_q) ? s_coef_tdata[watch_bit_q] : watch_data_q;

  assign packet_done = beat_take && !shadow_discard_q
                    && (s_coef_tlast || shadow_beat_q == PKT_BEAT_W'(PKT_BEATS - 1));
  assign packet_good = packet_done && s_coef_tlast
                    && shadow_beat_q == PKT_BEAT_W'(PKT_BEATS - 1)
                    && shadow_hdr_tone_q < (TONE_W + 1)'(MAX_TONES) && shadow_hdr_order_ok_q;
  assign packet_bad = packet_done && !packet_good;

  // Staged packets, oldest first. A packet waits, then commits: its age
  // counts the cycles since its commit was decided.
  logic [1:0]             stage_count_q;
  logic [1:0][TONE_W-1:0] stage_tone_q;
  logic [1:0]             stage_commit_q;
  logic [1:0][ AGE_W-1:0] stage_age_q;
  logic [1:0]             stage_data_q;
  logic                   packet_good_q;
  logic                   packet_bad_q;
  logic                   candidate_valid;
  logic                   candidate_index;
  logic                   commit_busy;
  logic                   release_head;

  always_comb begin
    candidate_valid = 1'b0;
    candidate_index = 1'b0;
    if (stage_count_q > 2'd0 && !stage_commit_q[0]) begin
      candidate_valid = 1'b1;
    end else if (stage_count_q > 2'd1 && !stage_commit_q[1]) begin
      candidate_valid = 1'b1;
      candidate_index = 1'b1;
    end
  end

  // a commit reads its staging words in ages 1 to C and the next may be
  // decided in age C
  always_comb begin
    commit_busy = 1'b0;
    for (int n = 0; n < 2; n++) begin
      if (int'(n) < int'(stage_count_q) && stage_commit_q[n] && stage_age_q[n] > AGE_W'(0)
          && stage_age_q[n] < AGE_W'(COMMIT_CYCLES)) begin
        commit_busy = 1'b1;
      end
    end
  end

  assign release_head = stage_count_q > 2'd0 && stage_commit_q[0]
                     && stage_age_q[0] == AGE_W'(LAST_AGE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_count_q  <= '0;
      stage_tone_q   <= '0;
      stage_commit_q <= '0;
      stage_age_q    <= '0;
      stage_data_q   <= '0;
      packet_good_q  <= 1'b0;
      packet_bad_q   <= 1'b0;
    end else begin
      automatic logic [1:0]             count = stage_count_q;
      automatic logic [1:0][TONE_W-1:0] tones = stage_tone_q;
      automatic logic [1:0]             commits = stage_commit_q;
      automatic logic [1:0][ AGE_W-1:0] ages = stage_age_q;
      automatic logic [1:0]             data = stage_data_q;

      for (int n = 0; n < 2; n++) begin
        if (commits[n] && ages[n] != AGE_W'(LAST_AGE)) ages[n] = ages[n] + 1'b1;
      end
      if (commit_start && candidate_valid) begin
        commits[candidate_index] = 1'b1;
        ages[candidate_index]    = AGE_W'(1);
      end
      if (release_head) begin
        tones[0]   = tones[1];
        commits[0] = commits[1];
        ages[0]    = ages[1];
        data[0]    = data[1];
        commits[1] = 1'b0;
        ages[1]    = '0;
        count      = count - 1'b1;
      end
      if (packet_good && count < 2'd2) begin
        tones[count[0]]   = shadow_hdr_tone_q[TONE_W-1:0];
        commits[count[0]] = 1'b0;
        ages[count[0]]    = '0;
        data[count[0]]    = watch_data;
        count             = count + 1'b1;
      end
      stage_count_q  <= count;
      stage_tone_q   <= tones;
      stage_commit_q <= commits;
      stage_age_q    <= ages;
      stage_data_q   <= data;
      packet_good_q  <= packet_good;
      packet_bad_q   <= packet_bad;
    end
  end

  // Words a commit writes in this cycle, by age
  logic                 expect_fb;
  logic                 expect_ff;
  logic [FB_ADDR_W-1:0] expect_fb_addr;
  logic [FF_ADDR_W-1:0] expect_ff_addr;
  logic                 expect_fb_watch;
  logic                 expect_ff_watch;
  logic                 expect_data;

  always_comb begin
    expect_fb       = 1'b0;
    expect_ff       = 1'b0;
    expect_fb_addr  = '0;
    expect_ff_addr  = '0;
    expect_fb_watch = 1'b0;
    expect_ff_watch = 1'b0;
    expect_data     = 1'b0;
    for (int n = 0; n < 2; n++) begin
      if (int'(n) < int'(stage_count_q) && stage_commit_q[n]) begin
        if (int'(stage_age_q[n]) >= WRITE_AGE && int'(stage_age_q[n]) < WRITE_AGE + FB_WORDS) begin
          expect_fb = 1'b1;
          expect_fb_addr = FB_ADDR_W'(int'(stage_tone_q[n]) * FB_STRIDE
                                      + int'(stage_age_q[n]) - WRITE_AGE);
          if (int'(stage_age_q[n]) - WRITE_AGE == int'(watch_beat_q)) begin
            expect_fb_watch = 1'b1;
            expect_data     = stage_data_q[n];
          end
        end
        if (int'(stage_age_q[n]) >= WRITE_AGE && int'(stage_age_q[n]) < WRITE_AGE + FF_WORDS) begin
          expect_ff = 1'b1;
          expect_ff_addr = FF_ADDR_W'(int'(stage_tone_q[n]) * FF_STRIDE
                                      + int'(stage_age_q[n]) - WRITE_AGE);
          if (int'(stage_age_q[n]) - WRITE_AGE + FB_WORDS == int'(watch_beat_q)) begin
            expect_ff_watch = 1'b1;
            expect_data     = stage_data_q[n];
          end
        end
      end
    end
  end

  function automatic logic fb_addr_in_flight(input logic [FB_ADDR_W-1:0] addr);
    logic hit;
    hit = 1'b0;
    for (int tone = 0; tone < MAX_TONES; tone++) begin
      if (int'(addr) >= tone * FB_STRIDE && int'(addr) < (tone + 1) * FB_STRIDE && shadow_in_flight(
          TONE_W'(tone)
        )) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic ff_addr_in_flight(input logic [FF_ADDR_W-1:0] addr);
    return shadow_in_flight(addr[FF_ADDR_W-1:FF_STRIDE_LOG2]);
  endfunction

  // ==========================================================================
  // Read path shadow
  // ==========================================================================
  logic [RAM_RD_LAT-1:0] fb_req_q;
  logic [RAM_RD_LAT-1:0] ff_req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb_req_q <= '0;
      ff_req_q <= '0;
    end else begin
      fb_req_q <= {fb_req_q[RAM_RD_LAT-2:0], fb_store_rd_en};
      ff_req_q <= {ff_req_q[RAM_RD_LAT-2:0], ff_store_rd_en};
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n && !init_q) begin
`ifdef CWK_PCD_FV_ATOMICITY
      // ----------------------------------------------------------------------
      // Set atomicity
      // ----------------------------------------------------------------------
      // no RAM word of a tone in flight, or admitted in this cycle, is written
      assert (!fb_ram_wr_en || !fb_addr_in_flight(fb_ram_wr_addr));
      assert (!ff_ram_wr_en || !ff_addr_in_flight(ff_ram_wr_addr));

      // a commit never starts for a tone in flight or being admitted, and
      // takes the oldest waiting packet
      assert (!commit_start || (candidate_valid && !shadow_in_flight(
        commit_tone
      ) && commit_tone == stage_tone_q[candidate_index]));

      // a commit writes exactly its set, word by word, and nothing else is
      // written after the fill
      assert (fill_busy_q || fb_ram_wr_en == expect_fb);
      assert (fill_busy_q || ff_ram_wr_en == expect_ff);
      assert (!expect_fb || fb_ram_wr_addr == expect_fb_addr);
      assert (!expect_ff || ff_ram_wr_addr == expect_ff_addr);
      assert (!(expect_fb || expect_ff) || !fill_busy_q);
`endif

`ifdef CWK_PCD_FV_DATA
      // every word a commit writes is the word its packet brought
      assert (!expect_fb_watch || fb_ram_wr_data[watch_bit_q] == expect_data);
      assert (!expect_ff_watch || ff_ram_wr_data[watch_bit_q] == expect_data);
`endif

`ifdef CWK_PCD_FV_NO_LOSS
      // ----------------------------------------------------------------------
      // No loss
      // ----------------------------------------------------------------------
      // every packet is taken or dropped once, at its end
      assert (store_reg_packet_ok == packet_good_q);
      assert (store_reg_packet_drop == packet_bad_q);
      assert (!packet_good || stage_count_q < 2'd2);

      // the pending set lists exactly the staged packets
      assert (store_reg_stage_count == stage_count_q);
      for (int n = 0; n < 2; n++) begin
        if (int'(n) < int'(stage_count_q)) begin
          assert (was_pending_now(stage_tone_q[n]));
        end
      end
      assert (store_reg_commit == release_head);

      // the oldest waiting packet commits in the first cycle it may
      assert (commit_start == (candidate_valid && !commit_busy && !shadow_in_flight(
        stage_tone_q[candidate_index]
      )));

      // the stream is ready whenever a buffer is free after the fill
      assert (s_coef_tready == (!store_all_fill_busy
                                && (shadow_discard_q || stage_count_q < 2'd2)));

      // every started tone leaves the flight set exactly once
      for (int slot = 0; slot < TONE_SLOTS; slot++) begin
        assert (u_dut.flight_valid[slot] == shadow_flight_q[slot]);
        assert (!shadow_flight_q[slot] || u_dut.flight_tone[slot] == shadow_tone_q[slot]);
      end

      // ----------------------------------------------------------------------
      // Read ports
      // ----------------------------------------------------------------------
      assert (store_fb_rd_valid == fb_req_q[RAM_RD_LAT-1]);
      assert (store_ff_rd_valid == ff_req_q[RAM_RD_LAT-1]);
`endif

      // ----------------------------------------------------------------------
      // Reachability
      // ----------------------------------------------------------------------
      cover (commit_start && stage_count_q == 2'd2);
      cover (candidate_valid && shadow_in_flight(stage_tone_q[candidate_index]));
      cover (packet_good && ing_all_start_valid && ing_all_start.tone == shadow_hdr_tone_q[TONE_W-1:0]);
      cover (packet_bad && shadow_discard_q == 1'b0 && !s_coef_tlast);
      cover (release_head && commit_start);
      cover (expect_ff_watch && u_dut.u_commit.d_buf_q);
    end
  end

  function automatic logic was_pending_now(input logic [TONE_W-1:0] tone);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b < STAGE_PKTS; b++) begin
      hit |= store_ing_pending[b].valid && store_ing_pending[b].tone == tone;
    end
    return hit;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
