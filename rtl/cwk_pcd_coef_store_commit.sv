// ============================================================================
// cwk_pcd_coef_store_commit.sv : staging buffer, commit lock and commits
// ============================================================================

module cwk_pcd_coef_store_commit
  import cwk_pcd_pkg::*;
#(
  localparam int HB_ADDR_W = $clog2(STAGE_PKTS * FB_WORDS),
  localparam int P_ADDR_W  = $clog2(STAGE_PKTS * FF_WORDS)
) (
  input logic clk,
  input logic rst_n,

  // staging RAM writes from the intake
  input logic                 intake_hb_wr_en,
  input logic [HB_ADDR_W-1:0] intake_hb_wr_addr,
  input logic                 intake_p_wr_en,
  input logic [ P_ADDR_W-1:0] intake_p_wr_addr,
  input logic [   DATA_W-1:0] intake_wr_data,

  // checked packets
  input logic                 intake_packet_ok,
  input logic [   TONE_W-1:0] intake_packet_tone,
  input logic [FB_ADDR_W-1:0] intake_packet_fb_base,

  // buffer that takes the next packet
  output logic stage_free,
  output logic stage_wr_buf,

  // in-flight set and the tone admitted in this cycle
  input logic [TONE_SLOTS-1:0]             flight_valid,
  input logic [TONE_SLOTS-1:0][TONE_W-1:0] flight_tone,
  input logic                              ing_all_start_valid,
  input logic [    TONE_W-1:0]             ing_all_start_tone,

  // commit lock
  output pending_set_t store_ing_pending,

  // commit writes, registered by the RAM ports
  output logic                 commit_fb_wr_en,
  output logic [FB_ADDR_W-1:0] commit_fb_wr_addr,
  output logic [   DATA_W-1:0] commit_fb_wr_data,
  output logic                 commit_ff_wr_en,
  output logic [FF_ADDR_W-1:0] commit_ff_wr_addr,
  output logic [   DATA_W-1:0] commit_ff_wr_data,

  // progress and status
  output logic              commit_start,
  output logic [TONE_W-1:0] commit_tone,
  output logic              commit_done,
  output logic [       1:0] stage_count,
  output logic              commit_pending
);

  localparam int COMMIT_CYCLES = FILL_TONE_CYCLES;
  localparam int COMMIT_W = $clog2(COMMIT_CYCLES);

  // ==========================================================================
  // Buffer states
  // ==========================================================================
  // A buffer is held from the cycle after its packet passed until the last
  // word of its commit is at the RAM ports, and committing once its commit
  // has started. Buffers are filled and committed in turn, so the commit
  // order is the arrival order.
  logic [STAGE_PKTS-1:0]                held_q;
  logic [STAGE_PKTS-1:0]                committing_q;
  logic [STAGE_PKTS-1:0][   TONE_W-1:0] buf_tone_q;
  logic [STAGE_PKTS-1:0][FB_ADDR_W-1:0] buf_fb_base_q;
  logic                                 wr_buf_q;
  logic                                 rd_buf_q;
  logic                                 w_last_q;
  logic                                 w_buf_q;

  for (genvar b = 0; b < STAGE_PKTS; b++) begin : g_buf
    logic buf_take;
    logic buf_commit;
    logic buf_release;

    assign buf_take    = intake_packet_ok && wr_buf_q == 1'(b);
    assign buf_commit  = commit_start && rd_buf_q == 1'(b);
    assign buf_release = w_last_q && w_buf_q == 1'(b);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[b] <= 1'b0;
      end else if (buf_take || buf_release) begin
        held_q[b] <= buf_take;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        committing_q[b] <= 1'b0;
      end else if (buf_commit || buf_release) begin
        committing_q[b] <= buf_commit;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_tone_q[b]    <= '0;
        buf_fb_base_q[b] <= '0;
      end else if (buf_take) begin
        buf_tone_q[b]    <= intake_packet_tone;
        buf_fb_base_q[b] <= intake_packet_fb_base;
      end
    end

    assign store_ing_pending[b].valid = held_q[b];
    assign store_ing_pending[b].tone  = buf_tone_q[b];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_buf_q <= 1'b0;
      rd_buf_q <= 1'b0;
    end else begin
      if (intake_packet_ok) wr_buf_q <= !wr_buf_q;
      if (commit_start) rd_buf_q <= !rd_buf_q;
    end
  end

  assign stage_free     = !held_q[wr_buf_q];
  assign stage_wr_buf   = wr_buf_q;
  assign stage_count    = 2'(held_q[0]) + 2'(held_q[1]);
  assign commit_pending = |held_q;

  // ==========================================================================
  // Commit lock
  // ==========================================================================
  // The oldest held packet commits when its tone is neither in flight nor
  // admitted in this cycle. The admission is the same cycle's start record,
  // because the ingress took its decision one cycle earlier against a
  // pending set that did not yet list this packet.
  logic                commit_active_q;
  logic [COMMIT_W-1:0] commit_word_q;
  logic                commit_last;
  logic                candidate_ready;
  logic [  TONE_W-1:0] candidate_tone;
  logic                candidate_in_flight;

  assign candidate_ready = held_q[rd_buf_q] && !committing_q[rd_buf_q];
  assign candidate_tone  = buf_tone_q[rd_buf_q];

  always_comb begin
    candidate_in_flight = ing_all_start_valid && ing_all_start_tone == candidate_tone;
    for (int slot = 0; slot < TONE_SLOTS; slot++) begin
      if (flight_valid[slot] && flight_tone[slot] == candidate_tone) begin
        candidate_in_flight = 1'b1;
      end
    end
  end

  assign commit_last = commit_word_q == COMMIT_W'(COMMIT_CYCLES - 1);
  assign commit_start = candidate_ready && !candidate_in_flight
                     && (!commit_active_q || commit_last);
  assign commit_tone = candidate_tone;

  // ==========================================================================
  // Staging reads
  // ==========================================================================
  // Both staging RAMs are read in parallel, one word a cycle, so a commit
  // takes the larger of the two word counts.
  logic [HB_ADDR_W-1:0] hb_rd_addr_q;
  logic [ P_ADDR_W-1:0] p_rd_addr_q;
  logic [FB_ADDR_W-1:0] fb_addr_q;
  logic [   TONE_W-1:0] ff_tone_q;
  logic                 commit_buf_q;
  logic                 hb_rd_en;
  logic                 p_rd_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_active_q <= 1'b0;
    end else if (commit_start || commit_last) begin
      commit_active_q <= commit_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_word_q <= '0;
      hb_rd_addr_q  <= '0;
      p_rd_addr_q   <= '0;
      fb_addr_q     <= '0;
      ff_tone_q     <= '0;
      commit_buf_q  <= 1'b0;
    end else if (commit_start) begin
      commit_word_q <= '0;
      hb_rd_addr_q  <= HB_ADDR_W'(rd_buf_q ? FB_WORDS : 0);
      p_rd_addr_q   <= P_ADDR_W'(rd_buf_q ? FF_WORDS : 0);
      fb_addr_q     <= buf_fb_base_q[rd_buf_q];
      ff_tone_q     <= candidate_tone;
      commit_buf_q  <= rd_buf_q;
    end else if (commit_active_q) begin
      commit_word_q <= commit_word_q + 1'b1;
      hb_rd_addr_q  <= hb_rd_addr_q + 1'b1;
      p_rd_addr_q   <= p_rd_addr_q + 1'b1;
      fb_addr_q     <= fb_addr_q + 1'b1;
    end
  end

  // the RAM with the larger word count is read in every commit cycle
  if (FB_WORDS >= COMMIT_CYCLES) begin : g_hb_all
    assign hb_rd_en = commit_active_q;
  end else begin : g_hb_part
    assign hb_rd_en = commit_active_q && commit_word_q < COMMIT_W'(FB_WORDS);
  end

  if (FF_WORDS >= COMMIT_CYCLES) begin : g_p_all
    assign p_rd_en = commit_active_q;
  end else begin : g_p_part
    assign p_rd_en = commit_active_q && commit_word_q < COMMIT_W'(FF_WORDS);
  end

  logic [DATA_W-1:0] hb_rd_data;
  logic [DATA_W-1:0] p_rd_data;

  cwk_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(STAGE_PKTS * FB_WORDS)
  ) u_stage_hb (
    .clk    (clk),
    .rd_en  (hb_rd_en),
    .rd_addr(hb_rd_addr_q),
    .rd_data(hb_rd_data),
    .wr_en  (intake_hb_wr_en),
    .wr_addr(intake_hb_wr_addr),
    .wr_data(intake_wr_data)
  );

  cwk_ram_1r1w #(
    .WIDTH(DATA_W),
    .DEPTH(STAGE_PKTS * FF_WORDS)
  ) u_stage_p (
    .clk    (clk),
    .rd_en  (p_rd_en),
    .rd_addr(p_rd_addr_q),
    .rd_data(p_rd_data),
    .wr_en  (intake_p_wr_en),
    .wr_addr(intake_p_wr_addr),
    .wr_data(intake_wr_data)
  );

  // ==========================================================================
  // Write stage
  // ==========================================================================
  // The staging data leaves in the cycle after its read, and the RAM ports
  // register it with its address.
  logic                 d_fb_en_q;
  logic                 d_ff_en_q;
  logic [FB_ADDR_W-1:0] d_fb_addr_q;
  logic [FF_ADDR_W-1:0] d_ff_addr_q;
  logic                 d_last_q;
  logic                 d_buf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_fb_en_q <= 1'b0;
      d_ff_en_q <= 1'b0;
      d_last_q  <= 1'b0;
      w_last_q  <= 1'b0;
    end else begin
      d_fb_en_q <= hb_rd_en;
      d_ff_en_q <= p_rd_en;
      d_last_q  <= commit_active_q && commit_last;
      w_last_q  <= d_last_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_fb_addr_q <= '0;
      d_ff_addr_q <= '0;
      d_buf_q     <= 1'b0;
      w_buf_q     <= 1'b0;
    end else begin
      if (commit_active_q) begin
        d_fb_addr_q <= fb_addr_q;
        d_ff_addr_q <= FF_ADDR_W'({ff_tone_q, FF_WORD_W'(commit_word_q)});
        d_buf_q     <= commit_buf_q;
      end
      w_buf_q <= d_buf_q;
    end
  end

  assign commit_fb_wr_en   = d_fb_en_q;
  assign commit_fb_wr_addr = d_fb_addr_q;
  assign commit_fb_wr_data = hb_rd_data;
  assign commit_ff_wr_en   = d_ff_en_q;
  assign commit_ff_wr_addr = d_ff_addr_q;
  assign commit_ff_wr_data = p_rd_data;
  assign commit_done       = w_last_q;

endmodule
