// ============================================================================
// cwk_vce_formal.sv : proof harness of the whole block
// ============================================================================

module cwk_vce_formal
  import cwk_vce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ingress stream
    input logic                  s_axis_tvalid,
    input logic [    DATA_W-1:0] s_axis_tdata,
    input logic [TUSER_IN_W-1:0] s_axis_tuser,
    input logic                  s_axis_tlast,

    // egress stream
    input logic m_axis_tready,

    // APB4 slave
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,

    // RAM read data
    input logic [DATA_W-1:0] coef_ram_rd_data,
    input logic [DATA_W-1:0] tap_ram_rd_data,

    // choice of the watched beat, order entry and tone
    input logic              watch_beat,
    input logic              watch_entry,
    input logic [TONE_W-1:0] watch_tone
);

  // Each task reads only the signals and bounds of its own properties
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Bounds
  // ==========================================================================
  // Beats inside the block: skid entry, admission register, order FIFO and
  // output register.
  localparam int INSIDE_MAX = EGR_DEPTH + 3;
  localparam int INSIDE_W = $clog2(INSIDE_MAX + 1);
  localparam int ENTRIES_MAX = EGR_DEPTH + 1;
  localparam int FLIGHT_MAX = 3;
  localparam int FLIGHT_W = 3;
  // A commit can wait for a first beat of its tone accepted just before its
  // request, which waits in admission for the lanes, and then for that
  // tone's flight.
`ifndef CWK_VCE_FORMAL_COMMIT_BOUND
  `define CWK_VCE_FORMAL_COMMIT_BOUND 24
`endif
  localparam int COMMIT_BOUND = `CWK_VCE_FORMAL_COMMIT_BOUND;
  // A host access waits only for the holds the specification names, and
  // then completes after its own fixed latency.
  localparam int HOST_WRITE_LAT = 1;
  localparam int HOST_READ_LAT = RAM_RD_LAT + 1;
  localparam int TAP_READ_AHEAD = 3;
  // A pass read is granted in every cycle the canceller leaves free, and
  // the canceller reads at most W cycles in a row.
  localparam int PASS_READ_WAIT = COEF_WORDS;
  localparam int WAIT_W = 8;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                   s_axis_tready;
  logic                   m_axis_tvalid;
  logic [     DATA_W-1:0] m_axis_tdata;
  logic [TUSER_OUT_W-1:0] m_axis_tuser;
  logic                   m_axis_tlast;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;
  logic                   coef_ram_rd_en;
  logic [COEF_ADDR_W-1:0] coef_ram_rd_addr;
  logic                   coef_ram_wr_en;
  logic [COEF_ADDR_W-1:0] coef_ram_wr_addr;
  logic [     DATA_W-1:0] coef_ram_wr_data;
  logic                   tap_ram_rd_en;
  logic [ TAP_ADDR_W-1:0] tap_ram_rd_addr;
  logic                   tap_ram_wr_en;
  logic [ TAP_ADDR_W-1:0] tap_ram_wr_addr;
  logic [     DATA_W-1:0] tap_ram_wr_data;

  cwk_vce u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tuser    (s_axis_tuser),
      .s_axis_tlast    (s_axis_tlast),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tlast    (m_axis_tlast),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .coef_ram_rd_en  (coef_ram_rd_en),
      .coef_ram_rd_addr(coef_ram_rd_addr),
      .coef_ram_rd_data(coef_ram_rd_data),
      .coef_ram_wr_en  (coef_ram_wr_en),
      .coef_ram_wr_addr(coef_ram_wr_addr),
      .coef_ram_wr_data(coef_ram_wr_data),
      .tap_ram_rd_en   (tap_ram_rd_en),
      .tap_ram_rd_addr (tap_ram_rd_addr),
      .tap_ram_rd_data (tap_ram_rd_data),
      .tap_ram_wr_en   (tap_ram_wr_en),
      .tap_ram_wr_addr (tap_ram_wr_addr),
      .tap_ram_wr_data (tap_ram_wr_data)
  );

  // ==========================================================================
  // Internal events
  // ==========================================================================
  logic                         ing_flight_start;
  logic       [     TONE_W-1:0] ing_flight_tone;
  logic                         canc_flight_end;
  logic       [     TONE_W-1:0] canc_flight_tone;
  logic                         canc_rd_en;
  logic       [COEF_ADDR_W-1:0] canc_rd_addr;
  logic                         ing_rd_en;
  logic       [ TAP_ADDR_W-1:0] ing_rd_addr;
  logic                         ing_push;
  egr_entry_t                   ing_entry;
  logic                         commit_req;
  logic                         commit_gnt;
  logic       [     TONE_W-1:0] commit_tone;
  logic                         commit_tap_wr_en;
  logic       [ TAP_ADDR_W-1:0] commit_tap_wr_addr;
  logic                         pass_done;
  logic                         host_req;
  logic                         host_done;
  logic                         design_ready;

  assign ing_flight_start   = u_dut.ing_store_flight_start;
  assign ing_flight_tone    = u_dut.ing_store_flight_tone;
  assign canc_flight_end    = u_dut.canc_store_flight_end;
  assign canc_flight_tone   = u_dut.canc_store_flight_tone;
  assign canc_rd_en         = u_dut.canc_store_rd_en;
  assign canc_rd_addr       = u_dut.canc_store_rd_addr;
  assign ing_rd_en          = u_dut.ing_store_rd_en;
  assign ing_rd_addr        = u_dut.ing_store_rd_addr;
  assign ing_push           = u_dut.ing_egr_push;
  assign ing_entry          = u_dut.ing_egr_entry;
  assign commit_req         = u_dut.upd_store_commit_req;
  assign commit_gnt         = u_dut.store_upd_commit_gnt;
  assign commit_tone        = u_dut.store_ing_commit_tone;
  assign commit_tap_wr_en   = u_dut.upd_store_tap_wr_en;
  assign commit_tap_wr_addr = u_dut.upd_store_tap_wr_addr;
  assign pass_done          = u_dut.upd_store_pass_done;
  assign host_req           = u_dut.reg_store_host_req;
  assign host_done          = u_dut.store_reg_host_done;
  assign design_ready       = u_dut.rst_n_sync;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset is asserted in the first cycle only. The harness flag below is the
  // one register with an initial value, because the proof needs a first
  // cycle to hang the reset on.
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

  // ingress source holds a refused beat
  logic                  src_stall_q;
  logic [    DATA_W-1:0] src_data_q;
  logic [TUSER_IN_W-1:0] src_user_q;
  logic                  src_last_q;

  always_ff @(posedge clk) begin
    src_stall_q <= s_axis_tvalid && !s_axis_tready;
    src_data_q  <= s_axis_tdata;
    src_user_q  <= s_axis_tuser;
    src_last_q  <= s_axis_tlast;
  end

  always_ff @(posedge clk) begin
    if (!init_q && src_stall_q) begin
      assume (s_axis_tvalid);
