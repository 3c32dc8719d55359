// ============================================================================
// tb_ef_directed.svh : impulse gate and collapse cases of tb_ef
// ============================================================================

// verilog_format: off
  localparam int DIR_FLOOR      = 64;
  localparam int DIR_IMPULSE_AMP = 640;
  localparam int DIR_GATE_TONES = 32;
  localparam int DIR_RISE_SYNCS = 8;
  localparam int DIR_NEVER      = 1 << 30;
  localparam int DIR_FALL_START = 256;
  localparam int DIR_FALL_NUM   = 15;
  localparam int DIR_FALL_DEN   = 16;
  localparam int DIR_FALL_AT    = 14;
  localparam int DIR_FALL_X     = 6;
  localparam int DIR_LATE_SYNCS = 40;
  // verilog_format: on

int n_dir_impulse_rows;
int n_dir_impulse_gated;
int n_dir_floor_rows;
int n_dir_floor_accepted;
int n_dir_seed_checks;
int n_dir_wide_rows;
int n_dir_rise_checks;
int n_dir_cases;
int n_dir_fall_rows;
int n_dir_late_gated;
int n_dir_linear_lines;

// Superseded linear-average gate, run beside the model in the falling floor
// case. The second copy never sees the impulse symbol, so it shows what the
// one accepted impulse did to the linear average.
typedef struct {
  longint average;
  longint seed_low;
  int     seeds;
  int     run;
  bit     seeded;
  int     fall_accepted;
  int     late_accepted;
} dir_linear_t;

dir_linear_t dir_linear[MAX_LINES];
dir_linear_t dir_without[MAX_LINES];
bit dir_late;

// ==========================================================================
// Intent checks on the model's gate decisions
// ==========================================================================
// These check what each case is built to show, so the model cannot agree
// with the design on a decision that the case rules out.
function automatic void directed_row(input int line, input longint energy, input bit seeded,
                                     input bit over);
  if (!seeded) return;
  case (dir_check)
    DIR_IMPULSE: begin
      if (dir_impulse[line]) begin
        n_dir_impulse_rows++;
        if (over) n_dir_impulse_gated++;
        else fail($sformatf("impulse row of line %0d (energy %0d) not gated", line, energy));
      end else begin
        n_dir_floor_rows++;
        if (!over) n_dir_floor_accepted++;
        else fail($sformatf("floor row of line %0d (energy %0d) gated", line, energy));
      end
    end
    DIR_RISE: begin
      if (over) dir_rise_gated[line]++;
      else dir_rise_accepted[line]++;
    end
    DIR_WIDE_MARGIN: begin
      if (dir_impulse[line]) begin
        n_dir_wide_rows++;
        if (over) fail($sformatf("impulse row of line %0d gated under a 30 dB margin", line));
      end
    end
    DIR_FALL: begin
      n_dir_fall_rows++;
      if (dir_impulse[line] && dir_late) begin
        if (over) n_dir_late_gated++;
        else fail($sformatf("late impulse of line %0d (energy %0d) not gated", line, energy));
      end else if (!dir_impulse[line] && over) begin
        fail($sformatf("floor row of line %0d (energy %0d) gated while falling", line, energy));
      end
    end
    default: begin
    end
  endcase
endfunction

// An average seeded from an impulse would sit near 100 times the floor
function automatic void directed_seeded(input int line, input longint average);
  if (dir_check == DIR_NONE) return;
  n_dir_seed_checks++;
  if (average > 2 * dir_floor_energy || average == 0) begin
    fail($sformatf("line %0d seeded with %0d, floor about %0d", line, average, dir_floor_energy));
  end
endfunction

