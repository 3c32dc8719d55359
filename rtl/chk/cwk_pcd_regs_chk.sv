// ============================================================================
// cwk_pcd_regs_chk.sv : precoder register unit assertions
// ============================================================================

module cwk_pcd_regs_chk
  import cwk_pcd_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        psel,
  input logic        penable,
  input logic        pwrite,
  input logic [11:0] paddr,
  input logic        pready,
  input logic        pslverr,
  input logic        irq,

  input cfg_t      reg_ing_cfg,
  input logic      reg_store_host_valid,
  input host_req_t reg_store_host_req,
  input logic      store_reg_host_done,
  input logic      host_busy,

  input logic              counter_clear,
  input logic [STAT_W-1:0] symbol_count,
  input logic [STAT_W-1:0] malformed_count,
  input logic [STAT_W-1:0] packet_count,
  input logic [STAT_W-1:0] drop_count,
  input logic [STAT_W-1:0] commit_count,
  input logic [STAT_W-1:0] sat_count,
  input logic [STAT_W-1:0] ff_busy_count,
  input logic [STAT_W-1:0] fb_busy_count,
  input logic [STAT_W-1:0] cycle_count,

  input events_t event_raise,
  input events_t event_status_q,
  input events_t event_enable_q
);

  // verilog_format: off
  // ==========================================================================
  // APB handshake
  // ==========================================================================
  // From the second edge of reset, so that a random start state without a
  // falling reset edge has been cleared by the first.
  /* verilator lint_off SYNCASYNCNET */
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !irq)
  else $error("PREADY or irq high while in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    pready |-> psel && penable)
  else $error("PREADY high outside an access phase");

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    pslverr |-> psel && penable && pready)
  else $error("PSLVERR outside a completing access phase");

  a_setup_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && psel && !penable |=> pready || !psel)
  else $error("access phase after a setup phase not answered at once");

  a_unaligned_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    pready && paddr[1:0] != 2'd0 |-> pslverr)
  else $error("unaligned access answered without PSLVERR");

  a_read_only_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    pready && pwrite && (paddr == REG_ID || paddr == REG_BUILD || paddr == REG_STATUS
                         || paddr == REG_CYCLE_COUNT || paddr == REG_HOST_STATUS)
    |-> pslverr)
  else $error("write to a read-only register accepted");

  // ==========================================================================
  // Configuration
  // ==========================================================================
  a_tone_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_ing_cfg.tone_count != '0 && reg_ing_cfg.tone_count <= TONE_CNT_W'(MAX_TONES))
  else $error("tone count outside 1 to MAX_TONES");

  a_line_enable_built :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(reg_ing_cfg.line_enable) >> NUM_LINES) == '0)
  else $error("line enabled that is not built");

  // ==========================================================================
  // Host request
  // ==========================================================================
  a_host_req_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_store_host_valid |-> host_busy ##1 !reg_store_host_valid)
  else $error("host request not a single pulse of a busy read");

  a_host_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_busy && !reg_store_host_valid |-> $stable(reg_store_host_req))
  else $error("host request fields changed while the read is busy");

  a_host_done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_reg_host_done |-> host_busy && !reg_store_host_valid)
  else $error("host done without a read in progress");

  a_host_addr_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_store_host_valid
    |-> longint'(reg_store_host_req.addr)
        < (reg_store_host_req.ff_ram ? longint'(MAX_TONES) * FF_STRIDE
                                     : longint'(MAX_TONES) * FB_STRIDE))
  else $error("host read posted outside its RAM");

  // ==========================================================================
  // Counters
  // ==========================================================================
  a_clear_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
    counter_clear |=> symbol_count == '0 && malformed_count == '0 && packet_count == '0 &&
                      drop_count == '0 && commit_count == '0 && sat_count == '0 &&
                      ff_busy_count == '0 && fb_busy_count == '0 && cycle_count == '0)
  else $error("counter not zero after a clear");

  a_cycle_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !counter_clear |=> cycle_count == $past(cycle_count) + 1'b1)
  else $error("cycle counter skipped");

  // ==========================================================================
  // Events and interrupt
  // ==========================================================================
  a_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && event_raise != '0 |=> (event_status_q & $past(event_raise)) == $past(event_raise))
  else $error("event lost against a clear");

  a_event_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |=> (event_status_q & ~$past(event_status_q) & ~$past(event_raise)) == '0)
  else $error("event bit set without its event");

  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |=> irq == $past(|(event_status_q & event_enable_q)))
  else $error("irq does not follow the enabled status");
  // verilog_format: on

endmodule

bind cwk_pcd_regs cwk_pcd_regs_chk u_regs_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .psel                (psel),
  .penable             (penable),
  .pwrite              (pwrite),
  .paddr               (paddr),
  .pready              (pready),
  .pslverr             (pslverr),
  .irq                 (irq),
  .reg_ing_cfg         (reg_ing_cfg),
  .reg_store_host_valid(reg_store_host_valid),
  .reg_store_host_req  (reg_store_host_req),
  .store_reg_host_done (store_reg_host_done),
  .host_busy           (host_busy),
  .counter_clear       (counter_clear),
  .symbol_count        (symbol_count),
  .malformed_count     (malformed_count),
  .packet_count        (packet_count),
  .drop_count          (drop_count),
  .commit_count        (commit_count),
  .sat_count           (sat_count),
  .ff_busy_count       (ff_busy_count),
  .fb_busy_count       (fb_busy_count),
  .cycle_count         (cycle_count),
  .event_raise         (event_raise),
  .event_status_q      (event_status_q),
  .event_enable_q      (event_enable_q)
);
