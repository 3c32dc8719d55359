// ============================================================================
// cwk_vce.sv : vectoring canceller and equalizer top level
// ============================================================================

module cwk_vce
  import cwk_vce_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // ingress stream
  input  logic                   s_axis_tvalid,
  output logic                   s_axis_tready,
  input  logic [DATA_W-1:0]      s_axis_tdata,
  input  logic [TUSER_IN_W-1:0]  s_axis_tuser,
  input  logic                   s_axis_tlast,

  // egress stream
  output logic                   m_axis_tvalid,
  input  logic                   m_axis_tready,
  output logic [DATA_W-1:0]      m_axis_tdata,
  output logic [TUSER_OUT_W-1:0] m_axis_tuser,
  output logic                   m_axis_tlast,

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

  // coefficient RAM
  output logic                   coef_ram_rd_en,
  output logic [COEF_ADDR_W-1:0] coef_ram_rd_addr,
  input  logic [DATA_W-1:0]      coef_ram_rd_data,
  output logic                   coef_ram_wr_en,
  output logic [COEF_ADDR_W-1:0] coef_ram_wr_addr,
  output logic [DATA_W-1:0]      coef_ram_wr_data,

  // tap RAM
  output logic                   tap_ram_rd_en,
  output logic [TAP_ADDR_W-1:0]  tap_ram_rd_addr,
  input  logic [DATA_W-1:0]      tap_ram_rd_data,
  output logic                   tap_ram_wr_en,
  output logic [TAP_ADDR_W-1:0]  tap_ram_wr_addr,
  output logic [DATA_W-1:0]      tap_ram_wr_data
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
  cfg_t                  reg_all_cfg;
  scale_table_t          reg_all_scales;

  // ingress
  logic                  ing_store_rd_en;
  logic [TAP_ADDR_W-1:0] ing_store_rd_addr;
  logic                  ing_feq_valid;
  slot_meta_t            ing_feq_meta;
  beat_t                 ing_feq_beat;
  logic                  ing_store_flight_start;
  logic [TONE_W-1:0]     ing_store_flight_tone;
  logic                  ing_store_commit_hold;
  logic                  ing_egr_push;
  egr_entry_t            ing_egr_entry;
  logic                  ing_lc_sym_start;
  line_set_t             ing_lc_sym_valid;
  logic [TONE_CNT_W-1:0] ing_all_sym_tone_count;
  logic [TONE_CNT_W-1:0] ing_store_sym_tone_count;
  logic [           3:0] ing_all_sym_sync_log2;
  logic                  ing_reg_symbol;
  logic                  ing_reg_malformed;
  logic                  ing_ef_pass_seen;
  logic [EPOCH_W-1:0]    ing_lc_sym_epoch;

  // feq
  logic                  feq_canc_valid;
  slot_meta_t            feq_canc_meta;
  zbeat_t                feq_canc_beat;

  // canceller
  logic                  canc_store_rd_en;
  logic [COEF_ADDR_W-1:0] canc_store_rd_addr;
  logic                  canc_store_flight_end;
  logic [TONE_W-1:0]     canc_store_flight_tone;
  logic                  canc_ing_lanes_free;
  logic                  canc_all_res_valid;
  result_t               canc_all_res;
  logic                  canc_reg_busy;
  logic [2:0]            canc_reg_sat_count;

  // egress
  logic [EGR_CNT_W-1:0]  egr_ing_free;

  // coefficient store
  logic                  store_ing_commit_pending;
  logic [TONE_W-1:0]     store_ing_commit_tone;
  logic [EPOCH_W-1:0]    store_ing_epoch;
  logic                  store_ing_pass_active;
  logic [TONE_CNT_W-1:0] store_ing_committed_below;
  logic [TONE_CNT_W-1:0] store_ing_tone_count;
  logic                  store_upd_coef_rd_gnt;
  logic                  store_upd_coef_rd_valid;
  logic                  store_upd_tap_rd_gnt;
  logic                  store_upd_tap_rd_valid;
  logic                  store_upd_commit_gnt;
  logic                  store_reg_host_done;
  logic [DATA_W-1:0]     store_reg_host_rdata;
  logic                  store_reg_epoch;
  logic                  store_reg_fill_busy;

  // line controller
  logic [2*MAX_LINES-1:0] lc_reg_state;
  line_set_t             lc_reg_mask;
  line_set_t             lc_reg_pending;
  line_set_t             lc_all_effective;
  line_set_t             lc_all_joining;
  logic                  lc_all_batch;
  logic                  lc_reg_scale_lock;
  logic                  lc_ing_sym_ready;
  logic                  lc_reg_cmd_error;
  logic                  lc_reg_leave_disorder;
  logic                  lc_reg_join_done;
  line_set_t             lc_mon_clear;
  line_set_t             lc_mon_batch_lines;
  logic                  lc_upd_batch_start;
  line_set_t             lc_reg_fold;
  logic                  lc_upd_fold_start;
  logic [LINE_W-1:0]     lc_upd_fold_line;
  line_set_t             lc_upd_fold_active;
  logic [TONE_CNT_W-1:0] lc_upd_fold_tone_count;

  // register unit
  logic                  reg_lc_cmd_valid;
  line_cmd_e             reg_lc_cmd_op;
  line_set_t             reg_lc_cmd_lines;
  logic                  reg_store_host_req;
  logic                  reg_store_host_write;
  logic                  reg_store_host_ram;
  logic [16:0]           reg_store_host_addr;
  logic [DATA_W-1:0]     reg_store_host_wdata;

  // error former
  logic                  ef_store_wr_en;
  logic [TAP_ADDR_W-1:0] ef_store_wr_addr;
  logic [DATA_W-1:0]     ef_store_wr_data;
  logic                  ef_mon_valid;
  sync_summary_t         ef_mon_summary;
  logic                  ef_reg_overrun;

  // monitor
  logic                  mon_upd_valid;
  verdict_t              mon_upd_verdict;
  logic                  mon_lc_counts_final;
  logic                  mon_lc_verdict_wait;
  line_set_t             mon_lc_collapse;
  line_stats_t [MAX_LINES-1:0] mon_reg_stats;

  // updater
  logic                  upd_store_coef_rd_req;
  logic [COEF_ADDR_W-1:0] upd_store_coef_rd_addr;
  logic                  upd_store_tap_rd_req;
  logic [TAP_ADDR_W-1:0] upd_store_tap_rd_addr;
  logic                  upd_store_commit_req;
  logic [TONE_W-1:0]     upd_store_commit_tone;
  logic                  upd_store_coef_wr_en;
  logic [COEF_ADDR_W-1:0] upd_store_coef_wr_addr;
  logic [DATA_W-1:0]     upd_store_coef_wr_data;
  logic                  upd_store_tap_wr_en;
  logic [TAP_ADDR_W-1:0] upd_store_tap_wr_addr;
  logic [DATA_W-1:0]     upd_store_tap_wr_data;
  logic                  upd_all_pass_active;
  logic [TONE_CNT_W-1:0] upd_store_read_below;
  logic [TONE_CNT_W-1:0] upd_store_commit_below;
  logic                  upd_store_pass_done;
  line_set_t             upd_lc_cleared;
  logic                  upd_lc_batch_done;
  logic                  upd_lc_busy;

  // ==========================================================================
  // Streaming path
  // ==========================================================================
  cwk_vce_ingress u_ingress (
    .clk                      (clk),
    .rst_n                    (rst_n_sync),
    .s_axis_tvalid            (s_axis_tvalid),
    .s_axis_tready            (s_axis_tready),
    .s_axis_tdata             (s_axis_tdata),
    .s_axis_tuser             (s_axis_tuser),
    .s_axis_tlast             (s_axis_tlast),
    .cfg_feq_en               (reg_all_cfg.feq_en),
    .cfg_sync_log2            (reg_all_cfg.sync_log2),
    .store_ing_tone_count     (store_ing_tone_count),
    .store_ing_commit_pending (store_ing_commit_pending),
    .store_ing_commit_tone    (store_ing_commit_tone),
    .upd_ing_commit_req       (upd_store_commit_req),
    .upd_ing_commit_tone      (upd_store_commit_tone),
    .store_ing_epoch          (store_ing_epoch),
    .store_ing_pass_active    (store_ing_pass_active),
    .store_ing_committed_below(store_ing_committed_below),
    .canc_ing_lanes_free      (canc_ing_lanes_free),
    .egr_ing_free             (egr_ing_free),
    .lc_ing_sym_ready         (lc_ing_sym_ready),
    .ing_store_rd_en          (ing_store_rd_en),
    .ing_store_rd_addr        (ing_store_rd_addr),
    .ing_feq_valid            (ing_feq_valid),
    .ing_feq_meta             (ing_feq_meta),
    .ing_feq_beat             (ing_feq_beat),
    .ing_store_flight_start   (ing_store_flight_start),
    .ing_store_flight_tone    (ing_store_flight_tone),
    .ing_store_commit_hold    (ing_store_commit_hold),
    .ing_egr_push             (ing_egr_push),
    .ing_egr_entry            (ing_egr_entry),
    .ing_lc_sym_start         (ing_lc_sym_start),
    .ing_lc_sym_valid         (ing_lc_sym_valid),
    .ing_lc_sym_epoch         (ing_lc_sym_epoch),
    .ing_all_sym_tone_count   (ing_all_sym_tone_count),
    .ing_store_sym_tone_count (ing_store_sym_tone_count),
    .ing_all_sym_sync_log2    (ing_all_sym_sync_log2),
    .ing_reg_symbol           (ing_reg_symbol),
    .ing_reg_malformed        (ing_reg_malformed),
    .ing_ef_pass_seen         (ing_ef_pass_seen)
  );

  cwk_vce_feq u_feq (
    .clk           (clk),
    .rst_n         (rst_n_sync),
    .ing_feq_valid (ing_feq_valid),
    .ing_feq_meta  (ing_feq_meta),
    .ing_feq_beat  (ing_feq_beat),
    .ram_feq_taps  (tap_ram_rd_data),
    .feq_canc_valid(feq_canc_valid),
    .feq_canc_meta (feq_canc_meta),
    .feq_canc_beat (feq_canc_beat)
  );

  cwk_vce_canceller u_canceller (
    .clk                   (clk),
    .rst_n                 (rst_n_sync),
    .scales                (reg_all_scales),
    .lc_canc_effective     (lc_all_effective),
    .feq_canc_valid        (feq_canc_valid),
    .feq_canc_meta         (feq_canc_meta),
    .feq_canc_beat         (feq_canc_beat),
    .canc_store_rd_en      (canc_store_rd_en),
    .canc_store_rd_addr    (canc_store_rd_addr),
    .ram_canc_coef         (coef_ram_rd_data),
    .canc_store_flight_end (canc_store_flight_end),
    .canc_store_flight_tone(canc_store_flight_tone),
    .ing_canc_tone_admit   (ing_store_flight_start),
    .canc_ing_lanes_free   (canc_ing_lanes_free),
    .canc_all_res_valid    (canc_all_res_valid),
    .canc_all_res          (canc_all_res),
    .canc_reg_busy         (canc_reg_busy),
    .canc_reg_sat_count    (canc_reg_sat_count)
  );

  cwk_vce_egress u_egress (
    .clk               (clk),
    .rst_n             (rst_n_sync),
    .ing_egr_push      (ing_egr_push),
    .ing_egr_entry     (ing_egr_entry),
    .egr_ing_free      (egr_ing_free),
    .canc_egr_res_valid(canc_all_res_valid),
    .canc_egr_res      (canc_all_res),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tuser      (m_axis_tuser),
    .m_axis_tlast      (m_axis_tlast)
  );

  // ==========================================================================
  // Coefficient store
  // ==========================================================================
  cwk_vce_coef_store u_coef_store (
    .clk                      (clk),
    .rst_n                    (rst_n_sync),
    .cfg_tone_count           (reg_all_cfg.tone_count),
    .ing_store_sym_tone_count (ing_store_sym_tone_count),
    .ing_store_sym_start      (ing_lc_sym_start),
    .coef_ram_rd_en           (coef_ram_rd_en),
    .coef_ram_rd_addr         (coef_ram_rd_addr),
    .coef_ram_wr_en           (coef_ram_wr_en),
    .coef_ram_wr_addr         (coef_ram_wr_addr),
    .coef_ram_wr_data         (coef_ram_wr_data),
    .tap_ram_rd_en            (tap_ram_rd_en),
    .tap_ram_rd_addr          (tap_ram_rd_addr),
    .tap_ram_rd_data          (tap_ram_rd_data),
    .coef_ram_rd_data         (coef_ram_rd_data),
    .tap_ram_wr_en            (tap_ram_wr_en),
    .tap_ram_wr_addr          (tap_ram_wr_addr),
    .tap_ram_wr_data          (tap_ram_wr_data),
    .canc_store_rd_en         (canc_store_rd_en),
    .canc_store_rd_addr       (canc_store_rd_addr),
    .ing_store_rd_en          (ing_store_rd_en),
    .ing_store_rd_addr        (ing_store_rd_addr),
    .ing_store_flight_start   (ing_store_flight_start),
    .ing_store_flight_tone    (ing_store_flight_tone),
    .canc_store_flight_end    (canc_store_flight_end),
    .canc_store_flight_tone   (canc_store_flight_tone),
    .store_ing_commit_pending (store_ing_commit_pending),
    .store_ing_commit_tone    (store_ing_commit_tone),
    .store_ing_epoch          (store_ing_epoch),
    .store_ing_pass_active    (store_ing_pass_active),
    .store_ing_committed_below(store_ing_committed_below),
    .store_ing_tone_count     (store_ing_tone_count),
    .upd_store_coef_rd_req    (upd_store_coef_rd_req),
    .upd_store_coef_rd_addr   (upd_store_coef_rd_addr),
    .store_upd_coef_rd_gnt    (store_upd_coef_rd_gnt),
    .store_upd_coef_rd_valid  (store_upd_coef_rd_valid),
    .upd_store_tap_rd_req     (upd_store_tap_rd_req),
    .upd_store_tap_rd_addr    (upd_store_tap_rd_addr),
    .store_upd_tap_rd_gnt     (store_upd_tap_rd_gnt),
    .store_upd_tap_rd_valid   (store_upd_tap_rd_valid),
    .upd_store_commit_req     (upd_store_commit_req),
    .upd_store_commit_tone    (upd_store_commit_tone),
    .ing_store_commit_hold    (ing_store_commit_hold),
    .store_upd_commit_gnt     (store_upd_commit_gnt),
    .upd_store_coef_wr_en     (upd_store_coef_wr_en),
    .upd_store_coef_wr_addr   (upd_store_coef_wr_addr),
    .upd_store_coef_wr_data   (upd_store_coef_wr_data),
    .upd_store_tap_wr_en      (upd_store_tap_wr_en),
    .upd_store_tap_wr_addr    (upd_store_tap_wr_addr),
    .upd_store_tap_wr_data    (upd_store_tap_wr_data),
    .upd_store_pass_active    (upd_all_pass_active),
    .upd_store_read_below     (upd_store_read_below),
    .upd_store_commit_below   (upd_store_commit_below),
    .upd_store_pass_done      (upd_store_pass_done),
    .ef_store_wr_en           (ef_store_wr_en),
    .ef_store_wr_addr         (ef_store_wr_addr),
    .ef_store_wr_data         (ef_store_wr_data),
    .reg_store_host_req       (reg_store_host_req),
    .reg_store_host_write     (reg_store_host_write),
    .reg_store_host_ram       (reg_store_host_ram),
    .reg_store_host_addr      (reg_store_host_addr),
    .reg_store_host_wdata     (reg_store_host_wdata),
    .store_reg_host_done      (store_reg_host_done),
    .store_reg_host_rdata     (store_reg_host_rdata),
    .store_reg_epoch          (store_reg_epoch),
    .store_reg_fill_busy      (store_reg_fill_busy)
  );

  // ==========================================================================
  // Update path
  // ==========================================================================
  cwk_vce_error_former u_error_former (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .cfg                 (reg_all_cfg),
    .ing_ef_sync_log2    (ing_all_sym_sync_log2),
    .lc_ef_effective     (lc_all_effective),
    .lc_ef_joining       (lc_all_joining),
    .lc_ef_batch         (lc_all_batch),
    .upd_ef_pass_active  (upd_all_pass_active),
    .ing_ef_pass_seen    (ing_ef_pass_seen),
    .canc_ef_res_valid   (canc_all_res_valid),
    .canc_ef_res         (canc_all_res),
    .ef_store_wr_en      (ef_store_wr_en),
    .ef_store_wr_addr    (ef_store_wr_addr),
    .ef_store_wr_data    (ef_store_wr_data),
    .ef_mon_valid        (ef_mon_valid),
    .ef_mon_summary      (ef_mon_summary),
    .ef_reg_overrun      (ef_reg_overrun)
  );

  cwk_vce_monitor u_monitor (
    .clk                (clk),
    .rst_n              (rst_n_sync),
    .cfg                (reg_all_cfg),
    .lc_mon_effective   (lc_all_effective),
    .lc_mon_joining     (lc_all_joining),
    .lc_mon_batch       (lc_all_batch),
    .lc_mon_clear       (lc_mon_clear),
    .lc_mon_batch_lines (lc_mon_batch_lines),
    .ing_mon_sym_start  (ing_lc_sym_start),
    .ing_mon_tone_count (ing_all_sym_tone_count),
    .canc_mon_res_valid (canc_all_res_valid),
    .canc_mon_res       (canc_all_res),
    .ef_mon_valid       (ef_mon_valid),
    .ef_mon_summary     (ef_mon_summary),
    .mon_upd_valid      (mon_upd_valid),
    .mon_upd_verdict    (mon_upd_verdict),
    .mon_lc_counts_final(mon_lc_counts_final),
    .mon_lc_verdict_wait(mon_lc_verdict_wait),
    .mon_lc_collapse    (mon_lc_collapse),
    .mon_reg_stats      (mon_reg_stats)
  );

  cwk_vce_updater u_updater (
    .clk                    (clk),
    .rst_n                  (rst_n_sync),
    .cfg                    (reg_all_cfg),
    .scales                 (reg_all_scales),
    .mon_upd_valid          (mon_upd_valid),
    .mon_upd_verdict        (mon_upd_verdict),
    .lc_upd_batch_start     (lc_upd_batch_start),
    .store_upd_fill_busy    (store_reg_fill_busy),
    .upd_lc_cleared         (upd_lc_cleared),
    .upd_lc_batch_done      (upd_lc_batch_done),
    .lc_upd_fold_start      (lc_upd_fold_start),
    .lc_upd_fold_line       (lc_upd_fold_line),
    .lc_upd_fold_active     (lc_upd_fold_active),
    .lc_upd_fold_tone_count (lc_upd_fold_tone_count),
    .upd_lc_busy            (upd_lc_busy),
    .upd_store_coef_rd_req  (upd_store_coef_rd_req),
    .upd_store_coef_rd_addr (upd_store_coef_rd_addr),
    .store_upd_coef_rd_gnt  (store_upd_coef_rd_gnt),
    .store_upd_coef_rd_valid(store_upd_coef_rd_valid),
    .ram_upd_coef           (coef_ram_rd_data),
    .upd_store_tap_rd_req   (upd_store_tap_rd_req),
    .upd_store_tap_rd_addr  (upd_store_tap_rd_addr),
    .store_upd_tap_rd_gnt   (store_upd_tap_rd_gnt),
    .store_upd_tap_rd_valid (store_upd_tap_rd_valid),
    .ram_upd_tap            (tap_ram_rd_data),
    .upd_store_commit_req   (upd_store_commit_req),
    .upd_store_commit_tone  (upd_store_commit_tone),
    .store_upd_commit_gnt   (store_upd_commit_gnt),
    .upd_store_coef_wr_en   (upd_store_coef_wr_en),
    .upd_store_coef_wr_addr (upd_store_coef_wr_addr),
    .upd_store_coef_wr_data (upd_store_coef_wr_data),
    .upd_store_tap_wr_en    (upd_store_tap_wr_en),
    .upd_store_tap_wr_addr  (upd_store_tap_wr_addr),
    .upd_store_tap_wr_data  (upd_store_tap_wr_data),
    .upd_all_pass_active    (upd_all_pass_active),
    .upd_store_read_below   (upd_store_read_below),
    .upd_store_commit_below (upd_store_commit_below),
    .upd_store_pass_done    (upd_store_pass_done)
  );

  // ==========================================================================
  // Control
  // ==========================================================================
  cwk_vce_line_ctrl u_line_ctrl (
    .clk                   (clk),
    .rst_n                 (rst_n_sync),
    .cfg_feq_en            (reg_all_cfg.feq_en),
    .reg_lc_cmd_valid      (reg_lc_cmd_valid),
    .reg_lc_cmd_op         (reg_lc_cmd_op),
    .reg_lc_cmd_lines      (reg_lc_cmd_lines),
    .ing_lc_sym_start      (ing_lc_sym_start),
    .ing_lc_sym_valid      (ing_lc_sym_valid),
    .ing_lc_sym_tone_count (ing_all_sym_tone_count),
    // the boundary beat's order entry is pushed in the boundary cycle
    .ing_lc_sym_index      (ing_egr_entry.user.symbol),
    .ing_lc_sym_sync_log2  (ing_all_sym_sync_log2),
    .ing_lc_sym_epoch      (ing_lc_sym_epoch),
    .store_lc_epoch        (store_ing_epoch),
    .mon_lc_counts_final   (mon_lc_counts_final),
    .mon_lc_verdict_wait   (mon_lc_verdict_wait),
    .mon_lc_collapse       (mon_lc_collapse),
    .upd_lc_pass_done      (upd_store_pass_done),
    .upd_lc_cleared        (upd_lc_cleared),
    .upd_lc_batch_done     (upd_lc_batch_done),
    .upd_lc_busy           (upd_lc_busy),
    // the boundary symbol's overrun flag, a pass seen since its first beat
    .ing_lc_pass_seen      (ing_ef_pass_seen),
    .lc_reg_state          (lc_reg_state),
    .lc_reg_mask           (lc_reg_mask),
    .lc_reg_pending        (lc_reg_pending),
    .lc_reg_fold           (lc_reg_fold),
    .lc_all_effective      (lc_all_effective),
    .lc_all_joining        (lc_all_joining),
    .lc_all_batch          (lc_all_batch),
    .lc_reg_scale_lock     (lc_reg_scale_lock),
    .lc_ing_sym_ready      (lc_ing_sym_ready),
    .lc_reg_cmd_error      (lc_reg_cmd_error),
    .lc_reg_leave_disorder (lc_reg_leave_disorder),
    .lc_mon_clear          (lc_mon_clear),
    .lc_mon_batch_lines    (lc_mon_batch_lines),
    .lc_upd_batch_start    (lc_upd_batch_start),
    .lc_upd_fold_start     (lc_upd_fold_start),
    .lc_upd_fold_line      (lc_upd_fold_line),
    .lc_upd_fold_active    (lc_upd_fold_active),
    .lc_upd_fold_tone_count(lc_upd_fold_tone_count),
    .lc_reg_join_done      (lc_reg_join_done)
  );

  cwk_vce_regs u_regs (
    .clk                  (clk),
    .rst_n                (rst_n_sync),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .pstrb                (pstrb),
    .pprot                (pprot),
    .prdata               (prdata),
    .pready               (pready),
    .pslverr              (pslverr),
    .irq                  (irq),
    .reg_all_cfg          (reg_all_cfg),
    .reg_all_scales       (reg_all_scales),
    .reg_lc_cmd_valid     (reg_lc_cmd_valid),
    .reg_lc_cmd_op        (reg_lc_cmd_op),
    .reg_lc_cmd_lines     (reg_lc_cmd_lines),
    .lc_reg_state         (lc_reg_state),
    .lc_reg_mask          (lc_reg_mask),
    .lc_reg_pending       (lc_reg_pending),
    .lc_reg_fold          (lc_reg_fold),
    .lc_reg_effective     (lc_all_effective),
    .lc_reg_scale_lock    (lc_reg_scale_lock),
    .store_reg_tone_count (store_ing_tone_count),
    .store_reg_epoch_value(store_ing_epoch),
    .store_reg_fill_busy  (store_reg_fill_busy),
    .upd_reg_pass_active  (upd_all_pass_active),
    .lc_reg_batch         (lc_all_batch),
    .reg_store_host_req   (reg_store_host_req),
    .reg_store_host_write (reg_store_host_write),
    .reg_store_host_ram   (reg_store_host_ram),
    .reg_store_host_addr  (reg_store_host_addr),
    .reg_store_host_wdata (reg_store_host_wdata),
    .store_reg_host_done  (store_reg_host_done),
    .store_reg_host_rdata (store_reg_host_rdata),
    .mon_reg_stats        (mon_reg_stats),
    .ing_reg_symbol       (ing_reg_symbol),
    .ing_reg_malformed    (ing_reg_malformed),
    .ef_reg_overrun       (ef_reg_overrun),
    .store_reg_epoch      (store_reg_epoch),
    .canc_reg_busy        (canc_reg_busy),
    .canc_reg_sat_count   (canc_reg_sat_count),
    .lc_reg_cmd_error     (lc_reg_cmd_error),
    .lc_reg_leave_disorder(lc_reg_leave_disorder),
    .lc_reg_join_done     (lc_reg_join_done)
  );

endmodule
