// ============================================================================
// cwk_pcd_coef_store.sv : coefficient RAM ports, packets, commits and fill
// ============================================================================

module cwk_pcd_coef_store
  import cwk_pcd_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // coefficient stream slave
  input  logic              s_coef_tvalid,
  output logic              s_coef_tready,
  input  logic [DATA_W-1:0] s_coef_tdata,
  input  logic              s_coef_tlast,

  // feedback RAM
  output logic                 fb_ram_rd_en,
  output logic [FB_ADDR_W-1:0] fb_ram_rd_addr,
  input  logic [   DATA_W-1:0] fb_ram_rd_data,
  output logic                 fb_ram_wr_en,
  output logic [FB_ADDR_W-1:0] fb_ram_wr_addr,
  output logic [   DATA_W-1:0] fb_ram_wr_data,

  // feedforward RAM
  output logic                 ff_ram_rd_en,
  output logic [FF_ADDR_W-1:0] ff_ram_rd_addr,
  input  logic [   DATA_W-1:0] ff_ram_rd_data,
  output logic                 ff_ram_wr_en,
  output logic [FF_ADDR_W-1:0] ff_ram_wr_addr,
  output logic [   DATA_W-1:0] ff_ram_wr_data,

  // datapath reads
  input  logic                 fb_store_rd_en,
  input  logic [FB_ADDR_W-1:0] fb_store_rd_addr,
  output logic                 store_fb_rd_valid,
  output logic [   DATA_W-1:0] store_fb_rd_data,
  input  logic                 ff_store_rd_en,
  input  logic [FF_ADDR_W-1:0] ff_store_rd_addr,
  output logic                 store_ff_rd_valid,
  output logic [   DATA_W-1:0] store_ff_rd_data,

  // tone flight
  input logic                     ing_all_start_valid,
  input tone_start_t              ing_all_start,
  input logic                     ing_all_abort_valid,
  input tone_abort_t              ing_all_abort,
  input logic                     ff_store_flight_end,
  input logic        [SLOT_W-1:0] ff_store_flight_slot,

  // ingress view of the lock and the fill
  output pending_set_t store_ing_pending,
  output logic         store_all_fill_busy,

  // register unit
  input  logic                   reg_store_host_valid,
  input  host_req_t              reg_store_host_req,
  output logic                   store_reg_host_done,
  output logic      [DATA_W-1:0] store_reg_host_rdata,
  output logic                   store_reg_packet_ok,
  output logic                   store_reg_packet_drop,
  output logic                   store_reg_commit,
  output logic                   store_reg_fill_done,
  output logic      [       1:0] store_reg_stage_count,
  output logic                   store_reg_commit_pending
);

  localparam int HB_ADDR_W = $clog2(STAGE_PKTS * FB_WORDS);
  localparam int P_ADDR_W = $clog2(STAGE_PKTS * FF_WORDS);
  localparam int FILL_WORD_W = $clog2(FILL_TONE_CYCLES);

  // ==========================================================================
  // Identity fill
  // ==========================================================================
  // The fill runs from the release of reset and writes one word a cycle on
  // each port: the identity header and zero B words on the feedback RAM, zero
  // P words on the feedforward RAM.
  logic                   fill_busy_q;
  logic [     TONE_W-1:0] fill_tone_q;
  logic [FILL_WORD_W-1:0] fill_word_q;
  logic [  FB_ADDR_W-1:0] fill_fb_base_q;
  logic                   fill_word_last;
  logic                   fill_tone_last;
  logic                   fill_end;
  logic                   fill_done_q;

  assign fill_word_last = fill_word_q == FILL_WORD_W'(FILL_TONE_CYCLES - 1);
  assign fill_tone_last = fill_tone_q == TONE_W'(MAX_TONES - 1);
  assign fill_end       = fill_busy_q && fill_word_last && fill_tone_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy_q <= 1'b1;
      fill_done_q <= 1'b0;
    end else begin
      if (fill_end) fill_busy_q <= 1'b0;
      fill_done_q <= fill_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_tone_q    <= '0;
      fill_word_q    <= '0;
      fill_fb_base_q <= '0;
    end else if (fill_busy_q) begin
      fill_word_q <= fill_word_last ? '0 : fill_word_q + 1'b1;
      if (fill_word_last) begin
        fill_tone_q    <= fill_tone_q + 1'b1;
        fill_fb_base_q <= fill_fb_base_q + FB_ADDR_W'(FB_STRIDE);
      end
    end
  end

  header_t                 fill_header;
  logic                    fill_fb_en;
  logic    [FB_ADDR_W-1:0] fill_fb_addr;
  logic    [   DATA_W-1:0] fill_fb_data;
  logic                    fill_ff_en;
  logic    [FF_ADDR_W-1:0] fill_ff_addr;

  always_comb begin
    fill_header      = '0;
    fill_header.tone = HDR_TONE_W'(fill_tone_q);
    for (int position = 0; position < MAX_LINES; position++) begin
      fill_header.order[position] = LINE_W'(position);
    end
  end

  if (FB_WORDS >= FILL_TONE_CYCLES) begin : g_fill_fb_all
    assign fill_fb_en = fill_busy_q;
  end else begin : g_fill_fb_part
    assign fill_fb_en = fill_busy_q && fill_word_q < FILL_WORD_W'(FB_WORDS);
  end

  assign fill_fb_addr = fill_fb_base_q + FB_ADDR_W'(fill_word_q);
  assign fill_fb_data = (fill_word_q == '0) ? DATA_W'(fill_header) : '0;

  if (FF_WORDS >= FILL_TONE_CYCLES) begin : g_fill_ff_all
    assign fill_ff_en = fill_busy_q;
  end else begin : g_fill_ff_part
    assign fill_ff_en = fill_busy_q && fill_word_q < FILL_WORD_W'(FF_WORDS);
  end

  assign fill_ff_addr = FF_ADDR_W'({fill_tone_q, FF_WORD_W'(fill_word_q)});

  assign store_all_fill_busy = fill_busy_q;
  assign store_reg_fill_done = fill_done_q;

  // ==========================================================================
  // Packet intake
  // ==========================================================================
  logic                 stage_free;
  logic                 stage_wr_buf;
  logic                 intake_hb_wr_en;
  logic [HB_ADDR_W-1:0] intake_hb_wr_addr;
  logic                 intake_p_wr_en;
  logic [ P_ADDR_W-1:0] intake_p_wr_addr;
  logic [   DATA_W-1:0] intake_wr_data;
  logic                 intake_packet_ok;
  logic                 intake_packet_drop;
  logic [   TONE_W-1:0] intake_packet_tone;
  logic [FB_ADDR_W-1:0] intake_packet_fb_base;

  cwk_pcd_coef_store_intake u_intake (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_coef_tvalid        (s_coef_tvalid),
    .s_coef_tready        (s_coef_tready),
    .s_coef_tdata         (s_coef_tdata),
    .s_coef_tlast         (s_coef_tlast),
    .fill_busy            (fill_busy_q),
    .stage_free           (stage_free),
    .stage_wr_buf         (stage_wr_buf),
    .intake_hb_wr_en      (intake_hb_wr_en),
    .intake_hb_wr_addr    (intake_hb_wr_addr),
    .intake_p_wr_en       (intake_p_wr_en),
    .intake_p_wr_addr     (intake_p_wr_addr),
    .intake_wr_data       (intake_wr_data),
    .intake_packet_ok     (intake_packet_ok),
    .intake_packet_drop   (intake_packet_drop),
    .intake_packet_tone   (intake_packet_tone),
    .intake_packet_fb_base(intake_packet_fb_base)
  );

  // ==========================================================================
  // In-flight set
  // ==========================================================================
  logic [TONE_SLOTS-1:0]             flight_valid;
  logic [TONE_SLOTS-1:0][TONE_W-1:0] flight_tone;

  cwk_pcd_coef_store_flight u_flight (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ing_all_start_valid (ing_all_start_valid),
    .ing_all_start       (ing_all_start),
    .ing_all_abort_valid (ing_all_abort_valid),
    .ing_all_abort       (ing_all_abort),
    .ff_store_flight_end (ff_store_flight_end),
    .ff_store_flight_slot(ff_store_flight_slot),
    .flight_valid        (flight_valid),
    .flight_tone         (flight_tone)
  );

  // ==========================================================================
  // Staging and commits
  // ==========================================================================
  logic                 commit_fb_wr_en;
  logic [FB_ADDR_W-1:0] commit_fb_wr_addr;
  logic [   DATA_W-1:0] commit_fb_wr_data;
  logic                 commit_ff_wr_en;
  logic [FF_ADDR_W-1:0] commit_ff_wr_addr;
  logic [   DATA_W-1:0] commit_ff_wr_data;
  // start and tone are read by the bound checker and the proofs
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 commit_start;
  logic [   TONE_W-1:0] commit_tone;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 commit_done;

  cwk_pcd_coef_store_commit u_commit (
    .clk                  (clk),
    .rst_n                (rst_n),
    .intake_hb_wr_en      (intake_hb_wr_en),
    .intake_hb_wr_addr    (intake_hb_wr_addr),
    .intake_p_wr_en       (intake_p_wr_en),
    .intake_p_wr_addr     (intake_p_wr_addr),
    .intake_wr_data       (intake_wr_data),
    .intake_packet_ok     (intake_packet_ok),
    .intake_packet_tone   (intake_packet_tone),
    .intake_packet_fb_base(intake_packet_fb_base),
    .stage_free           (stage_free),
    .stage_wr_buf         (stage_wr_buf),
    .flight_valid         (flight_valid),
    .flight_tone          (flight_tone),
    .ing_all_start_valid  (ing_all_start_valid),
    .ing_all_start_tone   (ing_all_start.tone),
    .store_ing_pending    (store_ing_pending),
    .commit_fb_wr_en      (commit_fb_wr_en),
    .commit_fb_wr_addr    (commit_fb_wr_addr),
    .commit_fb_wr_data    (commit_fb_wr_data),
    .commit_ff_wr_en      (commit_ff_wr_en),
    .commit_ff_wr_addr    (commit_ff_wr_addr),
    .commit_ff_wr_data    (commit_ff_wr_data),
    .commit_start         (commit_start),
    .commit_tone          (commit_tone),
    .commit_done          (commit_done),
    .stage_count          (store_reg_stage_count),
    .commit_pending       (store_reg_commit_pending)
  );

  // ==========================================================================
  // Status pulses
  // ==========================================================================
  logic packet_ok_q;
  logic packet_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_ok_q   <= 1'b0;
      packet_drop_q <= 1'b0;
    end else begin
      packet_ok_q   <= intake_packet_ok;
      packet_drop_q <= intake_packet_drop;
    end
  end

  assign store_reg_packet_ok   = packet_ok_q;
  assign store_reg_packet_drop = packet_drop_q;
  assign store_reg_commit      = commit_done;

  // ==========================================================================
  // Host reads
  // ==========================================================================
  // A posted read waits for a cycle in which the datapath leaves its RAM's
  // read port free.
  logic                       host_wait_q;
  host_req_t                  host_req_q;
  logic                       host_fb_issue;
  logic                       host_ff_issue;
  logic      [RAM_RD_LAT-1:0] host_fb_pipe_q;
  logic      [RAM_RD_LAT-1:0] host_ff_pipe_q;
  logic                       host_done_q;
  logic      [    DATA_W-1:0] host_rdata_q;

  assign host_fb_issue = host_wait_q && !host_req_q.ff_ram && !fb_store_rd_en;
  assign host_ff_issue = host_wait_q && host_req_q.ff_ram && !ff_store_rd_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait_q <= 1'b0;
    end else if (reg_store_host_valid || host_fb_issue || host_ff_issue) begin
      host_wait_q <= reg_store_host_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_req_q <= '0;
    end else if (reg_store_host_valid) begin
      host_req_q <= reg_store_host_req;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_fb_pipe_q <= '0;
      host_ff_pipe_q <= '0;
      host_done_q    <= 1'b0;
    end else begin
      host_fb_pipe_q <= {host_fb_pipe_q[RAM_RD_LAT-2:0], host_fb_issue};
      host_ff_pipe_q <= {host_ff_pipe_q[RAM_RD_LAT-2:0], host_ff_issue};
      host_done_q    <= host_fb_pipe_q[RAM_RD_LAT-1] || host_ff_pipe_q[RAM_RD_LAT-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rdata_q <= '0;
    end else if (host_fb_pipe_q[RAM_RD_LAT-1] || host_ff_pipe_q[RAM_RD_LAT-1]) begin
      host_rdata_q <= host_fb_pipe_q[RAM_RD_LAT-1] ? fb_ram_rd_data : ff_ram_rd_data;
    end
  end

  assign store_reg_host_done  = host_done_q;
  assign store_reg_host_rdata = host_rdata_q;

  // ==========================================================================
  // Read ports
  // ==========================================================================
  // The datapath reads pass through the address register in the cycle they
  // are issued, and their data comes straight from the RAM.
  logic                 fb_rd_en_c;
  logic [FB_ADDR_W-1:0] fb_rd_addr_c;
  logic                 ff_rd_en_c;
  logic [FF_ADDR_W-1:0] ff_rd_addr_c;

  assign fb_rd_en_c   = fb_store_rd_en || host_fb_issue;
  assign fb_rd_addr_c = fb_store_rd_en ? fb_store_rd_addr : host_req_q.addr[FB_ADDR_W-1:0];
  assign ff_rd_en_c   = ff_store_rd_en || host_ff_issue;
  assign ff_rd_addr_c = ff_store_rd_en ? ff_store_rd_addr : host_req_q.addr[FF_ADDR_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_ram_rd_en <= 1'b0;
      ff_ram_rd_en <= 1'b0;
    end else begin
      fb_ram_rd_en <= fb_rd_en_c;
      ff_ram_rd_en <= ff_rd_en_c;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_ram_rd_addr <= '0;
      ff_ram_rd_addr <= '0;
    end else begin
      if (fb_rd_en_c) fb_ram_rd_addr <= fb_rd_addr_c;
      if (ff_rd_en_c) ff_ram_rd_addr <= ff_rd_addr_c;
    end
  end

  logic [RAM_RD_LAT-1:0] fb_valid_pipe_q;
  logic [RAM_RD_LAT-1:0] ff_valid_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid_pipe_q <= '0;
      ff_valid_pipe_q <= '0;
    end else begin
      fb_valid_pipe_q <= {fb_valid_pipe_q[RAM_RD_LAT-2:0], fb_store_rd_en};
      ff_valid_pipe_q <= {ff_valid_pipe_q[RAM_RD_LAT-2:0], ff_store_rd_en};
    end
  end

  assign store_fb_rd_valid = fb_valid_pipe_q[RAM_RD_LAT-1];
  assign store_fb_rd_data  = fb_ram_rd_data;
  assign store_ff_rd_valid = ff_valid_pipe_q[RAM_RD_LAT-1];
  assign store_ff_rd_data  = ff_ram_rd_data;

  // ==========================================================================
  // Write ports
  // ==========================================================================
  // The fill ends before the first packet is taken, so fill and commit
  // writes never meet.
  logic                 fb_wr_en_c;
  logic [FB_ADDR_W-1:0] fb_wr_addr_c;
  logic [   DATA_W-1:0] fb_wr_data_c;
  logic                 ff_wr_en_c;
  logic [FF_ADDR_W-1:0] ff_wr_addr_c;
  logic [   DATA_W-1:0] ff_wr_data_c;

  assign fb_wr_en_c   = fill_fb_en || commit_fb_wr_en;
  assign fb_wr_addr_c = fill_busy_q ? fill_fb_addr : commit_fb_wr_addr;
  assign fb_wr_data_c = fill_busy_q ? fill_fb_data : commit_fb_wr_data;
  assign ff_wr_en_c   = fill_ff_en || commit_ff_wr_en;
  assign ff_wr_addr_c = fill_busy_q ? fill_ff_addr : commit_ff_wr_addr;
  assign ff_wr_data_c = fill_busy_q ? '0 : commit_ff_wr_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_ram_wr_en <= 1'b0;
      ff_ram_wr_en <= 1'b0;
    end else begin
      fb_ram_wr_en <= fb_wr_en_c;
      ff_ram_wr_en <= ff_wr_en_c;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_ram_wr_addr <= '0;
      ff_ram_wr_addr <= '0;
    end else begin
      if (fb_wr_en_c) fb_ram_wr_addr <= fb_wr_addr_c;
      if (ff_wr_en_c) ff_ram_wr_addr <= ff_wr_addr_c;
    end
  end

  // write data carries no reset
  always_ff @(posedge clk) begin
    if (fb_wr_en_c) fb_ram_wr_data <= fb_wr_data_c;
    if (ff_wr_en_c) ff_ram_wr_data <= ff_wr_data_c;
  end

endmodule
