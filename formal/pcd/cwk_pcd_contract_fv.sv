// ============================================================================
// cwk_pcd_contract_fv.sv : proof harness of the block-level contract
// ============================================================================

module cwk_pcd_contract_fv
  import cwk_pcd_pkg::*;
#(
  // beats counted on each stream, more than a trace can carry
  parameter int COUNT_W = 8
) (
  input logic clk,
  input logic rst_n,

  // data stream
  input logic                  s_axis_tvalid,
  input logic [    DATA_W-1:0] s_axis_tdata,
  input logic [TUSER_IN_W-1:0] s_axis_tuser,
  input logic                  s_axis_tlast,
  input logic                  m_axis_tready,

  // coefficient stream
  input logic              s_coef_tvalid,
  input logic [DATA_W-1:0] s_coef_tdata,
  input logic              s_coef_tlast,

  // APB4 slave
  input logic        psel,
  input logic        penable,
  input logic        pwrite,
  input logic [11:0] paddr,
  input logic [31:0] pwdata,
  input logic [ 3:0] pstrb,
  input logic [ 2:0] pprot,

  // RAM read data outside the modelled header orders
  input logic [DATA_W-1:0] fb_ram_rd_free,
  input logic [DATA_W-1:0] ff_ram_rd_data,

  // choice of the watched beat, taken in reset
  input logic [COUNT_W-1:0] watch_beat
);

  // outputs that no property reads stay open
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int ORDER_W = NUM_LINES * LINE_W;
  localparam int LAST_GROUP = NUM_BEATS - 1;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                   s_axis_tready;
  logic                   m_axis_tvalid;
  logic [     DATA_W-1:0] m_axis_tdata;
  logic [TUSER_OUT_W-1:0] m_axis_tuser;
  logic                   m_axis_tlast;
  logic                   s_coef_tready;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;
  logic                   fb_ram_rd_en;
  logic [  FB_ADDR_W-1:0] fb_ram_rd_addr;
  logic [     DATA_W-1:0] fb_ram_rd_data;
  logic                   fb_ram_wr_en;
  logic [  FB_ADDR_W-1:0] fb_ram_wr_addr;
  logic [     DATA_W-1:0] fb_ram_wr_data;
  logic                   ff_ram_rd_en;
  logic [  FF_ADDR_W-1:0] ff_ram_rd_addr;
  logic                   ff_ram_wr_en;
  logic [  FF_ADDR_W-1:0] ff_ram_wr_addr;
  logic [     DATA_W-1:0] ff_ram_wr_data;

  cwk_pcd u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tuser  (s_axis_tuser),
    .s_axis_tlast  (s_axis_tlast),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tuser  (m_axis_tuser),
    .m_axis_tlast  (m_axis_tlast),
    .s_coef_tvalid (s_coef_tvalid),
    .s_coef_tready (s_coef_tready),
    .s_coef_tdata  (s_coef_tdata),
    .s_coef_tlast  (s_coef_tlast),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .fb_ram_rd_en  (fb_ram_rd_en),
    .fb_ram_rd_addr(fb_ram_rd_addr),
    .fb_ram_rd_data(fb_ram_rd_data),
    .fb_ram_wr_en  (fb_ram_wr_en),
    .fb_ram_wr_addr(fb_ram_wr_addr),
    .fb_ram_wr_data(fb_ram_wr_data),
    .ff_ram_rd_en  (ff_ram_rd_en),
    .ff_ram_rd_addr(ff_ram_rd_addr),
    .ff_ram_rd_data(ff_ram_rd_data),
    .ff_ram_wr_en  (ff_ram_wr_en),
    .ff_ram_wr_addr(ff_ram_wr_addr),
    .ff_ram_wr_data(ff_ram_wr_data)
  );

  // unit interfaces inside the top, named in the design description
  logic                                      start_valid;
  tone_start_t                               start;
  logic                                      abort_valid;
  tone_abort_t                               abort;
  logic                                      flight_end;
  logic         [    SLOT_W-1:0]             flight_slot;
  pending_set_t                              pending;
  logic                                      fill_busy;
  logic         [TONE_SLOTS-1:0]             flight_valid;
  logic         [TONE_SLOTS-1:0][TONE_W-1:0] flight_tone;
  logic                                      commit_start;
  logic         [    TONE_W-1:0]             commit_tone;
  logic                                      fill_end;

  assign start_valid  = u_dut.ing_all_start_valid;
  assign start        = u_dut.ing_all_start;
  assign abort_valid  = u_dut.ing_all_abort_valid;
  assign abort        = u_dut.ing_all_abort;
  assign flight_end   = u_dut.ff_store_flight_end;
  assign flight_slot  = u_dut.ff_store_flight_slot;
  assign pending      = u_dut.store_ing_pending;
  assign fill_busy    = u_dut.store_all_fill_busy;
  assign flight_valid = u_dut.u_coef_store.flight_valid;
  assign flight_tone  = u_dut.u_coef_store.flight_tone;
  assign commit_start = u_dut.u_coef_store.commit_start;
  assign commit_tone  = u_dut.u_coef_store.commit_tone;
  assign fill_end     = u_dut.u_coef_store.fill_end;

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is asserted in the first cycle only. The harness flag is the one
  // register with an initial value, and the watched beat is taken in that
  // cycle.
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic [COUNT_W-1:0] watch_beat_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (init_q) watch_beat_q <= watch_beat;
  end

  always_comb begin
    if (init_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Both stream sources hold a refused beat, and the APB master keeps the
  // protocol.
  logic                  data_hold_q;
  logic [    DATA_W-1:0] data_q;
  logic [TUSER_IN_W-1:0] user_q;
  logic                  last_q;
  logic                  coef_hold_q;
  logic [    DATA_W-1:0] coef_data_q;
  logic                  coef_last_q;
  logic                  apb_open_q;
  logic [          11:0] apb_addr_q;
  logic                  apb_write_q;
  logic [          31:0] apb_wdata_q;
  logic [           3:0] apb_strb_q;

  always_ff @(posedge clk) begin
    data_hold_q <= rst_n && s_axis_tvalid && !s_axis_tready;
    data_q      <= s_axis_tdata;
    user_q      <= s_axis_tuser;
    last_q      <= s_axis_tlast;
    coef_hold_q <= rst_n && s_coef_tvalid && !s_coef_tready;
    coef_data_q <= s_coef_tdata;
    coef_last_q <= s_coef_tlast;
    apb_open_q  <= rst_n && psel && !(penable && pready);
    apb_addr_q  <= paddr;
    apb_write_q <= pwrite;
    apb_wdata_q <= pwdata;
    apb_strb_q  <= pstrb;
  end

  always_comb begin
    if (!init_q) begin
      if (data_hold_q) begin
        assume (s_axis_tvalid);
        assume (s_axis_tdata == data_q);
        assume (s_axis_tuser == user_q);
        assume (s_axis_tlast == last_q);
      end
      if (coef_hold_q) begin
        assume (s_coef_tvalid);
        assume (s_coef_tdata == coef_data_q);
        assume (s_coef_tlast == coef_last_q);
      end
      assume (!penable || psel);
      if (apb_open_q) begin
        assume (psel && penable);
        assume (paddr == apb_addr_q && pwrite == apb_write_q);
        assume (pwdata == apb_wdata_q && pstrb == apb_strb_q);
      end else begin
        assume (!penable);
      end
    end
  end

`ifdef CWK_PCD_FV_STREAM_ONLY
  // No packet and no APB access. At 8 lines a packet is 25 beats, so none
  // can commit within the depth of the 8-line tasks anyway, and the
  // registers keep their reset values (TONE_COUNT 4, no host read).
  always_comb begin
    if (!init_q) begin
      assume (!s_coef_tvalid);
      assume (!psel);
    end
  end
`endif

  // The identity fill is cut free, so it may end after any number of tones,
  // and the RAM holds identity sets from before reset. Every trace of the
  // whole fill is one of these, and the first tone can enter a few cycles
  // after reset.
  always_comb begin
    if (!init_q) assume (!fill_end || u_dut.u_coef_store.fill_busy_q);
  end

  // ==========================================================================
  // Header words of the feedback RAM
  // ==========================================================================
  // The order of each tone's header word is kept, because the feedback
  // sequences its rows by it, and so is the tag for the set check. Every
  // other RAM bit is free.
  logic [MAX_TONES-1:0][ORDER_W-1:0] order_q;
  logic [MAX_TONES-1:0][  TAG_W-1:0] tag_q;
  logic                              rd_header_s1_q;
  logic                              rd_header_s2_q;
  logic [   TONE_W-1:0]              rd_tone_s1_q;
  logic [   TONE_W-1:0]              rd_tone_s2_q;
  logic                              header_write;
  logic [   TONE_W-1:0]              header_tone;
  header_t                           header_data;

  function automatic logic [TONE_W-1:0] fb_tone(input logic [FB_ADDR_W-1:0] addr);
    return TONE_W'(int'(addr) / FB_STRIDE);
  endfunction

  function automatic logic fb_header(input logic [FB_ADDR_W-1:0] addr);
    return int'(addr) % FB_STRIDE == 0;
  endfunction

  function automatic logic [ORDER_W-1:0] identity_order();
    logic [ORDER_W-1:0] order;
    for (int position = 0; position < NUM_LINES; position++) begin
      order[LINE_W*position+:LINE_W] = LINE_W'(position);
    end
    return order;
  endfunction

  assign header_write = fb_ram_wr_en && fb_header(fb_ram_wr_addr);
  assign header_tone  = fb_tone(fb_ram_wr_addr);
  assign header_data  = header_t'(fb_ram_wr_data);

  always_ff @(posedge clk) begin
    if (init_q) begin
      for (int tone = 0; tone < MAX_TONES; tone++) begin
        order_q[tone] <= identity_order();
        tag_q[tone]   <= '0;
      end
    end else if (header_write) begin
      order_q[header_tone] <= fb_ram_wr_data[ORDER_W-1:0];
      tag_q[header_tone]   <= header_data.tag;
    end
    rd_header_s1_q <= fb_ram_rd_en && fb_header(fb_ram_rd_addr);
    rd_tone_s1_q   <= fb_tone(fb_ram_rd_addr);
    rd_header_s2_q <= rd_header_s1_q;
    rd_tone_s2_q   <= rd_tone_s1_q;
  end

  assign fb_ram_rd_data = rd_header_s2_q ?
      {fb_ram_rd_free[DATA_W-1:ORDER_W], order_q[rd_tone_s2_q]} : fb_ram_rd_free;

  // ==========================================================================
  // Watched beat
  // ==========================================================================
  // Beats are numbered in acceptance order on both streams, and one beat,
  // chosen freely in reset, is kept with its sideband, TLAST and data. Its
  // output beat is the one of the same number, so each property below holds
  // for every beat. A first beat takes the tag its tone's header holds when
  // the ingress reports the tone's start, one cycle after admission, so a
  // beat held in the replay entry takes the set of its later admission. No
  // beat is accepted between a first beat's admission and that report, so
  // the first beat is then the last one accepted.
  typedef struct packed {
    tuser_base_t       user;
    logic              last;
    logic [DATA_W-1:0] data;
    logic [ TAG_W-1:0] tag;
  } kept_t;

  logic      [COUNT_W-1:0] in_count_q;
  logic      [COUNT_W-1:0] out_count_q;
  kept_t                   kept_q;
  logic                    in_take;
  logic                    out_take;
  logic                    out_watched;
  tuser_in_t               in_user;
  tuser_out_t              out_user;

  assign in_take     = s_axis_tvalid && s_axis_tready;
  assign out_take    = m_axis_tvalid && m_axis_tready;
  assign in_user     = tuser_in_t'(s_axis_tuser);
  assign out_user    = tuser_out_t'(m_axis_tuser);
  assign out_watched = out_take && out_count_q == watch_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (in_take) in_count_q <= in_count_q + 1'b1;
      if (out_take) out_count_q <= out_count_q + 1'b1;
      if (in_take && in_count_q == watch_beat_q) begin
        kept_q.user <= in_user.base;
        kept_q.last <= s_axis_tlast;
        kept_q.data <= s_axis_tdata;
        kept_q.tag  <= '0;
      end
      if (start_valid && in_count_q == watch_beat_q + 1'b1) kept_q.tag <= tag_q[start.tone];
    end
  end

  // ==========================================================================
  // Last output beat
  // ==========================================================================
  logic       prev_valid_q;
  tuser_out_t prev_user_q;
  logic       prev_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_user_q  <= '0;
      prev_last_q  <= 1'b0;
    end else if (out_take) begin
      prev_valid_q <= 1'b1;
      prev_user_q  <= out_user;
      prev_last_q  <= m_axis_tlast;
    end
  end

  function automatic logic same_symbol(input tuser_base_t a, input tuser_base_t b);
    return a.symbol == b.symbol && a.sync == b.sync && a.line_valid == b.line_valid
        && a.tone == b.tone;
  endfunction

  // ==========================================================================
  // Set atomicity at the RAM ports
  // ==========================================================================
  function automatic logic in_flight(
    input logic [TONE_SLOTS-1:0] valid, input logic [TONE_SLOTS-1:0][TONE_W-1:0] tones,
    input logic start_now, input tone_start_t start_rec, input logic [TONE_W-1:0] tone);
    logic hit;
    hit = start_now && start_rec.tone == tone;
    for (int slot = 0; slot < TONE_SLOTS; slot++) begin
      hit |= valid[slot] && tones[slot] == tone;
    end
    return hit;
  endfunction

  function automatic logic was_pending(input pending_set_t set, input logic [TONE_W-1:0] tone);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b < STAGE_PKTS; b++) begin
      hit |= set[b].valid && set[b].tone == tone;
    end
    return hit;
  endfunction

  logic         fill_busy_q;
  pending_set_t pending_q;

  always_ff @(posedge clk) begin
    fill_busy_q <= !rst_n || fill_busy;
    pending_q   <= rst_n ? pending : '0;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n && !init_q) begin
