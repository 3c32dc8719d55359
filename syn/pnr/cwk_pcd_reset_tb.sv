// ============================================================================
// cwk_pcd_reset_tb.sv : precoder netlist control outputs through reset
// ============================================================================

`timescale 1ns / 1ps

module cwk_pcd_reset_tb;
  import cwk_pcd_pkg::*;

  // --------------------------------------------------------------------------
  // Run lengths
  // --------------------------------------------------------------------------
  localparam realtime CLK_PERIOD = 1.739;
  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 256;
  localparam int READ_CYCLE = 64;
  localparam int WATCHDOG_CYCLES = RESET_CYCLES + RUN_CYCLES + 64;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  // The data and address outputs are left unread, because only the control
  // outputs are judged here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   clk;
  logic                   rst_n;
  logic                   s_axis_tvalid;
  logic                   s_axis_tready;
  logic [     DATA_W-1:0] s_axis_tdata;
  logic [ TUSER_IN_W-1:0] s_axis_tuser;
  logic                   s_axis_tlast;
  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  logic [     DATA_W-1:0] m_axis_tdata;
  logic [TUSER_OUT_W-1:0] m_axis_tuser;
  logic                   m_axis_tlast;
  logic                   s_coef_tvalid;
  logic                   s_coef_tready;
  logic [     DATA_W-1:0] s_coef_tdata;
  logic                   s_coef_tlast;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [           11:0] paddr;
  logic [           31:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;
  logic                   fb_ram_rd_en;
  logic [  FB_ADDR_W-1:0] fb_ram_rd_addr;
  logic [     DATA_W-1:0] fb_ram_rd_data;
  logic                   fb_ram_wr_en;
  logic [  FB_ADDR_W-1:0] fb_ram_wr_addr;
  logic [     DATA_W-1:0] fb_ram_wr_data;
  logic                   ff_ram_rd_en;
  logic [  FF_ADDR_W-1:0] ff_ram_rd_addr;
  logic [     DATA_W-1:0] ff_ram_rd_data;
  logic                   ff_ram_wr_en;
  logic [  FF_ADDR_W-1:0] ff_ram_wr_addr;
  logic [     DATA_W-1:0] ff_ram_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  cwk_pcd u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .s_coef_tvalid (s_coef_tvalid),
      .s_coef_tready (s_coef_tready),
      .s_coef_tdata  (s_coef_tdata),
      .s_coef_tlast  (s_coef_tlast),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .fb_ram_rd_en  (fb_ram_rd_en),
      .fb_ram_rd_addr(fb_ram_rd_addr),
      .fb_ram_rd_data(fb_ram_rd_data),
      .fb_ram_wr_en  (fb_ram_wr_en),
      .fb_ram_wr_addr(fb_ram_wr_addr),
      .fb_ram_wr_data(fb_ram_wr_data),
      .ff_ram_rd_en  (ff_ram_rd_en),
      .ff_ram_rd_addr(ff_ram_rd_addr),
      .ff_ram_rd_data(ff_ram_rd_data),
      .ff_ram_wr_en  (ff_ram_wr_en),
      .ff_ram_wr_addr(ff_ram_wr_addr),
      .ff_ram_wr_data(ff_ram_wr_data)
  );

  // --------------------------------------------------------------------------
  // Clock
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2.0) clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Idle stimulus
  // --------------------------------------------------------------------------
  // Data, address and RAM read buses are held at x whenever their qualifier
  // is low, so no control output can become known by a value the bus happens
  // to carry. The RAMs are outside the block and untrusted after power-up.
  initial begin
    rst_n            = 1'b0;
    s_axis_tvalid    = 1'b0;
    s_axis_tdata     = 'x;
    s_axis_tuser     = 'x;
    s_axis_tlast     = 1'bx;
    m_axis_tready    = 1'b1;
    s_coef_tvalid    = 1'b0;
    s_coef_tdata     = 'x;
    s_coef_tlast     = 1'bx;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'bx;
    paddr            = 'x;
    pwdata           = 'x;
    pstrb            = 'x;
    pprot            = 'x;
    fb_ram_rd_data   = 'x;
    ff_ram_rd_data   = 'x;
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int errors = 0;
  bit read_done = 1'b0;

  function automatic void check_known(string phase, int cycle);
    logic [9:0] controls;
    controls = {
      s_axis_tready,
      m_axis_tvalid,
      s_coef_tready,
      pready,
      pslverr,
      irq,
      fb_ram_rd_en,
      fb_ram_wr_en,
      ff_ram_rd_en,
      ff_ram_wr_en
    };
    if ($isunknown(controls)) begin
      errors++;
      $display(
          "RESET CHECK %s cycle %0d: unknown control output, tready %b tvalid %b coef tready %b pready %b pslverr %b irq %b fb rd %b wr %b ff rd %b wr %b",
          phase, cycle, s_axis_tready, m_axis_tvalid, s_coef_tready, pready, pslverr, irq,
          fb_ram_rd_en, fb_ram_wr_en, ff_ram_rd_en, ff_ram_wr_en);
    end
  endfunction

  function automatic void check_low_in_reset(int cycle);
    logic [8:0] held_low;
    held_low = {
      s_axis_tready,
      m_axis_tvalid,
      s_coef_tready,
      pready,
      irq,
      fb_ram_rd_en,
      fb_ram_wr_en,
      ff_ram_rd_en,
      ff_ram_wr_en
    };
    if (held_low !== '0) begin
      errors++;
      $display(
          "RESET CHECK reset cycle %0d: output not low in reset, tready %b tvalid %b coef tready %b pready %b irq %b fb rd %b wr %b ff rd %b wr %b",
          cycle, s_axis_tready, m_axis_tvalid, s_coef_tready, pready, irq, fb_ram_rd_en,
          fb_ram_wr_en, ff_ram_rd_en, ff_ram_wr_en);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // Outputs are sampled at the falling edge, half a cycle after the last
  // register change.
  initial begin
    // Reset from unknown state
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= 2) begin
        check_known("reset", cycle);
        check_low_in_reset(cycle);
      end
    end

    // Release and idle
    rst_n = 1'b1;
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("run", cycle);

      // One register read, setup then access phase
      if (cycle == READ_CYCLE) begin
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = 1'b0;
        paddr   = '0;
        pstrb   = '0;
        pprot   = '0;
      end else if (cycle == READ_CYCLE + 1) begin
        penable = 1'b1;
      end else if (cycle > READ_CYCLE + 1 && penable && pready) begin
        if ($isunknown(prdata) || pslverr !== 1'b0) begin
          errors++;
          $display("RESET CHECK read of offset 0: prdata %h pslverr %b", prdata, pslverr);
        end
        read_done = 1'b1;
        psel    = 1'b0;
        penable = 1'b0;
        pwrite  = 1'bx;
        paddr   = 'x;
        pstrb   = 'x;
        pprot   = 'x;
      end
    end

    if (!read_done) begin
      errors++;
      $display("RESET CHECK read of offset 0 never completed");
    end

    if (errors == 0) begin
      $display("RESET CHECK PASSED");
    end else begin
      $error("RESET CHECK FAILED with %0d errors", errors);
    end
    $finish;
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("RESET CHECK watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
