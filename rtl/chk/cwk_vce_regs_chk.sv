// ============================================================================
// cwk_vce_regs_chk.sv : register unit assertions
// ============================================================================

// Checkers read single fields of the shared records
/* verilator lint_off UNUSEDSIGNAL */

module cwk_vce_regs_chk
  import cwk_vce_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   psel,
  input logic                   penable,
  input logic                   pready,
  input logic                   pslverr,
  input logic                   irq,
  input logic                   reg_lc_cmd_valid,
  input line_cmd_e              reg_lc_cmd_op,
  input logic                   reg_store_host_req,
  input logic                   reg_store_host_write,
  input logic                   reg_store_host_ram,
  input logic      [      16:0] reg_store_host_addr,
  input logic      [DATA_W-1:0] reg_store_host_wdata,
  input logic                   store_reg_host_done,
  input logic                   host_busy,
  input logic                   counter_clear,
  input logic      [STAT_W-1:0] symbol_count,
  input logic      [STAT_W-1:0] malformed_count,
  input logic      [STAT_W-1:0] overrun_count,
  input logic      [STAT_W-1:0] pass_count,
  input logic      [STAT_W-1:0] lane_busy_count,
  input logic      [STAT_W-1:0] cycle_count,
  input logic      [STAT_W-1:0] sat_count,
  input events_t                event_raise,
  input events_t                event_status_q,
  input events_t                event_enable_q
);

  // An antecedent that reaches into the next cycle also needs rst_n as sampled
  // at its start, because the reset is released just after the clock edge at
  // which the flops still see it.
  // verilog_format: off
  // --------------------------------------------------------------------------
  // APB handshake
  // --------------------------------------------------------------------------
  // From the second edge of reset, so that a random start state without a
  // falling reset edge has been cleared by the first.
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready)
  else $error("PREADY high while in reset");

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

  // --------------------------------------------------------------------------
  // Line commands
  // --------------------------------------------------------------------------
  a_cmd_op_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_lc_cmd_valid |-> reg_lc_cmd_op <= CMD_UNMASK)
  else $error("line command with an undefined op");

  a_cmd_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_lc_cmd_valid |=> !reg_lc_cmd_valid)
  else $error("line command valid for two cycles");

  // --------------------------------------------------------------------------
  // Host request
  // --------------------------------------------------------------------------
  localparam int HOST_FIELD_W = 19;

  logic [DATA_W+HOST_FIELD_W-1:0] host_fields;

  assign host_fields = {reg_store_host_write, reg_store_host_ram, reg_store_host_addr,
                        reg_store_host_wdata};

  a_host_req_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_store_host_req |-> host_busy ##1 !reg_store_host_req)
  else $error("host request not a single pulse of a busy access");

  a_host_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_busy && !reg_store_host_req |-> $stable(host_fields))
  else $error("host request fields changed while the access is busy");

  a_host_done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_reg_host_done |-> host_busy && !reg_store_host_req)
  else $error("host done without an access in progress");

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  a_clear_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
    counter_clear |=> symbol_count == '0 && malformed_count == '0 && overrun_count == '0 &&
                      pass_count == '0 && lane_busy_count == '0 && cycle_count == '0 &&
                      sat_count == '0)
  else $error("counter not zero after a clear");

  a_cycle_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !counter_clear |=> cycle_count == $past(cycle_count) + 1'b1)
  else $error("cycle counter skipped");

  // --------------------------------------------------------------------------
  // Events and interrupt
  // --------------------------------------------------------------------------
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

bind cwk_vce_regs cwk_vce_regs_chk u_regs_chk (
  .clk                 (clk),
  .rst_n               (rst_n),
  .psel                (psel),
  .penable             (penable),
  .pready              (pready),
  .pslverr             (pslverr),
  .irq                 (irq),
  .reg_lc_cmd_valid    (reg_lc_cmd_valid),
  .reg_lc_cmd_op       (reg_lc_cmd_op),
  .reg_store_host_req  (reg_store_host_req),
  .reg_store_host_write(reg_store_host_write),
  .reg_store_host_ram  (reg_store_host_ram),
  .reg_store_host_addr (reg_store_host_addr),
  .reg_store_host_wdata(reg_store_host_wdata),
  .store_reg_host_done (store_reg_host_done),
  .host_busy           (host_busy),
  .counter_clear       (counter_clear),
  .symbol_count        (symbol_count),
  .malformed_count     (malformed_count),
  .overrun_count       (overrun_count),
  .pass_count          (pass_count),
  .lane_busy_count     (lane_busy_count),
  .cycle_count         (cycle_count),
  .sat_count           (sat_count),
  .event_raise         (event_raise),
  .event_status_q      (event_status_q),
  .event_enable_q      (event_enable_q)
);

/* verilator lint_on UNUSEDSIGNAL */
