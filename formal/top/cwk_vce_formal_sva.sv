// ============================================================================
// cwk_vce_formal_sva.sv : block-level ordering, epoch and progress checks
// ============================================================================

module cwk_vce_formal_sva
  import cwk_vce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // streams
    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic [     DATA_W-1:0] s_axis_tdata,
    input logic [ TUSER_IN_W-1:0] s_axis_tuser,
    input logic                   s_axis_tlast,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic [     DATA_W-1:0] m_axis_tdata,
    input logic [TUSER_OUT_W-1:0] m_axis_tuser,
    input logic                   m_axis_tlast,

    // Only the tone field of write addresses and entries is checked
    /* verilator lint_off UNUSEDSIGNAL */

    // RAM ports
    input logic                   coef_ram_rd_en,
    input logic [COEF_ADDR_W-1:0] coef_ram_rd_addr,
    input logic                   coef_ram_wr_en,
    input logic [COEF_ADDR_W-1:0] coef_ram_wr_addr,
    input logic                   tap_ram_rd_en,
    input logic [ TAP_ADDR_W-1:0] tap_ram_rd_addr,

    // flight, order and commit events
    input logic                         ing_store_flight_start,
    input logic       [     TONE_W-1:0] ing_store_flight_tone,
    input logic                         canc_store_flight_end,
    input logic       [     TONE_W-1:0] canc_store_flight_tone,
    input logic                         canc_store_rd_en,
    input logic       [COEF_ADDR_W-1:0] canc_store_rd_addr,
    input logic                         ing_store_rd_en,
    input logic       [ TAP_ADDR_W-1:0] ing_store_rd_addr,
    input logic                         ing_egr_push,
    input egr_entry_t                   ing_egr_entry,
    input logic                         upd_store_commit_req,
    input logic                         store_upd_commit_gnt,
    input logic       [     TONE_W-1:0] store_ing_commit_tone,
    input logic                         upd_store_tap_wr_en,
    input logic       [ TAP_ADDR_W-1:0] upd_store_tap_wr_addr,
    input logic                         upd_store_pass_done,
    input logic                         reg_store_host_req,
    input logic                         reg_store_host_write,
    input logic                         reg_store_host_ram,
    input logic       [           16:0] reg_store_host_addr,
    input logic                         store_reg_host_done,
    input logic                         store_upd_coef_rd_gnt,
    input logic                         upd_store_coef_rd_req,
    input logic                         store_upd_tap_rd_gnt,
    input logic                         upd_store_tap_rd_req,
    input logic                         store_ing_commit_pending,
    input logic                         host_read_go,
    input logic                         host_write_go,
    input logic       [COEF_ADDR_W-1:0] upd_store_coef_rd_addr,
    input logic                         upd_store_coef_wr_en,
    input logic       [COEF_ADDR_W-1:0] upd_store_coef_wr_addr,
    input logic                         ef_store_wr_en,
    input logic                         fill_coef_wr_en,

    // verdicts, which the proofs take as free inputs
    input logic     mon_upd_valid,
    input verdict_t mon_upd_verdict,
    input logic     upd_all_pass_active
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Bounds
  // ==========================================================================
  localparam int INSIDE_MAX = EGR_DEPTH + 3;
  localparam int INSIDE_W = $clog2(INSIDE_MAX + 1);
  localparam int ENTRIES_MAX = EGR_DEPTH + 1;
  localparam int FLIGHT_MAX = 3;
  localparam int FLIGHT_W = 3;
  // The commit bound is the one proved at 2 lines and 4 tones. At larger
  // sizes a commit wait depends on the source's pacing and on the pass's free
  // read slots, so there it only catches a commit that never ends.
  localparam bit PROOF_SIZE = NUM_LINES <= 2 && MAX_TONES <= 4;
  localparam int COMMIT_BOUND = PROOF_SIZE ? 24 : 4096;
  // A host access waits only for the holds the specification names, and
  // then completes after its own fixed latency.
  localparam int HOST_WRITE_LAT = 1;
  localparam int HOST_READ_LAT = RAM_RD_LAT + 1;
  localparam int TAP_READ_AHEAD = 3;
  // A pass read is granted in every cycle the canceller leaves free, and
  // the canceller reads at most W cycles in a row.
  localparam int PASS_READ_WAIT = COEF_WORDS;
  // The zero fill goes ahead of a host write for up to W writes a tone.
  localparam int HOST_FILL_MAX = MAX_TONES * COEF_WORDS;
  localparam int HOST_FILL_W = $clog2(HOST_FILL_MAX + 2);
  localparam int HOST_WATCHDOG = 16384;
  localparam int WAIT_W = PROOF_SIZE ? 8 : 16;

  tuser_out_t out_user;
  logic       in_accept;
  logic       out_accept;

  assign out_user   = tuser_out_t'(m_axis_tuser);
  assign in_accept  = s_axis_tvalid && s_axis_tready;
  assign out_accept = m_axis_tvalid && m_axis_tready;

  // ==========================================================================
  // Stream scoreboard
  // ==========================================================================
  // Every accepted beat is queued with its sideband and data, and egress
  // must present the queue head.
  typedef struct packed {
    logic [DATA_W-1:0] data;
    tuser_in_t         user;
    logic              last;
  } seen_beat_t;

  localparam int SEEN_DEPTH = 32;
  localparam int SEEN_PTR_W = $clog2(SEEN_DEPTH);

  seen_beat_t                  seen_q    [SEEN_DEPTH];
  logic       [SEEN_PTR_W-1:0] seen_wr_q;
  logic       [SEEN_PTR_W-1:0] seen_rd_q;
  logic       [  INSIDE_W-1:0] inside_q;
  seen_beat_t                  seen_head;

  assign seen_head = seen_q[seen_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_wr_q <= '0;
      seen_rd_q <= '0;
      inside_q  <= '0;
    end else begin
      if (in_accept) seen_wr_q <= seen_wr_q + SEEN_PTR_W'(1);
      if (out_accept) seen_rd_q <= seen_rd_q + SEEN_PTR_W'(1);
      inside_q <= inside_q + INSIDE_W'(in_accept) - INSIDE_W'(out_accept);
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      seen_q[seen_wr_q] <= {s_axis_tdata, tuser_in_t'(s_axis_tuser), s_axis_tlast};
    end
  end

  a_stream_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) out_accept |-> inside_q != '0);

  a_stream_inside_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inside_q <= INSIDE_W'(INSIDE_MAX));

  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_accept |-> (out_user.in == seen_head.user) && (m_axis_tlast == seen_head.last));

  a_stream_bypass_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_accept && out_user.bypass |-> m_axis_tdata == seen_head.data);

  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  // ==========================================================================
  // Order entries carry their epoch tag to egress
  // ==========================================================================
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic               bypass;
  } seen_entry_t;

  seen_entry_t                  entry_q    [SEEN_DEPTH];
  logic        [SEEN_PTR_W-1:0] entry_wr_q;
  logic        [SEEN_PTR_W-1:0] entry_rd_q;
  logic        [  INSIDE_W-1:0] entries_q;
  seen_entry_t                  entry_head;

  assign entry_head = entry_q[entry_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_wr_q <= '0;
      entry_rd_q <= '0;
      entries_q  <= '0;
    end else begin
      if (ing_egr_push) entry_wr_q <= entry_wr_q + SEEN_PTR_W'(1);
      if (out_accept) entry_rd_q <= entry_rd_q + SEEN_PTR_W'(1);
      entries_q <= entries_q + INSIDE_W'(ing_egr_push) - INSIDE_W'(out_accept);
    end
  end

  always_ff @(posedge clk) begin
    if (ing_egr_push) begin
      entry_q[entry_wr_q] <= {ing_egr_entry.epoch, ing_egr_entry.bypass};
    end
  end

  a_entry_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) out_accept |-> entries_q != '0);

  a_entry_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (entries_q <= INSIDE_W'(ENTRIES_MAX)) && (entries_q <= inside_q));

  a_entry_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_accept |-> (out_user.epoch == entry_head.epoch) && (!entry_head.bypass || out_user.bypass));

  // ==========================================================================
  // Flight set per tone
  // ==========================================================================
  logic [FLIGHT_W-1:0] tone_flights_q[MAX_TONES];
  logic [FLIGHT_W-1:0] all_flights_q;
  logic                committed_q   [MAX_TONES];
  logic [ EPOCH_W-1:0] epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_flights_q <= '0;
      epoch_q       <= '0;
      for (int tone = 0; tone < MAX_TONES; tone++) begin
        tone_flights_q[tone] <= '0;
        committed_q[tone]    <= 1'b0;
      end
    end else begin
      all_flights_q <= all_flights_q + FLIGHT_W'(ing_store_flight_start)
                       - FLIGHT_W'(canc_store_flight_end);
      for (int tone = 0; tone < MAX_TONES; tone++) begin
        tone_flights_q[tone] <= tone_flights_q[tone]
            + FLIGHT_W'(ing_store_flight_start && (ing_store_flight_tone == TONE_W'(tone)))
            - FLIGHT_W'(canc_store_flight_end && (canc_store_flight_tone == TONE_W'(tone)));
      end
      if (upd_store_pass_done) begin
        epoch_q <= epoch_q + EPOCH_W'(1);
        for (int tone = 0; tone < MAX_TONES; tone++) committed_q[tone] <= 1'b0;
      end else if (store_upd_commit_gnt) begin
        committed_q[store_ing_commit_tone] <= 1'b1;
      end
    end
  end

  function automatic logic in_flight(input logic [TONE_W-1:0] tone);
    return (tone_flights_q[tone] != '0)
           || (ing_store_flight_start && (ing_store_flight_tone == tone));
  endfunction

  // flight seen by the RAM port, one cycle after the store
  logic [MAX_TONES-1:0] port_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_flight_q <= '0;
    end else begin
      for (int tone = 0; tone < MAX_TONES; tone++) begin
        port_flight_q[tone] <= in_flight(TONE_W'(tone));
      end
    end
  end

  logic [TONE_W-1:0] coef_wr_tone;
  logic [TONE_W-1:0] canc_rd_tone;
  logic [TONE_W-1:0] ing_rd_tone;
  logic [TONE_W-1:0] tap_wr_tone;

  assign coef_wr_tone = coef_ram_wr_addr[COEF_ADDR_W-1-:TONE_W];
  assign canc_rd_tone = canc_store_rd_addr[COEF_ADDR_W-1-:TONE_W];
  assign ing_rd_tone  = ing_store_rd_addr[GROUP_W+:TONE_W];
  assign tap_wr_tone  = upd_store_tap_wr_addr[GROUP_W+:TONE_W];

  // ==========================================================================
  // Epoch atomicity
  // ==========================================================================
  a_epoch_no_write_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    coef_ram_wr_en |-> !port_flight_q[coef_wr_tone]);

  a_epoch_no_tap_commit_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_tap_wr_en && !upd_store_tap_wr_addr[TAP_ADDR_W-1] |-> !in_flight(
      tap_wr_tone
  ));

  a_epoch_coef_read_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    canc_store_rd_en |-> tone_flights_q[canc_rd_tone] != '0);

  a_epoch_tap_read_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ing_store_rd_en |-> in_flight(ing_rd_tone));

  a_epoch_grant_out_of_flight :
  assert property (@(posedge clk) disable iff (!rst_n) store_upd_commit_gnt |-> !in_flight(
      store_ing_commit_tone
  ));

  a_epoch_one_commit_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_upd_commit_gnt |-> !committed_q[store_ing_commit_tone]);

  a_epoch_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_store_flight_start |->
      ing_egr_entry.epoch == epoch_q + EPOCH_W'(committed_q[ing_store_flight_tone]));

  // ==========================================================================
  // Flight set and streaming reads
  // ==========================================================================
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) all_flights_q <= FLIGHT_W'(FLIGHT_MAX));

  a_flight_end_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    canc_store_flight_end |-> tone_flights_q[canc_store_flight_tone] != '0);

  a_flight_coef_read_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    canc_store_rd_en |=> coef_ram_rd_en && (coef_ram_rd_addr == $past(
      canc_store_rd_addr
  )));

  a_flight_tap_read_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_store_rd_en |=> tap_ram_rd_en && (tap_ram_rd_addr == $past(
      ing_store_rd_addr
  )));

  // ==========================================================================
  // Progress
  // ==========================================================================
  logic                   host_busy_q;
  logic [     WAIT_W-1:0] commit_wait_q;
  logic [     WAIT_W-1:0] host_free_q;
  logic [           15:0] host_wait_q;
  logic [HOST_FILL_W-1:0] host_fill_q;

  // host access fields at the request
  logic              host_write_q;
  logic              host_ram_q;
  logic [TONE_W-1:0] host_tone_q;
  logic              host_taps_q;

  always_ff @(posedge clk) begin
    if (reg_store_host_req) begin
      host_write_q <= reg_store_host_write;
      host_ram_q   <= reg_store_host_ram;
      host_tone_q  <= reg_store_host_ram ? reg_store_host_addr[GROUP_W+:TONE_W] :
                                           reg_store_host_addr[COEF_STRIDE_LOG2+:TONE_W];
      host_taps_q  <= !reg_store_host_addr[TAP_ADDR_W-1];
    end
  end

  // pass reads and commits of every tone
  logic [MAX_TONES-1:0]               pass_read_q;
  logic [MAX_TONES-1:0]               pass_committed_q;
  logic [   TONE_W-1:0]               upd_read_tone;
  logic                               burst_last;
  logic [   TONE_W-1:0]               burst_tone;

  assign upd_read_tone = upd_store_coef_rd_addr[COEF_ADDR_W-1-:TONE_W];
  assign burst_last = upd_store_coef_wr_en
                   && (upd_store_coef_wr_addr[COEF_STRIDE_LOG2-1:0]
                       == COEF_STRIDE_LOG2'(COEF_WORDS - 1));
  assign burst_tone = upd_store_coef_wr_addr[COEF_ADDR_W-1-:TONE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_read_q      <= '0;
      pass_committed_q <= '0;
    end else begin
      for (int tone = 0; tone < MAX_TONES; tone++) begin
        if (!upd_all_pass_active) begin
          pass_read_q[tone]      <= 1'b0;
          pass_committed_q[tone] <= 1'b0;
        end else if (burst_last && (burst_tone == TONE_W'(tone))) begin
          pass_read_q[tone]      <= 1'b0;
          pass_committed_q[tone] <= 1'b1;
        end else if (store_upd_coef_rd_gnt && (upd_read_tone == TONE_W'(tone))) begin
          pass_read_q[tone] <= 1'b1;
        end
      end
    end
  end

  // pass read requests of this cycle and the one before
  logic              upd_read_req_q;
  logic [TONE_W-1:0] upd_read_req_tone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_read_req_q      <= 1'b0;
      upd_read_req_tone_q <= '0;
    end else begin
      upd_read_req_q      <= upd_store_coef_rd_req;
      upd_read_req_tone_q <= upd_read_tone;
    end
  end

  // tones whose first coefficient read the pass has been granted, which
  // come in ascending order
  logic [TONE_CNT_W-1:0] pass_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_started_q <= '0;
    end else if (!upd_all_pass_active) begin
      pass_started_q <= '0;
    end else if (store_upd_coef_rd_gnt && ({1'b0, upd_read_tone} >= pass_started_q)) begin
      pass_started_q <= {1'b0, upd_read_tone} + TONE_CNT_W'(1);
    end
  end

  // waits the specification allows
  logic host_in_flight;
  logic host_uncommitted;
  logic host_slot_taken;
  logic host_may_wait;

  assign host_in_flight = in_flight(host_tone_q)
                       || (store_ing_commit_pending && (store_ing_commit_tone == host_tone_q));
  assign host_uncommitted = host_ram_q ?
      (FEQ_TRACK_EN && upd_all_pass_active && !pass_committed_q[host_tone_q]
       && ({1'b0, host_tone_q} < pass_started_q + TONE_CNT_W'(TAP_READ_AHEAD))) :
      (pass_read_q[host_tone_q]
       || (upd_store_coef_rd_req && (upd_read_tone == host_tone_q))
       || (upd_read_req_q && (upd_read_req_tone_q == host_tone_q)));

  always_comb begin
    unique case ({host_write_q, host_ram_q})
      2'b00:   host_slot_taken = canc_store_rd_en || upd_store_coef_rd_req;
      2'b01:   host_slot_taken = ing_store_rd_en || upd_store_tap_rd_req;
      2'b10:   host_slot_taken = upd_store_coef_wr_en || fill_coef_wr_en;
      default: host_slot_taken = ef_store_wr_en || upd_store_tap_wr_en;
    endcase
  end

  assign host_may_wait = host_slot_taken
                      || (host_write_q && (!host_ram_q || host_taps_q)
                          && (host_in_flight || host_uncommitted));

  // The access takes its slot in the go cycle and completes a fixed latency
  // later, so the wait counts only cycles before the go.
  logic              host_go;
  logic              host_gone_q;
  logic [WAIT_W-1:0] host_since_go_q;
  logic [WAIT_W-1:0] host_latency;
  logic [WAIT_W-1:0] upd_read_wait_q;
  logic              host_coef_read;
  logic              host_tap_read;

  assign host_go = host_read_go || host_write_go;
  assign host_coef_read = host_read_go && !host_ram_q;
  assign host_tap_read = host_read_go && host_ram_q;
  assign host_latency = host_write_q ? WAIT_W'(HOST_WRITE_LAT) : WAIT_W'(HOST_READ_LAT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q     <= 1'b0;
      host_gone_q     <= 1'b0;
      host_since_go_q <= '0;
      commit_wait_q   <= '0;
      host_free_q     <= '0;
      host_wait_q     <= '0;
      host_fill_q     <= '0;
      upd_read_wait_q <= '0;
    end else begin
      commit_wait_q <= (upd_store_commit_req && !store_upd_commit_gnt && (commit_wait_q != '1)) ?
          commit_wait_q + WAIT_W'(1) : '0;
      upd_read_wait_q <= (upd_store_coef_rd_req && !store_upd_coef_rd_gnt
                          && (upd_read_wait_q != '1)) ? upd_read_wait_q + WAIT_W'(1) : '0;
      if (reg_store_host_req || store_reg_host_done) host_busy_q <= reg_store_host_req;
      if (reg_store_host_req || store_reg_host_done || host_go) host_gone_q <= host_go;
      if (host_go) begin
        host_since_go_q <= WAIT_W'(1);
      end else if (host_gone_q && (host_since_go_q != '1)) begin
        host_since_go_q <= host_since_go_q + WAIT_W'(1);
      end
      if (reg_store_host_req) begin
        host_free_q <= '0;
      end else if (host_busy_q && !store_reg_host_done && !host_gone_q && !host_go
                   && !host_may_wait && (host_free_q != '1)) begin
        host_free_q <= host_free_q + WAIT_W'(1);
      end
      // Fill writes ahead of the access are counted apart from other waits.
      // A read is not counted while a pass runs, because at full load it can
      // wait for the whole pass.
      if (!host_busy_q || store_reg_host_done) begin
        host_wait_q <= '0;
        host_fill_q <= '0;
      end else if (fill_coef_wr_en) begin
        if (host_fill_q != '1) host_fill_q <= host_fill_q + HOST_FILL_W'(1);
      end else if ((host_write_q || !upd_all_pass_active) && (host_wait_q != '1)) begin
        host_wait_q <= host_wait_q + 16'd1;
      end
    end
  end

  a_progress_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_wait_q <= WAIT_W'(COMMIT_BOUND));

  a_progress_host :
  assert property (@(posedge clk) disable iff (!rst_n) host_free_q == '0)
  else $error("host access waits with no named hold");

  a_progress_host_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (store_reg_host_done |-> host_gone_q && (host_since_go_q == host_latency))
    and (host_gone_q |-> host_since_go_q <= host_latency));

  a_pass_read_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_coef_rd_req && !canc_store_rd_en |-> store_upd_coef_rd_gnt)
  else $error("pass read refused a free coefficient read slot");

  a_pass_tap_read_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_tap_rd_req && !ing_store_rd_en |-> store_upd_tap_rd_gnt)
  else $error("pass read refused a free tap read slot");

  a_progress_host_pass_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_read_wait_q <= WAIT_W'(PASS_READ_WAIT))
  else $error("pass read waited %0d cycles for a coefficient read slot", upd_read_wait_q);

  a_host_read_behind_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_coef_read |-> !upd_store_coef_rd_req) and (host_tap_read |-> !upd_store_tap_rd_req))
  else $error("host read took a slot that a pass read request wanted");

  a_progress_host_watchdog :
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_wait_q <= 16'(HOST_WATCHDOG)) && (host_fill_q <= HOST_FILL_W'(HOST_FILL_MAX)));

  // No verdict while a pass runs or in the cycle it ends, because a sync
  // symbol whose first result meets a running pass overruns and sends none.
  localparam int VERDICT_GAP = 1;
  localparam int GAP_W = $clog2(VERDICT_GAP + 1);

  logic [GAP_W-1:0] since_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pass_q <= GAP_W'(VERDICT_GAP);
    end else if (upd_all_pass_active) begin
      since_pass_q <= '0;
    end else if (since_pass_q != GAP_W'(VERDICT_GAP)) begin
      since_pass_q <= since_pass_q + GAP_W'(1);
    end
  end

  a_verdict_after_pass_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_upd_valid |-> since_pass_q == GAP_W'(VERDICT_GAP))
  else $error("verdict while a pass runs or in the cycle it ends");

  // The running pass reads the error buffer, so a write now would give it
  // the errors of two sync symbols.
  a_error_store_outside_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    ef_store_wr_en |-> !upd_all_pass_active)
  else $error("error buffer written while a pass runs");

  // ==========================================================================
  // Verdicts as the proofs take them
  // ==========================================================================
  // The epoch and progress proofs cut the verdict to a free value whose tone
  // count is one the ingress can deliver. This holds the real verdicts to it.
  a_verdict_tone_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_upd_valid |-> mon_upd_verdict.tone_count <= TONE_CNT_W'(MAX_TONES));

  a_verdict_tones_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_upd_valid |-> mon_upd_verdict.tone_count != '0);

endmodule

bind cwk_vce cwk_vce_formal_sva u_formal_sva (
    .clk                      (clk),
    .rst_n                    (rst_n_sync),
    .s_axis_tvalid            (s_axis_tvalid),
    .s_axis_tready            (s_axis_tready),
    .s_axis_tdata             (s_axis_tdata),
    .s_axis_tuser             (s_axis_tuser),
    .s_axis_tlast             (s_axis_tlast),
    .m_axis_tvalid            (m_axis_tvalid),
    .m_axis_tready            (m_axis_tready),
    .m_axis_tdata             (m_axis_tdata),
    .m_axis_tuser             (m_axis_tuser),
    .m_axis_tlast             (m_axis_tlast),
    .coef_ram_rd_en           (coef_ram_rd_en),
    .coef_ram_rd_addr         (coef_ram_rd_addr),
    .coef_ram_wr_en           (coef_ram_wr_en),
    .coef_ram_wr_addr         (coef_ram_wr_addr),
    .tap_ram_rd_en            (tap_ram_rd_en),
    .tap_ram_rd_addr          (tap_ram_rd_addr),
    .ing_store_flight_start   (ing_store_flight_start),
    .ing_store_flight_tone    (ing_store_flight_tone),
    .canc_store_flight_end    (canc_store_flight_end),
    .canc_store_flight_tone   (canc_store_flight_tone),
    .canc_store_rd_en         (canc_store_rd_en),
    .canc_store_rd_addr       (canc_store_rd_addr),
    .ing_store_rd_en          (ing_store_rd_en),
    .ing_store_rd_addr        (ing_store_rd_addr),
    .ing_egr_push             (ing_egr_push),
    .ing_egr_entry            (ing_egr_entry),
    .upd_store_commit_req     (upd_store_commit_req),
    .store_upd_commit_gnt     (store_upd_commit_gnt),
    .store_ing_commit_tone    (store_ing_commit_tone),
    .upd_store_tap_wr_en      (upd_store_tap_wr_en),
    .upd_store_tap_wr_addr    (upd_store_tap_wr_addr),
    .upd_store_pass_done      (upd_store_pass_done),
    .reg_store_host_req       (reg_store_host_req),
    .reg_store_host_write     (reg_store_host_write),
    .reg_store_host_ram       (reg_store_host_ram),
    .reg_store_host_addr      (reg_store_host_addr),
    .store_reg_host_done      (store_reg_host_done),
    .store_upd_coef_rd_gnt    (store_upd_coef_rd_gnt),
    .upd_store_coef_rd_req    (upd_store_coef_rd_req),
    .store_upd_tap_rd_gnt     (store_upd_tap_rd_gnt),
    .upd_store_tap_rd_req     (upd_store_tap_rd_req),
    .store_ing_commit_pending (store_ing_commit_pending),
    .host_read_go             (u_coef_store.u_host.read_go),
    .host_write_go            (u_coef_store.u_host.write_go),
    .upd_store_coef_rd_addr   (upd_store_coef_rd_addr),
    .upd_store_coef_wr_en     (upd_store_coef_wr_en),
    .upd_store_coef_wr_addr   (upd_store_coef_wr_addr),
    .ef_store_wr_en           (ef_store_wr_en),
    .fill_coef_wr_en          (u_coef_store.u_host.fill_go),
    .mon_upd_valid            (mon_upd_valid),
    .mon_upd_verdict          (mon_upd_verdict),
    .upd_all_pass_active      (upd_all_pass_active)
);
