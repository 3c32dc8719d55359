// ============================================================================
// cwk_tb_ram.sv : 1R1W SRAM model with two-cycle read
// ============================================================================

module cwk_tb_ram #(
  parameter int ADDR_W        = 17,
  parameter int DATA_W        = 128,
  parameter bit RELEASE_CHECK = 1'b0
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

  import cwk_tb_pkg::*;

  localparam int DEPTH = 1 << ADDR_W;

  logic            [DATA_W-1:0] mem         [DEPTH];
  logic            [DATA_W-1:0] rd_stage;

  longint unsigned              read_count = 0;
  longint unsigned              write_count = 0;

  // --------------------------------------------------------------------------
  // Array
  // --------------------------------------------------------------------------
  // Data of a cycle without a read is unknown, so a client that uses it
  // shows up in a four-state run.
  // The write is blocking and follows the read, so a read of the word
  // written in the same cycle returns the old data.
  always @(posedge clk) begin
    rd_data <= rd_stage;
    if (rd_en) begin
      rd_stage <= mem[rd_addr];
    end else begin
      rd_stage <= 'x;
    end
    if (wr_en) begin
      mem[wr_addr] = wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) read_count <= read_count + 1;
    if (wr_en) write_count <= write_count + 1;
  end

  // --------------------------------------------------------------------------
  // Contents
  // --------------------------------------------------------------------------
  // Random words before the first fill, so that the fill is seen to write
  // every word the block uses
  task automatic load_random(input int unsigned seed);
    rng_t state;
    state = rng_seed(seed, 7);
    for (int unsigned address = 0; address < DEPTH; address++) begin
      for (int k = 0; k < DATA_W / 32; k++) mem[address][32*k+:32] = rng_next(state);
    end
  endtask

  task automatic clear_counts();
    read_count  = 0;
    write_count = 0;
  endtask

  function automatic logic [DATA_W-1:0] peek(input int unsigned address);
    return mem[address];
  endfunction

  function automatic void poke(input int unsigned address, input logic [DATA_W-1:0] word);
    mem[address] = word;
  endfunction

  // Reset checks start at the second edge of a reset, because a two-state
  // run that starts with the internal reset already low clears a flop only
  // at a clock edge.
  bit reset_held = 1'b0;

  always @(posedge clk or posedge rst_n) begin
    if (rst_n) reset_held <= 1'b0;
    else reset_held <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Port checks
  // --------------------------------------------------------------------------
  a_no_read_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !rd_en)
  else $error("%m: read enable high in reset");

  a_no_write_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !wr_en)
  else $error("%m: write enable high in reset");

  if (RELEASE_CHECK) begin : g_release
    a_no_enable_at_release :
    assert property (@(posedge clk) $rose(rst_n) |-> !rd_en && !wr_en)
    else $error("%m: RAM enable high in the first cycle after reset");
  end

  a_known_read :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      rd_en
  ) && (!rd_en || !$isunknown(
      rd_addr
  )))
  else $error("%m: unknown read enable or address");

  a_known_write :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      wr_en
  ) && (!wr_en || !$isunknown(
      {wr_addr, wr_data}
  )))
  else $error("%m: unknown write enable, address or data");

endmodule
