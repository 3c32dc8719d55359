// ============================================================================
// cwk_tb_axis_sink.sv : AXI4-Stream sink with backpressure
// ============================================================================

module cwk_tb_axis_sink
  import cwk_tb_pkg::*;
#(
  parameter int DATA_W  = 128,
  parameter int TUSER_W = 1
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               tvalid,
  output logic               tready,
  input  logic [ DATA_W-1:0] tdata,
  input  logic [TUSER_W-1:0] tuser,
  input  logic               tlast
);

  // ==========================================================================
  // State
  // ==========================================================================
  sink_mode_e      mode = SINK_ALWAYS;
  int unsigned     ready_percent = 60;
  int unsigned     stall_min = 200;
  int unsigned     stall_max = 2000;
  int unsigned     stall_percent = 1;
  int unsigned     stall_left = 0;
  rng_t            rng = rng_seed(1, 2);

  // Cycles in which the sink held ready low, for the latency measurement
  longint unsigned stall_cycles = 0;


  // ==========================================================================
  // Control from the tests
  // ==========================================================================
  task automatic configure(input sink_mode_e new_mode, input int unsigned seed);
    mode       = new_mode;
    rng        = rng_seed(seed, 2);
    stall_left = 0;
  endtask

  task automatic set_ready_percent(input int unsigned percent);
    ready_percent = percent;
  endtask

  task automatic set_stalls(input int unsigned percent, input int unsigned low,
                            input int unsigned high);
    stall_percent = percent;
    stall_min     = low;
    stall_max     = high;
  endtask

  // Holds ready low for a number of cycles, whatever the mode
  task automatic hold(input int unsigned cycles);
    stall_left = cycles;
  endtask

  // ==========================================================================
  // Ready
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else begin
      if (!tready) stall_cycles = stall_cycles + 1;
      if (stall_left != 0) begin
        stall_left = stall_left - 1;
        tready <= 1'b0;
      end else begin
        case (mode)
          SINK_RANDOM: tready <= rng_below(rng, 100) < ready_percent;
          SINK_LONG_STALLS: begin
            if (rng_below(rng, 1000) < stall_percent * 10) begin
              stall_left = rng_range(rng, int'(stall_min), int'(stall_max));
              tready <= 1'b0;
            end else begin
              tready <= rng_below(rng, 100) < 90;
            end
          end
          default:     tready <= 1'b1;
        endcase
      end
    end
  end

  // Reset checks start at the second edge of a reset, because a two-state
  // run that starts with the internal reset already low clears a flop only
  // at a clock edge.
  bit reset_held = 1'b0;

  always @(posedge clk or posedge rst_n) begin
    if (rst_n) reset_held <= 1'b0;
    else reset_held <= 1'b1;
  end

  // ==========================================================================
  // Protocol checks on the block's master port
  // ==========================================================================
  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !tvalid)
  else $error("%m: m_axis_tvalid high in reset");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("%m: m_axis_tvalid unknown");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tuser, tlast}
  ))
  else $error("%m: unknown data on a valid egress beat");

  a_master_holds :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ))
  else $error("%m: block dropped or changed a waiting egress beat");

endmodule
