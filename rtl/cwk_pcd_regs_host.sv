// ============================================================================
// cwk_pcd_regs_host.sv : host RAM read window of the precoder registers
// ============================================================================

module cwk_pcd_regs_host
  import cwk_pcd_pkg::*;
#(
  parameter int HOST_WORDS   = DATA_W / 32,
  parameter int HOST_FIELD_W = 17
) (
  input logic clk,
  input logic rst_n,

  // register writes, bytes already selected by the strobes
  input logic        wr_host_addr,
  input logic        wr_host_cmd,
  input logic [31:0] pwdata,
  input logic [31:0] strobe_mask,

  // register values
  output logic [          31:0]       host_addr_value,
  output logic [HOST_WORDS-1:0][31:0] host_rdata,
  output logic                        host_busy,
  output logic                        host_done,
  output logic                        host_addr_outside,
  output logic                        host_finish,

  // coefficient store
  output logic                   reg_store_host_valid,
  output host_req_t              reg_store_host_req,
  input  logic                   store_reg_host_done,
  input  logic      [DATA_W-1:0] store_reg_host_rdata
);

  // RAM sizes seen through the window
  // verilog_format: off
  localparam longint FB_RAM_WORDS = longint'(MAX_TONES) * FB_STRIDE;
  localparam longint FF_RAM_WORDS = longint'(MAX_TONES) * FF_STRIDE;
  // verilog_format: on

  // ==========================================================================
  // Address
  // ==========================================================================
  logic [HOST_FIELD_W-1:0] host_addr_q;
  logic                    host_ram_q;
  // the reserved bits of the merged word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [            31:0] merged_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign host_addr_value = {host_ram_q, (31 - HOST_FIELD_W)'(0), host_addr_q};
  assign merged_addr     = (host_addr_value & ~strobe_mask) | (pwdata & strobe_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_addr_q <= '0;
      host_ram_q  <= 1'b0;
    end else if (wr_host_addr) begin
      host_addr_q <= merged_addr[HOST_FIELD_W-1:0];
      host_ram_q  <= merged_addr[31];
    end
  end

  // The range is checked from the register, which a HOST_ADDR write has
  // updated before the next access starts.
  assign host_addr_outside = host_ram_q ? longint'(host_addr_q) >= FF_RAM_WORDS :
                                          longint'(host_addr_q) >= FB_RAM_WORDS;

  // ==========================================================================
  // Request
  // ==========================================================================
  logic      req_valid_q;
  host_req_t req_q;
  logic      busy_q;
  logic      done_q;

  assign host_finish = busy_q && store_reg_host_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      req_valid_q <= wr_host_cmd;
      if (wr_host_cmd) begin
        busy_q <= 1'b1;
        done_q <= 1'b0;
      end else if (host_finish) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (wr_host_cmd) begin
      req_q.ff_ram <= host_ram_q;
      req_q.addr   <= HOST_ADDR_W'(host_addr_q);
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [HOST_WORDS-1:0][31:0] rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (host_finish) begin
      rdata_q <= store_reg_host_rdata;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign host_rdata           = rdata_q;
  assign host_busy            = busy_q;
  assign host_done            = done_q;
  assign reg_store_host_valid = req_valid_q;
  assign reg_store_host_req   = req_q;

endmodule
