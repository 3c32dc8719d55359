// ============================================================================
// cwk_vce_tb_scoreboard.sv : stream checks against the reference model
// ============================================================================

module cwk_vce_tb_scoreboard
  import cwk_vce_pkg::*;
  import cwk_vce_tb_pkg::*;
  import cwk_vce_tb_model_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                  s_tvalid,
  input logic                  s_tready,
  input logic [    DATA_W-1:0] s_tdata,
  input logic [TUSER_IN_W-1:0] s_tuser,
  input logic                  s_tlast,

  input logic                   m_tvalid,
  input logic                   m_tready,
  input logic [     DATA_W-1:0] m_tdata,
  input logic [TUSER_OUT_W-1:0] m_tuser,
  input logic                   m_tlast,

  input logic                   coef_wr_en,
  input logic [COEF_ADDR_W-1:0] coef_wr_addr,
  input logic [     DATA_W-1:0] coef_wr_data
);

  localparam longint unsigned REPORT_LIMIT = 8;

  typedef struct {
    in_beat_t        beat;
    longint unsigned accept_cycle;
  } owed_t;

  // ==========================================================================
  // State
  // ==========================================================================
  owed_t           owed                   [        $];
  longint unsigned cycle = 0;
  longint unsigned beats_in = 0;
  longint unsigned beats_out = 0;
  longint unsigned beats_bypassed = 0;
  longint unsigned beats_lost = 0;
  longint unsigned mismatches = 0;
  longint unsigned epoch_beats            [      256] = '{default: 0};
  int unsigned     watchdog_limit = 4000;
  int unsigned     idle_cycles = 0;
  bit              watchdog_fired = 1'b0;

  // Latency of cancelled tones, measured while the sink is always ready
  bit              latency_enable = 1'b0;
  int unsigned     latency_max = 0;
  int unsigned     latency_min = '1;
  longint unsigned latency_sum = 0;
  longint unsigned latency_tones = 0;
  longint unsigned tone_first_cycle;
  in_beat_t        tone_first_beat;
  bit              tone_first_seen = 1'b0;

  // Latest acceptance of each beat of a tone after its first beat
  longint unsigned ingress_tone_start = 0;
  int unsigned     beat_offset_max        [NUM_LANES] = '{default: 0};


  function automatic void clear_counts();
    beats_in       = 0;
    beats_out      = 0;
    beats_bypassed = 0;
    beats_lost     = 0;
    mismatches     = 0;
    idle_cycles    = 0;
    watchdog_fired = 1'b0;
    foreach (epoch_beats[i]) epoch_beats[i] = 0;
    latency_clear();
  endfunction

  function automatic void latency_clear();
    latency_max     = 0;
    latency_min     = '1;
    latency_sum     = 0;
    latency_tones   = 0;
    tone_first_seen = 1'b0;
    foreach (beat_offset_max[g]) beat_offset_max[g] = 0;
  endfunction

  function automatic int unsigned owed_count();
    return owed.size();
  endfunction

  // ==========================================================================
  // Ingress
  // ==========================================================================
  function automatic void sample_ingress();
    if (rst_n && s_tvalid && s_tready) begin
      owed_t entry;
      entry.beat.data    = s_tdata;
      entry.beat.user    = s_tuser;
      entry.beat.last    = s_tlast;
      entry.accept_cycle = cycle;
      owed.push_back(entry);
      beats_in = beats_in + 1;
      take_offset(entry);
      model_ingress(entry.beat);
    end
  endfunction

  function automatic void take_offset(input owed_t entry);
    tuser_in_t   user;
    int unsigned offset;
    user = entry.beat.user;
    if (user.group == 0) begin
      ingress_tone_start = entry.accept_cycle;
    end else if (latency_enable) begin
      offset = int'(entry.accept_cycle - ingress_tone_start);
      if (offset > beat_offset_max[user.group]) beat_offset_max[user.group] = offset;
    end
  endfunction

  // ==========================================================================
  // Egress
  // ==========================================================================
  function automatic void report(input string what, input owed_t entry, input out_beat_t seen,
                                 input out_beat_t expected);
    tuser_in_t user;
    user       = entry.beat.user;
    mismatches = mismatches + 1;
    if (mismatches <= REPORT_LIMIT) begin
      $error(
          "egress beat %0d (symbol %0d tone %0d group %0d): %s\n  seen     data %032h user %014h last %0b\n  expected data %032h user %014h last %0b",
          beats_out, user.symbol, user.tone, user.group, what, seen.data, seen.user, seen.last,
          expected.data, expected.user, expected.last);
    end
  endfunction

  function automatic void take_latency(input owed_t entry, input tuser_out_t seen_user);
    tuser_in_t   user;
    int unsigned latency;
    user = entry.beat.user;
    if (seen_user.bypass) begin
      tone_first_seen = 1'b0;
      return;
    end
    if (user.group == 0) begin
      tone_first_seen  = 1'b1;
      tone_first_cycle = entry.accept_cycle;
      tone_first_beat  = entry.beat;
    end
    if (int'(user.group) == NUM_BEATS - 1 && tone_first_seen) begin
      tuser_in_t first_user;
      first_user = tone_first_beat.user;
      if (first_user.tone == user.tone && first_user.symbol == user.symbol && latency_enable) begin
        latency       = int'(cycle - tone_first_cycle);
        latency_sum   = latency_sum + longint'(latency);
        latency_tones = latency_tones + 1;
        if (latency > latency_max) latency_max = latency;
        if (latency < latency_min) latency_min = latency;
      end
      tone_first_seen = 1'b0;
    end
  endfunction

  function automatic void sample_egress();
    if (rst_n && m_tvalid && m_tready) begin
      out_beat_t  seen;
      out_beat_t  expected;
      tuser_out_t seen_user;
      int         pop_result;
      owed_t      entry;

      seen.data                    = m_tdata;
      seen.user                    = m_tuser;
      seen.last                    = m_tlast;
      seen_user                    = m_tuser;
      epoch_beats[seen_user.epoch] = epoch_beats[seen_user.epoch] + 1;
      if (seen_user.bypass) beats_bypassed = beats_bypassed + 1;

      if (owed.size() == 0) begin
        mismatches = mismatches + 1;
        $error("egress beat %0d with no ingress beat owed: user %014h", beats_out, seen.user);
      end else begin
        entry = owed.pop_front();

        // order and sideband, from the ingress beat itself
        if (seen_user.in != entry.beat.user || seen.last != entry.beat.last) begin
          expected      = '0;
          expected.user = {8'h00, 1'b0, entry.beat.user};
          expected.last = entry.beat.last;
          report("sideband or TLAST differs from the ingress beat (lost, duplicated or reordered)",
                 entry, seen, expected);
        end

        // data, bypass flag and epoch tag, from the model
        pop_result = model_egress(seen_user.epoch, expected);
        if (pop_result == MODEL_POP_EMPTY) begin
          report("the model owes no beat", entry, seen, expected);
        end else if (pop_result == MODEL_POP_BAD_TAG) begin
          report($sformatf("epoch tag %0d is not legal for this tone", seen_user.epoch), entry,
                 seen, expected);
        end else if (seen != expected) begin
          report("data, bypass or TLAST differs from the model", entry, seen, expected);
        end
        take_latency(entry, seen_user);
      end
      beats_out = beats_out + 1;
    end
  endfunction

  // ==========================================================================
  // RAM write port
  // ==========================================================================
  // The model ends a pass at its last commit write, so a write is reported
  // after the ingress beat of the same cycle.
  longint unsigned coef_writes = 0;

  function automatic void sample_ram_writes();
    if (rst_n && coef_wr_en) begin
      coef_writes = coef_writes + 1;
      if (model_ready) cwk_model_ram_port_write(0, int'(coef_wr_addr), coef_wr_data);
    end
  endfunction

  // ==========================================================================
  // Reset and watchdog
  // ==========================================================================
  // Beats inside the block are lost in a reset, so their debts go too.
  always @(negedge rst_n) begin
    beats_lost = beats_lost + longint'(owed.size());
    owed.delete();
    tone_first_seen = 1'b0;
    model_reset();
  end

  // Counts only cycles in which the sink would take a beat.
  function automatic void watchdog_step();
    if (!rst_n || owed.size() == 0 || (m_tvalid && m_tready)) begin
      idle_cycles = 0;
    end else if (m_tready) begin
      idle_cycles = idle_cycles + 1;
      if (idle_cycles == watchdog_limit) begin
        watchdog_fired = 1'b1;
        $error("watchdog: no egress beat for %0d ready cycles with %0d beats owed", watchdog_limit,
               owed.size());
      end
    end
  endfunction

  // Egress before ingress, so a beat is never owed and paid in one cycle.
  always @(posedge clk) begin
    cycle = cycle + 1;
    watchdog_step();
    sample_egress();
    sample_ingress();
    sample_ram_writes();
  end

  // ==========================================================================
  // Drain
  // ==========================================================================
  task automatic drain(input int unsigned max_cycles, output bit done);
    int unsigned waited;
    waited = 0;
    while (owed.size() != 0 && waited < max_cycles && !watchdog_fired) begin
      @(posedge clk);
      waited++;
    end
    done = owed.size() == 0;
    if (!done) begin
      $error("drain: %0d beats still owed after %0d cycles", owed.size(), waited);
    end
  endtask

endmodule
