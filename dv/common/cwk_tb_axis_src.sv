// ============================================================================
// cwk_tb_axis_src.sv : AXI4-Stream source with pacing modes
// ============================================================================

module cwk_tb_axis_src
  import cwk_tb_pkg::*;
#(
  parameter type BEAT_T       = logic,
  parameter int  DATA_W       = 128,
  parameter int  TUSER_W      = 1,
  parameter int  BASE_W       = 1,
  parameter int  GROUP_W      = 1,
  parameter int  TONE_W       = 1,
  parameter int  GROUPS       = 1,
  parameter int  BEAT_LIMIT_1 = 0,
  parameter int  BEAT_LIMIT_2 = 0,
  parameter int  BEAT_LIMIT_3 = 0,
  parameter int  PACE_SHORT   = 17,
  parameter int  PACE_LONG    = 18
) (
  input  logic               clk,
  input  logic               rst_n,
  output logic               tvalid,
  input  logic               tready,
  output logic [ DATA_W-1:0] tdata,
  output logic [TUSER_W-1:0] tuser,
  output logic               tlast
);

  // Group and tone lead the base sideband, which sits at the low end of TUSER.
  localparam int GROUP_LSB = BASE_W - GROUP_W;
  localparam int TONE_LSB = GROUP_LSB - TONE_W;

  // ==========================================================================
  // State
  // ==========================================================================
  BEAT_T           queue                   [$];
  src_mode_e       mode = SRC_BACK_TO_BACK;
  int unsigned     gap_percent = 30;
  int unsigned     gap_max = 12;
  rng_t            rng = rng_seed(1, 1);

  longint unsigned cycle = 0;
  longint unsigned next_allowed = 0;
  longint unsigned tone_start = 0;
  longint unsigned accepted = 0;
  bit              pace_long = 1'b0;
  longint unsigned rate_target = 0;
  bit              rate_idle = 1'b1;
  longint unsigned symbol_period = 0;
  longint unsigned symbol_start = 0;
  longint unsigned symbol_starts          [$];


  // ==========================================================================
  // Control from the tests
  // ==========================================================================
  task automatic configure(input src_mode_e new_mode, input int unsigned seed);
    mode         = new_mode;
    rng          = rng_seed(seed, 1);
    next_allowed = 0;
    pace_long    = 1'b0;
    rate_idle    = 1'b1;
  endtask

  task automatic set_gaps(input int unsigned percent, input int unsigned max_cycles);
    gap_percent = percent;
    gap_max     = max_cycles;
  endtask

  // Offers no symbol's first beat sooner than period cycles after the last
  task automatic set_symbol_period(input int unsigned period);
    symbol_period = longint'(period);
  endtask

  task automatic push(input BEAT_T beat);
    queue.push_back(beat);
  endtask

  // Beats not yet accepted are dropped, including one on the bus.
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
  // Pacing
  // ==========================================================================
  function automatic int unsigned group_of(input BEAT_T beat);
    logic [TUSER_W-1:0] user;
    user = beat.user;
    return int'(user[GROUP_LSB+:GROUP_W]);
  endfunction

  function automatic int unsigned group_limit(input int unsigned group);
    case (group)
      1:       return BEAT_LIMIT_1;
      2:       return BEAT_LIMIT_2;
      default: return BEAT_LIMIT_3;
    endcase
  endfunction

  function automatic bit is_symbol_start(input BEAT_T beat);
    logic [TUSER_W-1:0] user;
    user = beat.user;
    return user[TONE_LSB+:TONE_W] == 0 && user[GROUP_LSB+:GROUP_W] == 0;
  endfunction

  // Earliest cycle in which the beat after one accepted in cycle now may
  // appear on the bus. Beats at the limits come as late as allowed, and
  // tones start at the full-load rate.
  function automatic longint unsigned schedule_next(input longint unsigned now,
                                                    input BEAT_T done_beat);
    longint unsigned earliest;
    earliest = now + 1;
    case (mode)
      SRC_FULL_LOAD: begin
        earliest  = now + (pace_long ? longint'(PACE_LONG) : longint'(PACE_SHORT));
        pace_long = !pace_long;
      end
      // A beat held at the port does not delay the ones after it, as from an
      // FFT that writes its output at a fixed rate.
      SRC_FIXED_RATE: begin
        rate_target = rate_target + (pace_long ? longint'(PACE_LONG) : longint'(PACE_SHORT));
        pace_long   = !pace_long;
        earliest    = (rate_target > now) ? rate_target : now + 1;
        if (queue.size() <= 1) rate_idle = 1'b1;
      end
      SRC_RANDOM_GAPS: begin
        if (rng_below(rng, 100) < gap_percent) begin
          earliest = now + 1 + longint'(rng_range(rng, 1, int'(gap_max)));
        end
      end
      SRC_BEAT_LIMITS: begin
        if (group_of(done_beat) == 0) tone_start = now;
        if (queue.size() > 1) begin
          if (group_of(queue[1]) == 0) begin
            earliest = tone_start + longint'((GROUPS * 35 + 1) / 2);
          end else begin
            earliest = tone_start + longint'(group_limit(group_of(queue[1])));
          end
          if (earliest <= now) earliest = now + 1;
        end
      end
      default: earliest = now + 1;
    endcase
    if (symbol_period != 0 && queue.size() > 1 && is_symbol_start(queue[1]) &&
        earliest < symbol_start + symbol_period) begin
      earliest = symbol_start + symbol_period;
    end
    return earliest;
  endfunction

  // ==========================================================================
  // Bus
  // ==========================================================================
  // Nothing is driven in reset, and a beat may appear in the first cycle
  // after it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tdata  <= 'x;
      tuser  <= 'x;
      tlast  <= 1'bx;
      next_allowed = 0;
    end else begin
      cycle = cycle + 1;
      if (tvalid && tready) begin
        accepted     = accepted + 1;
        if (is_symbol_start(queue[0])) begin
          symbol_start = cycle - 1;
          symbol_starts.push_back(symbol_start);
        end
        next_allowed = schedule_next(cycle - 1, queue[0]);
        void'(queue.pop_front());
      end
      if (!tvalid || tready) begin
        if (queue.size() != 0 && cycle >= next_allowed) begin
          if (rate_idle) begin
            rate_target = cycle;
            rate_idle   = 1'b0;
          end
          tvalid <= 1'b1;
          tdata  <= queue[0].data;
          tuser  <= queue[0].user;
          tlast  <= queue[0].last;
        end else begin
          tvalid <= 1'b0;
          tdata  <= 'x;
          tuser  <= 'x;
          tlast  <= 1'bx;
        end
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
  // Protocol checks
  // ==========================================================================
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !tready)
  else $error("%m: s_axis_tready high in reset");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready))
  else $error("%m: s_axis_tready unknown");

  a_source_holds :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ))
  else $error("%m: source dropped or changed a waiting beat");

endmodule