`ifdef CWK_VCE_FORMAL_DATA
      assume (s_axis_tdata == src_data_q);
`endif
      assume (s_axis_tuser == src_user_q);
      assume (s_axis_tlast == src_last_q);
    end
  end

  // APB master: setup, then access held until ready
  logic        apb_setup_q;
  logic        apb_wait_q;
  logic        apb_write_q;
  logic [11:0] apb_addr_q;
  logic [31:0] apb_wdata_q;
  logic [ 3:0] apb_strb_q;
  logic [ 2:0] apb_prot_q;

  always_ff @(posedge clk) begin
    apb_setup_q <= psel && !penable;
    apb_wait_q  <= psel && penable && !pready;
    apb_write_q <= pwrite;
    apb_addr_q  <= paddr;
    apb_wdata_q <= pwdata;
    apb_strb_q  <= pstrb;
    apb_prot_q  <= pprot;
  end

  always_ff @(posedge clk) begin
    if (!init_q) begin
      if (apb_setup_q || apb_wait_q) begin
        assume (psel && penable);
        assume (pwrite == apb_write_q);
        assume (paddr == apb_addr_q);
        assume (pwdata == apb_wdata_q);
        assume (pstrb == apb_strb_q);
        assume (pprot == apb_prot_q);
      end else begin
        assume (!penable);
      end
    end
  end

  always_comb begin
    if (init_q) assume (!penable);
  end

`ifdef CWK_VCE_FORMAL_QUIET
  // stream task: software stays idle, so the block runs its reset setup
  always_comb begin
    assume (!psel);
  end
`endif

`ifdef CWK_VCE_FORMAL_BUSY
  // progress task: the source never pauses and egress never stalls
  always_comb begin
    if (design_ready) begin
      assume (s_axis_tvalid);
      assume (m_axis_tready);
    end
  end
`endif

