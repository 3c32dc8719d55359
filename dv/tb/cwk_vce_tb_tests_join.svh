// ============================================================================
// cwk_vce_tb_tests_join.svh : join acceptance tests
// ============================================================================

// Channel calls that the model package does not import
import "DPI-C" function void cwk_chan_set_sources(input int line_mask);
import "DPI-C" function void cwk_chan_set_band_fext(
  input int  first_tone,
  input int  tone_count,
  input real fext_db_min,
  input real fext_db_max
);
import "DPI-C" function void cwk_chan_dbl_clear(input int line_mask);
import "DPI-C" cwk_model_join_record = function int join_model_record(input int line);
import "DPI-C" cwk_model_batch_passes = function int join_model_batch_passes();

// ----------------------------------------------------------------------------
// Settings of the acceptance runs
// ----------------------------------------------------------------------------
localparam int JOIN_TONES = 64;
localparam int WALSH_PERIOD = 16;
localparam int JOIN_UPDATES = 64;
localparam int BATCH_PASS_LIMIT = 48;
localparam int JOIN_SYNC_LIMIT = SEEDING_SYNCS + BATCH_PASS_LIMIT + 2;
localparam int BAND_FIRST_TONE = 32;
localparam int BAND_TONES = 32;
localparam real BAND_FEXT_MIN_DB = -50.0;
localparam real BAND_FEXT_MAX_DB = -45.0;
localparam logic [31:0] SCALES_SPLIT = 32'h0000_7744;
localparam logic [31:0] SCALES_FLAT = 32'h0000_4444;
localparam line_set_t JOINERS_BESIDE = line_set_t'(3 << (NUM_LINES - 2));

logic [31:0] join_scales = '0;
int unsigned join_last_symbol;

typedef struct {
  int  join_syncs;
  int  batch_passes;
  int  incomplete_rows;
  int  gated_rows;
  bit  join_done;
  real estimate_mean;
  real estimate_double;
  real service_before;
  real service_floor;
  real service_worst;
  real service_last;
  real share;
  real mean;
  real share_double;
  real mean_double;
} join_result_t;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
function automatic int unsigned join_scale(input int unsigned tone);
  return (tone < 128) ? int'((join_scales >> (4 * (tone / 16))) & 32'h7) : 0;
endfunction

