// ============================================================================
// cwk_pcd_cover.sv : test plan cover points of the precoder
// ============================================================================

module cwk_pcd_cover
  import cwk_pcd_pkg::*;
(
  input logic clk,
  input logic rst_n_sync,

  // ports
  input logic              m_axis_tvalid,
  input logic              m_axis_tready,
  input logic              s_coef_tvalid,
  input logic              s_coef_tready,
  input logic [DATA_W-1:0] s_coef_tdata,
  input logic              s_coef_tlast,
  input logic              psel,
  input logic              penable,
  input logic              pwrite,
  input logic [      11:0] paddr,
  input logic [      31:0] pwdata,
  input logic [       3:0] pstrb,
  input logic              pready,
  input logic              fb_ram_rd_en,
  input logic [FB_ADDR_W-1:0] fb_ram_rd_addr,
  input logic              fb_ram_wr_en,
  input logic [FB_ADDR_W-1:0] fb_ram_wr_addr,
  input logic              ff_ram_rd_en,
  input logic [FF_ADDR_W-1:0] ff_ram_rd_addr,
  input logic              ff_ram_wr_en,
  input logic [FF_ADDR_W-1:0] ff_ram_wr_addr,

  // unit ports
  input logic                  ing_all_start_valid,
  input tone_start_t           ing_all_start,
  input logic                  ing_all_abort_valid,
  input tone_abort_t           ing_all_abort,
  input logic                  ing_reg_symbol,
  input logic                  fb_store_rd_en,
  input logic                  fb_ing_ctx_release,
  input logic                  ff_store_rd_en,
  input logic [LINE_W:0]       ff_reg_sat_count,
  input pending_set_t          store_ing_pending,
  input logic                  store_all_fill_busy,
  input logic                  store_reg_packet_ok,
  input logic                  store_reg_packet_drop,
  input logic                  store_reg_commit,
  input logic [           1:0] store_reg_stage_count,

  // named state inside the units
  input logic                   restart_held,
  input logic                   lanes_issue,
  input logic [            1:0] lanes_ctx,
  input logic [            1:0] ctx_head,
  input logic [FB_CONTEXTS-1:0] ctx_words,
  input events_t                event_raise
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n_sync);

  localparam int HISTORY = 4;

  // ==========================================================================
  // Tones by slot, and pending packets
  // ==========================================================================
  logic [TONE_SLOTS-1:0][TONE_W-1:0] slot_tone_q;
  logic [TONE_W-1:0]                 abort_tone;
  logic                              abort_tone_pending;
  logic                              start_meets_new_pending;
  logic                              tone0_pending;

  logic [STAGE_PKTS-1:0] pending_valid_q;
  logic                  fill_busy_q;

  always_ff @(posedge clk) begin
    if (ing_all_start_valid) slot_tone_q[ing_all_start.slot] <= ing_all_start.tone;
    for (int i = 0; i < STAGE_PKTS; i++) pending_valid_q[i] <= store_ing_pending[i].valid;
    fill_busy_q <= store_all_fill_busy;
  end

  assign abort_tone = slot_tone_q[ing_all_abort.slot];

  always_comb begin
    abort_tone_pending      = 1'b0;
    start_meets_new_pending = 1'b0;
    tone0_pending           = 1'b0;
    for (int i = 0; i < STAGE_PKTS; i++) begin
      if (store_ing_pending[i].valid && store_ing_pending[i].tone == abort_tone) begin
        abort_tone_pending = 1'b1;
      end
      if (store_ing_pending[i].valid && store_ing_pending[i].tone == '0) tone0_pending = 1'b1;
      if (ing_all_start_valid && store_ing_pending[i].valid && !pending_valid_q[i]
          && store_ing_pending[i].tone == ing_all_start.tone) begin
        start_meets_new_pending = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Framing errors at each beat position of a tone in flight
  // ==========================================================================
  // The abort names the beats of the tone admitted before the error, so a
  // tone aborted after k beats took its error at beat position k.
  c_abort_beat1 :
  cover property (ing_all_abort_valid && ing_all_abort.beats == 1);

  c_abort_beat2 :
  cover property (ing_all_abort_valid && ing_all_abort.beats == 2);

  c_abort_beat3 :
  cover property (ing_all_abort_valid && ing_all_abort.beats == 3);

  c_abort_beat1_pending :
  cover property (ing_all_abort_valid && ing_all_abort.beats == 1 && abort_tone_pending);

  c_abort_beat2_pending :
  cover property (ing_all_abort_valid && ing_all_abort.beats == 2 && abort_tone_pending);

  c_abort_beat3_pending :
  cover property (ing_all_abort_valid && ing_all_abort.beats == 3 && abort_tone_pending);

  // A new symbol's first beat waits in the ingress's holding entry.
  c_restart_held :
  cover property (restart_held);

  c_restart_held_tone0_pending :
  cover property (restart_held && tone0_pending);

  // ==========================================================================
  // Feedback contexts and lanes
  // ==========================================================================
  logic [1:0] contexts_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) contexts_q <= '0;
    else contexts_q <= contexts_q + 2'(ing_all_start_valid) - 2'(fb_ing_ctx_release);
  end

  c_fb_contexts_full :
  cover property (contexts_q == 2'(FB_CONTEXTS));

  // The lanes take a word of one context while another holds a prefetched
  // word, and a younger context takes them ahead of the oldest.
  c_fb_lanes_contended :
  cover property (lanes_issue && |(ctx_words & ~(FB_CONTEXTS'(1) << lanes_ctx)));

  c_fb_lanes_younger :
  cover property (lanes_issue && lanes_ctx != ctx_head && ctx_words[ctx_head]);

  // ==========================================================================
  // Coefficient packets
  // ==========================================================================
  // Shadow of the packet beats at the port, for the drop reasons
  typedef enum logic [2:0] {
    DROP_NONE,
    DROP_EARLY_LAST,
    DROP_MISSING_LAST,
    DROP_TONE,
    DROP_ORDER
  } drop_reason_e;

  logic         coef_take;
  logic [PKT_BEAT_W-1:0] coef_beat_q;
  logic         coef_skip_q;
  logic         header_tone_bad_q;
  logic         header_order_bad_q;
  logic         header_tone_bad;
  logic         header_order_bad;
  drop_reason_e drop_reason_q;

  assign coef_take   = s_coef_tvalid && s_coef_tready;

  always_comb begin
    logic [MAX_LINES-1:0] seen;
    seen             = '0;
    header_order_bad = 1'b0;
    header_tone_bad  = 32'(s_coef_tdata[80+:HDR_TONE_W]) >= MAX_TONES;
    for (int k = 0; k < NUM_LINES; k++) begin
      if (32'(s_coef_tdata[4*k+:LINE_W]) >= NUM_LINES || seen[s_coef_tdata[4*k+:LINE_W]]) begin
        header_order_bad = 1'b1;
      end
      seen[s_coef_tdata[4*k+:LINE_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      coef_beat_q        <= '0;
      coef_skip_q        <= 1'b0;
      header_tone_bad_q  <= 1'b0;
      header_order_bad_q <= 1'b0;
      drop_reason_q      <= DROP_NONE;
    end else if (coef_take) begin
      if (coef_beat_q == '0 && !coef_skip_q) begin
        header_tone_bad_q  <= header_tone_bad;
        header_order_bad_q <= header_order_bad;
      end
      if (coef_skip_q) begin
        if (s_coef_tlast) coef_skip_q <= 1'b0;
      end else if (s_coef_tlast && 32'(coef_beat_q) < PKT_BEATS - 1) begin
        drop_reason_q <= DROP_EARLY_LAST;
        coef_beat_q   <= '0;
      end else if (32'(coef_beat_q) == PKT_BEATS - 1) begin
        coef_beat_q <= '0;
        if (!s_coef_tlast) begin
          drop_reason_q <= DROP_MISSING_LAST;
          coef_skip_q   <= 1'b1;
        end else if ((PKT_BEATS == 1) ? header_tone_bad : header_tone_bad_q) begin
          drop_reason_q <= DROP_TONE;
        end else if ((PKT_BEATS == 1) ? header_order_bad : header_order_bad_q) begin
          drop_reason_q <= DROP_ORDER;
        end else begin
          drop_reason_q <= DROP_NONE;
        end
      end else begin
        coef_beat_q <= coef_beat_q + 1'b1;
      end
    end
  end

  c_drop_early_last :
  cover property (store_reg_packet_drop && drop_reason_q == DROP_EARLY_LAST);

  c_drop_missing_last :
  cover property (store_reg_packet_drop && drop_reason_q == DROP_MISSING_LAST);

  c_drop_tone :
  cover property (store_reg_packet_drop && drop_reason_q == DROP_TONE);

  c_drop_order :
  cover property (store_reg_packet_drop && drop_reason_q == DROP_ORDER);

  // A packet offered while both staging buffers hold one
  c_packet_both_buffers_full :
  cover property (s_coef_tvalid && !s_coef_tready && store_reg_stage_count == 2'd2
                  && !store_all_fill_busy);

  // The packet's last beat and the first beat of its tone accepted together,
  // so the commit is ready in the cycle the tone's start is recorded
  c_commit_meets_tone_start :
  cover property (start_meets_new_pending);

  c_packet_ok :
  cover property (store_reg_packet_ok);

  // ==========================================================================
  // Commits, egress and host reads
  // ==========================================================================
  logic commit_writing;

  assign commit_writing = fb_ram_wr_en && !store_all_fill_busy && !fill_busy_q;

  c_egress_stall_commit :
  cover property (m_axis_tvalid && !m_axis_tready && commit_writing);

  // Host reads are the RAM reads that no unit asked for in the cycle before.
  logic                               host_fb_read;
  logic                               host_ff_read;
  logic [HISTORY-1:0]                 host_fb_hist_q;
  logic [HISTORY-1:0]                 host_ff_hist_q;
  logic [HISTORY-1:0][FB_ADDR_W-1:0]  host_fb_addr_q;
  logic [HISTORY-1:0][FF_ADDR_W-1:0]  host_ff_addr_q;
  logic [HISTORY-1:0]                 commit_fb_hist_q;
  logic [HISTORY-1:0]                 commit_ff_hist_q;
  logic [HISTORY-1:0][FB_ADDR_W-1:0]  commit_fb_addr_q;
  logic [HISTORY-1:0][FF_ADDR_W-1:0]  commit_ff_addr_q;
  logic                               fb_store_rd_en_q;
  logic                               ff_store_rd_en_q;
  logic                               host_meets_commit;

  assign host_fb_read = fb_ram_rd_en && !fb_store_rd_en_q;
  assign host_ff_read = ff_ram_rd_en && !ff_store_rd_en_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      fb_store_rd_en_q <= 1'b0;
      ff_store_rd_en_q <= 1'b0;
      host_fb_hist_q   <= '0;
      host_ff_hist_q   <= '0;
      commit_fb_hist_q <= '0;
      commit_ff_hist_q <= '0;
    end else begin
      fb_store_rd_en_q <= fb_store_rd_en;
      ff_store_rd_en_q <= ff_store_rd_en;
      host_fb_hist_q   <= {host_fb_hist_q[HISTORY-2:0], host_fb_read};
      host_ff_hist_q   <= {host_ff_hist_q[HISTORY-2:0], host_ff_read};
      commit_fb_hist_q <= {commit_fb_hist_q[HISTORY-2:0], commit_writing};
      commit_ff_hist_q <= {commit_ff_hist_q[HISTORY-2:0], ff_ram_wr_en && commit_writing};
    end
  end

  always_ff @(posedge clk) begin
    host_fb_addr_q   <= {host_fb_addr_q[HISTORY-2:0], fb_ram_rd_addr};
    host_ff_addr_q   <= {host_ff_addr_q[HISTORY-2:0], ff_ram_rd_addr};
    commit_fb_addr_q <= {commit_fb_addr_q[HISTORY-2:0], fb_ram_wr_addr};
    commit_ff_addr_q <= {commit_ff_addr_q[HISTORY-2:0], ff_ram_wr_addr};
  end

  // A host read and a commit's write of the same word within four cycles
  always_comb begin
    host_meets_commit = 1'b0;
    for (int i = 0; i < HISTORY; i++) begin
      if (host_fb_read && commit_fb_hist_q[i] && commit_fb_addr_q[i] == fb_ram_rd_addr) begin
        host_meets_commit = 1'b1;
      end
      if (host_ff_read && commit_ff_hist_q[i] && commit_ff_addr_q[i] == ff_ram_rd_addr) begin
        host_meets_commit = 1'b1;
      end
      if (commit_writing && host_fb_hist_q[i] && host_fb_addr_q[i] == fb_ram_wr_addr) begin
        host_meets_commit = 1'b1;
      end
      if (commit_writing && ff_ram_wr_en && host_ff_hist_q[i]
          && host_ff_addr_q[i] == ff_ram_wr_addr) begin
        host_meets_commit = 1'b1;
      end
    end
    if (host_fb_read && commit_writing && fb_ram_wr_addr == fb_ram_rd_addr) host_meets_commit = 1'b1;
    if (host_ff_read && commit_writing && ff_ram_wr_en && ff_ram_wr_addr == ff_ram_rd_addr) begin
      host_meets_commit = 1'b1;
    end
  end

  c_host_read_meets_commit :
  cover property (host_meets_commit);

  // ==========================================================================
  // Feedforward saturation
  // ==========================================================================
  c_ff_sat :
  cover property (ff_reg_sat_count != '0);

  c_ff_sat_beat :
  cover property (32'(ff_reg_sat_count) >= NUM_LANES);

  // ==========================================================================
  // Register requests that meet
  // ==========================================================================
  logic write_done;
  logic clear_event_write;
  logic clear_counter_write;

  assign write_done          = psel && penable && pready && pwrite;
  assign clear_event_write   = write_done && paddr == REG_EVENT_STATUS && pstrb[0];
  assign clear_counter_write = write_done && paddr == REG_COUNTER_CLEAR && pstrb[0] && pwdata[0];

  c_event_meets_clear :
  cover property (clear_event_write && |(pwdata[NUM_EVENTS-1:0] & event_raise));

  // Any counter's increment pulse from a unit in the cycle of the clear
  c_clear_meets_increment :
  cover property (clear_counter_write && (ing_reg_symbol || store_reg_packet_ok
                  || store_reg_packet_drop || store_reg_commit || ff_reg_sat_count != '0));

endmodule

bind cwk_pcd cwk_pcd_cover u_pcd_cover (
  .clk                  (clk),
  .rst_n_sync           (rst_n_sync),
  .m_axis_tvalid        (m_axis_tvalid),
  .m_axis_tready        (m_axis_tready),
  .s_coef_tvalid        (s_coef_tvalid),
  .s_coef_tready        (s_coef_tready),
  .s_coef_tdata         (s_coef_tdata),
  .s_coef_tlast         (s_coef_tlast),
  .psel                 (psel),
  .penable              (penable),
  .pwrite               (pwrite),
  .paddr                (paddr),
  .pwdata               (pwdata),
  .pstrb                (pstrb),
  .pready               (pready),
  .fb_ram_rd_en         (fb_ram_rd_en),
  .fb_ram_rd_addr       (fb_ram_rd_addr),
  .fb_ram_wr_en         (fb_ram_wr_en),
  .fb_ram_wr_addr       (fb_ram_wr_addr),
  .ff_ram_rd_en         (ff_ram_rd_en),
  .ff_ram_rd_addr       (ff_ram_rd_addr),
  .ff_ram_wr_en         (ff_ram_wr_en),
  .ff_ram_wr_addr       (ff_ram_wr_addr),
  .ing_all_start_valid  (ing_all_start_valid),
  .ing_all_start        (ing_all_start),
  .ing_all_abort_valid  (ing_all_abort_valid),
  .ing_all_abort        (ing_all_abort),
  .ing_reg_symbol       (ing_reg_symbol),
  .fb_store_rd_en       (fb_store_rd_en),
  .fb_ing_ctx_release   (fb_ing_ctx_release),
  .ff_store_rd_en       (ff_store_rd_en),
  .ff_reg_sat_count     (ff_reg_sat_count),
  .store_ing_pending    (store_ing_pending),
  .store_all_fill_busy  (store_all_fill_busy),
  .store_reg_packet_ok  (store_reg_packet_ok),
  .store_reg_packet_drop(store_reg_packet_drop),
  .store_reg_commit     (store_reg_commit),
  .store_reg_stage_count(store_reg_stage_count),
  .restart_held         (u_ingress.replay_valid_q),
  .lanes_issue          (u_feedback.issue_valid),
  .lanes_ctx            (u_feedback.issue_ctx),
  .ctx_head             (u_feedback.head_q),
  .ctx_words            ({u_feedback.fifo_count[2] != '0, u_feedback.fifo_count[1] != '0,
                          u_feedback.fifo_count[0] != '0}),
  .event_raise          (u_regs.event_raise)
);
