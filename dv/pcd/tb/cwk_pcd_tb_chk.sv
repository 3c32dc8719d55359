// ============================================================================
// cwk_pcd_tb_chk.sv : block invariants seen at the precoder's ports
// ============================================================================

module cwk_pcd_tb_chk
  import cwk_pcd_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   s_axis_tvalid,
  input logic                   s_axis_tready,
  input logic [     DATA_W-1:0] s_axis_tdata,
  input logic [ TUSER_IN_W-1:0] s_axis_tuser,
  input logic                   s_axis_tlast,
  input logic                   m_axis_tvalid,
  input logic                   m_axis_tready,
  input logic [     DATA_W-1:0] m_axis_tdata,
  input logic [TUSER_OUT_W-1:0] m_axis_tuser,
  input logic                   m_axis_tlast,
  input logic                   s_coef_tvalid,
  input logic                   s_coef_tready,
  input logic [     DATA_W-1:0] s_coef_tdata,
  input logic                   s_coef_tlast,
  input logic                   psel,
  input logic                   penable,
  input logic                   pwrite,
  input logic [           11:0] paddr,
  input logic [           31:0] pwdata,
  input logic [            3:0] pstrb,
  input logic                   pready,
  input logic                   pslverr,
  input logic                   fb_ram_rd_en,
  input logic [  FB_ADDR_W-1:0] fb_ram_rd_addr,
  input logic                   fb_ram_wr_en,
  input logic [  FB_ADDR_W-1:0] fb_ram_wr_addr,
  input logic [     DATA_W-1:0] fb_ram_wr_data,
  input logic                   ff_ram_wr_en,
  input logic [  FF_ADDR_W-1:0] ff_ram_wr_addr,
  input logic [     DATA_W-1:0] ff_ram_wr_data
);

  localparam int PACKET_BEATS = FB_WORDS + FF_WORDS;
  localparam int BASE_W = $bits(tuser_base_t);

  // Bookkeeping runs at the falling edge on the values that the next rising
  // edge samples, so each flag below is ready for that edge's assertions.

  // ==========================================================================
  // Ingress record of every accepted beat
  // ==========================================================================
  typedef struct packed {
    tuser_base_t       user;
    logic              last;
    logic [31:0]       ticket;
    logic [3:0]        ineffective;
    logic [3:0]        beyond;
    logic [DATA_W-1:0] data;
  } record_t;

  record_t                    records          [$];
  longint unsigned            cycle = 0;
  longint unsigned            symbol_start = 0;
  logic        [TAG_W-1:0]    tone_tag         [MAX_TONES];
  bit                         tone_tag_known   [MAX_TONES];
  // A tone takes the tag that its header word holds at the tone's header
  // read. Its beats share a ticket, which the first read of that header word
  // after the first beat resolves.
  typedef struct {
    int unsigned tone;
    int unsigned ticket;
  } header_wait_t;

  header_wait_t               header_waits     [$];
  logic        [TAG_W-1:0]    ticket_tag       [int unsigned];
  bit                         ticket_known     [int unsigned];
  int unsigned                next_ticket = 0;
  int unsigned                current_ticket = 0;

  // LINE_ENABLE as written, and the cycle each bit last fell
  line_set_t                  line_enable = '0;
  longint unsigned            enable_fell      [MAX_LINES];

  // ==========================================================================
  // Accepted packets that wait for their commit
  // ==========================================================================
  logic        [  DATA_W-1:0] packet           [PACKET_BEATS];
  int unsigned                packet_beat = 0;
  bit                         packet_bad = 1'b0;
  logic        [  DATA_W-1:0] staged           [$];
  int unsigned                staged_tone      [$];
  int unsigned                staged_fb_left   [$];
  int unsigned                staged_ff_left   [$];
  bit                         fill_over = 1'b0;

  // Flags for the assertions
  bit                         order_ok = 1'b1;
  bit                         tag_ok = 1'b1;
  bit                         ineffective_ok = 1'b1;
  bit                         fb_write_ok = 1'b1;
  bit                         ff_write_ok = 1'b1;
  bit                         egress_owed = 1'b1;
  bit                         bypass_ok = 1'b1;
  bit                         whole_ok = 1'b1;

  // last output beat, for the whole-tone check
  bit                         prev_valid = 1'b0;
  tuser_out_t                 prev_user;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic bit packet_checks();
    header_t   header;
    line_set_t seen;
    header = packet[0];
    seen   = '0;
    if (int'(header.tone) >= MAX_TONES) return 1'b0;
    for (int k = 0; k < NUM_LINES; k++) begin
      if (int'(header.order[k]) >= NUM_LINES || seen[header.order[k]]) return 1'b0;
      seen[header.order[k]] = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    return mask;
  endfunction

  // Finds the oldest staged packet whose words on one RAM are not all
  // written, and checks the write against it.
  function automatic bit staged_write(input bit ff_ram, input int unsigned address,
                                      input logic [DATA_W-1:0] data);
    int unsigned tone;
    int unsigned word;
    int unsigned stride;
    int unsigned used;
    stride = ff_ram ? FF_STRIDE : FB_STRIDE;
    used   = ff_ram ? FF_WORDS : FB_WORDS;
    tone   = address / stride;
    word   = address % stride;
    foreach (staged_tone[i]) begin
      if ((ff_ram ? staged_ff_left[i] : staged_fb_left[i]) != 0) begin
        if (tone != staged_tone[i] || word >= used) return 1'b0;
        if (data !== staged[i*PACKET_BEATS+(ff_ram ? FB_WORDS + word : word)]) return 1'b0;
        if (ff_ram) staged_ff_left[i] = staged_ff_left[i] - 1;
        else staged_fb_left[i] = staged_fb_left[i] - 1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void staged_retire();
    while (staged_tone.size() != 0 && staged_fb_left[0] == 0 && staged_ff_left[0] == 0) begin
      void'(staged_tone.pop_front());
      void'(staged_fb_left.pop_front());
      void'(staged_ff_left.pop_front());
      for (int n = 0; n < PACKET_BEATS; n++) void'(staged.pop_front());
    end
  endfunction

  // Precoded beats form whole tones, group 0 to G-1 of one tone of one
  // symbol with one tag, so a tone cut short by an abort leaves bypassed.
  function automatic bit whole_tone(input tuser_out_t user, input logic last);
    bit ok;
    bit prev_open;
    ok = 1'b1;
    prev_open = prev_valid && !prev_user.bypass && int'(prev_user.base.group) < NUM_BEATS - 1;
    if (!user.bypass) begin
      if (int'(user.base.group) >= NUM_BEATS) ok = 1'b0;
      if (int'(user.base.group) < NUM_BEATS - 1 && last) ok = 1'b0;
      if (user.base.group != '0) begin
        ok &= prev_open && int'(prev_user.base.group) + 1 == int'(user.base.group)
            && prev_user.base.tone == user.base.tone && prev_user.base.symbol == user.base.symbol
            && prev_user.base.sync == user.base.sync
            && prev_user.base.line_valid == user.base.line_valid && prev_user.tag == user.tag;
      end
    end
    if (prev_open && (user.bypass || int'(user.base.group) != int'(prev_user.base.group) + 1)) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records.delete();
      staged.delete();
      staged_tone.delete();
      staged_fb_left.delete();
      staged_ff_left.delete();
      packet_beat       = 0;
      packet_bad        = 1'b0;
      fill_over         = 1'b0;
      line_enable       = '0;
      header_waits.delete();
      foreach (enable_fell[i]) enable_fell[i] = cycle;
      foreach (tone_tag_known[t]) tone_tag_known[t] = 1'b0;
      order_ok       = 1'b1;
      tag_ok         = 1'b1;
      ineffective_ok = 1'b1;
      fb_write_ok    = 1'b1;
      ff_write_ok    = 1'b1;
      egress_owed    = 1'b1;
      bypass_ok      = 1'b1;
      whole_ok       = 1'b1;
      prev_valid     = 1'b0;
    end else begin
      cycle = cycle + 1;

      // egress against the oldest ingress record
      order_ok       = 1'b1;
      tag_ok         = 1'b1;
      ineffective_ok = 1'b1;
      egress_owed    = 1'b1;
      bypass_ok      = 1'b1;
      whole_ok       = 1'b1;
      if (m_axis_tvalid && m_axis_tready) begin
        if (records.size() == 0) begin
          egress_owed = 1'b0;
        end else begin
          record_t    head;
          tuser_out_t user;
          head     = records.pop_front();
          user     = m_axis_tuser;
          order_ok = user.base == head.user && m_axis_tlast == head.last;
          if (user.bypass) begin
            tag_ok    = user.tag == '0;
            bypass_ok = m_axis_tdata == head.data;
          end else begin
            tag_ok = ticket_tag.exists(int'(head.ticket)) &&
                (!ticket_known[int'(head.ticket)] || user.tag == ticket_tag[int'(head.ticket)]);
            for (int k = 0; k < NUM_LANES; k++) begin
              if (head.beyond[k] && m_axis_tdata[32*k+:32] != '0) ineffective_ok = 1'b0;
              if (head.ineffective[k] && m_axis_tdata[32*k+:32] != head.data[32*k+:32]) begin
                ineffective_ok = 1'b0;
              end
            end
          end
          whole_ok = whole_tone(user, m_axis_tlast);
          prev_valid = 1'b1;
          prev_user  = user;
        end
      end

      // commits against the staged packets
      fb_write_ok = 1'b1;
      ff_write_ok = 1'b1;
      if (fb_ram_wr_en && fill_over) fb_write_ok = staged_write(1'b0, int'(fb_ram_wr_addr), fb_ram_wr_data);
      if (ff_ram_wr_en && fill_over) ff_write_ok = staged_write(1'b1, int'(ff_ram_wr_addr), ff_ram_wr_data);
      staged_retire();

      // the fill's last write may come in the first cycle of ready
      if (s_coef_tready) fill_over = 1'b1;

      // A header read resolves every waiting tone of its tone number, with
      // the tag before this edge's write. A tone aborted before its read, or
      // bypassed, waits until the next read of its number, which is harmless
      // because its beats leave with tag 0. Two waiting tones of one number
      // are admitted one after the other, with no commit of that tone between.
      if (fb_ram_rd_en && int'(fb_ram_rd_addr) % FB_STRIDE == 0) begin
        int tone;
        tone = int'(fb_ram_rd_addr) / FB_STRIDE;
        for (int i = header_waits.size() - 1; i >= 0; i--) begin
          if (header_waits[i].tone == tone) begin
            ticket_tag[header_waits[i].ticket]   = tone_tag[tone];
            ticket_known[header_waits[i].ticket] = tone_tag_known[tone];
            header_waits.delete(i);
          end
        end
      end

      // header tags as written, before a first beat of this edge takes one
      if (fb_ram_wr_en && int'(fb_ram_wr_addr) % FB_STRIDE == 0) begin
        header_t header;
        int      tone;
        header                 = fb_ram_wr_data;
        tone                   = int'(fb_ram_wr_addr) / FB_STRIDE;
        tone_tag[tone]       = header.tag;
        tone_tag_known[tone] = 1'b1;
      end

      // ingress record
      if (s_axis_tvalid && s_axis_tready) begin
        record_t   entry;
        tuser_in_t user;
        int        line;
        user = s_axis_tuser;
        if (user.base.tone == 0 && user.base.group == 0) symbol_start = cycle;
        if (user.base.group == 0 && int'(user.base.tone) < MAX_TONES) begin
          header_wait_t wait_entry;
          current_ticket    = next_ticket;
          next_ticket       = next_ticket + 1;
          wait_entry.tone   = int'(user.base.tone);
          wait_entry.ticket = current_ticket;
          header_waits.push_back(wait_entry);
        end
        entry.user        = user.base;
        entry.last        = s_axis_tlast;
        entry.ticket      = 32'(current_ticket);
        entry.data        = s_axis_tdata;
        entry.ineffective = '0;
        entry.beyond      = '0;
        for (int k = 0; k < NUM_LANES; k++) begin
          line = 4 * int'(user.base.group) + k;
          if (line >= NUM_LINES) begin
            entry.beyond[k] = 1'b1;
          end else if (!user.base.line_valid[line] ||
                       (!line_enable[line] && enable_fell[line] < symbol_start)) begin
            entry.ineffective[k] = 1'b1;
          end
        end
        records.push_back(entry);
      end

      // packet intake, with the checks of the specification
      if (s_coef_tvalid && s_coef_tready) begin
        if (packet_beat < PACKET_BEATS) packet[packet_beat] = s_coef_tdata;
        if (s_coef_tlast != (packet_beat == PACKET_BEATS - 1)) packet_bad = 1'b1;
        packet_beat++;
        if (s_coef_tlast) begin
          if (!packet_bad && packet_checks()) begin
            header_t header;
            header = packet[0];
            staged_tone.push_back(int'(header.tone));
            staged_fb_left.push_back(FB_WORDS);
            staged_ff_left.push_back(FF_WORDS);
            for (int n = 0; n < PACKET_BEATS; n++) staged.push_back(packet[n]);
          end
          packet_beat = 0;
          packet_bad  = 1'b0;
        end
      end

      // LINE_ENABLE writes, which are never refused
      if (psel && penable && pready && pwrite && !pslverr && paddr == REG_LINE_ENABLE) begin
        line_set_t written;
        written = line_set_t'(((32'(line_enable) & ~byte_mask(pstrb)) | (pwdata & byte_mask(pstrb))));
        for (int i = 0; i < MAX_LINES; i++) begin
          if (i >= NUM_LINES) written[i] = 1'b0;
          if (line_enable[i] && !written[i]) enable_fell[i] = cycle;
        end
        line_enable = written;
      end
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // no tone lost or duplicated
  a_egress_owed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tready |-> egress_owed)
  else $error("%m: egress beat with no ingress beat owed");

  a_egress_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tready |-> order_ok)
  else $error("%m: egress beat out of order, lost or duplicated");

  // per-tone set atomicity by tag
  a_set_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tready |-> tag_ok)
  else $error("%m: egress tag is not the tag its tone's header word held at its header read");

  // a bypassed beat leaves with its input data, and precoded beats form whole
  // tones
  a_bypass_data :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tready |-> bypass_ok)
  else $error("%m: bypassed egress beat differs from its input beat");

  a_tone_whole :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tready |-> whole_ok)
  else $error("%m: precoded egress beats do not form one whole tone");

  // a non-effective line receives nothing
  a_ineffective_line :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tready |-> ineffective_ok)
  else $error("%m: a line that is not effective left with other than its input");

  // no dropped packet moves a coefficient
  a_fb_commit :
  assert property (@(posedge clk) disable iff (!rst_n) fb_ram_wr_en |-> fb_write_ok)
  else $error("%m: feedback RAM write 0x%05h matches no accepted packet", $sampled(fb_ram_wr_addr));

  a_ff_commit :
  assert property (@(posedge clk) disable iff (!rst_n) ff_ram_wr_en |-> ff_write_ok)
  else $error("%m: feedforward RAM write 0x%05h matches no accepted packet", $sampled(ff_ram_wr_addr));

endmodule
