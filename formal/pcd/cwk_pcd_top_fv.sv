// ============================================================================
// cwk_pcd_top_fv.sv : proof harness of the unit contracts at the top
// ============================================================================

module cwk_pcd_top_fv
  import cwk_pcd_pkg::*;
(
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
  input logic [DATA_W-1:0] ff_ram_rd_data
);

  // outputs that no property reads stay open
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int ORDER_W = NUM_LINES * LINE_W;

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

  // unit interfaces inside the top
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

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is asserted in the first cycle only; the harness flag is the one
  // register with an initial value.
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
  logic                  apb_access_q;
  logic [          11:0] apb_addr_q;
  logic                  apb_write_q;
  logic [          31:0] apb_wdata_q;
  logic [           3:0] apb_strb_q;

  always_ff @(posedge clk) begin
    data_hold_q  <= rst_n && s_axis_tvalid && !s_axis_tready;
    data_q       <= s_axis_tdata;
    user_q       <= s_axis_tuser;
    last_q       <= s_axis_tlast;
    coef_hold_q  <= rst_n && s_coef_tvalid && !s_coef_tready;
    coef_data_q  <= s_coef_tdata;
    coef_last_q  <= s_coef_tlast;
    apb_open_q   <= rst_n && psel && !(penable && pready);
    apb_access_q <= psel;
    apb_addr_q   <= paddr;
    apb_write_q  <= pwrite;
    apb_wdata_q  <= pwdata;
    apb_strb_q   <= pstrb;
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

  // ==========================================================================
  // Header orders of the feedback RAM
  // ==========================================================================
  // The order of each tone's header word is kept, because the feedback
  // sequences its rows by it. Every other RAM bit is free.
  logic [MAX_TONES-1:0][ORDER_W-1:0] order_q;
  logic                              rd_header_s1_q;
  logic                              rd_header_s2_q;
  logic [   TONE_W-1:0]              rd_tone_s1_q;
  logic [   TONE_W-1:0]              rd_tone_s2_q;

  function automatic logic [TONE_W-1:0] fb_tone(input logic [FB_ADDR_W-1:0] addr);
    return TONE_W'(int'(addr) / FB_STRIDE);
  endfunction

  function automatic logic fb_header(input logic [FB_ADDR_W-1:0] addr);
    return int'(addr) % FB_STRIDE == 0;
  endfunction

  always_ff @(posedge clk) begin
    if (fb_ram_wr_en && fb_header(fb_ram_wr_addr)) begin
      order_q[fb_tone(fb_ram_wr_addr)] <= fb_ram_wr_data[ORDER_W-1:0];
    end
    rd_header_s1_q <= fb_ram_rd_en && fb_header(fb_ram_rd_addr);
    rd_tone_s1_q   <= fb_tone(fb_ram_rd_addr);
    rd_header_s2_q <= rd_header_s1_q;
    rd_tone_s2_q   <= rd_tone_s1_q;
  end

  assign fb_ram_rd_data = rd_header_s2_q ?
      {fb_ram_rd_free[DATA_W-1:ORDER_W], order_q[rd_tone_s2_q]} : fb_ram_rd_free;

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic         fill_busy_q;
  pending_set_t pending_q;

  always_ff @(posedge clk) begin
    fill_busy_q <= !rst_n || fill_busy;
    pending_q   <= rst_n ? pending : '0;
  end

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

  always_comb begin
    if (rst_n && !init_q) begin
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

      // set atomicity at the RAM ports
      assert (!commit_start || !in_flight(
        flight_valid, flight_tone, start_valid, start, commit_tone
      ));
      assert (!fb_ram_wr_en || !in_flight(
        flight_valid, flight_tone, start_valid, start, fb_tone(fb_ram_wr_addr)
      ));
      assert (!ff_ram_wr_en || !in_flight(
        flight_valid, flight_tone, start_valid, start, ff_ram_wr_addr[FF_ADDR_W-1:FF_STRIDE_LOG2]
      ));

      // a tone of fewer than four lines is one beat, so no tone is aborted at
      // this size
      cover (commit_start && flight_valid != '0);
      cover (flight_end);
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
