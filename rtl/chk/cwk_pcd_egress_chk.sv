// ============================================================================
// cwk_pcd_egress_chk.sv : egress stream and beat order assertions
// ============================================================================

module cwk_pcd_egress_chk
  import cwk_pcd_pkg::*;
#(
    parameter int WAIT_LIMIT = 1024
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ing_egr_push,
    input egr_entry_t                   ing_egr_entry,
    input logic                         egr_ing_pop,
    input logic                         ff_egr_valid,
    input logic                         egr_ff_ready,
    input tone_out_t                    ff_egr_tone,
    input logic                         m_axis_tvalid,
    input logic                         m_axis_tready,
    input logic       [     DATA_W-1:0] m_axis_tdata,
    input logic       [TUSER_OUT_W-1:0] m_axis_tuser,
    input logic                         m_axis_tlast,
    input egr_entry_t                   order_head,
    input logic                         order_empty,
    input logic                         order_full,
    input logic                         head_ready
);

  // Flops that start random and find the reset already low see no edge, so
  // they clear only at the first clock edge. Reset checks start after it.
  logic clock_seen;

  initial clock_seen = 1'b0;

  always @(posedge clk) clock_seen <= 1'b1;

  tuser_out_t out_user;

  assign out_user = tuser_out_t'(m_axis_tuser);

  // --------------------------------------------------------------------------
  // Stream rules
  // --------------------------------------------------------------------------
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n && clock_seen |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("m_axis_tvalid dropped before ready");

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ))
  else $error("output beat changed before ready");

  a_bypass_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && out_user.bypass |-> out_user.tag == '0)
  else $error("bypassed beat leaves with tag %0d", out_user.tag);

  // --------------------------------------------------------------------------
  // Order FIFO and record
  // --------------------------------------------------------------------------
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) ing_egr_push |-> !order_full)
  else $error("order FIFO pushed while full");

  a_record_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n) egr_ff_ready |-> ff_egr_valid)
  else $error("tone record taken while none is offered");

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) egr_ing_pop |-> !order_empty)
  else $error("order entry sent from an empty FIFO");

  // a precoded head entry finds its record within the limit
  logic [$clog2(WAIT_LIMIT+1)-1:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!order_empty && !head_ready) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  a_record_comes :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q != ($clog2(
      WAIT_LIMIT + 1
  ))'(WAIT_LIMIT))
  else $error("egress head waited %0d cycles for its tone record", WAIT_LIMIT);

  // --------------------------------------------------------------------------
  // Every order entry leaves once, in order
  // --------------------------------------------------------------------------
  egr_entry_t sent_q[$];

  always @(posedge clk or negedge rst_n) begin
    automatic egr_entry_t head;
    if (!rst_n) begin
      sent_q.delete();
    end else begin
      if (ing_egr_push) begin
        sent_q.push_back(ing_egr_entry);
      end
      if (m_axis_tvalid && m_axis_tready) begin
        if (sent_q.size() == 0) begin
          $error("output beat without an accepted input beat");
        end else begin
          head = sent_q.pop_front();
          if ((out_user.base != head.user) || (m_axis_tlast != head.last)) begin
            $error("output beat of tone %0d group %0d, expected tone %0d group %0d",
                   out_user.base.tone, out_user.base.group, head.user.tone, head.user.group);
          end
          if (head.bypass && (!out_user.bypass || (m_axis_tdata != head.data))) begin
            $error("bypassed beat of tone %0d left changed", head.user.tone);
          end
          if (out_user.bypass && (m_axis_tdata != head.data)) begin
            $error("bypass beat of tone %0d does not carry its input", head.user.tone);
          end
        end
      end
    end
  end

endmodule

bind cwk_pcd_egress cwk_pcd_egress_chk u_egress_chk (
    .clk          (clk),
    .rst_n        (rst_n),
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
    .m_axis_tlast (m_axis_tlast),
    .order_head   (order_head),
    .order_empty  (order_empty),
    .order_full   (order_full),
    .head_ready   (head_ready)
);
