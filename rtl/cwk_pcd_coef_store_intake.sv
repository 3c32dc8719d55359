// ============================================================================
// cwk_pcd_coef_store_intake.sv : coefficient stream slave and packet checks
// ============================================================================

module cwk_pcd_coef_store_intake
  import cwk_pcd_pkg::*;
#(
  localparam int HB_ADDR_W = $clog2(STAGE_PKTS * FB_WORDS),
  localparam int P_ADDR_W  = $clog2(STAGE_PKTS * FF_WORDS)
) (
  input logic clk,
  input logic rst_n,

  // coefficient stream slave
  input  logic              s_coef_tvalid,
  output logic              s_coef_tready,
  input  logic [DATA_W-1:0] s_coef_tdata,
  input  logic              s_coef_tlast,

  // staging buffer that takes the packet being received
  input logic fill_busy,
  input logic stage_free,
  input logic stage_wr_buf,

  // staging RAM writes, one cycle after the beat
  output logic                 intake_hb_wr_en,
  output logic [HB_ADDR_W-1:0] intake_hb_wr_addr,
  output logic                 intake_p_wr_en,
  output logic [ P_ADDR_W-1:0] intake_p_wr_addr,
  output logic [   DATA_W-1:0] intake_wr_data,

  // verdict at the end of a packet
  output logic                 intake_packet_ok,
  output logic                 intake_packet_drop,
  output logic [   TONE_W-1:0] intake_packet_tone,
  output logic [FB_ADDR_W-1:0] intake_packet_fb_base
);

  localparam int LAST_BEAT = PKT_BEATS - 1;

  // ==========================================================================
  // Handshake
  // ==========================================================================
  // Beats after a missing TLAST are taken and discarded up to the next TLAST,
  // so a discarded tail needs no free staging buffer.
  logic                  discard_q;
  logic [PKT_BEAT_W-1:0] beat_q;
  logic                  beat_take;
  logic                  beat_store;
  logic                  beat_last;
  logic                  packet_end;
  logic                  packet_short;
  logic                  packet_long;

  assign s_coef_tready = !fill_busy && (discard_q || stage_free);
  assign beat_take     = s_coef_tvalid && s_coef_tready;
  assign beat_store    = beat_take && !discard_q;
  assign beat_last     = beat_q == PKT_BEAT_W'(LAST_BEAT);
  assign packet_short  = beat_store && s_coef_tlast && !beat_last;
  assign packet_long   = beat_store && !s_coef_tlast && beat_last;
  assign packet_end    = beat_store && (s_coef_tlast || beat_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_store) begin
      beat_q <= packet_end ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else if (packet_long || (beat_take && discard_q && s_coef_tlast)) begin
      discard_q <= packet_long;
    end
  end

  // ==========================================================================
  // Header checks
  // ==========================================================================
  // The header is checked from its register in the cycles after beat 0. The
  // verdict is ready three cycles after beat 0 and read at the last beat,
  // which comes at least four cycles after it.
  logic    [HDR_TONE_W-1:0]             header_tone_q;
  logic    [ MAX_LINES-1:0][LINE_W-1:0] header_order_q;
  logic                                 header_bad_q;
  logic    [ FB_ADDR_W-1:0]             fb_base_q;
  logic                                 header_bad;
  logic                                 tone_bad;
  logic                                 order_bad;
  logic    [ NUM_LINES-1:0]             lines_seen;
  logic                                 header_stored_q;
  // only the tone and the order are checked
  /* verilator lint_off UNUSEDSIGNAL */
  header_t                              header_in;
  /* verilator lint_on UNUSEDSIGNAL */

  // The header is taken from the beat register in the cycle after beat 0,
  // which keeps the wide enables off the path from the stream valid.
  assign header_in = header_t'(intake_wr_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_stored_q <= 1'b0;
    end else begin
      header_stored_q <= beat_store && beat_q == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_tone_q  <= '0;
      header_order_q <= '0;
    end else if (header_stored_q) begin
      header_tone_q  <= header_in.tone;
      header_order_q <= header_in.order;
    end
  end

  assign tone_bad = header_tone_q >= HDR_TONE_W'(MAX_TONES);

  // order positions 0 to L-1 must name every line once
  always_comb begin
    lines_seen = '0;
    order_bad  = 1'b0;
    for (int position = 0; position < NUM_LINES; position++) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        if (header_order_q[position] == LINE_W'(line)) begin
          lines_seen[line] = 1'b1;
        end
      end
      if (int'(header_order_q[position]) >= NUM_LINES) begin
        order_bad = 1'b1;
      end
    end
    if (lines_seen != {NUM_LINES{1'b1}}) begin
      order_bad = 1'b1;
    end
  end

  assign header_bad = tone_bad || order_bad;

  // Feedback RAM base of a tone, tone x FB_STRIDE, as a sum of shifted tones
  function automatic logic [FB_ADDR_W-1:0] tone_base(input logic [TONE_W-1:0] tone);
    logic [FB_ADDR_W-1:0] base;
    base = '0;
    for (int b = 0; b < FB_WORD_W + 1; b++) begin
      if (FB_STRIDE[b]) base = base + (FB_ADDR_W'(tone) << b);
    end
    return base;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_bad_q <= 1'b0;
      fb_base_q    <= '0;
    end else begin
      header_bad_q <= header_bad;
      fb_base_q    <= tone_base(header_tone_q[TONE_W-1:0]);
    end
  end

  // ==========================================================================
  // Verdict
  // ==========================================================================
  assign intake_packet_ok = packet_end && s_coef_tlast && beat_last && !header_bad_q;
  assign intake_packet_drop    = packet_short || packet_long
                              || (packet_end && s_coef_tlast && beat_last && header_bad_q);
  assign intake_packet_tone = header_tone_q[TONE_W-1:0];
  assign intake_packet_fb_base = fb_base_q;

  // ==========================================================================
  // Staging RAM writes
  // ==========================================================================
  // Header and B beats go to the header RAM, P beats to the P RAM, each at
  // the base of the receiving buffer. A dropped packet leaves its words in a
  // buffer that stays free.
  logic                 beat_in_hb;
  logic [HB_ADDR_W-1:0] hb_addr;
  logic [ P_ADDR_W-1:0] p_addr;

  assign beat_in_hb = beat_q < PKT_BEAT_W'(FB_WORDS);
  assign hb_addr = HB_ADDR_W'(stage_wr_buf ? FB_WORDS : 0) + HB_ADDR_W'(beat_q);
  assign p_addr     = P_ADDR_W'(stage_wr_buf ? FF_WORDS : 0)
                    + P_ADDR_W'(beat_q - PKT_BEAT_W'(FB_WORDS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_hb_wr_en <= 1'b0;
      intake_p_wr_en  <= 1'b0;
    end else begin
      intake_hb_wr_en <= beat_store && beat_in_hb;
      intake_p_wr_en  <= beat_store && !beat_in_hb;
    end
  end

  // The address and data registers load in every cycle and are used only
  // with the write enables, so the stream valid drives no wide enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_hb_wr_addr <= '0;
      intake_p_wr_addr  <= '0;
    end else begin
      intake_hb_wr_addr <= hb_addr;
      intake_p_wr_addr  <= p_addr;
    end
  end

  // write data carries no reset
  always_ff @(posedge clk) begin
    intake_wr_data <= s_coef_tdata;
  end

endmodule