// One qualifying row of the linear gate, returning whether it was accepted
function automatic bit linear_gate(inout dir_linear_t state, input longint energy);
  bit over;
  if (!state.seeded) begin
    if (state.seeds == 0 || energy < state.seed_low) state.seed_low = energy;
    state.seeds++;
    if (state.seeds == 3) begin
      state.average = state.seed_low;
      state.seeded  = 1;
    end
    return 0;
  end
  over = log_quarter(energy) > log_quarter(state.average) + int'(cfg.gate_margin);
  if (over) begin
    state.run++;
    if (state.run >= int'(cfg.gate_persist)) begin
      state.average = energy;
      state.run     = 0;
    end
  end else begin
    state.average = state.average + floor_div8(energy - state.average);
    state.run     = 0;
  end
  return !over;
endfunction

function automatic void directed_shadow(input int line, input longint energy);
  bit accepted;
  if (dir_check != DIR_FALL) return;
  accepted = linear_gate(dir_linear[line], energy);
  if (dir_impulse[line] && accepted) begin
    if (dir_late) dir_linear[line].late_accepted++;
    else dir_linear[line].fall_accepted++;
  end
  if (dir_impulse[line] && !dir_late) return;
  accepted = linear_gate(dir_without[line], energy);
  if (dir_impulse[line] && accepted) dir_without[line].late_accepted++;
endfunction

// ==========================================================================
// Directed symbols
// ==========================================================================
function automatic line_set_t built_lines();
  return line_set_t'((1 << NUM_LINES) - 1);
endfunction

function automatic void dir_lines_floor();
  for (int line = 0; line < MAX_LINES; line++) begin
    dir_amplitude[line]   = DIR_FLOOR;
    dir_silent_from[line] = DIR_NEVER;
    dir_silent_re[line]   = 0;
    dir_silent_im[line]   = 0;
    dir_impulse[line]     = 0;
  end
endfunction

function automatic logic signed [15:0] saturate16(input longint value);
  if (value > 32767) return 16'sh7FFF;
  if (value < -32768) return 16'sh8000;
  return 16'(value);
endfunction

// One symbol from the per-line settings. The task returns once the
// monitor has released the symbol, so every pulse of it has been seen.
task automatic dir_symbol(input bit is_sync, input int tones, input bit malformed,
                          input bit overrun, input bit joined_end);
  result_t r;
  longint  amp;
  int      walsh;
  int      period;

  @(negedge clk);
  res_valid = 1'b0;
  res       = '0;
  sym_start = 1'b0;
  while (!mon_lc_counts_final) @(negedge clk);

  period       = 1 << cfg.sync_log2;
  symbol_index = SYMBOL_W'(below(1 << (SYMBOL_W - cfg.sync_log2)) << cfg.sync_log2);
  if (!is_sync) symbol_index = symbol_index + SYMBOL_W'(between(1, period - 1));
  walsh = int'((symbol_index >> cfg.sync_log2) & 16'hF);
  if (q_tab_seed != cfg.pilot_seed) build_pilots(cfg.pilot_seed);

  lc_effective   = dir_effective;
  lc_joining     = dir_joining;
  lc_batch       = 1'b0;
  pass_active    = overrun && chance(50);
  pass_seen      = overrun && !pass_active;
  sym_start      = 1'b1;
  sym_tone_count = TONE_CNT_W'(tones);
  dir_pulses     = '0;
  hold_edge      = chance(50);

  amp            = longint'(1) << cfg.pilot_shift;
  r              = '0;
  r.sync         = is_sync;
  r.symbol       = symbol_index;
  for (int t = 0; t < tones; t++) begin
    for (int b = 0; b < NUM_BEATS; b++) begin
      r.has_beat  = 1'b1;
      r.aborted   = 1'b0;
      r.malformed = 1'b0;
      r.tone      = TONE_W'(t);
      r.group     = GROUP_W'(b);
      r.last      = (b == NUM_BEATS - 1);
      r.sym_end   = joined_end && !malformed && t == tones - 1 && b == NUM_BEATS - 1;
      for (int k = 0; k < NUM_LANES; k++) begin
        int     line;
        longint pilot_re;
        longint pilot_im;
        line = b * NUM_LANES + k;
        if (line >= NUM_LINES) begin
          r.y[k] = '0;
        end else if (t >= dir_silent_from[line]) begin
          r.y[k].re = saturate16(dir_silent_re[line]);
          r.y[k].im = saturate16(dir_silent_im[line]);
        end else begin
          pilot_re  = amp * walsh_sign(line, walsh) * q_re_tab[t];
          pilot_im  = amp * walsh_sign(line, walsh) * q_im_tab[t];
          r.y[k].re = saturate16(pilot_re + between(-dir_amplitude[line], dir_amplitude[line]));
          r.y[k].im = saturate16(pilot_im + between(-dir_amplitude[line], dir_amplitude[line]));
        end
      end
      send(r);
    end
  end

  if (!joined_end || malformed) begin
    r           = '0;
    r.sync      = is_sync;
    r.symbol    = symbol_index;
    r.sym_end   = 1'b1;
    r.malformed = malformed;
    send(r);
  end

  @(negedge clk);
  res_valid = 1'b0;
  res       = '0;
  sym_start = 1'b0;
  while (!mon_lc_counts_final) @(negedge clk);

  // the verdict is formed after the release, and a case may change the
  // gate settings next
  repeat (QUIET_CYCLES) @(negedge clk);
