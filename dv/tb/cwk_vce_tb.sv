// ============================================================================
// cwk_vce_tb.sv : top-level testbench of the block
// ============================================================================

module tb;

  import cwk_vce_pkg::*;
  import cwk_vce_tb_pkg::*;
  import cwk_vce_tb_model_pkg::*;

  localparam int RAM_COEF = 0;
  localparam int RAM_TAP = 1;

  // ==========================================================================
  // Clock, reset and cycle budget
  // ==========================================================================
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned max_cycles;

  // Reset falls after time zero, so every asynchronous reset sees an edge.

  always #5 clk = ~clk;

  // The model counts cycles between the edges, clear of every sampling
  always @(negedge clk) cwk_model_clock();

  // Ends a test that hangs, counted in clock cycles rather than wall time
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle == max_cycles) begin
      $error("cycle limit of %0d reached", max_cycles);
      $display("TEST FAILED %s", u_tests.test_name);
      $finish;
    end
  end

  // ==========================================================================
  // Block
  // ==========================================================================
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
  logic                   coef_ram_rd_en;
  logic [COEF_ADDR_W-1:0] coef_ram_rd_addr;
  logic [     DATA_W-1:0] coef_ram_rd_data;
  logic                   coef_ram_wr_en;
  logic [COEF_ADDR_W-1:0] coef_ram_wr_addr;
  logic [     DATA_W-1:0] coef_ram_wr_data;
  logic                   tap_ram_rd_en;
  logic [ TAP_ADDR_W-1:0] tap_ram_rd_addr;
  logic [     DATA_W-1:0] tap_ram_rd_data;
  logic                   tap_ram_wr_en;
  logic [ TAP_ADDR_W-1:0] tap_ram_wr_addr;
  logic [     DATA_W-1:0] tap_ram_wr_data;

  cwk_vce u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tuser    (s_axis_tuser),
    .s_axis_tlast    (s_axis_tlast),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tuser    (m_axis_tuser),
    .m_axis_tlast    (m_axis_tlast),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .pprot           (pprot),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .coef_ram_rd_en  (coef_ram_rd_en),
    .coef_ram_rd_addr(coef_ram_rd_addr),
    .coef_ram_rd_data(coef_ram_rd_data),
    .coef_ram_wr_en  (coef_ram_wr_en),
    .coef_ram_wr_addr(coef_ram_wr_addr),
    .coef_ram_wr_data(coef_ram_wr_data),
    .tap_ram_rd_en   (tap_ram_rd_en),
    .tap_ram_rd_addr (tap_ram_rd_addr),
    .tap_ram_rd_data (tap_ram_rd_data),
    .tap_ram_wr_en   (tap_ram_wr_en),
    .tap_ram_wr_addr (tap_ram_wr_addr),
    .tap_ram_wr_data (tap_ram_wr_data)
  );

  // ==========================================================================
  // Memories
  // ==========================================================================
  cwk_vce_tb_ram #(
    .ADDR_W(COEF_ADDR_W),
    .DATA_W(DATA_W),
    .RAM_ID(RAM_COEF)
  ) u_coef_ram (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (coef_ram_rd_en),
    .rd_addr(coef_ram_rd_addr),
    .rd_data(coef_ram_rd_data),
    .wr_en  (coef_ram_wr_en),
    .wr_addr(coef_ram_wr_addr),
    .wr_data(coef_ram_wr_data)
  );

  cwk_vce_tb_ram #(
    .ADDR_W(TAP_ADDR_W),
    .DATA_W(DATA_W),
    .RAM_ID(RAM_TAP)
  ) u_tap_ram (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (tap_ram_rd_en),
    .rd_addr(tap_ram_rd_addr),
    .rd_data(tap_ram_rd_data),
    .wr_en  (tap_ram_wr_en),
    .wr_addr(tap_ram_wr_addr),
    .wr_data(tap_ram_wr_data)
  );

  // ==========================================================================
  // Stream, register and checking agents
  // ==========================================================================
  cwk_vce_tb_axis_src u_src (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata (s_axis_tdata),
    .tuser (s_axis_tuser),
    .tlast (s_axis_tlast)
  );

  cwk_vce_tb_axis_sink u_sink (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata (m_axis_tdata),
    .tuser (m_axis_tuser),
    .tlast (m_axis_tlast)
  );

  cwk_vce_tb_apb u_apb (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
  );

  cwk_vce_tb_scoreboard u_scoreboard (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_tvalid    (s_axis_tvalid),
    .s_tready    (s_axis_tready),
    .s_tdata     (s_axis_tdata),
    .s_tuser     (s_axis_tuser),
    .s_tlast     (s_axis_tlast),
    .m_tvalid    (m_axis_tvalid),
    .m_tready    (m_axis_tready),
    .m_tdata     (m_axis_tdata),
    .m_tuser     (m_axis_tuser),
    .m_tlast     (m_axis_tlast),
    .coef_wr_en  (coef_ram_wr_en),
    .coef_wr_addr(coef_ram_wr_addr),
    .coef_wr_data(coef_ram_wr_data)
  );

  cwk_vce_tb_tests u_tests ();

  // Reset checks start at the second edge of a reset, because a two-state
  // run that starts with the internal reset already low clears a flop only
  // at a clock edge.
  bit reset_held = 1'b0;

  always @(posedge clk or posedge rst_n) begin
    if (rst_n) reset_held <= 1'b0;
    else reset_held <= 1'b1;
  end

  // ==========================================================================
  // Interrupt checks
  // ==========================================================================
  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !irq)
  else $error("irq high in reset");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("irq unknown");

  // ==========================================================================
  // Run
  // ==========================================================================
  // Waveforms on request, in builds that support them
  initial begin
    string dump_file;
    if ($value$plusargs("DUMP=%s", dump_file)) begin
      $dumpfile(dump_file);
      $dumpvars(0, tb);
    end
  end

  initial begin
    int unsigned seed;
    string       name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;
    u_tests.run(name, seed);
    $finish;
  end

endmodule