`ifdef CWK_VCE_FORMAL_FREE_VERDICT
  // The monitor's verdict is cut to a free value in the epoch and progress
  // tasks, so a pass can start at any time. Its tone count must still be one
  // the ingress can deliver, or a pass would wrap onto tone 0 or never end.
  verdict_t free_verdict;

  assign free_verdict = u_dut.mon_upd_verdict;

  always_comb begin
    assume (free_verdict.tone_count <= TONE_CNT_W'(MAX_TONES));
    assume (free_verdict.tone_count != '0);
  end

`ifdef CWK_VCE_FORMAL_BUSY
  // No verdict while a pass runs or in the cycle it ends. This is the rule
  // the design keeps, and the block-level checker asserts it in every test.
  localparam int VERDICT_GAP = 1;
  localparam int GAP_W = $clog2(VERDICT_GAP + 1);

  logic [GAP_W-1:0] since_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pass_q <= GAP_W'(VERDICT_GAP);
    end else if (u_dut.upd_all_pass_active) begin
      since_pass_q <= '0;
    end else if (since_pass_q != GAP_W'(VERDICT_GAP)) begin
      since_pass_q <= since_pass_q + GAP_W'(1);
    end
  end

  always_comb begin
    if (since_pass_q != GAP_W'(VERDICT_GAP)) assume (!u_dut.mon_upd_valid);
  end
`endif
`endif

  // ==========================================================================
  // Stream: nothing lost, duplicated or reordered
  // ==========================================================================
  // The watched beat is any one accepted beat. The beats ahead of it are
  // counted at its acceptance and counted down at egress, so the beat that
  // leaves when the count is spent must be the watched one.
  logic                        in_accept;
  logic                        out_accept;
  logic       [  INSIDE_W-1:0] inside_q;
  logic                        beat_armed_q;
  logic                        beat_done_q;
  logic       [  INSIDE_W-1:0] beat_ahead_q;
  logic       [TUSER_IN_W-1:0] beat_user_q;
  logic                        beat_last_q;
  logic                        beat_take;
  logic                        beat_leaves;
  tuser_out_t                  out_user;

  assign in_accept   = s_axis_tvalid && s_axis_tready;
  assign out_accept  = m_axis_tvalid && m_axis_tready;
  assign beat_take   = in_accept && watch_beat && !beat_armed_q && !beat_done_q;
  assign beat_leaves = out_accept && beat_armed_q && (beat_ahead_q == '0);
  assign out_user    = tuser_out_t'(m_axis_tuser);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q     <= '0;
      beat_armed_q <= 1'b0;
      beat_done_q  <= 1'b0;
      beat_ahead_q <= '0;
    end else begin
      inside_q <= inside_q + INSIDE_W'(in_accept) - INSIDE_W'(out_accept);
      if (beat_take) begin
        beat_armed_q <= 1'b1;
        beat_ahead_q <= inside_q - INSIDE_W'(out_accept);
      end else if (beat_leaves) begin
        beat_armed_q <= 1'b0;
        beat_done_q  <= 1'b1;
      end else if (out_accept && beat_armed_q) begin
        beat_ahead_q <= beat_ahead_q - INSIDE_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      beat_user_q <= s_axis_tuser;
      beat_last_q <= s_axis_tlast;
    end
  end

`ifdef CWK_VCE_FORMAL_DATA
  logic [DATA_W-1:0] beat_data_q;

  always_ff @(posedge clk) begin
    if (beat_take) beat_data_q <= s_axis_tdata;
  end
`endif

`ifdef CWK_VCE_FORMAL_STREAM
  always_ff @(posedge clk) begin
    if (!init_q) begin
      assert (!out_accept || (inside_q != '0));
      assert (inside_q <= INSIDE_W'(INSIDE_MAX));
      assert (!beat_armed_q || (beat_ahead_q < inside_q));
      if (beat_leaves) begin
        assert (out_user.in == tuser_in_t'(beat_user_q));
        assert (m_axis_tlast == beat_last_q);
`ifdef CWK_VCE_FORMAL_DATA
        if (out_user.bypass) assert (m_axis_tdata == beat_data_q);
`endif
      end
    end
  end
`endif

  // The watched order entry carries its epoch tag to egress, and a beat
  // that skipped the lanes leaves flagged as bypassed.
  logic [INSIDE_W-1:0] entries_q;
  logic                entry_armed_q;
  logic                entry_done_q;
  logic [INSIDE_W-1:0] entry_ahead_q;
  logic [ EPOCH_W-1:0] entry_epoch_q;
  logic                entry_bypass_q;
  logic                entry_take;
  logic                entry_leaves;

  assign entry_take   = ing_push && watch_entry && !entry_armed_q && !entry_done_q;
  assign entry_leaves = out_accept && entry_armed_q && (entry_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_q      <= '0;
      entry_armed_q  <= 1'b0;
      entry_done_q   <= 1'b0;
      entry_ahead_q  <= '0;
      entry_epoch_q  <= '0;
      entry_bypass_q <= 1'b0;
    end else begin
      entries_q <= entries_q + INSIDE_W'(ing_push) - INSIDE_W'(out_accept);
      if (entry_take) begin
        entry_armed_q  <= 1'b1;
        entry_ahead_q  <= entries_q - INSIDE_W'(out_accept);
        entry_epoch_q  <= ing_entry.epoch;
        entry_bypass_q <= ing_entry.bypass;
      end else if (entry_leaves) begin
        entry_armed_q <= 1'b0;
        entry_done_q  <= 1'b1;
      end else if (out_accept && entry_armed_q) begin
        entry_ahead_q <= entry_ahead_q - INSIDE_W'(1);
      end
    end
  end

`ifdef CWK_VCE_FORMAL_STREAM
  always_ff @(posedge clk) begin
    if (!init_q) begin
      assert (!out_accept || (entries_q != '0));
      assert (entries_q <= INSIDE_W'(ENTRIES_MAX));
      assert (entries_q <= inside_q);
      assert (!entry_armed_q || (entry_ahead_q < entries_q));
      if (entry_leaves) begin
        assert (out_user.epoch == entry_epoch_q);
        assert (!entry_bypass_q || out_user.bypass);
      end
    end
  end
`endif

  // egress holds a refused beat
  logic                   out_stall_q;
  logic [TUSER_OUT_W-1:0] out_user_q;
  logic                   out_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_stall_q <= 1'b0;
    end else begin
      out_stall_q <= m_axis_tvalid && !m_axis_tready;
    end
  end

  always_ff @(posedge clk) begin
    out_user_q <= m_axis_tuser;
    out_last_q <= m_axis_tlast;
  end

`ifdef CWK_VCE_FORMAL_DATA
  logic [DATA_W-1:0] out_data_q;

  always_ff @(posedge clk) begin
    out_data_q <= m_axis_tdata;
  end
`endif

`ifdef CWK_VCE_FORMAL_STREAM
  always_ff @(posedge clk) begin
    if (!init_q && out_stall_q) begin
      assert (m_axis_tvalid);
`ifdef CWK_VCE_FORMAL_DATA
      assert (m_axis_tdata == out_data_q);
`endif
      assert (m_axis_tuser == out_user_q);
      assert (m_axis_tlast == out_last_q);
    end
  end
`endif

  // ==========================================================================
  // Stream invariants
  // ==========================================================================
  // The counters and the watched beat and entry are tied to the places a
  // beat can sit in, from the oldest: output register, order FIFO,
  // admission register, skid entry. These make the stream properties
  // inductive and are proved with them.
  localparam int ORDER_PTR_W = $clog2(EGR_DEPTH);

  logic                         skid_valid;
  logic                         ready_flop;
  logic                         admit_valid;
  tuser_in_t                    admit_user;
  logic                         admit_last;
  tuser_in_t                    skid_user;
  logic                         skid_last;
  logic       [  EGR_CNT_W-1:0] order_count;
  logic       [ORDER_PTR_W-1:0] order_rd_ptr;
  logic       [ORDER_PTR_W-1:0] order_wr_ptr;
  logic                         order_empty;
  logic                         order_full;
  logic       [  EGR_CNT_W-1:0] order_free;
  egr_entry_t                   order_slot      [EGR_DEPTH];
  logic       [   INSIDE_W-1:0] held_beats;
  logic       [   INSIDE_W-1:0] out_beats;
  logic       [   INSIDE_W-1:0] order_beats;
  logic       [   INSIDE_W-1:0] beat_order_pos;
  logic       [   INSIDE_W-1:0] entry_order_pos;
  logic       [ORDER_PTR_W-1:0] beat_slot;
  logic       [ORDER_PTR_W-1:0] entry_slot;

  assign skid_valid   = u_dut.u_ingress.skid_valid_q;
  assign ready_flop   = u_dut.u_ingress.ready_q;
  assign admit_valid  = u_dut.u_ingress.admit_valid_q;
  assign admit_user   = u_dut.u_ingress.admit_beat_q.beat.user;
  assign admit_last   = u_dut.u_ingress.admit_beat_q.beat.last;
  assign skid_user    = u_dut.u_ingress.skid_beat_q.user;
  assign skid_last    = u_dut.u_ingress.skid_beat_q.last;
  assign order_count  = u_dut.u_egress.u_order_fifo.count;
  assign order_rd_ptr = u_dut.u_egress.u_order_fifo.rd_ptr_q;
  assign order_wr_ptr = u_dut.u_egress.u_order_fifo.wr_ptr_q;
  assign order_empty  = u_dut.u_egress.u_order_fifo.empty;
  assign order_full   = u_dut.u_egress.u_order_fifo.full;
  assign order_free   = u_dut.u_egress.egr_ing_free;

  for (genvar slot = 0; slot < EGR_DEPTH; slot++) begin : g_order_slot
    assign order_slot[slot] = egr_entry_t'(u_dut.u_egress.u_order_fifo.mem_q[slot]);
  end

  assign out_beats       = INSIDE_W'(m_axis_tvalid);
  assign order_beats     = INSIDE_W'(order_count);
  assign held_beats      = out_beats + order_beats + INSIDE_W'(admit_valid) + INSIDE_W'(skid_valid);
  assign beat_order_pos  = beat_ahead_q - out_beats;
  assign entry_order_pos = entry_ahead_q - out_beats;
  assign beat_slot       = order_rd_ptr + beat_order_pos[ORDER_PTR_W-1:0];
  assign entry_slot      = order_rd_ptr + entry_order_pos[ORDER_PTR_W-1:0];

`ifdef CWK_VCE_FORMAL_STREAM
  always_ff @(posedge clk) begin
    if (!init_q) begin
      // ingress and egress occupancy
      assert (!ready_flop || !skid_valid);
      assert (!skid_valid || admit_valid);
      assert (order_count <= EGR_CNT_W'(EGR_DEPTH));
      assert (order_free == EGR_CNT_W'(EGR_DEPTH) - order_count);
      assert (order_wr_ptr == order_rd_ptr + order_count[ORDER_PTR_W-1:0]);
      assert (order_empty == (order_count == '0));
      assert (order_full == (order_count == EGR_CNT_W'(EGR_DEPTH)));
      assert (inside_q == held_beats);
      assert (entries_q == out_beats + order_beats);

      // watched beat
      if (beat_armed_q) begin
        if (beat_ahead_q < out_beats) begin
          assert (out_user.in == tuser_in_t'(beat_user_q));
          assert (m_axis_tlast == beat_last_q);
        end else if (beat_order_pos < order_beats) begin
          assert (order_slot[beat_slot].user == tuser_in_t'(beat_user_q));
          assert (order_slot[beat_slot].last == beat_last_q);
        end else if (beat_order_pos == order_beats) begin
          assert (admit_valid);
          assert (admit_user == tuser_in_t'(beat_user_q));
          assert (admit_last == beat_last_q);
        end else begin
          assert (skid_valid);
          assert (skid_user == tuser_in_t'(beat_user_q));
          assert (skid_last == beat_last_q);
        end
      end

      // watched order entry
      if (entry_armed_q) begin
        if (entry_ahead_q < out_beats) begin
          assert (out_user.epoch == entry_epoch_q);
          assert (!entry_bypass_q || out_user.bypass);
        end else begin
          assert (order_slot[entry_slot].epoch == entry_epoch_q);
          assert (order_slot[entry_slot].bypass == entry_bypass_q);
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Epochs: a tone reads one epoch
  // ==========================================================================
  // The watched tone is any tone, held for the whole run
  logic [TONE_W-1:0] watch_tone_q;

  always_ff @(posedge clk) begin
    watch_tone_q <= watch_tone;
  end

  always_ff @(posedge clk) begin
    if (!init_q) assume (watch_tone == watch_tone_q);
  end

  logic                start_hit;
  logic                end_hit;
  logic                in_flight_now;
  logic                in_flight_port_q;
  logic [FLIGHT_W-1:0] tone_flights_q;
  logic [FLIGHT_W-1:0] all_flights_q;
  logic                coef_wr_hit;
  logic                tap_wr_hit;
  logic                canc_rd_hit;
  logic                ing_rd_hit;
  logic                gnt_hit;
  logic [ EPOCH_W-1:0] epoch_q;
  logic                committed_q;

  assign start_hit = ing_flight_start && (ing_flight_tone == watch_tone);
  assign end_hit = canc_flight_end && (canc_flight_tone == watch_tone);
  assign in_flight_now = (tone_flights_q != '0) || start_hit;

  assign coef_wr_hit = coef_ram_wr_en && (coef_ram_wr_addr[COEF_ADDR_W-1-:TONE_W] == watch_tone);
  assign tap_wr_hit    = commit_tap_wr_en && !commit_tap_wr_addr[TAP_ADDR_W-1]
                         && (commit_tap_wr_addr[GROUP_W+:TONE_W] == watch_tone);
  assign canc_rd_hit = canc_rd_en && (canc_rd_addr[COEF_ADDR_W-1-:TONE_W] == watch_tone);
  assign ing_rd_hit = ing_rd_en && (ing_rd_addr[GROUP_W+:TONE_W] == watch_tone);
  assign gnt_hit = commit_gnt && (commit_tone == watch_tone);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_flights_q   <= '0;
      all_flights_q    <= '0;
      in_flight_port_q <= 1'b0;
      epoch_q          <= '0;
      committed_q      <= 1'b0;
    end else begin
      tone_flights_q   <= tone_flights_q + FLIGHT_W'(start_hit) - FLIGHT_W'(end_hit);
      all_flights_q    <= all_flights_q + FLIGHT_W'(ing_flight_start) - FLIGHT_W'(canc_flight_end);
      in_flight_port_q <= in_flight_now;
      if (pass_done) begin
        epoch_q     <= epoch_q + EPOCH_W'(1);
        committed_q <= 1'b0;
      end else if (gnt_hit) begin
        committed_q <= 1'b1;
      end
    end
  end

`ifdef CWK_VCE_FORMAL_EPOCH
  always_ff @(posedge clk) begin
    if (!init_q && design_ready) begin
      // RAM port writes land one cycle after the request
      assert (!(coef_wr_hit && in_flight_port_q));
      assert (!(tap_wr_hit && in_flight_now));
      assert (!gnt_hit || !in_flight_now);
      assert (!gnt_hit || !committed_q);
      if (start_hit) begin
        assert (ing_entry.epoch == epoch_q + EPOCH_W'(committed_q));
      end
    end
  end
`endif

  // ==========================================================================
  // Epoch invariants
  // ==========================================================================
  // The watched tone's flight count and commit mark are tied to the flight
  // table, the commit lock and the updater's commit counters. Each line is
  // proved with the properties above. The progress tasks prove the pass and
  // commit lines as well. Without them their induction starts a commit wait
  // from a request raised during a burst, which no run reaches, and the wait
  // then outruns the bound.
  localparam int SLOTS = 3;

  logic [       SLOTS-1:0]             table_valid;
  logic [       SLOTS-1:0][TONE_W-1:0] table_tone;
  logic [    FLIGHT_W-1:0]             table_count;
  logic [    FLIGHT_W-1:0]             table_watch;
  logic                                table_pending_hit;
  logic                                lock_pending;
  logic                                lock_burst;
  logic [      TONE_W-1:0]             lock_tone;
  logic [LANE_CYCLE_W-1:0]             lock_word;
  logic                                upd_capture;
  logic                                upd_active;
  logic                                upd_setup;
  logic                                upd_run;
  logic                                upd_done;
  logic [  TONE_CNT_W-1:0]             upd_tone_count;
  logic                                cmt_req;
  logic                                cmt_busy;
  logic                                cmt_reading;
  logic [LANE_CYCLE_W-1:0]             cmt_read_word;
  logic [      TONE_W-1:0]             cmt_burst_tone;
  logic                                cmt_write;
  logic                                cmt_write_last;
  logic [ COEF_ADDR_W-1:0]             cmt_write_addr;
  logic [  TONE_CNT_W-1:0]             cmt_ready;
  logic [  TONE_CNT_W-1:0]             cmt_granted;
  logic [  TONE_CNT_W-1:0]             cmt_committed;
  logic                                store_pass;
  logic                                store_pass_seen;
  logic [  TONE_CNT_W-1:0]             store_committed_below;
  logic                                watch_committed;

  assign table_valid           = u_dut.u_coef_store.u_flight.valid_q;
  assign table_tone            = u_dut.u_coef_store.u_flight.tone_q;
  assign lock_pending          = u_dut.u_coef_store.u_flight.pending_q;
  assign lock_burst            = u_dut.u_coef_store.u_flight.burst_q;
  assign lock_tone             = u_dut.u_coef_store.u_flight.pending_tone_q;
  assign lock_word             = u_dut.u_coef_store.u_flight.burst_word_q;
  assign upd_capture           = u_dut.u_updater.capture_q;
  assign upd_active            = u_dut.u_updater.active_q;
  assign upd_setup             = u_dut.u_updater.setup_q;
  assign upd_run               = u_dut.u_updater.run_q;
  assign upd_done              = u_dut.u_updater.done_q;
  assign upd_tone_count        = u_dut.u_updater.tone_count_q;
  assign cmt_req               = u_dut.u_updater.u_commit.req_q;
  assign cmt_busy              = u_dut.u_updater.u_commit.busy_q;
  assign cmt_reading           = u_dut.u_updater.u_commit.reading_q;
  assign cmt_read_word         = u_dut.u_updater.u_commit.read_word_q;
  assign cmt_burst_tone        = u_dut.u_updater.u_commit.burst_tone_q;
  assign cmt_write             = u_dut.u_updater.u_commit.write_q;
  assign cmt_write_last        = u_dut.u_updater.u_commit.write_last_q;
  assign cmt_write_addr        = u_dut.u_updater.u_commit.write_addr_q;
  assign cmt_ready             = u_dut.u_updater.u_commit.ready_q;
  assign cmt_granted           = u_dut.u_updater.u_commit.granted_q;
  assign cmt_committed         = u_dut.u_updater.u_commit.committed_q;
  assign store_pass            = u_dut.u_coef_store.pass_q;
  assign store_pass_seen       = u_dut.u_coef_store.pass_seen_q;
  assign store_committed_below = u_dut.u_coef_store.committed_below_q;

  always_comb begin
    table_count = '0;
    table_watch = '0;
    table_pending_hit = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      table_count = table_count + FLIGHT_W'(table_valid[slot]);
      table_watch = table_watch + FLIGHT_W'(table_valid[slot] && (table_tone[slot] == watch_tone));
      table_pending_hit |= table_valid[slot] && (table_tone[slot] == lock_tone);
    end
  end

  assign watch_committed = (store_pass && ({1'b0, watch_tone} < store_committed_below))
                           || (lock_burst && (lock_tone == watch_tone));

  // Tones in flight sit as first beats in the ingress slot stages and the
  // FEQ stages, or as the canceller's open tone.
  localparam int TRANSIT = RAM_RD_LAT + 4;

  logic       [TRANSIT-1:0] transit_valid;
  slot_meta_t               transit_meta  [TRANSIT];
  logic       [TRANSIT-1:0] transit_first;
  logic                     open_busy;
  logic       [ TONE_W-1:0] open_tone;
  logic                     open_start;

  for (genvar stage = 0; stage < RAM_RD_LAT; stage++) begin : g_transit_slot
    assign transit_valid[stage] = u_dut.u_ingress.slot_valid_q[stage];
    assign transit_meta[stage]  = u_dut.u_ingress.slot_q[stage].meta;
  end

  for (genvar stage = 0; stage < 4; stage++) begin : g_transit_feq
    assign transit_valid[RAM_RD_LAT+stage] = u_dut.u_feq.valid_q[stage];
    assign transit_meta[RAM_RD_LAT+stage]  = u_dut.u_feq.meta_q[stage];
  end

  for (genvar stage = 0; stage < TRANSIT; stage++) begin : g_transit_first
    assign transit_first[stage] = transit_valid[stage] && transit_meta[stage].has_beat
                                  && (transit_meta[stage].group == '0);
  end

  assign open_busy  = u_dut.u_canceller.u_seq.busy_q;
  assign open_tone  = u_dut.u_canceller.u_seq.tone_q;
  assign open_start = u_dut.u_canceller.u_seq.tone_start;

  logic [FLIGHT_W-1:0] transit_count;
  logic [FLIGHT_W-1:0] transit_of_tone[MAX_TONES];
  logic [FLIGHT_W-1:0] table_of_tone  [MAX_TONES];

  always_comb begin
    transit_count = FLIGHT_W'(open_busy);
    for (int stage = 0; stage < TRANSIT; stage++) begin
      transit_count = transit_count + FLIGHT_W'(transit_first[stage]);
    end
  end

  for (genvar tone = 0; tone < MAX_TONES; tone++) begin : g_tone_count
    always_comb begin
      transit_of_tone[tone] = FLIGHT_W'(open_busy && (open_tone == TONE_W'(tone)));
      table_of_tone[tone]   = '0;
      for (int stage = 0; stage < TRANSIT; stage++) begin
        transit_of_tone[tone] = transit_of_tone[tone] + FLIGHT_W'(transit_first[stage]
            && (transit_meta[stage].tone == TONE_W'(tone)));
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        table_of_tone[tone] = table_of_tone[tone] + FLIGHT_W'(table_valid[slot]
            && (table_tone[slot] == TONE_W'(tone)));
      end
    end
  end

  // canceller read position of the open tone
  localparam int AVAIL_W = $clog2(NUM_BEATS + 1) + 1;

  logic [     GROUP_W-1:0] open_beat;
  logic [LANE_CYCLE_W-1:0] open_cycle;
  logic [LANE_CYCLE_W-1:0] open_word;
  logic [     AVAIL_W-1:0] open_avail;
  logic [LANE_CYCLE_W-1:0] open_word_expected;

  assign open_beat  = GROUP_W'(u_dut.u_canceller.u_seq.rd_beat_q);
  assign open_cycle = u_dut.u_canceller.u_seq.rd_cycle_q;
  assign open_word  = u_dut.u_canceller.u_seq.rd_word_q;
  assign open_avail = AVAIL_W'(u_dut.u_canceller.u_seq.avail_q);

  always_comb begin
    open_word_expected = open_cycle;
    for (int beat = 0; beat < NUM_BEATS; beat++) begin
      if (GROUP_W'(beat) < open_beat) begin
        open_word_expected = open_word_expected + LANE_CYCLE_W'(PAIRS_PER_BEAT);
      end
    end
  end

`ifdef CWK_VCE_FORMAL_FLIGHT
  always_ff @(posedge clk) begin
    if (!init_q && design_ready) begin
      if (open_busy) begin
        assert (open_beat <= GROUP_W'(NUM_BEATS - 1));
        assert (open_cycle <= LANE_CYCLE_W'(PAIRS_PER_BEAT - 1));
        assert (open_word == open_word_expected);
        assert (open_avail != '0);
        assert (open_avail <= AVAIL_W'(NUM_BEATS));
        assert (AVAIL_W'(open_beat) <= open_avail);
      end
      assert (!open_start || !open_busy);
      assert (!admit_valid || !(u_dut.u_ingress.admit_beat_q.lanes
              && u_dut.u_ingress.admit_beat_q.abort_tone));
      assert (!admit_valid || !(u_dut.u_ingress.admit_beat_q.sym_first
              && u_dut.u_ingress.admit_beat_q.abort_tone));
      assert (!admit_valid || !u_dut.u_ingress.admit_beat_q.sym_first
              || u_dut.u_ingress.admit_beat_q.start_fault
              || ((admit_user.tone == '0) && (admit_user.group == '0)));
      for (int stage = 0; stage < TRANSIT; stage++) begin
        assert (!transit_valid[stage] || !(transit_meta[stage].has_beat
                && transit_meta[stage].abort));
      end
      assert (!admit_valid || (u_dut.u_ingress.admit_beat_q.tone_first
              == (u_dut.u_ingress.admit_beat_q.lanes && (admit_user.group == '0))));
      assert (!admit_valid || !u_dut.u_ingress.admit_beat_q.lanes
              || (admit_user.group <= GROUP_W'(NUM_BEATS - 1)));
      assert (u_dut.u_ingress.frame_exp_group_q <= GROUP_W'(NUM_BEATS - 1));
      assert (all_flights_q == transit_count);
      for (int tone = 0; tone < MAX_TONES; tone++) begin
        assert (table_of_tone[tone] == transit_of_tone[tone]);
      end
    end
  end
`endif

  // The flight table holds exactly the tones in flight. The flight task
  // proves this, and the epoch prove task takes it as proved.
`ifdef CWK_VCE_FORMAL_FLIGHT
  always_ff @(posedge clk) begin
    if (!init_q) begin
      assert (all_flights_q == table_count);
      assert (tone_flights_q == table_watch);
    end
  end
`elsif CWK_VCE_FORMAL_EPOCH
  always_ff @(posedge clk) begin
    if (!init_q) begin
      assume (all_flights_q == table_count);
      assume (tone_flights_q == table_watch);
    end
  end
`endif

  // Updater read pipeline: every coefficient word the pass has read sits in
  // the RAM return, in stage 0, in the step stages or has left, in order.
  localparam int LMS_STAGES = 5;
  localparam int WORD_CNT_W = 8;
  localparam logic [WORD_CNT_W-1:0] TONE_WORDS = WORD_CNT_W'(COEF_WORDS);
  localparam logic [WORD_CNT_W-1:0] TONE_LAST_WORD = WORD_CNT_W'(COEF_WORDS - 1);

  logic [WORD_CNT_W-1:0] upd_words_read;
  logic [WORD_CNT_W-1:0] upd_words_in_ram;
  logic [WORD_CNT_W-1:0] upd_words_past_s0;
  logic [WORD_CNT_W-1:0] upd_words_left;
  logic [LMS_STAGES-1:0] lms_stage_valid;
  logic [LMS_STAGES-1:0] lms_stage_last;
  logic [LMS_STAGES-1:0] lms_stage_bad;

  logic [WORD_CNT_W-1:0] lms_stage_position[LMS_STAGES+1];

  // Multipliers are cut in the proofs, so the word count is built from adds.
  logic [WORD_CNT_W-1:0] upd_tone_words[COEF_WORDS+1];

  assign upd_tone_words[0] = WORD_CNT_W'(u_dut.u_updater.u_seq.coef_word_q);

  for (genvar word = 0; word < COEF_WORDS; word++) begin : g_tone_words
    assign upd_tone_words[word+1] = upd_tone_words[word]
                                    + WORD_CNT_W'(u_dut.u_updater.u_seq.coef_tone_q);
  end

  assign upd_words_read = upd_tone_words[COEF_WORDS];
  assign upd_words_in_ram = WORD_CNT_W'($countones(u_dut.u_coef_store.coef_valid_q));
  assign upd_words_past_s0 = upd_words_read - upd_words_in_ram
                             - WORD_CNT_W'(u_dut.u_updater.u_lms.valid_s0);
  assign lms_stage_valid[0] = u_dut.u_updater.u_lms.valid_s1;
  assign lms_stage_last[0] = u_dut.u_updater.u_lms.meta_s1.last;
  assign lms_stage_position[0] = upd_words_past_s0;

  for (genvar stage = 0; stage < LMS_STAGES; stage++) begin : g_lms_stage
    if (stage > 0) begin : g_step
      assign lms_stage_valid[stage] = u_dut.u_updater.u_lms.valid_step[stage];
      assign lms_stage_last[stage]  = u_dut.u_updater.u_lms.meta_step[stage-1].last;
    end
    assign lms_stage_position[stage+1] = lms_stage_position[stage]
                                         - WORD_CNT_W'(lms_stage_valid[stage]);
    assign lms_stage_bad[stage] = lms_stage_valid[stage] && (lms_stage_last[stage]
        != ((lms_stage_position[stage+1] % TONE_WORDS) == TONE_LAST_WORD));
  end

  assign upd_words_left = lms_stage_position[LMS_STAGES];

`ifdef CWK_VCE_FORMAL_EPOCH
  always_ff @(posedge clk) begin
    if (!init_q && design_ready) begin
      assert (epoch_q == u_dut.store_ing_epoch);
      assert (committed_q == watch_committed);
    end
  end
`endif

`ifdef CWK_VCE_FORMAL_PASS
  always_ff @(posedge clk) begin
    if (!init_q && design_ready) begin
      // With two lines a fold never has two other lines to fold, so no fold
      // pass starts and its sweeps and datapath stay idle.
      assert (!u_dut.u_line_ctrl.fold_pair_q);
      assert (!u_dut.u_line_ctrl.fold_start_q);
      assert (!u_dut.u_updater.fold_q);
      assert (!u_dut.u_updater.u_seq.coef_sweep_q);
      assert (!u_dut.u_updater.u_fold.u_position.sweep_q);
      assert (!u_dut.u_updater.u_fold.valid_s0);
      assert (!u_dut.u_updater.u_fold.valid_s1);
      assert (!u_dut.u_updater.u_fold.valid_s2);
      assert (!u_dut.u_updater.u_fold.valid_s3);
      assert (u_dut.u_updater.u_fold.valid_mul == '0);
      assert (!u_dut.u_updater.u_fold.valid_s7);

      // pass control
      assert (!upd_capture || !upd_active);
      assert (!upd_setup || upd_active);
      assert (!upd_run || upd_active);
      assert (!(upd_setup && upd_run));
      assert (!upd_done || !upd_active);
      assert (upd_tone_count <= TONE_CNT_W'(MAX_TONES));
      assert (store_pass_seen == ((upd_active && !upd_setup) || upd_done));
      assert (store_pass == store_pass_seen);

      // commit counters
      assert (cmt_granted <= cmt_ready);
      assert (!upd_active || (cmt_ready <= upd_tone_count));
      assert (cmt_ready <= u_dut.u_updater.u_seq.coef_tone_q);
      assert (upd_words_in_ram + WORD_CNT_W'(u_dut.u_updater.u_lms.valid_s0) <= upd_words_read);
      assert (u_dut.u_updater.u_lms.u_position.word_q == LANE_CYCLE_W'(upd_words_past_s0 % TONE_WORDS));
      assert (u_dut.u_updater.u_lms.u_position.tone_q == TONE_W'(upd_words_past_s0 / TONE_WORDS));
      assert (lms_stage_bad == '0);
      assert (WORD_CNT_W'(cmt_ready) == upd_words_left / TONE_WORDS);
      assert (!upd_active || (u_dut.u_updater.u_seq.coef_tone_q <= upd_tone_count));
      assert (upd_active || (cmt_granted == cmt_ready));
      assert (upd_active || (u_dut.u_coef_store.coef_valid_q == '0));
      assert (upd_active || !u_dut.u_updater.u_lms.valid_s0);
      assert (upd_active || !u_dut.u_updater.u_lms.valid_s1);
      assert (upd_active || (u_dut.u_updater.u_lms.valid_step == '0));
      assert (upd_run || !u_dut.u_updater.u_seq.coef_req_q);
      assert (cmt_committed <= cmt_granted);
      assert (cmt_busy == (cmt_granted != cmt_committed));
      assert (!cmt_busy || (cmt_granted == cmt_committed + TONE_CNT_W'(1)));
      assert (!(cmt_req && cmt_busy));
      assert (!(cmt_busy || cmt_req) || upd_active);
      assert (!cmt_req || (cmt_granted < cmt_ready));
      assert (!cmt_write || cmt_busy);
      assert (!cmt_reading || cmt_write);
      assert (!cmt_busy || cmt_write);

      // commit lock follows the updater's burst
      assert (lock_burst == cmt_write);
      assert (!lock_burst || lock_pending);
      assert (!lock_burst || (lock_tone == cmt_burst_tone));
      assert (!lock_burst || (cmt_write_addr == {lock_tone, lock_word}));
      assert (!lock_burst || (cmt_write_last == (lock_word == LANE_CYCLE_W'(COEF_WORDS - 1))));
      assert (!lock_burst || (cmt_reading == (lock_word < LANE_CYCLE_W'(COEF_WORDS - 1))));
      assert (!cmt_reading || (cmt_read_word == lock_word + LANE_CYCLE_W'(1)));
      assert (!lock_burst || ({1'b0, cmt_burst_tone} == cmt_committed));
      assert (!(lock_pending && !lock_burst) || cmt_req);
      assert (!(lock_pending && !lock_burst) || (lock_tone == cmt_granted[TONE_W-1:0]));
      assert (!cmt_req || lock_pending || !lock_burst);
      assert (!lock_burst || !table_pending_hit);

      // ingress admission register
      assert (!admit_valid || !u_dut.u_ingress.admit_beat_q.tone_first
              || u_dut.u_ingress.admit_beat_q.lanes);

      // commit mark
      assert (upd_setup || (store_committed_below == cmt_committed));
    end
  end
`endif

  // ==========================================================================
  // Flight set and streaming reads
  // ==========================================================================
  logic                   canc_rd_q;
  logic [COEF_ADDR_W-1:0] canc_rd_addr_q;
  logic                   ing_rd_q;
  logic [ TAP_ADDR_W-1:0] ing_rd_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      canc_rd_q <= 1'b0;
      ing_rd_q  <= 1'b0;
    end else begin
      canc_rd_q <= canc_rd_en;
      ing_rd_q  <= ing_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    canc_rd_addr_q <= canc_rd_addr;
    ing_rd_addr_q  <= ing_rd_addr;
  end

`ifdef CWK_VCE_FORMAL_FLIGHT
  always_ff @(posedge clk) begin
    if (!init_q && design_ready) begin
      assert (!canc_rd_hit || (tone_flights_q != '0));
      assert (!ing_rd_hit || in_flight_now);
    end
  end

  always_ff @(posedge clk) begin
    if (!init_q) begin
      assert (all_flights_q <= FLIGHT_W'(FLIGHT_MAX));
      assert (tone_flights_q <= all_flights_q);
      assert (!canc_flight_end || (all_flights_q != '0));
      assert (!end_hit || (tone_flights_q != '0));
      if (canc_rd_q) begin
        assert (coef_ram_rd_en);
        assert (coef_ram_rd_addr == canc_rd_addr_q);
      end
      if (ing_rd_q) begin
        assert (tap_ram_rd_en);
        assert (tap_ram_rd_addr == ing_rd_addr_q);
      end
    end
  end
`endif

  // ==========================================================================
  // Progress
  // ==========================================================================
  logic              host_busy_q;
  logic [WAIT_W-1:0] commit_wait_q;
  logic [WAIT_W-1:0] host_free_q;

  // host access fields at the request
  logic              host_write_q;
  logic              host_ram_q;
  logic [TONE_W-1:0] host_tone_q;
  logic              host_taps_q;

  always_ff @(posedge clk) begin
    if (host_req) begin
      host_write_q <= u_dut.reg_store_host_write;
      host_ram_q   <= u_dut.reg_store_host_ram;
      host_tone_q  <= u_dut.reg_store_host_ram ?
          u_dut.reg_store_host_addr[GROUP_W+:TONE_W] :
          u_dut.reg_store_host_addr[COEF_STRIDE_LOG2+:TONE_W];
      host_taps_q  <= !u_dut.reg_store_host_addr[TAP_ADDR_W-1];
    end
  end

  // flights, pass reads and commits of every tone
  logic [MAX_TONES-1:0][FLIGHT_W-1:0] flights_q;
  logic [MAX_TONES-1:0]               pass_read_q;
  logic [MAX_TONES-1:0]               pass_committed_q;
  logic                               upd_coef_read;
  logic [TONE_W-1:0]                  upd_coef_read_tone;
  logic                               burst_last;
  logic [TONE_W-1:0]                  burst_tone;

  assign upd_coef_read = u_dut.store_upd_coef_rd_gnt;
  assign upd_coef_read_tone = u_dut.upd_store_coef_rd_addr[COEF_ADDR_W-1-:TONE_W];
  assign burst_last = u_dut.upd_store_coef_wr_en
                   && (u_dut.upd_store_coef_wr_addr[COEF_STRIDE_LOG2-1:0]
                       == COEF_STRIDE_LOG2'(COEF_WORDS - 1));
  assign burst_tone = u_dut.upd_store_coef_wr_addr[COEF_ADDR_W-1-:TONE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flights_q        <= '0;
      pass_read_q      <= '0;
      pass_committed_q <= '0;
    end else begin
      for (int tone = 0; tone < MAX_TONES; tone++) begin
        flights_q[tone] <= flights_q[tone]
            + FLIGHT_W'(ing_flight_start && (ing_flight_tone == TONE_W'(tone)))
            - FLIGHT_W'(canc_flight_end && (canc_flight_tone == TONE_W'(tone)));
        if (!u_dut.upd_all_pass_active) begin
          pass_read_q[tone]      <= 1'b0;
          pass_committed_q[tone] <= 1'b0;
        end else if (burst_last && (burst_tone == TONE_W'(tone))) begin
          pass_read_q[tone]      <= 1'b0;
          pass_committed_q[tone] <= 1'b1;
        end else if (upd_coef_read && (upd_coef_read_tone == TONE_W'(tone))) begin
          pass_read_q[tone] <= 1'b1;
        end
      end
    end
  end

  // pass read requests of this cycle and the one before
  logic              upd_read_req;
  logic [TONE_W-1:0] upd_read_req_tone;
  logic              upd_read_req_q;
  logic [TONE_W-1:0] upd_read_req_tone_q;
  logic              upd_tap_req;

  assign upd_read_req = u_dut.upd_store_coef_rd_req;
  assign upd_tap_req = u_dut.upd_store_tap_rd_req;
  assign upd_read_req_tone = u_dut.upd_store_coef_rd_addr[COEF_ADDR_W-1-:TONE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_read_req_q      <= 1'b0;
      upd_read_req_tone_q <= '0;
    end else begin
      upd_read_req_q      <= upd_read_req;
      upd_read_req_tone_q <= upd_read_req_tone;
    end
  end

  // tones whose first coefficient read the pass has been granted, which
  // come in ascending order
  logic [TONE_CNT_W-1:0] pass_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_started_q <= '0;
    end else if (!u_dut.upd_all_pass_active) begin
      pass_started_q <= '0;
    end else if (upd_coef_read && ({1'b0, upd_coef_read_tone} >= pass_started_q)) begin
      pass_started_q <= {1'b0, upd_coef_read_tone} + TONE_CNT_W'(1);
    end
  end

  // waits the specification allows
  logic host_in_flight;
  logic host_uncommitted;
  logic host_slot_taken;
  logic host_may_wait;

  assign host_in_flight = (flights_q[host_tone_q] != '0)
                       || (ing_flight_start && (ing_flight_tone == host_tone_q))
                       || (u_dut.store_ing_commit_pending && (commit_tone == host_tone_q));
  assign host_uncommitted = host_ram_q ?
      (FEQ_TRACK_EN && u_dut.upd_all_pass_active && !pass_committed_q[host_tone_q]
       && ({1'b0, host_tone_q} < pass_started_q + TONE_CNT_W'(TAP_READ_AHEAD))) :
      (pass_read_q[host_tone_q]
       || (upd_read_req && (upd_read_req_tone == host_tone_q))
       || (upd_read_req_q && (upd_read_req_tone_q == host_tone_q)));

  always_comb begin
    unique case ({host_write_q, host_ram_q})
      2'b00:   host_slot_taken = canc_rd_en || upd_read_req;
      2'b01:   host_slot_taken = ing_rd_en || upd_tap_req;
      2'b10:   host_slot_taken = u_dut.upd_store_coef_wr_en || u_dut.u_coef_store.u_host.fill_go;
      default: host_slot_taken = u_dut.ef_store_wr_en || u_dut.upd_store_tap_wr_en;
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

  assign host_go = u_dut.u_coef_store.u_host.read_go || u_dut.u_coef_store.u_host.write_go;
  assign host_coef_read = u_dut.u_coef_store.u_host.read_go && !host_ram_q;
  assign host_tap_read = u_dut.u_coef_store.u_host.read_go && host_ram_q;
  assign host_latency = host_write_q ? WAIT_W'(HOST_WRITE_LAT) : WAIT_W'(HOST_READ_LAT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q     <= 1'b0;
      host_gone_q     <= 1'b0;
      host_since_go_q <= '0;
      commit_wait_q   <= '0;
      host_free_q     <= '0;
      upd_read_wait_q <= '0;
    end else begin
      commit_wait_q <= (commit_req && !commit_gnt && (commit_wait_q != '1)) ?
          commit_wait_q + WAIT_W'(1) : '0;
      upd_read_wait_q <= (upd_read_req && !upd_coef_read
                          && (upd_read_wait_q != '1)) ? upd_read_wait_q + WAIT_W'(1) : '0;
      if (host_req || host_done) host_busy_q <= host_req;
      if (host_req || host_done || host_go) host_gone_q <= host_go;
      if (host_go) begin
        host_since_go_q <= WAIT_W'(1);
      end else if (host_gone_q && (host_since_go_q != '1)) begin
        host_since_go_q <= host_since_go_q + WAIT_W'(1);
      end
      if (host_req) begin
        host_free_q <= '0;
      end else if (host_busy_q && !host_done && !host_gone_q && !host_go && !host_may_wait
                   && (host_free_q != '1)) begin
        host_free_q <= host_free_q + WAIT_W'(1);
      end
    end
  end

`ifdef CWK_VCE_FORMAL_PROGRESS
  always_ff @(posedge clk) begin
    if (!init_q) begin
      assert (commit_wait_q <= WAIT_W'(COMMIT_BOUND));
`ifdef CWK_VCE_FORMAL_HOST_WAIT
      assert (host_free_q == '0);
      assert (!host_done || (host_gone_q && (host_since_go_q == host_latency)));
      assert (!host_gone_q || (host_since_go_q <= host_latency));
      assert (upd_read_wait_q <= WAIT_W'(PASS_READ_WAIT));
      assert (!upd_read_req || canc_rd_en || upd_coef_read);
      assert (!upd_tap_req || ing_rd_en || u_dut.store_upd_tap_rd_gnt);
      assert (!host_coef_read || !upd_read_req);
      assert (!host_tap_read || !upd_tap_req);
`endif
    end
  end
`endif

  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
