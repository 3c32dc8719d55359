// ============================================================================
// cwk_vce_mon_gate.sv : impulse gate on sync-symbol error energy
// ============================================================================

module cwk_vce_mon_gate
  import cwk_vce_pkg::*;
(
  input  logic                                           clk,
  input  logic                                           rst_n,
  input  logic      [                   7:0]             cfg_gate_margin,
  input  logic      [                   3:0]             cfg_gate_persist,
  input  logic                                           mon_gate_valid,
  input  logic                                           mon_gate_well_formed,
  input  logic                                           mon_gate_overrun,
  input  line_set_t                                      mon_gate_effective,
  input  line_set_t                                      mon_gate_joining,
  input  logic      [MAX_LINES*ENERGY_W-1:0]             mon_gate_energy,
  output line_set_t                                      gate_mon_accepted_v1,
  output logic      [         MAX_LINES-1:0][STAT_W-1:0] gate_mon_energy_avg,
  output logic      [         MAX_LINES-1:0][STAT_W-1:0] gate_mon_gated_count,
  output logic      [         MAX_LINES-1:0][STAT_W-1:0] gate_mon_accepted_count
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam int LOG_W        = $clog2(4 * ENERGY_W);
  localparam int LIMIT_W      = LOG_W + 1;
  localparam int AVG_LOG2     = 3;
  localparam int AVG_W        = LOG_W + AVG_LOG2;
  localparam int BLEND_W      = AVG_W + AVG_LOG2;
  localparam int RUN_W        = 4;
  localparam int SEED_W       = 2;
  localparam int SEED_LAST    = 2;
  // verilog_format: on

  localparam line_set_t LINES_BUILT = line_set_t'((1 << NUM_LINES) - 1);

  // Quarter-step log2: four times the leading-one position plus the two
  // bits below it, which read as zero below position 2
  function automatic logic [LOG_W-1:0] log_quarter(input logic [ENERGY_W-1:0] value);
    log_quarter = '0;
    if (value[1]) begin
      log_quarter = LOG_W'(4);
    end
    for (int b = 2; b < ENERGY_W; b++) begin
      if (value[b]) begin
        log_quarter = LOG_W'({b[LOG_W-3:0], value[b-1], value[b-2]});
      end
    end
  endfunction

  // ==========================================================================
  // Stage 0: restart, qualifying rows, energy logs
  // ==========================================================================
  // A restart is decided against the sets of the previous well-formed sync
  // symbol, so the reference set is written here and not with the averages.
  line_set_t prev_effective_q;
  line_set_t prev_joining_q;
  line_set_t effective_v0;
  line_set_t joining_v0;
  logic      restart_v0;

  assign effective_v0 = mon_gate_effective & LINES_BUILT;
  assign joining_v0   = mon_gate_joining & LINES_BUILT;
  assign restart_v0   = effective_v0 != prev_effective_q || joining_v0 != prev_joining_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_effective_q <= '0;
      prev_joining_q   <= '0;
    end else if (mon_gate_valid && mon_gate_well_formed) begin
      prev_effective_q <= effective_v0;
      prev_joining_q   <= joining_v0;
    end
  end

  logic                 valid_v1;
  logic                 restart_v1;
  logic [NUM_LINES-1:0] qualify_v1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_v1   <= 1'b0;
      restart_v1 <= 1'b0;
      qualify_v1 <= '0;
    end else begin
      valid_v1 <= mon_gate_valid && mon_gate_well_formed;
      restart_v1 <= mon_gate_valid && mon_gate_well_formed && restart_v0;
      qualify_v1 <= (mon_gate_valid && mon_gate_well_formed && !mon_gate_overrun) ?
                    NUM_LINES'(effective_v0 | joining_v0) : '0;
    end
  end

  // ==========================================================================
  // Stage 1: gate decision and average update per line
  // ==========================================================================
  logic [RUN_W:0] persist;

  assign persist = {1'b0, cfg_gate_persist};

  for (genvar line = 0; line < MAX_LINES; line++) begin : g_line
    if (line < NUM_LINES) begin : g_used
      logic [ENERGY_W-1:0] energy_v0;
      logic [   LOG_W-1:0] log_energy_v1;

      logic [   AVG_W-1:0] average_q;
      logic                seeded_q;
      logic [  SEED_W-1:0] seeds_q;
      logic [   RUN_W-1:0] run_q;

      logic                seeded;
      logic [  SEED_W-1:0] seeds;
      logic [   RUN_W-1:0] run;
      logic [   AVG_W-1:0] average;
      logic [   LOG_W-1:0] average_step;
      logic [ LIMIT_W-1:0] limit;
      logic                over;
      logic                gated;
      logic                accepted;
      logic                persist_hit;
      logic [   LOG_W-1:0] lowest;
      logic [ BLEND_W-1:0] blend;
      logic [   AVG_W-1:0] average_raised;

      logic [   AVG_W-1:0] average_d;
      logic                seeded_d;
      logic [  SEED_W-1:0] seeds_d;
      logic [   RUN_W-1:0] run_d;

      logic [  STAT_W-1:0] gated_count_q;
      logic [  STAT_W-1:0] accepted_count_q;

      assign energy_v0 = mon_gate_energy[line*ENERGY_W+:ENERGY_W];

      always_ff @(posedge clk) begin
        if (mon_gate_valid) begin
          log_energy_v1 <= log_quarter(energy_v0);
        end
      end

      // state as left by a restart of this symbol
      assign seeded = seeded_q && !restart_v1;
      assign seeds = restart_v1 ? '0 : seeds_q;
      assign run = restart_v1 ? '0 : run_q;
      assign average = restart_v1 ? '0 : average_q;

      // 8 L(E) > A + 8 MARGIN is compared as L(E) > floor(A / 8) + MARGIN,
      // which is the same test on integers and three bits narrower. It is
      // read only while seeded, so never after a restart.
      assign average_step = average_q[AVG_W-1:AVG_LOG2];
      assign limit = LIMIT_W'(average_step) + LIMIT_W'(cfg_gate_margin);
      assign over = LIMIT_W'(log_energy_v1) > limit;
      assign gated = qualify_v1[line] && seeded && over;
      assign accepted = qualify_v1[line] && seeded && !over;
      assign persist_hit = ({1'b0, run} + 1'b1) >= persist;

      // While unseeded the average register holds 8 L of the lowest energy
      // since the restart, which is 8 L(S) because L is monotonic, and the
      // statistic reads zero as if the average were cleared.
      assign lowest = (seeds == '0 || log_energy_v1 < average_step) ? log_energy_v1 : average_step;

      // A + floor((8 L(E) - A) / 8) as floor((8 L(E) + 8A - A) / 8)
      assign blend = BLEND_W'({log_energy_v1, AVG_LOG2'(0)}) + {average_q, AVG_LOG2'(0)} -
          BLEND_W'(average_q);

      // A gated row enters the average clipped to the threshold, which lifts
      // it by MARGIN. A floor that rises on alternate Walsh indices breaks
      // every run of gated rows, so only this lift lets the average follow
      // it. A + MARGIN stays below 8 L(E), so it fits AVG_W bits.
      assign average_raised = average + AVG_W'(cfg_gate_margin);

      always_comb begin
        average_d = average;
        seeded_d  = seeded;
        seeds_d   = seeds;
        run_d     = run;
        if (qualify_v1[line]) begin
          if (!seeded) begin
            average_d = {lowest, AVG_LOG2'(0)};
            seeds_d   = seeds + 1'b1;
            seeded_d  = seeds == SEED_W'(SEED_LAST);
          end else if (over) begin
            average_d = persist_hit ? {log_energy_v1, AVG_LOG2'(0)} : average_raised;
            run_d     = persist_hit ? '0 : run + 1'b1;
          end else begin
            average_d = AVG_W'(blend >> AVG_LOG2);
            run_d     = '0;
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          average_q <= '0;
          seeded_q  <= 1'b0;
          seeds_q   <= '0;
          run_q     <= '0;
        end else if (valid_v1) begin
          average_q <= average_d;
          seeded_q  <= seeded_d;
          seeds_q   <= seeds_d;
          run_q     <= run_d;
        end
      end

      // statistics
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gated_count_q <= '0;
        end else if (gated) begin
          gated_count_q <= gated_count_q + 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          accepted_count_q <= '0;
        end else if (accepted) begin
          accepted_count_q <= accepted_count_q + 1'b1;
        end
      end

      assign gate_mon_accepted_v1[line]    = accepted;
      assign gate_mon_energy_avg[line]     = seeded_q ? STAT_W'(average_q) : '0;
      assign gate_mon_gated_count[line]    = gated_count_q;
      assign gate_mon_accepted_count[line] = accepted_count_q;
    end else begin : g_unused
      logic unused_energy;

      assign unused_energy                 = ^mon_gate_energy[line*ENERGY_W+:ENERGY_W];
      assign gate_mon_accepted_v1[line]    = 1'b0;
      assign gate_mon_energy_avg[line]     = '0;
      assign gate_mon_gated_count[line]    = '0;
      assign gate_mon_accepted_count[line] = '0;
    end
  end

endmodule
