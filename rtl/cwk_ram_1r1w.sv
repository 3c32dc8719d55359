// ============================================================================
// cwk_ram_1r1w.sv : one-read one-write RAM wrapper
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

  localparam int FLOP_BITS = 4096;
  localparam bit USE_FLOPS = (WIDTH * DEPTH) <= FLOP_BITS;

  if (USE_FLOPS) begin : g_flops

    // ------------------------------------------------------------------------
    // Flop array
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end

  end else begin : g_macro

`ifdef CWK_RAM_MACRO

    // ------------------------------------------------------------------------
    // PDK register file tiles
    // ------------------------------------------------------------------------
    // The array is built from 128 x 64 register files, tiled by columns for
    // the width and by rows for the depth. The row of a read is registered
    // with it to select the tile output in the next cycle.
    localparam int TILE_WIDTH = 64;
    localparam int TILE_DEPTH = 128;
    localparam int TILE_ADDR_W = 7;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLS * TILE_WIDTH;

    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [PAD_WIDTH-1:0] rd_data_row [ROWS];
    logic [    ROW_W-1:0] rd_row;
    logic [    ROW_W-1:0] wr_row;
    logic [    ROW_W-1:0] rd_row_q;

    assign wr_data_pad = PAD_WIDTH'(wr_data);

    if (ROWS > 1) begin : g_rows
      assign rd_row = rd_addr[ADDR_W-1:TILE_ADDR_W];
      assign wr_row = wr_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_row == ROW_W'(row))),
            .raddr_in (TILE_ADDR_W'(rd_addr)),
            .rdata_out(rd_data_row[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_row == ROW_W'(row))),
            .waddr_in (TILE_ADDR_W'(wr_addr)),
            .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end

    assign rd_data = rd_data_row[rd_row_q][WIDTH-1:0];

`else

    // ------------------------------------------------------------------------
    // Behavioural array
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

`endif

  end

endmodule
