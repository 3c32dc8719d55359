// ============================================================================
// cwk_fifo_sync_chk.sv : synchronous FIFO assertions
// ============================================================================

module cwk_fifo_sync_chk #(
    parameter int DEPTH = 16,
    parameter int CNT_W = 5
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic             pop,
    input logic             empty,
    input logic             full,
    input logic [CNT_W-1:0] count
);

  // --------------------------------------------------------------------------
  // Handshake rules
  // --------------------------------------------------------------------------
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("FIFO pushed while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("FIFO popped while empty");

  // --------------------------------------------------------------------------
  // Level and flags
  // --------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH))
  else $error("FIFO count %0d above depth", count);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
  else $error("FIFO empty flag disagrees with count");

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == CNT_W'(DEPTH)))
  else $error("FIFO full flag disagrees with count");

  // level expected from the previous cycle's push and pop
  logic [CNT_W-1:0] count_next_q;
  logic             step_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= 1'b1;
      count_next_q <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid_q |-> count == count_next_q)
  else $error("FIFO count moved without a push or pop");

endmodule

bind cwk_fifo_sync cwk_fifo_sync_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_fifo_sync_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
