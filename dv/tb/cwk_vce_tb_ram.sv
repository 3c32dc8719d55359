// ============================================================================
// cwk_vce_tb_ram.sv : SRAM model loaded from the canceller model
// ============================================================================

module cwk_vce_tb_ram #(
  parameter int ADDR_W = 17,
  parameter int DATA_W = 128,
  parameter int RAM_ID = 0
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [DATA_W-1:0] rd_data,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [DATA_W-1:0] wr_data
);

  import cwk_vce_tb_model_pkg::*;

  localparam int DEPTH = 1 << ADDR_W;

  cwk_tb_ram #(
    .ADDR_W       (ADDR_W),
    .DATA_W       (DATA_W),
    .RELEASE_CHECK(1'b1)
  ) u_ram (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
  );

  longint unsigned read_count;
  longint unsigned write_count;

  assign read_count  = u_ram.read_count;
  assign write_count = u_ram.write_count;

  // --------------------------------------------------------------------------
  // Contents from the model
  // --------------------------------------------------------------------------
  task automatic load_init();
    for (int unsigned address = 0; address < DEPTH; address++) begin
      u_ram.poke(address, model_ram_init_word(RAM_ID, address));
    end
    u_ram.clear_counts();
  endtask

  function automatic logic [DATA_W-1:0] peek(input int unsigned address);
    return u_ram.peek(address);
  endfunction

  function automatic void poke(input int unsigned address, input logic [DATA_W-1:0] word);
    u_ram.poke(address, word);
  endfunction

endmodule
