// ============================================================================
// cwk_pcd.sv : downstream vectoring precoder top level
// ============================================================================

module cwk_pcd
  import cwk_pcd_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // data stream slave
  input  logic                   s_axis_tvalid,
  output logic                   s_axis_tready,
  input  logic [DATA_W-1:0]      s_axis_tdata,
  input  logic [TUSER_IN_W-1:0]  s_axis_tuser,
  input  logic                   s_axis_tlast,

  // data stream master
  output logic                   m_axis_tvalid,
  input  logic                   m_axis_tready,
  output logic [DATA_W-1:0]      m_axis_tdata,
  output logic [TUSER_OUT_W-1:0] m_axis_tuser,
  output logic                   m_axis_tlast,

  // coefficient stream slave
  input  logic                   s_coef_tvalid,
  output logic                   s_coef_tready,
  input  logic [DATA_W-1:0]      s_coef_tdata,
  input  logic                   s_coef_tlast,

  // APB4 slave
  input  logic                   psel,
  input  logic                   penable,
  input  logic                   pwrite,
  input  logic [11:0]            paddr,
  input  logic [31:0]            pwdata,
  input  logic [3:0]             pstrb,
  input  logic [2:0]             pprot,
  output logic [31:0]            prdata,
  output logic                   pready,
  output logic                   pslverr,
  output logic                   irq,

  // feedback RAM
  output logic                   fb_ram_rd_en,
  output logic [FB_ADDR_W-1:0]   fb_ram_rd_addr,
  input  logic [DATA_W-1:0]      fb_ram_rd_data,
  output logic                   fb_ram_wr_en,
  output logic [FB_ADDR_W-1:0]   fb_ram_wr_addr,
  output logic [DATA_W-1:0]      fb_ram_wr_data,

  // feedforward RAM
  output logic                   ff_ram_rd_en,
  output logic [FF_ADDR_W-1:0]   ff_ram_rd_addr,
  input  logic [DATA_W-1:0]      ff_ram_rd_data,
  output logic                   ff_ram_wr_en,
  output logic [FF_ADDR_W-1:0]   ff_ram_wr_addr,
  output logic [DATA_W-1:0]      ff_ram_wr_data
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_n_sync;

  cwk_reset_sync u_reset_sync (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n_out(rst_n_sync)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  // registers
  cfg_t                  reg_ing_cfg;
  logic                  reg_store_host_valid;
  host_req_t             reg_store_host_req;

  // ingress
  logic                  ing_all_start_valid;
  tone_start_t           ing_all_start;
  logic                  ing_fb_beat_valid;
  tone_beat_t            ing_fb_beat;
  logic                  ing_all_abort_valid;
  tone_abort_t           ing_all_abort;
  logic                  ing_egr_push;
  egr_entry_t            ing_egr_entry;
  logic                  ing_reg_symbol;
  logic                  ing_reg_malformed;
  line_set_t             ing_reg_effective;
  logic [TONE_CNT_W-1:0] ing_reg_tone_count;

  // feedback
  logic                  fb_store_rd_en;
  logic [FB_ADDR_W-1:0]  fb_store_rd_addr;
  logic                  fb_ing_ctx_release;
  logic                  fb_ff_done_valid;
  tone_done_t            fb_ff_done;
  vbeat_t                fb_ff_v_rd_data;
  logic                  fb_reg_busy;

  // feedforward
  logic                  ff_fb_v_rd_en;
  logic [SLOT_W-1:0]     ff_fb_v_rd_slot;
  logic [BEAT_W-1:0]     ff_fb_v_rd_beat;
  logic                  ff_store_rd_en;
  logic [FF_ADDR_W-1:0]  ff_store_rd_addr;
  logic                  ff_store_flight_end;
  logic [SLOT_W-1:0]     ff_store_flight_slot;
  logic                  ff_ing_slot_release;
  logic [SLOT_W:0]       ff_ing_waiting;
  logic                  ff_egr_valid;
  tone_out_t             ff_egr_tone;
  logic                  ff_reg_busy;
  logic [LINE_W:0]       ff_reg_sat_count;

  // egress
  logic                  egr_ff_ready;
  logic                  egr_ing_pop;

  // coefficient store
  logic                  store_fb_rd_valid;
  logic [DATA_W-1:0]     store_fb_rd_data;
  logic                  store_ff_rd_valid;
  logic [DATA_W-1:0]     store_ff_rd_data;
  pending_set_t          store_ing_pending;
  logic                  store_all_fill_busy;
  logic                  store_reg_host_done;
  logic [DATA_W-1:0]     store_reg_host_rdata;
  logic                  store_reg_packet_ok;
  logic                  store_reg_packet_drop;
  logic                  store_reg_commit;
  logic                  store_reg_fill_done;
  logic [1:0]            store_reg_stage_count;
  logic                  store_reg_commit_pending;

  // ==========================================================================
  // Ingress
  // ==========================================================================
  cwk_pcd_ingress u_ingress (
    .clk                (clk),
    .rst_n              (rst_n_sync),
    .s_axis_tvalid      (s_axis_tvalid),
    .s_axis_tready      (s_axis_tready),
    .s_axis_tdata       (s_axis_tdata),
    .s_axis_tuser       (s_axis_tuser),
    .s_axis_tlast       (s_axis_tlast),
    .reg_ing_cfg        (reg_ing_cfg),
    .store_all_fill_busy(store_all_fill_busy),
    .store_ing_pending  (store_ing_pending),
    .fb_ing_ctx_release (fb_ing_ctx_release),
    .ff_ing_slot_release(ff_ing_slot_release),
    .ff_ing_waiting     (ff_ing_waiting),
    .egr_ing_pop        (egr_ing_pop),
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
    .ing_reg_effective  (ing_reg_effective),
    .ing_reg_tone_count (ing_reg_tone_count)
  );

  // ==========================================================================
  // Feedback
  // ==========================================================================
  cwk_pcd_feedback u_feedback (
    .clk                (clk),
    .rst_n              (rst_n_sync),
    .ing_all_start_valid(ing_all_start_valid),
    .ing_all_start      (ing_all_start),
    .ing_fb_beat_valid  (ing_fb_beat_valid),
    .ing_fb_beat        (ing_fb_beat),
    .ing_all_abort_valid(ing_all_abort_valid),
    .ing_all_abort      (ing_all_abort),
    .fb_store_rd_en     (fb_store_rd_en),
    .fb_store_rd_addr   (fb_store_rd_addr),
    .store_fb_rd_valid  (store_fb_rd_valid),
    .store_fb_rd_data   (store_fb_rd_data),
    .fb_ing_ctx_release (fb_ing_ctx_release),
    .fb_ff_done_valid   (fb_ff_done_valid),
    .fb_ff_done         (fb_ff_done),
    .ff_fb_v_rd_en      (ff_fb_v_rd_en),
    .ff_fb_v_rd_slot    (ff_fb_v_rd_slot),
    .ff_fb_v_rd_beat    (ff_fb_v_rd_beat),
    .fb_ff_v_rd_data    (fb_ff_v_rd_data),
    .fb_reg_busy        (fb_reg_busy)
  );

  // ==========================================================================
  // Feedforward
  // ==========================================================================
  cwk_pcd_feedforward u_feedforward (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .fb_ff_done_valid    (fb_ff_done_valid),
    .fb_ff_done          (fb_ff_done),
    .ff_fb_v_rd_en       (ff_fb_v_rd_en),
    .ff_fb_v_rd_slot     (ff_fb_v_rd_slot),
    .ff_fb_v_rd_beat     (ff_fb_v_rd_beat),
    .fb_ff_v_rd_data     (fb_ff_v_rd_data),
    .ff_store_rd_en      (ff_store_rd_en),
    .ff_store_rd_addr    (ff_store_rd_addr),
    .store_ff_rd_valid   (store_ff_rd_valid),
    .store_ff_rd_data    (store_ff_rd_data),
    .ff_store_flight_end (ff_store_flight_end),
    .ff_store_flight_slot(ff_store_flight_slot),
    .ff_ing_slot_release (ff_ing_slot_release),
    .ff_ing_waiting      (ff_ing_waiting),
    .ff_egr_valid        (ff_egr_valid),
    .egr_ff_ready        (egr_ff_ready),
    .ff_egr_tone         (ff_egr_tone),
    .ff_reg_busy         (ff_reg_busy),
    .ff_reg_sat_count    (ff_reg_sat_count)
  );

  // ==========================================================================
  // Egress
  // ==========================================================================
  cwk_pcd_egress u_egress (
    .clk          (clk),
    .rst_n        (rst_n_sync),
    .ing_egr_push (ing_egr_push),
    .ing_egr_entry(ing_egr_entry),
    .egr_ing_pop  (egr_ing_pop),
    .ff_egr_valid (ff_egr_valid),
    .egr_ff_ready (egr_ff_ready),
    .ff_egr_tone  (ff_egr_tone),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast)
  );

  // ==========================================================================
  // Coefficient store
  // ==========================================================================
  cwk_pcd_coef_store u_coef_store (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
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

  // ==========================================================================
  // Registers
  // ==========================================================================
  cwk_pcd_regs u_regs (
    .clk                     (clk),
    .rst_n                   (rst_n_sync),
    .psel                    (psel),
    .penable                 (penable),
    .pwrite                  (pwrite),
    .paddr                   (paddr),
    .pwdata                  (pwdata),
    .pstrb                   (pstrb),
    .pprot                   (pprot),
    .prdata                  (prdata),
    .pready                  (pready),
    .pslverr                 (pslverr),
    .irq                     (irq),
    .reg_ing_cfg             (reg_ing_cfg),
    .reg_store_host_valid    (reg_store_host_valid),
    .reg_store_host_req      (reg_store_host_req),
    .store_reg_host_done     (store_reg_host_done),
    .store_reg_host_rdata    (store_reg_host_rdata),
    .store_all_fill_busy     (store_all_fill_busy),
    .store_reg_stage_count   (store_reg_stage_count),
    .store_reg_commit_pending(store_reg_commit_pending),
    .store_reg_packet_ok     (store_reg_packet_ok),
    .store_reg_packet_drop   (store_reg_packet_drop),
    .store_reg_commit        (store_reg_commit),
    .store_reg_fill_done     (store_reg_fill_done),
    .ing_reg_symbol          (ing_reg_symbol),
    .ing_reg_malformed       (ing_reg_malformed),
    .ing_reg_effective       (ing_reg_effective),
    .ing_reg_tone_count      (ing_reg_tone_count),
    .ff_reg_busy             (ff_reg_busy),
    .ff_reg_sat_count        (ff_reg_sat_count),
    .fb_reg_busy             (fb_reg_busy)
  );

endmodule
