// ============================================================================
// cwk_ram_1r1w_pins.sv : RAM wrapper as a black box at its pins
// ============================================================================

module cwk_ram_1r1w #(
    parameter  int WIDTH  = 128,
    parameter  int DEPTH  = 128,
    localparam int ADDR_W = $clog2(DEPTH > 1 ? DEPTH : 2)
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);
endmodule