`ifdef CWK_PCD_FV_PORT
      // no beat lost or duplicated
      assert (!out_take || out_count_q != in_count_q);
`endif

`ifdef CWK_PCD_FV_ORDER
      // in order, and a bypassed beat leaves with its input data
      assert (!out_watched || (out_user.base == kept_q.user && m_axis_tlast == kept_q.last));
      assert (!(out_watched && out_user.bypass) || m_axis_tdata == kept_q.data);
`endif

`ifdef CWK_PCD_FV_PORT
      // a bypassed beat leaves with tag 0
      assert (!(out_take && out_user.bypass) || out_user.tag == '0);

      // a precoded beat carries its tone's set tag, and precoded beats form
      // whole tones of one symbol and one tag, so an aborted tone's beats
      // leave bypassed
      assert (!(out_watched && !out_user.bypass && out_user.base.group == '0)
              || out_user.tag == kept_q.tag);
      assert (!(out_take && !out_user.bypass) || int'(out_user.base.group) <= LAST_GROUP);
      assert (!(out_take && !out_user.bypass && int'(out_user.base.group) < LAST_GROUP)
              || !m_axis_tlast);
      assert (!(out_take && !out_user.bypass && out_user.base.group != '0)
              || (prev_valid_q && !prev_user_q.bypass
                  && prev_user_q.base.group == out_user.base.group - 1'b1
                  && same_symbol(prev_user_q.base, out_user.base)
                  && prev_user_q.tag == out_user.tag));
      assert (!(out_take && prev_valid_q && !prev_user_q.bypass
                && int'(prev_user_q.base.group) < LAST_GROUP)
              || (!out_user.bypass && out_user.base.group == prev_user_q.base.group + 1'b1));
`endif

      // the ingress admits on a free slot, after the fill, and never a tone
      // whose packet was pending in the cycle of its decision
      assert (!start_valid || !flight_valid[start.slot]);
      assert (!start_valid || !fill_busy_q);
      assert (!start_valid || !was_pending(pending_q, start.tone));
      assert (!(start_valid && abort_valid));

      // flights end or abort only for slots in flight, each once
      assert (!flight_end || flight_valid[flight_slot]);
      assert (!abort_valid || flight_valid[abort.slot]);
      assert (!(abort_valid && flight_end && abort.slot == flight_slot));

      // no RAM word of a tone in flight is written
      assert (!commit_start || !in_flight(
        flight_valid, flight_tone, start_valid, start, commit_tone
      ));
      assert (!fb_ram_wr_en || !in_flight(
        flight_valid, flight_tone, start_valid, start, fb_tone(fb_ram_wr_addr)
      ));
      assert (!ff_ram_wr_en || !in_flight(
        flight_valid, flight_tone, start_valid, start, ff_ram_wr_addr[FF_ADDR_W-1:FF_STRIDE_LOG2]
      ));

`ifdef CWK_PCD_FV_COVER_ABORT
      // an abort inside a tone, a replayed symbol start
      cover (abort_valid && abort.beats != '0);
      cover (u_dut.u_ingress.replay_valid_q);
`endif
`ifdef CWK_PCD_FV_COVER_TONE
      // a commit waiting for a tone in flight, a precoded tone out, a
      // replayed symbol start
      cover (commit_start && flight_valid != '0);
      cover (out_take && !out_user.bypass && int'(out_user.base.group) == LAST_GROUP);
      cover (u_dut.u_ingress.replay_valid_q);
`endif
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
