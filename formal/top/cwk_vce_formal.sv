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
`ifndef CWK_VCE_FORMAL_COMMIT_BOUND
  `define CWK_VCE_FORMAL_COMMIT_BOUND 16
`endif
`ifndef CWK_VCE_FORMAL_HOST_BOUND
  `define CWK_VCE_FORMAL_HOST_BOUND 64
`endif
  localparam int COMMIT_BOUND = `CWK_VCE_FORMAL_COMMIT_BOUND;
  localparam int HOST_BOUND = `CWK_VCE_FORMAL_HOST_BOUND;
  localparam int WAIT_W = 8;

  // ==========================================================================
  // Design
  // ==========================================================================
  // outputs that no property reads stay open
  /* verilator lint_off UNUSEDSIGNAL */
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
  /* verilator lint_on UNUSEDSIGNAL */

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
  /* verilator lint_off UNUSEDSIGNAL */
  egr_entry_t                   ing_entry;
  /* verilator lint_on UNUSEDSIGNAL */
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
      assume (s_axis_tdata == src_data_q);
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
  logic [WAIT_W-1:0] host_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q   <= 1'b0;
      commit_wait_q <= '0;
      host_wait_q   <= '0;
    end else begin
      commit_wait_q <= (commit_req && !commit_gnt && (commit_wait_q != '1)) ?
          commit_wait_q + WAIT_W'(1) : '0;
      if (host_req || host_done) host_busy_q <= host_req;
      host_wait_q <= (host_busy_q && !host_done && (host_wait_q != '1)) ?
          host_wait_q + WAIT_W'(1) : '0;
    end
  end

`ifdef CWK_VCE_FORMAL_PROGRESS
  always_ff @(posedge clk) begin
    if (!init_q) begin
      assert (commit_wait_q <= WAIT_W'(COMMIT_BOUND));
      assert (host_wait_q <= WAIT_W'(HOST_BOUND));
    end
  end
`endif

endmodule
