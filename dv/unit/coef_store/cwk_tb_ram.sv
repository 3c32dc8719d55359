// ============================================================================
// cwk_tb_ram.sv : 1R1W SRAM model with two-cycle read
// ============================================================================

module cwk_tb_ram #(
  parameter int ADDR_W = 8,
  parameter int DATA_W = 128
) (
  input  logic              clk,
  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [DATA_W-1:0] rd_data,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [DATA_W-1:0] wr_data
);

  logic [DATA_W-1:0] mem[2**ADDR_W];
  logic [DATA_W-1:0] stage_q;

  // a read and a write of one word in one cycle return the old word
  always @(posedge clk) begin
    if (rd_en) stage_q <= mem[rd_addr];
    rd_data <= stage_q;
    if (wr_en) mem[wr_addr] <= wr_data;
  end

endmodule
