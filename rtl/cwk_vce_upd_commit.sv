// ============================================================================
// cwk_vce_upd_commit.sv : commit buffer and commit bursts
// ============================================================================

module cwk_vce_upd_commit
  import cwk_vce_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // pass control
  input logic                  ctl_cmt_start,
  input logic [TONE_CNT_W-1:0] ctl_cmt_tone_count,

  // results
  input logic                          lms_cmt_valid,
  input logic                          lms_cmt_slot,
  input logic       [LANE_CYCLE_W-1:0] lms_cmt_word_index,
  input logic                          lms_cmt_last,
  input coef_word_t                    lms_cmt_word,

  // commit handshake and burst
  output logic                   upd_store_commit_req,
  output logic [     TONE_W-1:0] upd_store_commit_tone,
  input  logic                   store_upd_commit_gnt,
  output logic                   upd_store_coef_wr_en,
  output logic [COEF_ADDR_W-1:0] upd_store_coef_wr_addr,
  output logic [     DATA_W-1:0] upd_store_coef_wr_data,

  // progress
  output logic [TONE_CNT_W-1:0] upd_store_commit_below,
  output logic [TONE_CNT_W-1:0] cmt_seq_granted,
  output logic                  cmt_ctl_pass_end
);

  localparam int BUF_DEPTH = 2 * COEF_STRIDE;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);

  localparam logic [LANE_CYCLE_W-1:0] LAST_WORD = LANE_CYCLE_W'(COEF_WORDS - 1);

  // ==========================================================================
  // Commit buffer
  // ==========================================================================
  // Two tones, one slot per tone parity. A tone's words are written by the
  // datapath in word order and read by its burst in word order.
  logic                  buf_rd_en;
  logic [BUF_ADDR_W-1:0] buf_rd_addr;
  logic [    DATA_W-1:0] buf_rd_data;

  cwk_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(BUF_DEPTH)
  ) u_buffer (
    .clk    (clk),
    .rd_en  (buf_rd_en),
    .rd_addr(buf_rd_addr),
    .rd_data(buf_rd_data),
    .wr_en  (lms_cmt_valid),
    .wr_addr({lms_cmt_slot, lms_cmt_word_index}),
    .wr_data(lms_cmt_word)
  );

  // ==========================================================================
  // Tones ready
  // ==========================================================================
  logic [TONE_CNT_W-1:0] ready_q;
  logic [TONE_CNT_W-1:0] granted_q;
  logic [TONE_CNT_W-1:0] committed_q;
  logic                  busy_q;
  logic                  commit_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else if (ctl_cmt_start) begin
      ready_q <= '0;
    end else if (lms_cmt_valid && lms_cmt_last) begin
      ready_q <= ready_q + TONE_CNT_W'(1);
    end
  end

  // ==========================================================================
  // Commit request and burst
  // ==========================================================================
  // The request is registered and a new one waits for the previous burst's
  // last write. While it is up the buffer reads word 0 of the tone every
  // cycle, so the word is ready in the cycle after the grant without a path
  // from the grant to the buffer.
  logic                    req_q;
  logic                    reading_q;
  logic [LANE_CYCLE_W-1:0] read_word_q;
  logic [      TONE_W-1:0] burst_tone_q;
  logic                    write_q;
  logic                    write_last_q;
  logic [ COEF_ADDR_W-1:0] write_addr_q;
  logic                    burst_end;

  assign commit_fire = req_q && store_upd_commit_gnt;
  assign burst_end = write_q && write_last_q;

  assign upd_store_commit_req = req_q;
  assign upd_store_commit_tone = granted_q[TONE_W-1:0];

  assign buf_rd_en = req_q || reading_q;
  assign buf_rd_addr = reading_q ? {burst_tone_q[0], read_word_q} : {granted_q[0], LANE_CYCLE_W'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q        <= 1'b0;
      granted_q    <= '0;
      busy_q       <= 1'b0;
      reading_q    <= 1'b0;
      read_word_q  <= '0;
      burst_tone_q <= '0;
    end else if (ctl_cmt_start) begin
      req_q        <= 1'b0;
      granted_q    <= '0;
      busy_q       <= 1'b0;
      reading_q    <= 1'b0;
      read_word_q  <= '0;
      burst_tone_q <= '0;
    end else if (commit_fire) begin
      req_q        <= 1'b0;
      granted_q    <= granted_q + TONE_CNT_W'(1);
      busy_q       <= 1'b1;
      reading_q    <= 1'b1;
      read_word_q  <= LANE_CYCLE_W'(1);
      burst_tone_q <= granted_q[TONE_W-1:0];
    end else begin
      req_q <= (!busy_q || burst_end) && (granted_q < ready_q);
      if (reading_q) begin
        reading_q   <= read_word_q != LAST_WORD;
        read_word_q <= read_word_q + LANE_CYCLE_W'(1);
      end
      if (burst_end) begin
        busy_q <= 1'b0;
      end
    end
  end

  // write stage, aligned with the buffer's read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= 1'b0;
      write_last_q <= 1'b0;
      write_addr_q <= '0;
    end else if (ctl_cmt_start) begin
      write_q      <= 1'b0;
      write_last_q <= 1'b0;
    end else begin
      write_q <= commit_fire || reading_q;
      if (commit_fire) begin
        write_last_q <= 1'b0;
        write_addr_q <= {granted_q[TONE_W-1:0], LANE_CYCLE_W'(0)};
      end else if (reading_q) begin
        write_last_q <= read_word_q == LAST_WORD;
        write_addr_q <= {burst_tone_q, read_word_q};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= '0;
    end else if (ctl_cmt_start) begin
      committed_q <= '0;
    end else if (burst_end) begin
      committed_q <= committed_q + TONE_CNT_W'(1);
    end
  end

  assign upd_store_coef_wr_en   = write_q;
  assign upd_store_coef_wr_addr = write_addr_q;
  assign upd_store_coef_wr_data = buf_rd_data;

  // ==========================================================================
  // Progress
  // ==========================================================================
  assign upd_store_commit_below = committed_q;
  assign cmt_seq_granted        = granted_q;
  assign cmt_ctl_pass_end       = burst_end && (committed_q + TONE_CNT_W'(1) == ctl_cmt_tone_count);

endmodule
