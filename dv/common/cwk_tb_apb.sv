// ============================================================================
// cwk_tb_apb.sv : APB4 master
// ============================================================================

module cwk_tb_apb #(
  // Cycles after rst_n rises before the slave must answer without wait states
  parameter longint unsigned SETTLE_CYCLES = 16
) (
  input  logic        clk,
  input  logic        rst_n,
  output logic        psel,
  output logic        penable,
  output logic        pwrite,
  output logic [11:0] paddr,
  output logic [31:0] pwdata,
  output logic [ 3:0] pstrb,
  output logic [ 2:0] pprot,
  input  logic [31:0] prdata,
  input  logic        pready,
  input  logic        pslverr
);

  localparam int READY_TIMEOUT = 1000;

  bit              busy = 1'b0;
  longint unsigned cycles_since_reset = 0;
  int unsigned     wait_states = 0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset = 0;
      psel    <= 1'b0;
      penable <= 1'b0;
    end else begin
      cycles_since_reset = cycles_since_reset + 1;
    end
  end

  // ==========================================================================
  // Transfer
  // ==========================================================================
  // Returns aborted when a reset cuts the transfer short; the caller then
  // treats the access as lost. With now set, the setup phase starts at the
  // current edge rather than the next one.
  task automatic access (input bit write, input logic [11:0] address, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] read_data, output bit error,
                         output bit aborted, input bit now = 1'b0);
    int waited;
    while (busy) @(posedge clk);
    busy      = 1'b1;
    read_data = '0;
    error     = 1'b0;
    aborted   = 1'b0;

    // setup
    if (!now) @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write ? data : 32'hxxxx_xxxx;
    pstrb   <= write ? strobe : 4'b0000;
    pprot   <= 3'b000;

    // access
    @(posedge clk);
    if (!rst_n) begin
      aborted = 1'b1;
    end else begin
      penable <= 1'b1;
      waited = 0;
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          aborted = 1'b1;
          break;
        end
        if (pready) begin
          read_data = prdata;
          error     = pslverr;
          break;
        end
        waited++;
        if (waited > READY_TIMEOUT) begin
          $error("%m: no PREADY within %0d cycles at 0x%03h", READY_TIMEOUT, address);
          aborted = 1'b1;
          break;
        end
      end
      wait_states = waited;
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    pwdata  <= 32'hxxxx_xxxx;
    busy = 1'b0;
  endtask

  // Reset checks start at the second edge of a reset, because a two-state
  // run that starts with the internal reset already low clears a flop only
  // at a clock edge.
  bit reset_held = 1'b0;

  always @(posedge clk or posedge rst_n) begin
    if (rst_n) reset_held <= 1'b0;
    else reset_held <= 1'b1;
  end

  // ==========================================================================
  // Protocol checks on the block's slave port
  // ==========================================================================
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !pready)
  else $error("%m: PREADY high in reset");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else $error("%m: unknown PSLVERR or PRDATA in a completed access");

  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && cycles_since_reset > SETTLE_CYCLES |-> pready)
  else $error("%m: wait state on an access out of reset");

endmodule
