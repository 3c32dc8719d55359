// ============================================================================
// cwk_vce_regs_host.sv : host RAM window of the register unit
// ============================================================================

module cwk_vce_regs_host
  import cwk_vce_pkg::*;
#(
  parameter int HOST_WORDS  = DATA_W / 32,
  parameter int HOST_ADDR_W = 17
) (
  input logic clk,
  input logic rst_n,

  // register writes, bytes already selected by the strobes
  input logic                  wr_host_addr,
  input logic [HOST_WORDS-1:0] wr_host_wdata,
  input logic                  wr_host_cmd,
  input logic [          31:0] pwdata,
  input logic [          31:0] strobe_mask,

  // register values
  output logic [          31:0]       host_addr_value,
  output logic [HOST_WORDS-1:0][31:0] host_wdata,
  output logic [HOST_WORDS-1:0][31:0] host_rdata,
  output logic                        host_busy,
  output logic                        host_done,
  output logic                        host_addr_outside,
  output logic                        host_finish,

  // coefficient store
  output logic                   reg_store_host_req,
  output logic                   reg_store_host_write,
  output logic                   reg_store_host_ram,
  output logic [HOST_ADDR_W-1:0] reg_store_host_addr,
  output logic [     DATA_W-1:0] reg_store_host_wdata,
  input  logic                   store_reg_host_done,
  input  logic [     DATA_W-1:0] store_reg_host_rdata
);

  // RAM sizes seen through the window
  // verilog_format: off
  localparam longint COEF_RAM_WORDS = longint'(MAX_TONES) * COEF_STRIDE;
  localparam longint TAP_RAM_WORDS  = longint'(MAX_TONES) * 8;
  // verilog_format: on

  function automatic logic [31:0] merge(input logic [31:0] current, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (current & ~mask) | (data & mask);
  endfunction

  // ==========================================================================
  // Address and write data
  // ==========================================================================
  logic [HOST_ADDR_W-1:0]       host_addr_q;
  logic                         host_ram_q;
  logic [ HOST_WORDS-1:0][31:0] host_wdata_q;
  // The reserved bits of the merged word are left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [           31:0]       merged_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign host_addr_value = {host_ram_q, 14'd0, host_addr_q};
  assign merged_addr     = merge(host_addr_value, pwdata, strobe_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_addr_q <= '0;
      host_ram_q  <= 1'b0;
    end else if (wr_host_addr) begin
      host_addr_q <= merged_addr[HOST_ADDR_W-1:0];
      host_ram_q  <= merged_addr[31];
    end
  end

  for (genvar word = 0; word < HOST_WORDS; word++) begin : g_wdata
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_wdata_q[word] <= '0;
      end else if (wr_host_wdata[word]) begin
        host_wdata_q[word] <= merge(host_wdata_q[word], pwdata, strobe_mask);
      end
    end
  end

  assign host_addr_outside = host_ram_q ? longint'(host_addr_q) >= TAP_RAM_WORDS :
                                          longint'(host_addr_q) >= COEF_RAM_WORDS;

  // ==========================================================================
  // Request
  // ==========================================================================
  // The request fields are captured at HOST_CMD so that software may set up
  // the next access while this one is busy.
  logic                   req_q;
  logic                   req_write_q;
  logic                   req_ram_q;
  logic [HOST_ADDR_W-1:0] req_addr_q;
  logic [     DATA_W-1:0] req_wdata_q;
  logic                   busy_q;
  logic                   done_q;

  assign host_finish = busy_q && store_reg_host_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q  <= 1'b0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      req_q <= wr_host_cmd;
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
      req_write_q <= 1'b0;
      req_ram_q   <= 1'b0;
      req_addr_q  <= '0;
      req_wdata_q <= '0;
    end else if (wr_host_cmd) begin
      req_write_q <= pwdata[0];
      req_ram_q   <= host_ram_q;
      req_addr_q  <= host_addr_q;
      req_wdata_q <= DATA_W'(host_wdata_q);
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [HOST_WORDS-1:0][31:0] rdata_q;

  for (genvar word = 0; word < HOST_WORDS; word++) begin : g_rdata
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rdata_q[word] <= '0;
      end else if (host_finish && !req_write_q) begin
        rdata_q[word] <= store_reg_host_rdata[32*word+:32];
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign host_wdata           = host_wdata_q;
  assign host_rdata           = rdata_q;
  assign host_busy            = busy_q;
  assign host_done            = done_q;
  assign reg_store_host_req   = req_q;
  assign reg_store_host_write = req_write_q;
  assign reg_store_host_ram   = req_ram_q;
  assign reg_store_host_addr  = req_addr_q;
  assign reg_store_host_wdata = req_wdata_q;

endmodule
