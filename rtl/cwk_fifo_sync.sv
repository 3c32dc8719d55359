// ============================================================================
// cwk_fifo_sync.sv : synchronous show-ahead FIFO in flops
// ============================================================================

module cwk_fifo_sync #(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 16,
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic [WIDTH-1:0] pop_data,
    output logic             empty,
    output logic             full,
    output logic [CNT_W-1:0] count
);

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;

  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_data;
    end
  end

  assign pop_data = mem_q[rd_ptr_q];

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= next_ptr(wr_ptr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pop) begin
      rd_ptr_q <= next_ptr(rd_ptr_q);
    end
  end

  // --------------------------------------------------------------------------
  // Fill level and flags
  // --------------------------------------------------------------------------
  logic [CNT_W-1:0] count_d;
  logic             level_en;

  assign level_en = push ^ pop;
  assign count_d  = push ? count + CNT_W'(1) : count - CNT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      empty <= 1'b1;
      full  <= 1'b0;
    end else if (level_en) begin
      count <= count_d;
      empty <= count_d == '0;
      full  <= count_d == CNT_W'(DEPTH);
    end
  end

endmodule
