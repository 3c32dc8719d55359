// ============================================================================
// cwk_pcd_tb_coef_src.sv : coefficient packet source
// ============================================================================

module cwk_pcd_tb_coef_src
  import cwk_pcd_pkg::*;
  import cwk_pcd_tb_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  output logic              tvalid,
  input  logic              tready,
  output logic [DATA_W-1:0] tdata,
  output logic              tlast
);

  // ==========================================================================
  // State
  // ==========================================================================
  coef_beat_t      queue          [$];
  int unsigned     gap_percent = 0;
  int unsigned     gap_max = 8;
  rng_t            rng = rng_seed(1, 4);
  longint unsigned cycle = 0;
  longint unsigned next_allowed = 0;
  longint unsigned accepted = 0;

  task automatic configure(input int unsigned seed, input int unsigned percent,
                           input int unsigned max_cycles);
    rng         = rng_seed(seed, 4);
    gap_percent = percent;
    gap_max     = max_cycles;
  endtask

  task automatic push(input coef_beat_t beat);
    queue.push_back(beat);
  endtask

  task automatic flush();
    queue.delete();
  endtask

  function automatic int unsigned pending();
    return queue.size();
  endfunction

  task automatic wait_idle();
    while (queue.size() != 0 || tvalid) @(posedge clk);
  endtask

  // ==========================================================================
  // Bus
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tdata  <= 'x;
      tlast  <= 1'bx;
      next_allowed = 0;
    end else begin
      cycle = cycle + 1;
      if (tvalid && tready) begin
        accepted = accepted + 1;
        void'(queue.pop_front());
        next_allowed = cycle;
        if (rng_below(rng, 100) < gap_percent) begin
          next_allowed = cycle + longint'(rng_range(rng, 1, int'(gap_max)));
        end
      end
      if (!tvalid || tready) begin
        if (queue.size() != 0 && cycle >= next_allowed) begin
          tvalid <= 1'b1;
          tdata  <= queue[0].data;
          tlast  <= queue[0].last;
        end else begin
          tvalid <= 1'b0;
          tdata  <= 'x;
          tlast  <= 1'bx;
        end
      end
    end
  end

  bit reset_held = 1'b0;

  always @(posedge clk or posedge rst_n) begin
    if (rst_n) reset_held <= 1'b0;
    else reset_held <= 1'b1;
  end

  // ==========================================================================
  // Protocol checks
  // ==========================================================================
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !tready)
  else $error("%m: s_coef_tready high in reset");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready))
  else $error("%m: s_coef_tready unknown");

endmodule