endtask

// A sync symbol of the gate cases, sometimes after a data symbol
task automatic dir_sync(input bit malformed, input bit overrun);
  int tones;
  tones = (DIR_GATE_TONES < MAX_TONES) ? DIR_GATE_TONES : MAX_TONES;
  if (chance(30)) begin
    dir_check_e saved;
    saved     = dir_check;
    dir_check = DIR_NONE;
    dir_symbol(1'b0, tones, 1'b0, 1'b0, 1'b0);
    dir_check = saved;
  end
  for (int line = 0; line < MAX_LINES; line++) begin
    dir_amplitude[line] = dir_impulse[line] ? DIR_IMPULSE_AMP : DIR_FLOOR;
  end
  dir_symbol(1'b1, tones, malformed, overrun, chance(50));
  for (int line = 0; line < MAX_LINES; line++) begin
    dir_amplitude[line] = DIR_FLOOR;
  end
endtask

// Impulses on a share of the lines, never twice running on one line, so
// the persistence rule does not take an impulse as a new floor
function automatic void dir_draw_impulses(input int percent);
  for (int line = 0; line < MAX_LINES; line++) begin
    dir_impulse[line] = !dir_impulse[line] && chance(percent);
  end
endfunction

function automatic void dir_clear_impulses();
  for (int line = 0; line < MAX_LINES; line++) begin
    dir_impulse[line] = 0;
  end
endfunction

// Moves one line between the effective and joining sets, or changes the
// joining set alone, which restarts every average at the next well-formed
// sync symbol
function automatic void dir_change_sets(input bit joining_only);
  int line;
  line = below(NUM_LINES);
  if (joining_only) begin
    for (int n = 0; n < NUM_LINES && dir_effective[line]; n++) begin
      line = (line + 1) % NUM_LINES;
    end
    if (dir_effective[line]) dir_effective[line] = 1'b0;
    else dir_joining[line] = !dir_joining[line];
  end else if (dir_effective[line]) begin
    dir_effective[line] = 1'b0;
    dir_joining[line]   = 1'b1;
  end else begin
    dir_effective[line] = 1'b1;
    dir_joining[line]   = 1'b0;
  end
endfunction

task automatic dir_rise(input int persist);
  // a floor symbol first ends any run of gated rows
  dir_check = DIR_NONE;
  dir_clear_impulses();
  dir_sync(1'b0, 1'b0);

  dir_check = DIR_RISE;
  for (int line = 0; line < MAX_LINES; line++) begin
    dir_rise_gated[line]    = 0;
    dir_rise_accepted[line] = 0;
    dir_impulse[line]       = 1;
  end
  for (int n = 0; n < DIR_RISE_SYNCS; n++) begin
    dir_sync(1'b0, 1'b0);
  end
  dir_clear_impulses();
  for (int line = 0; line < NUM_LINES; line++) begin
    if (dir_effective[line] || dir_joining[line]) begin
      n_dir_rise_checks++;
      if (dir_rise_gated[line] != persist ||
            dir_rise_accepted[line] != DIR_RISE_SYNCS - persist) begin
        fail($sformatf(
             "rise on line %0d: %0d gated, %0d accepted, persistence %0d",
             line,
             dir_rise_gated[line],
             dir_rise_accepted[line],
             persist
             ));
      end
    end
  end
endtask

// Restart, then three seeding symbols, the first with impulses on some lines
task automatic dir_restart(input int impulse_percent, input bit joining_only);
  dir_change_sets(joining_only);
  if ((dir_effective | dir_joining) == '0) dir_effective[0] = 1'b1;
  dir_check = DIR_SEED;
  dir_clear_impulses();
  dir_draw_impulses(impulse_percent);
  dir_sync(1'b0, 1'b0);
  dir_clear_impulses();
  dir_sync(1'b0, 1'b0);
  dir_sync(1'b0, 1'b0);
endtask

// A sync symbol with every line at one of two noise amplitudes
task automatic dir_level_sync(input int floor_amplitude, input int impulse_amplitude);
  int tones;
  tones = (DIR_GATE_TONES < MAX_TONES) ? DIR_GATE_TONES : MAX_TONES;
  for (int line = 0; line < MAX_LINES; line++) begin
    dir_amplitude[line] = dir_impulse[line] ? impulse_amplitude : floor_amplitude;
  end
  dir_symbol(1'b1, tones, 1'b0, 1'b0, chance(50));
  for (int line = 0; line < MAX_LINES; line++) begin
    dir_amplitude[line] = DIR_FLOOR;
  end
endtask

// The floor falls by about 0.56 dB a sync symbol from 12 dB above its end
// value, and one impulse 15.6 dB above it comes in mid-fall. The linear
// average accepts it and is then carried up by the 20 dB impulses that
// follow, which the log average keeps gating.
task automatic dir_falling_floor();
  int     tones;
  int     amplitude;
  int     step;
  longint saved_floor;

  tones       = (DIR_GATE_TONES < MAX_TONES) ? DIR_GATE_TONES : MAX_TONES;
  saved_floor = dir_floor_energy;
  dir_check   = DIR_NONE;
  dir_clear_impulses();
  dir_change_sets(1'b0);
  if ((dir_effective | dir_joining) == '0) dir_effective[0] = 1'b1;
  for (int line = 0; line < MAX_LINES; line++) begin
    dir_linear[line]  = '{default: 0};
    dir_without[line] = '{default: 0};
  end

  // seeding at the high floor
  dir_floor_energy = longint'(tones) * 2 * DIR_FALL_START * (DIR_FALL_START + 1) / 3;
  dir_check        = DIR_FALL;
  dir_late         = 1'b0;
  for (int n = 0; n < 3; n++) begin
    dir_level_sync(DIR_FALL_START, DIR_FALL_START);
  end

  // falling floor with one impulse
  amplitude = DIR_FALL_START;
  step      = 0;
  while (amplitude > DIR_FLOOR) begin
    amplitude = amplitude * DIR_FALL_NUM / DIR_FALL_DEN;
    if (amplitude < DIR_FLOOR) amplitude = DIR_FLOOR;
    step++;
    for (int line = 0; line < MAX_LINES; line++) begin
      dir_impulse[line] = step == DIR_FALL_AT;
    end
    dir_level_sync(amplitude, amplitude * DIR_FALL_X);
  end

  // 20 dB impulses on one sync symbol in ten at the final floor. Impulses on
  // every other symbol would be a rise alternating with the Walsh index,
  // which the gate is meant to follow.
  dir_late = 1'b1;
  for (int n = 0; n < DIR_LATE_SYNCS; n++) begin
    for (int line = 0; line < MAX_LINES; line++) begin
      dir_impulse[line] = n % 10 == 1;
    end
    dir_level_sync(DIR_FLOOR, DIR_IMPULSE_AMP);
  end
  dir_clear_impulses();
  dir_late  = 1'b0;
  dir_check = DIR_NONE;

  // the case must build the hazard for the linear average
  for (int line = 0; line < NUM_LINES; line++) begin
    if (dir_effective[line] || dir_joining[line]) begin
      if (dir_linear[line].fall_accepted != 1) begin
        fail($sformatf("falling floor: linear gate refused line %0d mid-fall impulse", line));
      end
      if (dir_without[line].late_accepted != 0) begin
        fail($sformatf("falling floor: line %0d passes without the mid-fall impulse", line));
      end
      if (dir_linear[line].late_accepted > 0) n_dir_linear_lines++;
    end
  end
  if (n_dir_linear_lines == 0) begin
    fail("falling floor: the linear average gated every late impulse on every line");
  end
  dir_floor_energy = saved_floor;
endtask

// ==========================================================================
// Impulse gate cases
// ==========================================================================
task automatic directed_gate();
  int tones;

  // from reset, so no average of the random symbols is left
  apply_reset(2);
  n_resets++;
  rst_n               = 1'b1;
  cfg.sync_log2       = 4'd4;
  cfg.pilot_shift     = 4'd12;
  cfg.gate_margin     = 8'd16;
  cfg.gate_persist    = 4'd4;
  cfg.collapse_thresh = 32'h0001_0000;
  tones               = (DIR_GATE_TONES < MAX_TONES) ? DIR_GATE_TONES : MAX_TONES;
  dir_floor_energy    = longint'(tones) * 2 * DIR_FLOOR * (DIR_FLOOR + 1) / 3;
  dir_lines_floor();
  dir_effective    = line_set_t'(next_random()) & built_lines();
  dir_effective[0] = 1'b1;
  dir_joining      = line_set_t'(next_random()) & built_lines() & ~dir_effective;

  // an impulse on the first symbol after a restart, on every line
  dir_restart(100, 1'b0);

  // isolated impulses 20 dB above the floor
  dir_check = DIR_IMPULSE;
  for (int n = 0; n < 30; n++) begin
    dir_draw_impulses(10);
    dir_sync(1'b0, 1'b0);
  end
  dir_clear_impulses();

  // a lasting rise is taken as the new floor on the fourth sync symbol
  dir_rise(4);

  // set change, then impulses among overrun and malformed sync symbols
  dir_restart(50, 1'b1);
  dir_check = DIR_IMPULSE;
  for (int n = 0; n < 30; n++) begin
    dir_draw_impulses(10);
    dir_sync(chance(10), chance(10));
  end
  dir_clear_impulses();

  // a 30 dB margin lets 20 dB impulses through, and the first sync symbol
  // hits every line so that the case always has impulse rows
  cfg.gate_margin = 8'd40;
  dir_check       = DIR_WIDE_MARGIN;
  for (int n = 0; n < 15; n++) begin
    dir_draw_impulses((n == 0) ? 100 : 20);
    dir_sync(1'b0, 1'b0);
  end
  dir_clear_impulses();

  // persistence 1 takes a rise at once
  cfg.gate_margin  = 8'd16;
  cfg.gate_persist = 4'd1;
  dir_restart(0, 1'b0);
  dir_rise(1);

  cfg.gate_persist = 4'd4;
  dir_check        = DIR_NONE;

  // an impulse taken in while the floor falls
  dir_falling_floor();
endtask

// ==========================================================================
// Collapse cases
// ==========================================================================
task automatic dir_case(input string name, input bit is_sync, input int tones, input bit joined_end,
                        input line_set_t want);
  if (tones > MAX_TONES) return;
  dir_symbol(is_sync, tones, 1'b0, 1'b0, joined_end);
  n_dir_cases++;
  if (dir_pulses !== want) begin
    fail($sformatf("%s: collapse pulses %h, expected %h", name, dir_pulses, want));
  end
endtask

task automatic dir_silence(input int line, input int from, input int re, input int im);
  dir_silent_from[line] = from;
  dir_silent_re[line]   = re;
  dir_silent_im[line]   = im;
endtask

task automatic directed_collapse();
  int        line_a;
  int        line_b;
  int        line_c;
  int        line_d;
  int        big;
  line_set_t set_a;
  line_set_t set_b;
  line_set_t set_c;

  cfg.sync_log2       = 4'd4;
  cfg.pilot_shift     = 4'd12;
  cfg.collapse_thresh = 32'h0001_0000;
  dir_check           = DIR_NONE;
  dir_lines_floor();

  // a and b effective (b in the last group), c joining, d neither
  line_a        = 0;
  line_b        = (NUM_LINES > 2) ? NUM_LINES - 1 : 0;
  line_c        = 1;
  line_d        = (NUM_LINES >= 4) ? 2 : -1;
  set_a         = line_set_t'(1) << line_a;
  set_b         = line_set_t'(1) << line_b;
  set_c         = line_set_t'(1) << line_c;
  dir_effective = built_lines() & ~set_c;
  if (line_d >= 0) dir_effective[line_d] = 1'b0;
  dir_joining = set_c;

  // a line going silent in mid-symbol
  dir_silence(line_a, 8, 0, 0);
  dir_case("silent from tone 8 of 16", 1'b0, 16, 1'b0, set_a);
  dir_symbol(1'b0, 16, 1'b1, 1'b0, 1'b0);
  n_dir_cases++;
  if (dir_pulses !== set_a) fail($sformatf("malformed symbol: pulses %h", dir_pulses));
  dir_lines_floor();

  // a quarter crossed on the last tone, with and without a separate end record
  dir_silence(line_b, 12, 0, 0);
  dir_case("last quarter of 16, end on the last beat", 1'b0, 16, 1'b1, set_b);
  dir_case("last quarter of 16, separate end record", 1'b0, 16, 1'b0, set_b);
  dir_silence(line_b, 13, 0, 0);
  dir_case("three tones of 16", 1'b0, 16, 1'b1, '0);
  dir_silence(line_b, 9, 0, 0);
  dir_case("four tones of 13", 1'b0, 13, 1'b1, set_b);
  dir_silence(line_b, 10, 0, 0);
  dir_case("three tones of 13", 1'b0, 13, 1'b1, '0);
  dir_lines_floor();
  dir_silence(line_a, 0, 0, 0);
  dir_case("one tone", 1'b0, 1, 1'b1, set_a);
  dir_lines_floor();
  big = MAX_TONES;
  dir_silence(line_b, big - big / 4, 0, 0);
  dir_case("last quarter of the largest symbol", 1'b0, big, 1'b1, set_b);
  dir_lines_floor();

  // a joining line is judged on sync symbols only
  dir_silence(line_c, 0, 0, 0);
  dir_case("joining line silent on a data symbol", 1'b0, 16, 1'b0, '0);
  dir_case("joining line silent on a sync symbol", 1'b1, 16, 1'b0, set_c);
  dir_lines_floor();
  if (line_d >= 0) begin
    dir_silence(line_d, 0, 0, 0);
    dir_case("line outside both sets", 1'b1, 16, 1'b0, '0);
    dir_lines_floor();
  end

  // thresholds at the boundary, |y|^2 = 25 with y = 3 + 4j
  dir_silence(line_a, 0, 3, 4);
  cfg.collapse_thresh = 32'd25;
  dir_case("power equal to the threshold", 1'b0, 8, 1'b0, '0);
  cfg.collapse_thresh = 32'd26;
  dir_case("power one below the threshold", 1'b0, 8, 1'b0, set_a);
  dir_silence(line_a, 0, 0, 0);
  cfg.collapse_thresh = 32'd0;
  dir_case("threshold zero", 1'b0, 8, 1'b0, '0);
  dir_lines_floor();
  cfg.collapse_thresh = 32'hFFFF_FFFF;
  dir_case("largest threshold, data symbol", 1'b0, 8, 1'b0, dir_effective);
  dir_case("largest threshold, sync symbol", 1'b1, 8, 1'b0, dir_effective | dir_joining);

  // full scale, |y|^2 = 2^31
  dir_effective = set_a;
  dir_joining   = '0;
  dir_silence(line_a, 0, -32768, -32768);
  cfg.collapse_thresh = 32'h8000_0000;
  dir_case("full scale at the threshold", 1'b0, 8, 1'b0, '0);
  cfg.collapse_thresh = 32'h8000_0001;
  dir_case("full scale below the threshold", 1'b0, 8, 1'b0, set_a);

  cfg.collapse_thresh = 32'h0001_0000;
  dir_lines_floor();
endtask

function automatic void directed_report();
  $display("tb_ef: directed impulse rows %0d gated %0d, floor rows %0d accepted %0d",
           n_dir_impulse_rows, n_dir_impulse_gated, n_dir_floor_rows, n_dir_floor_accepted);
  $display("tb_ef: directed seed checks %0d, wide-margin impulse rows %0d, rise checks %0d",
           n_dir_seed_checks, n_dir_wide_rows, n_dir_rise_checks);
  $display("tb_ef: directed falling floor rows %0d, late impulses gated %0d, linear lines %0d",
           n_dir_fall_rows, n_dir_late_gated, n_dir_linear_lines);
  $display("tb_ef: directed collapse cases %0d", n_dir_cases);
  if (n_dir_impulse_rows == 0 || n_dir_floor_rows == 0 || n_dir_seed_checks == 0 ||
        n_dir_wide_rows == 0 || n_dir_rise_checks == 0 || n_dir_cases == 0 ||
        n_dir_late_gated == 0) begin
    fail("a directed case did not run");
  end
endfunction
