// ============================================================================
// tb_ef.sv : error former and monitor unit testbench
// ============================================================================

module tb_ef;

  import cwk_vce_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int MAX_CYCLES    = 2_000_000;
  localparam int SUMMARY_LIMIT = 8;
  localparam int VERDICT_LIMIT = 12;
  localparam int QUIET_CYCLES  = 12;
  localparam int RELEASE_LAT   = 2;
  localparam int COLLAPSE_LAT  = 2;
  // verilog_format: on

  typedef enum int {
    SYM_NORMAL     = 0,
    SYM_JOINED_END = 1,
    SYM_ABORT      = 2,
    SYM_TRUNCATED  = 3,
    SYM_EMPTY      = 4
  } sym_kind_e;

  typedef enum int {
    PAT_RANDOM = 0,
    PAT_FULL   = 1,
    PAT_ZERO   = 2,
    PAT_NEAR   = 3
  } pattern_e;

  // ==========================================================================
  // Devices
  // ==========================================================================
  logic                           clk;
  logic                           rst_n;
  cfg_t                           cfg;
  line_set_t                      lc_effective;
  line_set_t                      lc_joining;
  logic                           lc_batch;
  logic                           pass_active;
  logic                           pass_seen;
  logic                           res_valid;
  result_t                        res;
  logic                           sym_start;
  logic          [TONE_CNT_W-1:0] sym_tone_count;

  logic                           ef_store_wr_en;
  logic          [TAP_ADDR_W-1:0] ef_store_wr_addr;
  logic          [    DATA_W-1:0] ef_store_wr_data;
  logic                           ef_mon_valid;
  sync_summary_t                  ef_mon_summary;
  logic                           ef_reg_overrun;
  logic                           mon_upd_valid;
  verdict_t                       mon_upd_verdict;
  logic                           mon_lc_counts_final;
  logic                           mon_lc_verdict_wait;
  line_set_t                      mon_lc_collapse;
  line_stats_t   [ MAX_LINES-1:0] mon_reg_stats;

  cwk_vce_error_former u_error_former (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg               (cfg),
    .ing_ef_sync_log2  (cfg.sync_log2),
    .lc_ef_effective   (lc_effective),
    .lc_ef_joining     (lc_joining),
    .lc_ef_batch       (lc_batch),
    .upd_ef_pass_active(pass_active),
    .ing_ef_pass_seen  (pass_seen),
    .canc_ef_res_valid (res_valid),
    .canc_ef_res       (res),
    .ef_store_wr_en    (ef_store_wr_en),
    .ef_store_wr_addr  (ef_store_wr_addr),
    .ef_store_wr_data  (ef_store_wr_data),
    .ef_mon_valid      (ef_mon_valid),
    .ef_mon_summary    (ef_mon_summary),
    .ef_reg_overrun    (ef_reg_overrun)
  );

  cwk_vce_monitor u_monitor (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg                (cfg),
    .lc_mon_effective   (lc_effective),
    .lc_mon_joining     (lc_joining),
    .lc_mon_batch       (lc_batch),
    .lc_mon_clear       ('0),
    .lc_mon_batch_lines ('0),
    .ing_mon_sym_start  (sym_start),
    .ing_mon_tone_count (sym_tone_count),
    .canc_mon_res_valid (res_valid),
    .canc_mon_res       (res),
    .ef_mon_valid       (ef_mon_valid),
    .ef_mon_summary     (ef_mon_summary),
    .mon_upd_valid      (mon_upd_valid),
    .mon_upd_verdict    (mon_upd_verdict),
    .mon_lc_counts_final(mon_lc_counts_final),
    .mon_lc_verdict_wait(mon_lc_verdict_wait),
    .mon_lc_collapse    (mon_lc_collapse),
    .mon_reg_stats      (mon_reg_stats)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Random source
  // ==========================================================================
  longint unsigned rng;

  function automatic longint unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int below(input int n);
    return int'(next_random() % longint'(n));
  endfunction

  function automatic int between(input int low, input int high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance(input int percent);
    return below(100) < percent;
  endfunction

  // ==========================================================================
  // Reference model of pilots, errors, verdicts and power estimates
  // ==========================================================================
  int            errors;
  longint        cycle;

  // pilot table of the current seed, +1 or -1 per tone
  int            q_re_tab   [MAX_TONES];
  int            q_im_tab   [MAX_TONES];
  logic   [22:0] q_tab_seed;

  function automatic void build_pilots(input logic [22:0] seed);
    logic [22:0] state;
    logic        bit_out;
    state = seed;
    for (int t = 0; t < MAX_TONES; t++) begin
      bit_out     = state[22] ^ state[17];
      state       = {state[21:0], bit_out};
      q_re_tab[t] = bit_out ? -1 : 1;
      bit_out     = state[22] ^ state[17];
      state       = {state[21:0], bit_out};
      q_im_tab[t] = bit_out ? -1 : 1;
    end
    q_tab_seed = seed;
  endfunction

  function automatic int walsh_sign(input int line, input int k);
    int ones;
    ones = $countones(line & k);
    return (ones % 2) ? -1 : 1;
  endfunction

  function automatic longint clamp(input longint value, input longint level);
    if (value > level) return level;
    if (value < -level) return -level;
    return value;
  endfunction

  function automatic longint floor_div8(input longint value);
    if (value >= 0) return value / 8;
    return -((-value + 7) / 8);
  endfunction

  function automatic int ceil_log2(input int count);
    int n;
    n = 0;
    while ((1 << n) < count) n++;
    return n;
  endfunction

  // L(E) = 4l + f, l the leading-one position and f the two bits below it
  function automatic int log_quarter(input longint value);
    int lead;
    int below_two;
    if (value <= 0) return 0;
    lead = 0;
    for (int b = 0; b < 63; b++) begin
      if (((value >> b) & 1) != 0) lead = b;
    end
    if (lead >= 2) below_two = int'((value >> (lead - 2)) & 3);
    else below_two = 0;
    return 4 * lead + below_two;
  endfunction

  typedef struct {
    longint                at;
    logic [TAP_ADDR_W-1:0] addr;
    logic [DATA_W-1:0]     data;
  } write_t;

  typedef struct {
    longint        end_cycle;
    sync_summary_t summary;
  } summary_exp_t;

  typedef struct {
    longint   end_cycle;
    verdict_t verdict;
  } verdict_exp_t;

  // verilog_format: off
  write_t        write_q[$];
  summary_exp_t  summary_q[$];
  verdict_exp_t  verdict_q[$];
  longint        overrun_q[$];
  // verilog_format: on

  // error former state
  bit            m_in_symbol;
  bit            m_sync;
  bit            m_overrun;
  int            m_walsh;
  int            m_tones;
  longint        m_energy[MAX_LINES];
  longint        m_power[MAX_LINES];

  // monitor state
  longint        m_estimate[MAX_LINES];
  bit            m_seen[MAX_LINES];
  longint        m_energy_last[MAX_LINES];
  longint        m_accepted_count[MAX_LINES];
  int            m_pending;
  longint        m_last_end;
  longint        release_q[$];

  // impulse gate state, average in 1/32 log2 steps
  longint        m_average[MAX_LINES];
  longint        m_seed_low[MAX_LINES];
  bit            m_seeded[MAX_LINES];
  int            m_seeds[MAX_LINES];
  int            m_run[MAX_LINES];
  longint        m_gated_count[MAX_LINES];
  line_set_t     m_prev_effective;
  line_set_t     m_prev_joining;

  // collapse state
  int            m_sym_tones;
  int            m_below[MAX_LINES];
  bit            m_pulsed[MAX_LINES];
  longint        m_collapse_last[MAX_LINES];
  line_set_t     pulse_exp[longint];

  // directed cases
  typedef enum int {
    DIR_NONE        = 0,
    DIR_SEED        = 1,
    DIR_IMPULSE     = 2,
    DIR_RISE        = 3,
    DIR_WIDE_MARGIN = 4,
    DIR_FALL        = 5
  } dir_check_e;

  dir_check_e dir_check;
  line_set_t  dir_effective;
  line_set_t  dir_joining;
  line_set_t  dir_pulses;
  bit         dir_impulse      [MAX_LINES];
  int         dir_amplitude    [MAX_LINES];
  int         dir_silent_from  [MAX_LINES];
  int         dir_silent_re    [MAX_LINES];
  int         dir_silent_im    [MAX_LINES];
  int         dir_rise_gated   [MAX_LINES];
  int         dir_rise_accepted[MAX_LINES];
  longint     dir_floor_energy;

  // counts for the log
  int         n_writes;
  int         n_summaries;
  int         n_verdicts;
  int         n_overruns;
  int         n_malformed;
  int         n_aborts;
  int         n_resets;
  int         n_clipped;
  int         n_stat_checks;
  int         n_restarts;
  int         n_seeded;
  int         n_gated;
  int         n_rebaselines;
  int         n_collapses;

  function automatic void model_reset();
    m_in_symbol = 0;
    m_sync      = 0;
    m_overrun   = 0;
    m_walsh     = 0;
    m_tones     = 0;
    m_pending   = 0;
    m_sym_tones = 0;
    for (int line = 0; line < MAX_LINES; line++) begin
      m_energy[line]         = 0;
      m_power[line]          = 0;
      m_estimate[line]       = 0;
      m_seen[line]           = 0;
      m_energy_last[line]    = 0;
      m_accepted_count[line] = 0;
      m_average[line]        = 0;
      m_seed_low[line]       = 0;
      m_seeded[line]         = 0;
      m_seeds[line]          = 0;
      m_run[line]            = 0;
      m_gated_count[line]    = 0;
      m_below[line]          = 0;
      m_pulsed[line]         = 0;
      m_collapse_last[line]  = 0;
    end
    m_prev_effective = '0;
    m_prev_joining   = '0;
    release_q.delete();
    pulse_exp.delete();
    write_q.delete();
    summary_q.delete();
    verdict_q.delete();
    overrun_q.delete();
  endfunction

  function automatic void model_summary(input sync_summary_t s, input bit batch);
    bit        well_formed;
    int        n;
    longint    mean;
    verdict_t  v;
    line_set_t built;
    well_formed = !s.malformed;
    n           = ceil_log2(int'(s.tone_count));
    v           = '0;
    built       = line_set_t'((1 << NUM_LINES) - 1);

    // every average restarts when the sets differ from the last well-formed sync symbol
    if (well_formed) begin
      if ((s.effective & built) != m_prev_effective || (s.joining & built) != m_prev_joining) begin
        n_restarts++;
        for (int line = 0; line < MAX_LINES; line++) begin
          m_average[line]  = 0;
          m_seed_low[line] = 0;
          m_seeded[line]   = 0;
          m_seeds[line]    = 0;
          m_run[line]      = 0;
        end
      end
      m_prev_effective = s.effective & built;
      m_prev_joining   = s.joining & built;
    end

    for (int line = 0; line < NUM_LINES; line++) begin
      bit member;
      member = s.effective[line] || s.joining[line];
      if (well_formed) begin
        m_energy_last[line] = longint'(s.energy[line*ENERGY_W+:ENERGY_W]) >>> 16;
        if (member) begin
          mean = longint'(s.power[line*ENERGY_W+:ENERGY_W]) >>> n;
          if (!m_seen[line]) begin
            m_estimate[line] = mean;
          end else begin
            m_estimate[line] = m_estimate[line] + floor_div8(mean - m_estimate[line]);
          end
          m_seen[line] = 1;
        end
      end
      if (well_formed && !s.overrun && member) begin
        longint energy;
        bit     over;
        energy = longint'(s.energy[line*ENERGY_W+:ENERGY_W]);
        over   = 8 * log_quarter(energy) > m_average[line] + 8 * int'(cfg.gate_margin);
        directed_row(line, energy, m_seeded[line], over);
        directed_shadow(line, energy);
        if (!m_seeded[line]) begin
          // seeding: the lowest of three energies
          if (m_seeds[line] == 0 || energy < m_seed_low[line]) m_seed_low[line] = energy;
          m_seeds[line]++;
          if (m_seeds[line] == 3) begin
            m_average[line] = 8 * log_quarter(m_seed_low[line]);
            m_seeded[line]  = 1;
            n_seeded++;
            directed_seeded(line, m_seed_low[line]);
          end
        end else if (over) begin
          m_gated_count[line]++;
          n_gated++;
          m_run[line]++;
          if (m_run[line] >= int'(cfg.gate_persist)) begin
            m_average[line] = 8 * log_quarter(energy);
            m_run[line]     = 0;
            n_rebaselines++;
          end else begin
            // the refused energy enters the average clipped to the threshold
            m_average[line] = m_average[line] + int'(cfg.gate_margin);
          end
        end else begin
          v.accepted[line] = 1'b1;
          m_accepted_count[line]++;
          m_average[line] = m_average[line] + floor_div8(8 * log_quarter(energy) - m_average[line]);
          m_run[line] = 0;
        end
      end
    end
    if (well_formed && !s.overrun) begin
      v.effective  = s.effective;
      v.joining    = s.joining;
      v.batch      = batch;
      v.walsh      = s.walsh;
      v.tone_count = s.tone_count;
      for (int line = 0; line < NUM_LINES; line++) begin
        v.power_est[line*STAT_W+:STAT_W] = STAT_W'(m_estimate[line]);
      end
      verdict_q.push_back('{end_cycle: cycle, verdict: v});
    end
  endfunction

  // One record as the units see it in this cycle
  function automatic void model_record(input result_t r);
    bit first;
    first = !m_in_symbol;
    if (first) begin
      m_sync    = r.sync;
      m_walsh   = int'((r.symbol >> cfg.sync_log2) & 16'hF);
      m_overrun = r.sync && (pass_active || pass_seen);
      m_tones   = 0;
      for (int line = 0; line < MAX_LINES; line++) begin
        m_energy[line] = 0;
        m_power[line]  = 0;
        m_below[line]  = 0;
        m_pulsed[line] = 0;
      end
      if (m_overrun) begin
        overrun_q.push_back(cycle + 1);
      end
    end

    if (r.has_beat && m_sync) begin
      int                  tone;
      int                  group;
      longint              amp;
      longint              level;
      logic   [DATA_W-1:0] word;
      tone  = int'(r.tone);
      group = int'(r.group);
      amp   = longint'(1) << cfg.pilot_shift;
      level = lc_batch ? longint'(cfg.clip_join) : longint'(cfg.clip_track);
      if (q_tab_seed != cfg.pilot_seed) build_pilots(cfg.pilot_seed);
      word = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        int     line;
        longint yr;
        longint yi;
        longint pr;
        longint pi;
        longint er;
        longint ei;
        longint rr;
        longint ri;
        line = group * NUM_LANES + k;
        if (line < NUM_LINES) begin
          yr = longint'(r.y[k].re);
          yi = longint'(r.y[k].im);
          pr = amp * walsh_sign(line, m_walsh) * q_re_tab[tone];
          pi = amp * walsh_sign(line, m_walsh) * q_im_tab[tone];
          er = yr - pr;
          ei = yi - pi;
          // (er + j ei) (qr - j qi)
          rr = er * q_re_tab[tone] + ei * q_im_tab[tone];
          ri = ei * q_re_tab[tone] - er * q_im_tab[tone];
          if (clamp(rr, level) != rr || clamp(ri, level) != ri) n_clipped++;
          rr                = clamp(rr, level);
          ri                = clamp(ri, level);
          word[32*k+:16]    = 16'(rr);
          word[32*k+16+:16] = 16'(ri);
          m_energy[line] += er * er + ei * ei;
          m_power[line] += yr * yr + yi * yi;
        end
      end
      if (!m_overrun) begin
        write_q.push_back('{at: cycle + 1, addr: TAP_ADDR_W'(MAX_TONES * 4 + tone * 4 + group),
                          data: word});
      end
      if (r.last) m_tones++;
    end

    // tones under the collapse threshold, joining lines on sync symbols only
    if (r.has_beat) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        int     line;
        longint yr;
        longint yi;
        bit     counted;
        line = int'(r.group) * NUM_LANES + k;
        if (line < NUM_LINES) begin
          yr      = longint'(r.y[k].re);
          yi      = longint'(r.y[k].im);
          counted = lc_effective[line] || (r.sync && lc_joining[line]);
          if (counted && yr * yr + yi * yi < longint'(cfg.collapse_thresh)) begin
            m_below[line]++;
            if (!m_pulsed[line] && 4 * m_below[line] >= m_sym_tones) begin
              m_pulsed[line] = 1;
              n_collapses++;
              if (!pulse_exp.exists(cycle + COLLAPSE_LAT)) pulse_exp[cycle+COLLAPSE_LAT] = '0;
              pulse_exp[cycle+COLLAPSE_LAT][line] = 1'b1;
            end
          end
        end
      end
    end

    if (r.aborted) n_aborts++;

    if (r.sym_end) begin
      release_q.push_back(cycle + RELEASE_LAT);
      m_last_end = cycle;
      for (int line = 0; line < NUM_LINES; line++) begin
        m_collapse_last[line] = m_below[line];
      end
      if (m_sync) begin
        sync_summary_t s;
        s            = '0;
        s.malformed  = r.malformed;
        s.overrun    = m_overrun;
        s.effective  = lc_effective;
        s.joining    = lc_joining;
        s.walsh      = 4'(m_walsh);
        s.tone_count = TONE_CNT_W'(m_tones);
        for (int line = 0; line < NUM_LINES; line++) begin
          s.energy[line*ENERGY_W+:ENERGY_W] = ENERGY_W'(m_energy[line]);
          s.power[line*ENERGY_W+:ENERGY_W]  = ENERGY_W'(m_power[line]);
        end
        summary_q.push_back('{end_cycle: cycle, summary: s});
        model_summary(s, lc_batch);
      end
      m_in_symbol = 0;
    end else begin
      m_in_symbol = 1;
    end
  endfunction

  // ==========================================================================
  // Checks, once a cycle on the values of that cycle
  // ==========================================================================
  function automatic void fail(input string what);
    errors++;
    $display("[%0d] ERROR %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic void check_stats();
    n_stat_checks++;
    for (int line = 0; line < MAX_LINES; line++) begin
      line_stats_t seen;
      line_stats_t want;
      seen = mon_reg_stats[line];
      want = '0;
      if (line < NUM_LINES) begin
        want.energy_last    = STAT_W'(m_energy_last[line]);
        want.energy_avg     = STAT_W'(m_average[line]);
        want.gated_count    = STAT_W'(m_gated_count[line]);
        want.accepted_count = STAT_W'(m_accepted_count[line]);
        want.collapse_count = STAT_W'(m_collapse_last[line]);
        want.power_est      = STAT_W'(m_estimate[line]);
      end
      if (seen !== want) begin
        fail($sformatf("line %0d statistics %h, expected %h", line, seen, want));
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "cycle watchdog");

    if (!rst_n) begin
      if (ef_store_wr_en !== 1'b0 || ef_mon_valid !== 1'b0 || mon_upd_valid !== 1'b0 ||
          ef_reg_overrun !== 1'b0 || mon_lc_counts_final !== 1'b1 || mon_lc_collapse !== '0 ||
          mon_lc_verdict_wait !== 1'b0) begin
        fail("outputs not at reset values during reset");
      end
      model_reset();
    end else begin
      // error buffer writes
      if (write_q.size() > 0 && write_q[0].at < cycle) begin
        fail($sformatf("missing error write for address %h", write_q[0].addr));
        void'(write_q.pop_front());
      end
      if (ef_store_wr_en === 1'b1) begin
        if (write_q.size() == 0 || write_q[0].at != cycle) begin
          fail($sformatf("unexpected error write to %h", ef_store_wr_addr));
        end else begin
          write_t w;
          w = write_q.pop_front();
          if (ef_store_wr_addr !== w.addr || ef_store_wr_data !== w.data) begin
            fail($sformatf("error write %h:%h", ef_store_wr_addr, ef_store_wr_data));
            fail($sformatf("  expected    %h:%h", w.addr, w.data));
          end
          n_writes++;
        end
      end else if (ef_store_wr_en !== 1'b0) begin
        fail("error write enable unknown");
      end

      // overrun events
      if (overrun_q.size() > 0 && overrun_q[0] < cycle) begin
        fail("missing overrun event");
        void'(overrun_q.pop_front());
      end
      if (ef_reg_overrun === 1'b1) begin
        if (overrun_q.size() == 0 || overrun_q[0] != cycle) begin
          fail("unexpected overrun event");
        end else begin
          void'(overrun_q.pop_front());
          n_overruns++;
        end
      end

      // summaries
      if (summary_q.size() > 0 && cycle - summary_q[0].end_cycle > SUMMARY_LIMIT) begin
        fail("summary missing");
        void'(summary_q.pop_front());
      end
      if (ef_mon_valid === 1'b1) begin
        if (summary_q.size() == 0) begin
          fail("unexpected summary");
        end else begin
          summary_exp_t s;
          s = summary_q.pop_front();
          if (ef_mon_summary !== s.summary) begin
            fail($sformatf("summary %h, expected %h", ef_mon_summary, s.summary));
          end
          n_summaries++;
        end
      end

      // verdicts
      if (verdict_q.size() > 0 && cycle - verdict_q[0].end_cycle > VERDICT_LIMIT) begin
        fail("verdict missing");
        void'(verdict_q.pop_front());
      end
      if (mon_upd_valid === 1'b1) begin
        if (verdict_q.size() == 0) begin
          fail("unexpected verdict");
        end else begin
          verdict_exp_t v;
          v = verdict_q.pop_front();
          if (mon_upd_verdict !== v.verdict) begin
            fail($sformatf("verdict %h, expected %h", mon_upd_verdict, v.verdict));
          end
          n_verdicts++;
        end
      end

      // symbol-end release, registered after the start and end records
      if (mon_lc_counts_final !== (m_pending == 0)) begin
        fail($sformatf("counts_final %b with %0d symbols open", mon_lc_counts_final, m_pending));
      end
      // collapse pulses, each in its cycle and all before the release
      begin
        line_set_t want_pulse;
        want_pulse = pulse_exp.exists(cycle) ? pulse_exp[cycle] : '0;
        if (mon_lc_collapse !== want_pulse) begin
          fail($sformatf("collapse %h, expected %h", mon_lc_collapse, want_pulse));
        end
        pulse_exp.delete(cycle);
        if (mon_lc_counts_final === 1'b1 && pulse_exp.num() != 0) begin
          fail("counts final with a collapse still to come");
        end
        dir_pulses |= mon_lc_collapse;
      end

      // statistics once the pipelines are quiet
      if (cycle - m_last_end == QUIET_CYCLES) check_stats();

      // inputs of this cycle
      while (release_q.size() > 0 && release_q[0] <= cycle) begin
        void'(release_q.pop_front());
        m_pending--;
      end
      if (sym_start) begin
        m_pending++;
        m_sym_tones = int'(sym_tone_count);
      end
      if (res_valid) model_record(res);
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  logic [SYMBOL_W-1:0] symbol_index;
  int                  symbols_to_reset;
  bit                  hold_edge;

  // Inputs change at the falling edge. With hold_edge set, the next record
  // goes into the cycle already open, beside its symbol start.
  task automatic idle(input int n);
    repeat (n) begin
      @(negedge clk);
      hold_edge = 1'b0;
      res_valid = 1'b0;
      res       = '0;
      sym_start = 1'b0;
      if (chance(30)) pass_active = chance(50);
    end
  endtask

  function automatic logic signed [15:0] sample_value(input pattern_e pattern, input longint pilot);
    longint v;
    case (pattern)
      PAT_FULL: v = chance(50) ? -32768 : 32767;
      PAT_ZERO: v = 0;
      PAT_NEAR: v = pilot + between(-300, 300);
      default:  v = between(-32768, 32767);
    endcase
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return 16'(v);
  endfunction

  function automatic logic [14:0] pick_clip();
    int pick;
    pick = below(6);
    case (pick)
      0:       return 15'd0;
      1:       return 15'(between(1, 64));
      2:       return 15'h0400;
      3:       return 15'h3FFF;
      4:       return 15'h7FFF;
      default: return 15'(between(0, 32767));
    endcase
  endfunction

  function automatic logic [31:0] pick_thresh();
    int pick;
    pick = below(6);
    case (pick)
      0:       return 32'd0;
      1:       return 32'd1;
      2:       return 32'hFFFF_FFFF;
      3:       return 32'(between(0, 32'h7FFF_FFFF));
      default: return 32'h0001_0000;
    endcase
  endfunction

  function automatic void new_config();
    cfg.sync_log2       = 4'(between(4, 12));
    cfg.pilot_shift     = 4'(between(0, 14));
    cfg.pilot_seed      = chance(20) ? 23'h7F_FFFF : 23'(between(1, 23'h7F_FFFF));
    cfg.clip_track      = pick_clip();
    cfg.clip_join       = pick_clip();
    cfg.collapse_thresh = pick_thresh();
  endfunction

  // The gate settings are read when a verdict is formed, so they change
  // only while no sync symbol is on its way to a verdict
  function automatic void new_gate_config();
    cfg.gate_margin  = chance(50) ? 8'd16 : 8'(between(0, 255));
    cfg.gate_persist = chance(50) ? 4'd4 : 4'(between(1, 15));
  endfunction

  function automatic line_set_t random_set();
    line_set_t set;
    set = line_set_t'(next_random());
    if (chance(20)) set = '1;
    if (chance(10)) set = '0;
    return set;
  endfunction

  task automatic send(input result_t r);
    if (!hold_edge) begin
      @(negedge clk);
      sym_start = 1'b0;
    end
    hold_edge = 1'b0;
    res_valid = 1'b1;
    res       = r;
  endtask

  task automatic run_symbol(input bit first_after_reset);
    sym_kind_e kind;
    pattern_e  pattern;
    bit        is_sync;
    int        tones;
    int        stop_tone;
    int        start_gap;
    longint    amp;
    result_t   r;
    int        pick;
    int        walsh;

    // symbol index and sync flag
    if (chance(65)) begin
      symbol_index = SYMBOL_W'(below(1 << (SYMBOL_W - cfg.sync_log2)) << cfg.sync_log2);
    end else begin
      symbol_index = SYMBOL_W'(next_random());
    end
    is_sync = (symbol_index & ((SYMBOL_W'(1) << cfg.sync_log2) - 1'b1)) == '0;
    walsh   = int'((symbol_index >> cfg.sync_log2) & 16'hF);

    pick    = below(20);
    case (pick)
      0, 1:    kind = SYM_JOINED_END;
      2, 3:    kind = SYM_ABORT;
      4:       kind = SYM_TRUNCATED;
      5:       kind = SYM_EMPTY;
      default: kind = SYM_NORMAL;
    endcase
    pick = below(8);
    case (pick)
      0:       pattern = PAT_FULL;
      1:       pattern = PAT_ZERO;
      2, 3:    pattern = PAT_NEAR;
      default: pattern = PAT_RANDOM;
    endcase
    tones = chance(4) ? between(1024, MAX_TONES) : between(1, 24);
    if (tones > MAX_TONES) tones = MAX_TONES;
    if (symbols_to_reset == 0) begin
      kind  = SYM_NORMAL;
      tones = between(2, 24);
    end
    stop_tone = between(0, tones - 1);
    if (kind != SYM_NORMAL && kind != SYM_JOINED_END) n_malformed++;

    // symbol start at the line controller's release
    if (!first_after_reset) begin
      @(negedge clk);
      res_valid = 1'b0;
      res       = '0;
      sym_start = 1'b0;
      while (!mon_lc_counts_final) begin
        @(negedge clk);
        if (chance(30)) pass_active = chance(50);
      end
      if (chance(10)) begin
        idle(QUIET_CYCLES);
        new_gate_config();
      end
    end
    if (chance(50)) new_config();
    if (chance(40)) begin
      lc_effective = random_set();
      lc_joining   = random_set() & ~lc_effective;
    end else if (chance(10)) begin
      lc_joining = random_set() & ~lc_effective;
    end
    lc_batch       = chance(30);
    pass_active    = is_sync && chance(25);
    pass_seen      = is_sync && chance(15);
    sym_start      = 1'b1;
    sym_tone_count = TONE_CNT_W'(tones);
    res_valid      = 1'b0;
    res            = '0;
    start_gap      = chance(50) ? 0 : between(1, 10);
    hold_edge      = (start_gap == 0);
    if (start_gap > 0) begin
      idle(start_gap);
    end

    amp      = longint'(1) << cfg.pilot_shift;
    r        = '0;
    r.sync   = is_sync;
    r.symbol = symbol_index;

    // tones, each as NUM_BEATS consecutive beats
    for (int t = 0; t < tones; t++) begin
      if ((kind == SYM_ABORT || kind == SYM_TRUNCATED || kind == SYM_EMPTY) &&
          (t >= stop_tone || kind == SYM_EMPTY)) begin
        break;
      end
      if (q_tab_seed != cfg.pilot_seed) build_pilots(cfg.pilot_seed);
      for (int b = 0; b < NUM_BEATS; b++) begin
        r.has_beat  = 1'b1;
        r.aborted   = 1'b0;
        r.sym_end   = 1'b0;
        r.malformed = 1'b0;
        r.tone      = TONE_W'(t);
        r.group     = GROUP_W'(b);
        r.last      = (b == NUM_BEATS - 1);
        for (int k = 0; k < NUM_LANES; k++) begin
          int     line;
          longint pilot_re;
          longint pilot_im;
          line     = b * NUM_LANES + k;
          pilot_re = amp * walsh_sign(line, walsh) * q_re_tab[t];
          pilot_im = amp * walsh_sign(line, walsh) * q_im_tab[t];
          if (line < NUM_LINES) begin
            r.y[k].re = sample_value(pattern, pilot_re);
            r.y[k].im = sample_value(pattern, pilot_im);
          end else begin
            r.y[k] = '0;
          end
        end
        if (kind == SYM_JOINED_END && t == tones - 1 && b == NUM_BEATS - 1) begin
          r.sym_end = 1'b1;
        end
        send(r);
        if (chance(20)) pass_active = chance(50);
        if (symbols_to_reset == 0 && t == tones / 2 && b == 0) begin
          return;
        end
      end
      if (chance(25)) idle(between(1, 3));
    end

    // aborted tone, then the end record
    r.has_beat = 1'b0;
    r.last     = 1'b0;
    r.y        = '0;
    if (kind == SYM_ABORT) begin
      r.aborted = 1'b1;
      r.sym_end = 1'b0;
      r.tone    = TONE_W'(stop_tone);
      r.group   = '0;
      send(r);
      if (chance(50)) idle(between(1, 3));
    end
    if (kind != SYM_JOINED_END) begin
      r.aborted   = 1'b0;
      r.sym_end   = 1'b1;
      r.malformed = (kind != SYM_NORMAL);
      r.tone      = '0;
      r.group     = '0;
      send(r);
    end
  endtask

  task automatic apply_reset(input int n);
    @(negedge clk);
    rst_n     = 1'b0;
    res_valid = 1'b0;
    res       = '0;
    sym_start = 1'b0;
    repeat (n) @(negedge clk);
  endtask

  `include "tb_ef_directed.svh"

  initial begin
    int seed;
    int symbols;
    bit after_reset;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("symbols=%d", symbols)) symbols = 400;
    rng = 64'h9E37_79B9_7F4A_7C15 ^ longint'(unsigned'(seed));
    void'(next_random());

    errors              = 0;
    cycle               = 0;
    m_last_end          = -1000;
    symbols_to_reset    = between(symbols / 4, symbols / 2);
    cfg                 = '0;
    cfg.pilot_seed      = 23'h7F_FFFF;
    cfg.pilot_shift     = 4'd12;
    cfg.sync_log2       = 4'd8;
    cfg.clip_track      = 15'h0400;
    cfg.clip_join       = 15'h3FFF;
    cfg.tone_count      = TONE_CNT_W'(MAX_TONES);
    cfg.gate_margin     = 8'd16;
    cfg.gate_persist    = 4'd4;
    cfg.collapse_thresh = 32'h0001_0000;
    dir_check           = DIR_NONE;
    q_tab_seed          = '0;
    build_pilots(cfg.pilot_seed);
    lc_effective   = '0;
    lc_joining     = '0;
    lc_batch       = 1'b0;
    pass_active    = 1'b0;
    pass_seen      = 1'b0;
    res_valid      = 1'b0;
    res            = '0;
    sym_start      = 1'b0;
    sym_tone_count = '0;
    model_reset();

    // reset falls after time zero and before the first clock edge, so the
    // flops see its edge whatever their start state
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    apply_reset(5);
    rst_n       = 1'b1;
    after_reset = 1'b1;

    for (int s = 0; s < symbols; s++) begin
      run_symbol(after_reset);
      after_reset = 1'b0;
      if (symbols_to_reset == 0) begin
        // reset in mid-symbol, then a record in the first cycle after it
        apply_reset(between(1, 4));
        n_resets++;
        rst_n       = 1'b1;
        after_reset = 1'b1;
      end
      symbols_to_reset--;
    end

    // directed cases of the impulse gate and collapse detection
    directed_gate();
    directed_collapse();

    idle(40);
    if (write_q.size() != 0 || summary_q.size() != 0 || verdict_q.size() != 0 ||
        overrun_q.size() != 0) begin
      fail("expected outputs left over at the end");
    end
    check_stats();

    $display("tb_ef: lines %0d seed %0d symbols %0d cycles %0d", NUM_LINES, seed, symbols, cycle);
    $display("tb_ef: writes %0d (clipped samples %0d) summaries %0d verdicts %0d overruns %0d",
             n_writes, n_clipped, n_summaries, n_verdicts, n_overruns);
    $display("tb_ef: malformed %0d aborted tones %0d resets %0d statistics checks %0d",
             n_malformed, n_aborts, n_resets, n_stat_checks);
    $display("tb_ef: restarts %0d seeded %0d gated %0d rebaselined %0d collapses %0d", n_restarts,
             n_seeded, n_gated, n_rebaselines, n_collapses);
    directed_report();
    if (errors != 0 || n_writes == 0 || n_summaries == 0 || n_verdicts == 0 || n_overruns == 0 ||
        n_restarts == 0 || n_seeded == 0 || n_gated == 0 || n_rebaselines == 0 ||
        n_collapses == 0) begin
      $fatal(1, "tb_ef: FAIL with %0d errors", errors);
    end
    $display("tb_ef: PASS");
    $finish;
  end

endmodule