function automatic line_set_t model_joining();
  line_set_t lines;
  lines = '0;
  for (int line = 0; line < NUM_LINES; line++) begin
    if (cwk_model_line_state(line) == int'(LINE_JOINING)) lines[line] = 1'b1;
  end
  return lines;
endfunction

function automatic bit lines_in_state(input logic [31:0] states, input line_set_t lines,
                                      input line_state_e state);
  for (int line = 0; line < NUM_LINES; line++) begin
    if (lines[line] && states[2*line+:2] != state) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic logic [DATA_W-1:0] join_coef_word(
    input int unsigned tone, input int unsigned word_index, input bit ideal);
  logic        [DATA_W-1:0] word;
  int unsigned              row;
  int unsigned              column;
  word = '0;
  for (int k = 0; k < NUM_LANES; k++) begin
    pair_of_slot(word_index, k, row, column);
    if (ideal && row < NUM_LINES && column < NUM_LINES) begin
      word[32*k+:32] =
          32'(cwk_chan_ideal_coef(int'(row), int'(column), int'(tone), int'(join_scale(tone))));
    end
  end
  return word;
endfunction

// Entries of the RAM whose row or column is in lines and that are not zero
function automatic int unsigned uncleared_entries(input line_set_t lines);
  logic        [DATA_W-1:0] word;
  int unsigned              row;
  int unsigned              column;
  int unsigned              count;
  count = 0;
  for (int unsigned t = 0; t < chan_tones; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      word = tb.u_coef_ram.peek(t * COEF_STRIDE + w);
      for (int k = 0; k < NUM_LANES; k++) begin
        pair_of_slot(w, k, row, column);
        if (row < NUM_LINES && column < NUM_LINES && (lines[row] || lines[column]) &&
            word[32*k+:32] !== '0) begin
          count++;
        end
      end
    end
  end
  return count;
endfunction

// ----------------------------------------------------------------------------
// Set-up, sync symbols and measures
// ----------------------------------------------------------------------------
// With lines in service, every pair starts from the ideal coefficients and
// the taps that give unit gain after cancellation, as a converged set of
// lines and the double run do. Otherwise every line is IDLE with zero
// coefficients and taps from the direct paths.
task automatic join_bring_up(input int unsigned channel_seed, input real fext_min,
                             input real fext_max, input logic [31:0] scales, input bit split_band,
                             input line_set_t service);
  /*verilator no_inline_task*/
  logic [DATA_W-1:0] word;
  cwk_model_set_join_built(1);
  chan_tones  = JOIN_TONES;
  join_scales = scales;
  set_sync_log2(4);
  next_symbol = 17;
  set_tone_count(JOIN_TONES);
  acceptance_settings();
  reg_write(REG_TONE_SCALE0, scales);
  if (last_slverr) fail("TONE_SCALE0 write refused with every line IDLE");

  cwk_chan_init(int'(channel_seed), NUM_LINES, JOIN_TONES, fext_min, fext_max, CHAN_NOISE_DB,
                CHAN_AMPLITUDE);
  if (service == '0) cwk_chan_set_direct_taps(1);
  if (split_band) begin
    cwk_chan_set_band_fext(BAND_FIRST_TONE, BAND_TONES, BAND_FEXT_MIN_DB, BAND_FEXT_MAX_DB);
  end
  cwk_chan_set_pilot(int'(pilot_seed), int'(pilot_shift), int'(sync_log2));

  for (int unsigned t = 0; t < JOIN_TONES; t++) begin
    for (int unsigned b = 0; b < NUM_BEATS; b++) begin
      word = chan_tap_word(t, b);
      tb.u_tap_ram.poke(t * 4 + b, word);
      cwk_model_ram_write(MODEL_RAM_TAP, int'(t * 4 + b), word);
    end
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      word = join_coef_word(t, w, service != '0);
      tb.u_coef_ram.poke(t * COEF_STRIDE + w, word);
      cwk_model_ram_write(MODEL_RAM_COEF, int'(t * COEF_STRIDE + w), word);
    end
  end

  set_feq(1'b1);
  if (service != '0) line_cmd(CMD_REJOIN, service);
  cwk_chan_dbl_config_from_model();
  if (service != '0) begin
    cwk_chan_dbl_reset(CHAN_IDEAL);
  end else begin
    chan_load_design();
    cwk_chan_dbl_reset(CHAN_DESIGN);
  end
endtask

// One sync symbol into the design and the double run, with the sets the
// model formed at its boundary
task automatic join_sync();
  /*verilator no_inline_task*/
  int unsigned symbol;
  line_set_t   effective;
  line_set_t   joining;
  symbol = sync_symbol();
  join_last_symbol = symbol;
  send_chan_symbol(symbol);
  wait_traffic();
  effective = line_set_t'(cwk_model_effective());
  joining   = model_joining();
  wait_pass_done(PASS_BOUND);
  void'(cwk_chan_dbl_sync(int'(symbol), int'(effective), int'(joining), 0));
endtask

// Mean residual among the lines of service, from those lines only
task automatic service_residual(input line_set_t service, output real mean);
  /*verilator no_inline_task*/
  chan_load_design();
  cwk_chan_set_effective(int'(service));
  cwk_chan_set_sources(int'(service));
  mean = cwk_chan_mean_residual_db(CHAN_DESIGN);
  cwk_chan_set_sources(int'(ALL_LINES));
  cwk_chan_set_effective(int'(ALL_LINES));
endtask

// ----------------------------------------------------------------------------
// Join run
// ----------------------------------------------------------------------------
// The lines of joiners join beside the others. In-service lines first track
// while the joiners are silent. Without the joining estimator the batch is a
// row clear, so the lines become ACTIVE one sync symbol after the JOIN.
task automatic join_run(input int unsigned channel_seed, input real fext_min, input real fext_max,
                        input logic [31:0] scales, input bit split_band, input line_set_t joiners,
                        output join_result_t result);
  /*verilator no_inline_task*/
  line_set_t          service;
  line_set_t          effective;
  logic        [31:0] value;
  int                 round;
  int unsigned        nonzero;
  real                level;
  real                unused_share;

  service                = ALL_LINES & ~joiners;
  result                 = '{default: 0};
  result.join_syncs      = -1;
  result.estimate_mean   = 0.0;
  result.estimate_double = 0.0;
  result.service_worst   = -400.0;
  join_bring_up(channel_seed, fext_min, fext_max, scales, split_band, service);

  // in-service lines settle while the joiners are silent
  if (service != '0) begin
    cwk_chan_set_silent(int'(joiners));
    for (int i = 0; i < SEEDING_SYNCS + WALSH_PERIOD; i++) join_sync();
    service_residual(service, result.service_before);
    for (int line = 0; line < NUM_LINES; line++) begin
      if (service[line]) result.service_floor += cwk_model_error_energy(line);
    end
    result.service_floor = 10.0 * $log10(result.service_floor / (real'($countones(service)) *
        real'(chan_tones) * 2.0 * CHAN_AMPLITUDE * CHAN_AMPLITUDE));
    cwk_chan_set_silent(0);
  end

  // the batch, until LINE_STATE shows the joiners ACTIVE
  reg_write(REG_EVENT_STATUS, 32'hFF);
  line_cmd(CMD_JOIN, joiners);
  if (last_slverr) fail("LINE_CMD JOIN answered with PSLVERR");
  reg_read(REG_EVENT_STATUS, value);
  if (value[EVENT_CMD_ERROR]) fail("JOIN refused with CMD_ERROR");

  for (round = 1; round <= JOIN_SYNC_LIMIT; round++) begin
    join_sync();
    reg_read(REG_LINE_STATE, value);
    if (lines_in_state(value, joiners, LINE_ACTIVE)) begin
      result.join_syncs = round - 1;
      break;
    end
    reg_read(REG_EVENT_STATUS, value);
    if (value[EVENT_JOIN_DONE]) fail($sformatf("JOIN_DONE raised in batch round %0d", round));

    if (!JOIN_EN && round == 1) begin
      cwk_chan_dbl_clear(int'(joiners));
      nonzero = uncleared_entries(joiners);
      if (nonzero != 0) begin
        fail($sformatf("%0d entries of the joiners' rows and columns not cleared", nonzero));
      end
    end
    if (service != '0) begin
      service_residual(service, level);
      result.service_last = level;
      if (level > result.service_worst) result.service_worst = level;
    end
    chan_measure(ALL_LINES, unused_share, result.estimate_mean);
    result.estimate_double = cwk_chan_mean_residual_db(CHAN_DOUBLE);
  end
  reg_read(REG_EVENT_STATUS, value);
  result.join_done = value[EVENT_JOIN_DONE];

  // records of the batch, kept until the next batch starts
  result.batch_passes = join_model_batch_passes();
  for (int line = 0; line < NUM_LINES; line++) begin
    if (join_model_record(line) != 32'h0000_FFFF) result.incomplete_rows |= 1 << line;
  end

  // gate counts of the batch, which decide its expected length
  result.gated_rows = 0;
  for (int line = 0; line < NUM_LINES; line++) begin
    logic [31:0] gated;
    logic [31:0] accepted;
    reg_read(REG_LINE_STATS + 12'(32 * line + STAT_GATED_COUNT), gated);
    reg_read(REG_LINE_STATS + 12'(32 * line + STAT_ACCEPTED_COUNT), accepted);
    result.gated_rows += int'(gated);
    if (gated != 0 || result.join_syncs < 0) begin
      $display("line %0d after the batch: GATED_COUNT %0d ACCEPTED_COUNT %0d", line, gated,
               accepted);
    end
  end

  // seeding after the sets change, then the tracking updates
  for (int i = 1; i < SEEDING_SYNCS + JOIN_UPDATES; i++) join_sync();

  // Measured on the set in force, so lines that never joined count with
  // their crosstalk uncancelled
  reg_read(REG_LINE_EFFECTIVE, value);
  effective = line_set_t'(value);
  if (effective != ALL_LINES) begin
    fail($sformatf("LINE_EFFECTIVE 0x%04h at the end, every line expected", value[15:0]));
  end
  chan_measure(effective, result.share, result.mean);
  result.share_double = cwk_chan_fraction_below(CHAN_DOUBLE, TARGET_DB);
  result.mean_double  = cwk_chan_mean_residual_db(CHAN_DOUBLE);
  check_coef_image(JOIN_TONES);
  check_tap_image(JOIN_TONES);
endtask

// Checks and the result line common to the three runs
task automatic join_report(input string name, input join_result_t result, input bit beside);
  /*verilator no_inline_task*/
  int expected_syncs;
  expected_syncs = JOIN_EN ? SEEDING_SYNCS + WALSH_PERIOD : 1;

  $display(
      "RESULT %s joining_estimator=%0d join_syncs=%0d expected_syncs=%0d batch_passes=%0d pass_limit=%0d incomplete_rows=0x%04h gated_rows=%0d join_done=%0d estimate_mean_db=%0.2f estimate_double_db=%0.2f updates=%0d share_45db=%0.3f mean_db=%0.2f double_share_45db=%0.3f double_mean_db=%0.2f difference_db=%0.2f limit_db=%0.1f target_share=%0.2f",
      name, JOIN_EN, result.join_syncs, expected_syncs, result.batch_passes, BATCH_PASS_LIMIT,
      result.incomplete_rows, result.gated_rows, result.join_done,
      result.estimate_mean,
      result.estimate_double, JOIN_UPDATES, result.share, result.mean, result.share_double,
      result.mean_double, result.mean - result.mean_double, MATCH_DB, TARGET_SHARE);
  if (beside) begin
    $display(
        "RESULT %s noise_db=%0.1f service_floor_db=%0.2f service_before_db=%0.2f service_worst_during_db=%0.2f service_last_during_db=%0.2f rise_db=%0.2f limit_db=%0.1f",
        name, CHAN_NOISE_DB, result.service_floor, result.service_before, result.service_worst,
        result.service_last, result.service_worst - result.service_before, MATCH_DB);
  end

  if (result.join_syncs < 0) begin
    fail($sformatf("joiners not ACTIVE after %0d sync symbols", JOIN_SYNC_LIMIT));
  end else begin
    // A batch with a gated row may run on to its pass limit
    if (result.gated_rows == 0 && result.join_syncs != expected_syncs) begin
      fail($sformatf("batch took %0d sync symbols, not %0d", result.join_syncs, expected_syncs));
    end
    if (result.join_syncs > SEEDING_SYNCS + BATCH_PASS_LIMIT) begin
      fail($sformatf("batch took %0d sync symbols, over its limit of %0d passes",
                     result.join_syncs, BATCH_PASS_LIMIT));
    end
    if (!result.join_done) fail("JOIN_DONE not raised when the batch became ACTIVE");
    if (JOIN_EN && (result.incomplete_rows != 0 || result.batch_passes >= BATCH_PASS_LIMIT)) begin
      fail($sformatf("batch ended at its bound after %0d passes, records of rows 0x%04h incomplete",
                     result.batch_passes, result.incomplete_rows));
    end
  end

  if (result.mean - result.mean_double > MATCH_DB || result.mean_double - result.mean > MATCH_DB) begin
    fail("mean residual after the updates more than 1 dB from the double-precision run");
  end
  if (beside && (result.service_worst - result.service_before > MATCH_DB)) begin
    fail("in-service residual rose more than 1 dB during the join");
  end

  // The minimal build forms no join estimate and tracks from zero, so the
  // share target and the estimate match are checked in the default build only.
  if (!JOIN_EN) return;
  if (result.share < TARGET_SHARE) fail("under 95 % of pairs at -45 dB after the join and updates");
  if (result.join_syncs < 0) begin
    fail("no join estimate to compare with the double-precision run");
  end else if (result.estimate_mean - result.estimate_double > MATCH_DB ||
               result.estimate_double - result.estimate_mean > MATCH_DB) begin
    fail("mean residual of the join estimate more than 1 dB from the double-precision run");
  end
endtask

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// Every line joins from zero, tones 0 to 31 at scale 4 and tones 32 to 63
// at scale 7 with weaker couplings
task automatic test_join_accept_scales();
  /*verilator no_inline_task*/
  join_result_t result;
  join_run(seed + 400, -45.0, -25.0, SCALES_SPLIT, 1'b1, ALL_LINES, result);
  join_report("join_accept_scales", result, 1'b0);
endtask

task automatic test_join_beside();
  /*verilator no_inline_task*/
  join_result_t result;
  join_run(seed + 500, -45.0, -25.0, SCALES_FLAT, 1'b0, JOINERS_BESIDE, result);
  join_report("join_beside", result, 1'b1);
endtask

task automatic test_join_strong();
  /*verilator no_inline_task*/
  join_result_t result;
  join_run(seed + 500, -25.0, -25.0, SCALES_FLAT, 1'b0, JOINERS_BESIDE, result);
  join_report("join_strong", result, 1'b1);
endtask

// Accepted and gated rows of every line, from LINE_STATS
task automatic join_verdicts(output int unsigned accepted[NUM_LINES],
                             output int unsigned gated[NUM_LINES]);
  /*verilator no_inline_task*/
  logic [31:0] value;
  for (int line = 0; line < NUM_LINES; line++) begin
    reg_read(REG_LINE_STATS + 12'(32 * line + STAT_ACCEPTED_COUNT), value);
    accepted[line] = value;
    reg_read(REG_LINE_STATS + 12'(32 * line + STAT_GATED_COUNT), value);
    gated[line] = value;
  end
endtask

typedef struct {
  int  join_syncs;
  int  hits;
  int  seeding_hits;
  int  accepted_hits;
  int  ungated_hits;
  real floor_before;
  real batch_floor_max;
  real batch_floor_mean;
  real mean;
} impulse_join_t;

// Two lines join beside 14 with impulses at level_db on 10 % of the
// in-service lines' sync symbols of the batch (none when impulses is 0),
// then the join estimate and 64 tracking updates when tracking is set
task automatic impulse_join_run(input bit impulses, input real level_db, input bit tracking,
                                output impulse_join_t result);
  /*verilator no_inline_task*/
  line_set_t            service;
  line_set_t            effective;
  logic        [  31:0] value;
  int unsigned          accepted_before[NUM_LINES];
  int unsigned          accepted_after [NUM_LINES];
  int unsigned          gated_before   [NUM_LINES];
  int unsigned          gated_after    [NUM_LINES];
  int unsigned          floor_count;
  real                  level;
  real                  unused_share;

  service = ALL_LINES & ~JOINERS_BESIDE;
  result  = '{default: 0};
  result.join_syncs = -1;
  result.batch_floor_max = -400.0;
  floor_count = 0;
  join_bring_up(seed + 600, -45.0, -25.0, SCALES_FLAT, 1'b0, service);
  cwk_chan_set_silent(int'(JOINERS_BESIDE));
  for (int i = 0; i < SEEDING_SYNCS + WALSH_PERIOD; i++) join_sync();
  cwk_chan_set_silent(0);
  for (int line = 0; line < NUM_LINES; line++) begin
    if (service[line]) result.floor_before += cwk_chan_dbl_energy_db(line);
  end
  result.floor_before = result.floor_before / real'($countones(service));
  if (impulses) cwk_chan_set_impulse(int'(service), IMPULSE_SHARE, level_db);

  reg_write(REG_EVENT_STATUS, 32'hFF);
  line_cmd(CMD_JOIN, JOINERS_BESIDE);
  if (last_slverr) fail("LINE_CMD JOIN answered with PSLVERR");

  // The gate restarts with the batch, so its first rows only seed.
  for (int round = 1; round <= JOIN_SYNC_LIMIT && result.join_syncs < 0; round++) begin
    join_verdicts(accepted_before, gated_before);
    join_sync();
    effective = line_set_t'(cwk_model_effective());
    join_verdicts(accepted_after, gated_after);
    for (int line = 0; line < NUM_LINES; line++) begin
      if (!service[line] || !effective[line] || model_joining() == '0) continue;
      level = cwk_chan_dbl_energy_db(line);
      result.batch_floor_mean += level;
      floor_count++;
      if (level > result.batch_floor_max) result.batch_floor_max = level;
      if (!impulses || cwk_chan_impulse_hit(int'(join_last_symbol), line) == 0) continue;
      if (round <= SEEDING_SYNCS) begin
        result.seeding_hits++;
        continue;
      end
      result.hits++;
      if (accepted_after[line] != accepted_before[line]) result.accepted_hits++;
      if (gated_after[line] == gated_before[line]) result.ungated_hits++;
    end
    reg_read(REG_LINE_STATE, value);
    if (lines_in_state(value, JOINERS_BESIDE, LINE_ACTIVE)) result.join_syncs = round - 1;
  end
  if (floor_count != 0) result.batch_floor_mean = result.batch_floor_mean / real'(floor_count);
  cwk_chan_set_impulse(0, 0.0, 0.0);
  if (result.join_syncs < 0) begin
    fail($sformatf("joiners not ACTIVE after %0d sync symbols", JOIN_SYNC_LIMIT));
  end

  if (tracking) begin
    for (int i = 1; i < SEEDING_SYNCS + JOIN_UPDATES; i++) join_sync();
    chan_measure(ALL_LINES, unused_share, result.mean);
  end
  check_coef_image(JOIN_TONES);
endtask

// The robustness criterion for a join, with impulses 20 dB above the floor
// before the batch: residual after the join and 64 updates within 1 dB of
// the clean run. In-service errors carry the joiners' pilots during the
// batch, so those impulses can lie under the floor then and be accepted.
// A second run puts them 20 dB above the highest in-service error energy of
// the clean batch, and every such row must be refused.
task automatic test_join_impulse();
  /*verilator no_inline_task*/
  impulse_join_t clean;
  impulse_join_t before_floor;
  impulse_join_t batch_floor;

  impulse_join_run(1'b0, 0.0, 1'b1, clean);
  apply_reset(8);
  impulse_join_run(1'b1, clean.floor_before + IMPULSE_ABOVE_DB, 1'b1, before_floor);
  $display(
      "RESULT join_impulse join_syncs=%0d limit_syncs=%0d floor_db=%0.2f impulse_db=%0.2f impulse_rows=%0d seeding_rows=%0d accepted_impulse_rows=%0d clean_mean_db=%0.2f impulse_mean_db=%0.2f difference_db=%0.2f limit_db=%0.1f",
      before_floor.join_syncs, SEEDING_SYNCS + BATCH_PASS_LIMIT, clean.floor_before,
      clean.floor_before + IMPULSE_ABOVE_DB, before_floor.hits, before_floor.seeding_hits,
      before_floor.accepted_hits, clean.mean, before_floor.mean, before_floor.mean - clean.mean,
      ROBUST_DB);
  if (before_floor.hits == 0) fail("no impulse hit an in-service row during the batch");
  if (before_floor.join_syncs > SEEDING_SYNCS + BATCH_PASS_LIMIT) begin
    fail($sformatf("batch took %0d sync symbols, over its limit of %0d passes",
                   before_floor.join_syncs, BATCH_PASS_LIMIT));
  end
  if (before_floor.mean - clean.mean > ROBUST_DB) begin
    fail("residual after the join with impulses more than 1 dB above the clean run");
  end

  apply_reset(8);
  impulse_join_run(1'b1, clean.batch_floor_max + IMPULSE_ABOVE_DB, 1'b0, batch_floor);
  $display(
      "RESULT join_impulse_batch join_syncs=%0d limit_syncs=%0d batch_floor_mean_db=%0.2f batch_floor_max_db=%0.2f impulse_db=%0.2f impulse_rows=%0d seeding_rows=%0d accepted_impulse_rows=%0d ungated_impulse_rows=%0d",
      batch_floor.join_syncs, SEEDING_SYNCS + BATCH_PASS_LIMIT, clean.batch_floor_mean,
      clean.batch_floor_max, clean.batch_floor_max + IMPULSE_ABOVE_DB, batch_floor.hits,
      batch_floor.seeding_hits, batch_floor.accepted_hits, batch_floor.ungated_hits);
  if (batch_floor.hits == 0) fail("no impulse above the batch floor hit an in-service row");
  if (batch_floor.accepted_hits != 0 || batch_floor.ungated_hits != 0) begin
    fail($sformatf("%0d of %0d impulse rows above the batch floor accepted, %0d not refused",
                   batch_floor.accepted_hits, batch_floor.hits, batch_floor.ungated_hits));
  end
  if (batch_floor.join_syncs > SEEDING_SYNCS + BATCH_PASS_LIMIT) begin
    fail($sformatf("batch with impulses above its floor took %0d sync symbols",
                   batch_floor.join_syncs));
  end
endtask

// ----------------------------------------------------------------------------
// Acceptance run with impulses, and a line that leaves in disorder after it
// ----------------------------------------------------------------------------
typedef struct {
  int  join_syncs;
  int  hits;
  int  accepted_hits;
  real floor_level;
  real share;
  real mean;
  real mean_double;
} robust_result_t;

// Every line joins from zero, then the join estimate and 64 tracking
// updates, with impulses at level_db on 10 % of every line's sync symbols
// from the JOIN on when impulses is set
task automatic robust_join_run(input bit impulses, input real level_db,
                               output robust_result_t result);
  /*verilator no_inline_task*/
  logic        [31:0] value;
  int unsigned        accepted_before[NUM_LINES];
  int unsigned        accepted_after [NUM_LINES];
  int unsigned        gated_unused   [NUM_LINES];
  real                floor_sum;
  int                 round;

  result            = '{default: 0};
  result.join_syncs = -1;
  join_bring_up(seed + 300, -45.0, -25.0, SCALES_FLAT, 1'b0, '0);
  if (impulses) cwk_chan_set_impulse(int'(ALL_LINES), IMPULSE_SHARE, level_db);
  line_cmd(CMD_JOIN, ALL_LINES);
  if (last_slverr) fail("LINE_CMD JOIN answered with PSLVERR");

  // the batch, then seeding and the updates, counted as join_run counts them
  floor_sum = 0.0;
  for (round = 1; round <= JOIN_SYNC_LIMIT + SEEDING_SYNCS + JOIN_UPDATES - 1; round++) begin
    if (impulses) join_verdicts(accepted_before, gated_unused);
    join_sync();
    if (impulses) begin
      join_verdicts(accepted_after, gated_unused);
      for (int line = 0; line < NUM_LINES; line++) begin
        if (cwk_chan_impulse_hit(int'(join_last_symbol), line) == 0) continue;
        result.hits++;
        if (accepted_after[line] != accepted_before[line]) result.accepted_hits++;
      end
    end
    if (result.join_syncs < 0) begin
      reg_read(REG_LINE_STATE, value);
      if (lines_in_state(value, ALL_LINES, LINE_ACTIVE)) result.join_syncs = round - 1;
      continue;
    end
    if (round > result.join_syncs + SEEDING_SYNCS + JOIN_UPDATES - FLOOR_SYNCS) begin
      floor_sum += error_floor_sum();
    end
    if (round == result.join_syncs + SEEDING_SYNCS + JOIN_UPDATES) break;
  end
  cwk_chan_set_impulse(0, 0.0, 0.0);
  if (result.join_syncs < 0) begin
    fail($sformatf("joiners not ACTIVE after %0d sync symbols", JOIN_SYNC_LIMIT));
  end
  result.floor_level = floor_db(floor_sum, FLOOR_SYNCS);
  chan_measure(ALL_LINES, result.share, result.mean);
  result.mean_double = cwk_chan_mean_residual_db(CHAN_DOUBLE);
endtask

task automatic test_robust();
  /*verilator no_inline_task*/
  localparam int LEAVING_LINE = 5;
  robust_result_t        clean;
  robust_result_t        impulse;
  real                   line_before [NUM_LINES];
  real                   worst;
  real                   change;
  real                   change_sum;
  int                    masked_after;
  logic           [31:0] value;
  line_set_t             others;

  robust_join_run(1'b0, 0.0, clean);
  $display(
      "RESULT robust_join join_syncs=%0d updates=%0d share_45db=%0.3f mean_db=%0.2f double_mean_db=%0.2f difference_db=%0.2f limit_db=%0.1f error_floor_db=%0.2f",
      clean.join_syncs, JOIN_UPDATES, clean.share, clean.mean, clean.mean_double,
      clean.mean - clean.mean_double, MATCH_DB, clean.floor_level);
  for (int line = 0; line < NUM_LINES; line++) begin
    line_before[line] = cwk_chan_line_residual_db(CHAN_DESIGN, line);
  end

  // the leaving line stops half-way through a data symbol
  others       = ALL_LINES & ~line_set_t'(1 << LEAVING_LINE);
  masked_after = -1;
  send_chan_symbol(data_symbol(), int'(chan_tones * NUM_BEATS / 2), 1 << LEAVING_LINE);
  wait_traffic();
  for (int n = 1; n <= 3 && masked_after < 0; n++) begin
    send_chan_symbol(data_symbol());
    wait_traffic();
    reg_read(REG_LINE_EFFECTIVE, value);
    if (!value[LEAVING_LINE]) masked_after = n;
  end
  reg_read(REG_LINE_STATE, value);
  reg_read(REG_EVENT_STATUS, value);
  if (!value[EVENT_LEAVE_DISORDER]) fail("LEAVE_DISORDER not raised");
  $display("RESULT leave_masked_after_symbols=%0d limit=2", masked_after);
  if (masked_after < 0 || masked_after > 2)
    fail("the leaving line was not masked within 2 symbols");

  // data symbols through the next fold boundary, where the fold pass of the
  // leaving line starts
  while ((next_symbol & ((1 << sync_log2) - 1)) <= FOLD_OFFSET) begin
    send_chan_symbol(data_symbol());
  end
  wait_traffic();
  reg_read(REG_LINE_FOLD, value);
  if (cwk_model_pass_pending() == 0) fail("no fold pass started at the fold boundary");
  wait_pass_done(PASS_BOUND);
  reg_read(REG_LINE_FOLD, value);

  for (int i = 0; i < 16; i++) join_sync();
  chan_load_design();
  cwk_chan_set_effective(int'(others));
  worst      = -100.0;
  change_sum = 0.0;
  for (int line = 0; line < NUM_LINES; line++) begin
    if (line == LEAVING_LINE) continue;
    change = cwk_chan_line_residual_db(CHAN_DESIGN, line) - line_before[line];
    change_sum += change;
    if (change > worst) worst = change;
  end
  $display("RESULT leave_other_lines_worst_change_db=%0.2f mean_change_db=%0.2f limit_db=%0.1f",
           worst, change_sum / real'(NUM_LINES - 1), LEAVE_DB);
  if (worst > LEAVE_DB) fail($sformatf("another line degraded by %0.2f dB after the leave", worst));
  cwk_chan_set_silent(0);
  cwk_chan_set_effective(int'(ALL_LINES));

  // the same run again with impulses 20 dB above the clean error floor
  apply_reset(8);
  robust_join_run(1'b1, clean.floor_level + IMPULSE_ABOVE_DB, impulse);
  $display(
      "RESULT robust_impulse clean_mean_db=%0.2f impulse_mean_db=%0.2f difference_db=%0.2f limit_db=%0.1f error_floor_db=%0.2f impulse_db=%0.2f impulse_rows=%0d accepted_impulse_rows=%0d",
      clean.mean, impulse.mean, impulse.mean - clean.mean, ROBUST_DB, clean.floor_level,
      clean.floor_level + IMPULSE_ABOVE_DB, impulse.hits, impulse.accepted_hits);
  if (impulse.hits == 0) fail("no impulse hit a sync symbol");
  if (impulse.mean - clean.mean > ROBUST_DB) begin
    fail("final residual with impulses more than 1 dB above the clean run");
  end
endtask

task automatic dispatch_join(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "join_accept_scales": test_join_accept_scales();
    "join_beside":        test_join_beside();
    "join_strong":        test_join_strong();
    "join_impulse":       test_join_impulse();
    default:              found = 1'b0;
  endcase
endtask
