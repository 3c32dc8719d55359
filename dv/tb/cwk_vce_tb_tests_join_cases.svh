// ============================================================================
// cwk_vce_tb_tests_join_cases.svh : join and robustness corner cases
// ============================================================================

// Walsh record of a row in the model, to confirm a case was reached
import "DPI-C" cwk_model_join_record = function int case_model_record(input int line);

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
localparam int CASE_TONES = 16;
localparam int CASE_SYNC_LIMIT = 48;
localparam int CASE_IMPULSE_NOISE = 4096;
localparam int CASE_STEADY_PART = 2048;
localparam int CASE_SETTLE = 2000;
localparam logic [31:0] CASE_STEP_EXP = 32'h0808_0808;
localparam logic [15:0] CASE_RECORD_FULL = 16'hFFFF;

int unsigned case_tones;

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
// One symbol of pilots (sync) or small random data. Lines of silent send
// zero from tone silent_from on, lines of steady send parts of fixed
// magnitude before that, and noise is added to every other sample.
task automatic case_symbol(input int unsigned symbol, input line_set_t silent = '0,
                           input int unsigned silent_from = 0, input int noise = 0,
                           input line_set_t steady = '0, input frame_kind_e frame = FRAME_OK,
                           input int unsigned error_beat = 0);
  /*verilator no_inline_task*/
  in_beat_t    beats[$];
  in_beat_t    beat;
  tuser_in_t   user;
  data_kind_e  kind;
  int unsigned line;
  int          part;

  kind = is_sync(symbol) ? DATA_PILOT : DATA_SMALL;
  build_symbol(rng, symbol, case_tones, ALL_LINES, kind, frame, error_beat, sync_log2, pilot_seed,
               pilot_shift, beats);
  foreach (beats[n]) begin
    beat = beats[n];
    user = beat.user;
    for (int k = 0; k < NUM_LANES; k++) begin
      line = NUM_LANES * int'(user.group) + k;
      if (line >= NUM_LINES) continue;
      if (silent[line] && int'(user.tone) >= int'(silent_from)) begin
        beat.data[32*k+:32] = '0;
        continue;
      end
      for (int half = 0; half < 2; half++) begin
        if (steady[line]) begin
          part = (rng_below(rng, 2) != 0) ? -CASE_STEADY_PART : CASE_STEADY_PART;
        end else begin
          part = int'($signed(beat.data[32*k+16*half+:16]));
          if (noise > 0) part += rng_range(rng, -noise, noise);
        end
        if (part > 32767) part = 32767;
        if (part < -32768) part = -32768;
        beat.data[32*k+16*half+:16] = 16'(part);
      end
    end
    tb.u_src.push(beat);
  end
endtask

task automatic case_data(input line_set_t silent = '0);
  /*verilator no_inline_task*/
  case_symbol(data_symbol(), silent);
  wait_traffic();
endtask

task automatic case_sync(input line_set_t silent = '0, input int noise = 0);
  /*verilator no_inline_task*/
  case_symbol(sync_symbol(), silent, 0, noise);
  wait_traffic();
  wait_pass_done(PASS_BOUND);
endtask

// Unity taps, random coefficients, FEQ on, the active lines in service
task automatic case_bring_up(input int unsigned magnitude, input line_set_t active);
  /*verilator no_inline_task*/
  case_tones = min_int(CASE_TONES, MAX_TONES);
  set_sync_log2(4);
  next_symbol = 17;
  set_tone_count(case_tones);
  backdoor_taps(case_tones, TAPS_UNITY);
  backdoor_coefs(case_tones, magnitude);
  set_feq(1'b1);
  if (active != '0) line_cmd(CMD_REJOIN, active);
  case_data();
endtask

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
task automatic case_command(input line_cmd_e op, input line_set_t lines, input bit refused,
                            input string what);
  /*verilator no_inline_task*/
  logic [31:0] pending_before;
  logic [31:0] events;
  logic [31:0] pending;

  reg_read(REG_LINE_PENDING, pending_before);
  reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_CMD_ERROR));
  line_cmd(op, lines);
  if (last_slverr) fail($sformatf("%s: LINE_CMD answered with PSLVERR", what));

  // The check runs in the cycle after the access phase, so a read set up
  // in that cycle still returns the old event and pending bits.
  repeat (2) @(posedge tb.clk);
  reg_read(REG_EVENT_STATUS, events);
  reg_read(REG_LINE_PENDING, pending);
  if (events[EVENT_CMD_ERROR] != refused) begin
    fail($sformatf("%s: CMD_ERROR %0b, %0b expected", what, events[EVENT_CMD_ERROR], refused));
  end
  if (refused && ((pending[15:0] ^ pending_before[15:0]) & lines) != '0) begin
    fail($sformatf(
         "%s: refused, yet LINE_PENDING went from 0x%04h to 0x%04h",
         what,
         pending_before[15:0],
         pending[15:0]
         ));
  end
  if (!refused && (pending[15:0] & lines) != lines) begin
    fail($sformatf("%s: accepted, yet LINE_PENDING reads 0x%04h", what, pending[15:0]));
  end
endtask

task automatic case_state(input int unsigned line, input line_state_e state, input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  reg_read(REG_LINE_STATE, value);
  if (value[2*line+:2] != 2'(state)) begin
    fail($sformatf(
         "%s: line %0d in state %0d, %s expected", what, line, value[2*line+:2], state.name()));
  end
endtask

task automatic case_event(input int event_bit, input bit raised, input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  reg_read(REG_EVENT_STATUS, value);
  if (value[event_bit] != raised) begin
    fail($sformatf(
         "%s: event bit %0d reads %0b, %0b expected", what, event_bit, value[event_bit], raised));
  end
endtask

task automatic case_batch_flag(input bit running, input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  reg_read(REG_STATUS, value);
  if (value[STATUS_BATCH] != running) begin
    fail($sformatf("%s: STATUS batch bit %0b, %0b expected", what, value[STATUS_BATCH], running));
  end
endtask

task automatic case_stat(input int unsigned line, input int offset, output logic [31:0] value);
  /*verilator no_inline_task*/
  reg_read(REG_LINE_STATS + 12'(LINE_STATS_STRIDE * line + offset), value);
endtask

// Nonzero entries of the RAM whose row or column is in lines. Column
// entries in the rows of kept are not counted.
function automatic int unsigned case_nonzero_entries(input line_set_t lines,
                                                     input line_set_t kept = '0);
  logic        [DATA_W-1:0] word;
  int unsigned              row;
  int unsigned              column;
  int unsigned              count;
  count = 0;
  for (int unsigned t = 0; t < case_tones; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      word = tb.u_coef_ram.peek(t * COEF_STRIDE + w);
      for (int k = 0; k < NUM_LANES; k++) begin
        pair_of_slot(w, k, row, column);
        if (row < NUM_LINES && column < NUM_LINES &&
            (lines[row] || (lines[column] && !kept[row])) && word[32*k+:32] !== '0) begin
          count++;
        end
      end
    end
  end
  return count;
endfunction

function automatic int unsigned case_changed_words(ref logic [DATA_W-1:0] snapshot[]);
  int unsigned count;
  count = 0;
  for (int unsigned t = 0; t < case_tones; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      if (tb.u_coef_ram.peek(t * COEF_STRIDE + w) !== snapshot[t*COEF_WORDS+w]) count++;
    end
  end
  return count;
endfunction

task automatic case_snapshot(ref logic [DATA_W-1:0] snapshot[]);
  /*verilator no_inline_task*/
  snapshot = new[case_tones * COEF_WORDS];
  for (int unsigned t = 0; t < case_tones; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      snapshot[t*COEF_WORDS+w] = tb.u_coef_ram.peek(t * COEF_STRIDE + w);
    end
  end
endtask

task automatic case_entries_cleared(input line_set_t lines, input string what,
                                    input line_set_t kept = '0);
  /*verilator no_inline_task*/
  int unsigned left;
  left = case_nonzero_entries(lines, kept);
  if (left != 0) begin
    fail($sformatf("%s: %0d entries of rows and columns 0x%04h not zero", what, left, lines));
  end
endtask

// Whether every row of the last sync symbol's sets has a full Walsh record
// in the model, so the next boundary activates the batch
function automatic bit case_model_batch_complete(input line_set_t joining);
  line_set_t rows;
  rows = line_set_t'(cwk_model_effective()) | joining;
  for (int line = 0; line < NUM_LINES; line++) begin
    if (rows[line] && case_model_record(line) != int'(CASE_RECORD_FULL)) return 1'b0;
  end
  return 1'b1;
endfunction

// Sync symbols until every line of joining reads ACTIVE
task automatic case_run_batch(input line_set_t joining, input line_set_t silent, output int syncs);
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit          active;
  syncs  = 0;
  active = 1'b0;
  while (!active && syncs < CASE_SYNC_LIMIT) begin
    case_sync(silent);
    syncs++;
    reg_read(REG_LINE_STATE, value);
    active = 1'b1;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (joining[line] && value[2*line+:2] != 2'(LINE_ACTIVE)) active = 1'b0;
    end
  end
  if (!active) fail($sformatf("batch 0x%04h not ACTIVE after %0d sync symbols", joining, syncs));
endtask

// ----------------------------------------------------------------------------
// A joiner collapses in the middle of its batch
// ----------------------------------------------------------------------------
task automatic test_join_collapse();
  /*verilator no_inline_task*/
  int unsigned        staying;
  int unsigned        leaving;
  int unsigned        spare;
  line_set_t          staying_bit;
  line_set_t          leaving_bit;
  line_set_t          spare_bit;
  int unsigned        partial;
  int                 syncs;
  logic        [31:0] value;

  if (!JOIN_EN) begin
    fail("join_collapse needs the joining estimator");
    return;
  end
  staying     = NUM_LINES / 4 + 1;
  leaving     = NUM_LINES / 2 + 1;
  staying_bit = line_set_t'(1 << staying);
  leaving_bit = line_set_t'(1 << leaving);
  spare       = NUM_LINES - 1;
  spare_bit   = line_set_t'(1 << spare);
  case_bring_up(256, ALL_LINES & ~(staying_bit | leaving_bit | spare_bit));

  // batch of two
  case_command(CMD_JOIN, staying_bit | leaving_bit, 1'b0, "JOIN of two lines");
  case_data();
  case_state(staying, LINE_JOINING, "after the JOIN boundary");
  case_state(leaving, LINE_JOINING, "after the JOIN boundary");
  case_batch_flag(1'b1, "after the JOIN boundary");

  // seeding, then two contributions
  repeat (SEEDING_SYNCS + 2) case_sync();
  partial = case_nonzero_entries(leaving_bit);
  $display("line %0d has %0d nonzero entries and record 0x%04h before it collapses", leaving,
           partial, case_model_record(leaving));
  if (partial == 0) fail("no entry of the leaving line is nonzero, so its clear cannot be seen");

  // the leaving line is silent on a whole sync symbol
  reg_write(REG_EVENT_STATUS, 32'hFF);
  case_sync(leaving_bit);
  case_state(leaving, LINE_IDLE, "joiner silent on a sync symbol");
  case_state(staying, LINE_JOINING, "the other joiner");
  case_event(EVENT_LEAVE_DISORDER, 1'b0, "collapse of a joining line");
  case_batch_flag(1'b1, "after one joiner left");
  case_stat(leaving, STAT_COLLAPSE_COUNT, value);
  if (value != case_tones) fail($sformatf("COLLAPSE_COUNT %0d of the silent joiner", value));
  case_entries_cleared(leaving_bit, "pass after the collapse");
  check_coef_image(case_tones);
  case_command(CMD_REJOIN, leaving_bit, 1'b1, "REJOIN while the batch runs");

  // the rest of the batch completes
  reg_write(REG_EVENT_STATUS, 32'hFF);
  case_run_batch(staying_bit, leaving_bit, syncs);
  $display("batch completed %0d sync symbols after the collapse", syncs);
  case_event(EVENT_JOIN_DONE, 1'b1, "batch completed");
  case_event(EVENT_LEAVE_DISORDER, 1'b0, "batch completed");
  case_state(leaving, LINE_IDLE, "batch completed");
  case_batch_flag(1'b0, "batch completed");

  // The joiner's row keeps estimating every column, the departed one too.
  case_entries_cleared(leaving_bit, "batch completed", staying_bit);
  check_coef_image(case_tones);
  check_tap_image(case_tones);

  // alone in a batch, it collapses again and waits for its clearing pass
  case_command(CMD_JOIN, leaving_bit, 1'b0, "JOIN of the line alone");
  case_data();
  case_state(leaving, LINE_JOINING, "JOIN alone");
  case_symbol(sync_symbol(), leaving_bit);
  tb.u_src.wait_idle();
  while (tb.u_scoreboard.owed_count() != 0) @(posedge tb.clk);
  case_command(CMD_REJOIN, leaving_bit, 1'b1, "REJOIN during the clearing pass");
  case_command(CMD_JOIN, leaving_bit, 1'b1, "JOIN during the clearing pass");
  case_command(CMD_REJOIN, spare_bit, 1'b0, "REJOIN of an idle line during the clearing pass");
  reg_observe(REG_STATUS, value);
  if (!value[STATUS_PASS]) fail("the clearing pass ended before the refusals were checked");
  // the flag is the symbol's own and holds until the next boundary
  case_batch_flag(1'b1, "last joiner collapsed");
  wait_traffic();
  wait_pass_done(PASS_BOUND);
  reg_observe(REG_STATUS, value);
  $display("STATUS 0x%08h once the clearing pass has ended", value);
  case_state(leaving, LINE_IDLE, "after the clearing pass");
  case_entries_cleared(leaving_bit, "second clearing pass");
  check_coef_image(case_tones);
  case_command(CMD_JOIN, leaving_bit, 1'b0, "JOIN after the clearing pass");
  case_data();
  case_state(leaving, LINE_JOINING, "JOIN after the clearing pass");
  case_state(spare, LINE_ACTIVE, "REJOIN during the clearing pass");
endtask

// ----------------------------------------------------------------------------
// A joiner silent on data symbols completes its batch
// ----------------------------------------------------------------------------
task automatic test_join_silent();
  /*verilator no_inline_task*/
  localparam int ACTIVE_SILENT_AT = 6;
  int unsigned        joiner;
  int unsigned        dropping;
  line_set_t          joiner_bit;
  line_set_t          dropping_bit;
  line_set_t          silent;
  bit                 complete;
  int                 syncs;
  logic        [31:0] value;

  if (!JOIN_EN) begin
    fail("join_silent needs the joining estimator");
    return;
  end
  joiner       = NUM_LINES / 2 + 1;
  dropping     = 1;
  joiner_bit   = line_set_t'(1 << joiner);
  dropping_bit = line_set_t'(1 << dropping);
  case_bring_up(0, ALL_LINES & ~joiner_bit);
  reg_write(REG_EVENT_STATUS, 32'hFF);
  case_command(CMD_JOIN, joiner_bit, 1'b0, "JOIN");
  case_data(joiner_bit);
  case_state(joiner, LINE_JOINING, "after the JOIN boundary");

  // The joiner sends only on sync symbols. On one data symbol an active
  // line is silent as well, and only that line collapses.
  syncs = 0;
  complete = case_model_batch_complete(joiner_bit);
  while (!complete && syncs < CASE_SYNC_LIMIT) begin
    silent = joiner_bit;
    if (syncs == ACTIVE_SILENT_AT) silent |= dropping_bit;
    case_data(silent);
    case_state(joiner, LINE_JOINING, $sformatf("data symbol %0d of the batch", syncs));
    case_stat(joiner, STAT_COLLAPSE_COUNT, value);
    if (value != 0) fail($sformatf("joiner counted %0d collapsed tones on a data symbol", value));
    if (syncs == ACTIVE_SILENT_AT) begin
      case_state(dropping, LINE_FROZEN, "active line silent on a data symbol");
      case_event(EVENT_LEAVE_DISORDER, 1'b1, "active line silent on a data symbol");
      reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_LEAVE_DISORDER));

      // the fold pass of the frozen line starts at the next boundary
      case_data(joiner_bit);
      wait_pass_done(PASS_BOUND);
      reg_read(REG_LINE_EFFECTIVE, value);
      if (value[dropping]) fail("the collapsed active line is still effective");
    end else begin
      case_event(EVENT_LEAVE_DISORDER, 1'b0, $sformatf("data symbol %0d of the batch", syncs));
    end
    case_sync();
    syncs++;
    complete = case_model_batch_complete(joiner_bit);
  end
  if (!complete) begin
    fail($sformatf("batch not complete in the model after %0d sync symbols", syncs));
  end

  // the next boundary activates the joiner
  case_data();
  case_state(joiner, LINE_ACTIVE, "after the completing pass");
  case_state(dropping, LINE_FROZEN, "after the completing pass");
  case_event(EVENT_JOIN_DONE, 1'b1, "after the completing pass");
  case_event(EVENT_LEAVE_DISORDER, 1'b0, "after the completing pass");
  reg_read(REG_LINE_EFFECTIVE, value);
  if (!value[joiner]) fail("the joined line is not effective");
  $display("joiner silent on data symbols became ACTIVE after %0d sync symbols", syncs);
  check_coef_image(case_tones);
  check_tap_image(case_tones);
endtask

// ----------------------------------------------------------------------------
// JOIN with the FEQ disabled
// ----------------------------------------------------------------------------
task automatic test_join_feq_off();
  /*verilator no_inline_task*/
  int unsigned        joiner;
  int unsigned        other;
  line_set_t          joiner_bit;
  line_set_t          other_bit;
  logic        [31:0] value;

  joiner     = NUM_LINES - 1;
  other      = NUM_LINES - 2;
  joiner_bit = line_set_t'(1 << joiner);
  other_bit  = line_set_t'(1 << other);
  case_bring_up(256, ALL_LINES & ~(joiner_bit | other_bit));
  set_feq(1'b0);
  case_data();

  case_command(CMD_JOIN, joiner_bit, 1'b1, "JOIN with FEQ_EN 0");
  case_command(CMD_JOIN, joiner_bit | other_bit, 1'b1, "JOIN of two lines with FEQ_EN 0");
  reg_read(REG_LINE_PENDING, value);
  if (value[15:0] != 0) fail($sformatf("LINE_PENDING 0x%04h after refused JOINs", value[15:0]));
  case_data();
  case_state(joiner, LINE_IDLE, "refused JOIN");
  case_batch_flag(1'b0, "refused JOIN");

  // REJOIN needs no FEQ
  case_command(CMD_REJOIN, other_bit, 1'b0, "REJOIN with FEQ_EN 0");
  case_data();
  case_state(other, LINE_ACTIVE, "REJOIN with FEQ_EN 0");

  // the same JOIN once the FEQ is on
  set_feq(1'b1);
  reg_write(REG_EVENT_STATUS, 32'hFF);
  case_command(CMD_JOIN, joiner_bit, 1'b0, "JOIN with FEQ_EN 1");
  case_data();
  if (JOIN_EN) begin
    case_state(joiner, LINE_JOINING, "JOIN with FEQ_EN 1");
    case_batch_flag(1'b1, "JOIN with FEQ_EN 1");
  end else begin
    case_state(joiner, LINE_IDLE, "JOIN without the joining estimator");
    case_sync();
    case_data();
    case_state(joiner, LINE_ACTIVE, "after the clearing pass");
    case_event(EVENT_JOIN_DONE, 1'b1, "after the clearing pass");
    case_entries_cleared(joiner_bit, "after the clearing pass");
  end
  check_coef_image(case_tones);
endtask

// ----------------------------------------------------------------------------
// Refused commands, a growing batch, LEAVE of a joiner, malformed syncs
// ----------------------------------------------------------------------------
task automatic join_refusals_batch();
  /*verilator no_inline_task*/
  int unsigned        first;
  int unsigned        second;
  int unsigned        rejoining;
  int unsigned        outsider;
  line_set_t          first_bit;
  line_set_t          second_bit;
  line_set_t          rejoining_bit;
  line_set_t          outsider_bit;
  int                 records       [2];
  int                 epoch_before;
  int                 syncs;
  logic        [31:0] value;

  first         = NUM_LINES / 4 + 1;
  second        = NUM_LINES / 2 + 1;
  rejoining     = NUM_LINES / 2 - 1;
  outsider      = NUM_LINES - 1;
  first_bit     = line_set_t'(1 << first);
  second_bit    = line_set_t'(1 << second);
  rejoining_bit = line_set_t'(1 << rejoining);
  outsider_bit  = line_set_t'(1 << outsider);
  case_bring_up(256, ALL_LINES & ~(first_bit | second_bit | rejoining_bit | outsider_bit));

  // a second JOIN and a REJOIN before the first boundary
  case_command(CMD_JOIN, first_bit, 1'b0, "first JOIN");
  case_command(CMD_JOIN, second_bit, 1'b0, "second JOIN before the boundary");
  case_command(CMD_REJOIN, rejoining_bit, 1'b0, "REJOIN beside a pending JOIN");
  case_data();
  case_state(first, LINE_JOINING, "first JOIN");
  case_state(second, LINE_JOINING, "second JOIN");
  case_state(rejoining, LINE_ACTIVE, "REJOIN beside a pending JOIN");
  case_batch_flag(1'b1, "batch started");

  // refusals while the batch runs
  case_command(CMD_JOIN, outsider_bit, 1'b1, "JOIN while a batch runs");
  case_command(CMD_REJOIN, outsider_bit, 1'b1, "REJOIN while a batch runs");
  case_command(CMD_JOIN, first_bit, 1'b1, "JOIN of a joining line");
  case_command(CMD_LEAVE, outsider_bit, 1'b1, "LEAVE of an idle line");

  // seeding and two contributions
  repeat (SEEDING_SYNCS + 2) case_sync();
  records[0] = case_model_record(first);
  records[1] = case_model_record(second);
  if (records[0] == 0 || records[0] == int'(CASE_RECORD_FULL)) begin
    fail($sformatf("record 0x%04h of line %0d is not partial", records[0], first));
  end

  // a malformed sync symbol starts no pass and moves no record
  epoch_before = cwk_model_epoch();
  case_symbol(sync_symbol(), '0, 0, 0, '0, FRAME_WRONG_TONE, case_tones * NUM_BEATS / 2);
  wait_traffic();
  repeat (CASE_SETTLE) @(posedge tb.clk);
  reg_observe(REG_STATUS, value);
  if (value[STATUS_PASS]) fail("a pass runs after a malformed sync symbol with no row to clear");
  reg_read(REG_EPOCH, value);
  reg_read(REG_PASS_COUNT, value);
  if (cwk_model_epoch() != epoch_before)
    fail("the model stepped its epoch on the malformed symbol");
  if (case_model_record(first) != records[0] || case_model_record(second) != records[1]) begin
    fail("the model changed a record on the malformed symbol");
  end
  check_coef_image(case_tones);
  case_state(first, LINE_JOINING, "malformed sync symbol");

  // LEAVE of a joiner, then a malformed sync symbol whose pass only clears
  case_command(CMD_LEAVE, second_bit, 1'b0, "LEAVE of a joining line");
  if (case_nonzero_entries(second_bit) == 0) begin
    fail("no entry of the leaving line is nonzero, so its clear cannot be seen");
  end
  reg_write(REG_EVENT_STATUS, 32'hFF);
  epoch_before = cwk_model_epoch();
  case_symbol(sync_symbol(), '0, 0, 0, '0, FRAME_WRONG_GROUP, case_tones * NUM_BEATS - 3);
  wait_traffic();
  wait_pass_done(PASS_BOUND);
  if (cwk_model_epoch() != (epoch_before + 1) % 256) begin
    fail("no clearing pass after the malformed sync symbol");
  end
  case_state(second, LINE_IDLE, "LEAVE of a joining line");
  case_state(first, LINE_JOINING, "LEAVE of the other joiner");
  case_event(EVENT_LEAVE_DISORDER, 1'b0, "LEAVE of a joining line");
  case_entries_cleared(second_bit, "LEAVE of a joining line");
  if (case_model_record(first) != records[0]) begin
    fail("the model changed a record on the malformed clearing symbol");
  end
  check_coef_image(case_tones);
  check_tap_image(case_tones);

  // the batch completes without the leaver
  case_run_batch(first_bit, '0, syncs);
  $display("batch completed %0d sync symbols after the LEAVE", syncs);
  case_event(EVENT_JOIN_DONE, 1'b1, "batch completed");
  case_state(second, LINE_IDLE, "batch completed");
  case_batch_flag(1'b0, "batch completed");
  case_entries_cleared(second_bit, "batch completed", first_bit);
  check_coef_image(case_tones);
  case_command(CMD_REJOIN, outsider_bit, 1'b0, "REJOIN once the batch is over");
  case_data();
  case_state(outsider, LINE_ACTIVE, "REJOIN once the batch is over");
endtask

// Without the joining estimator JOIN is a row clear and a later activation
task automatic join_refusals_clear();
  /*verilator no_inline_task*/
  int unsigned joiner;
  int unsigned outsider;
  line_set_t   joiner_bit;
  line_set_t   outsider_bit;
  int          epoch_before;

  joiner       = NUM_LINES / 4 + 1;
  outsider     = NUM_LINES - 1;
  joiner_bit   = line_set_t'(1 << joiner);
  outsider_bit = line_set_t'(1 << outsider);
  case_bring_up(4096, ALL_LINES & ~(joiner_bit | outsider_bit));
  if (case_nonzero_entries(joiner_bit) == 0) fail("the joiner starts with no nonzero entry");

  case_command(CMD_JOIN, joiner_bit, 1'b0, "JOIN");
  case_data();
  case_state(joiner, LINE_IDLE, "JOIN keeps the state");
  case_batch_flag(1'b0, "JOIN without the joining estimator");
  case_command(CMD_JOIN, joiner_bit, 1'b1, "JOIN of a line in the clear set");
  case_command(CMD_REJOIN, joiner_bit, 1'b1, "REJOIN of a line in the clear set");
  case_command(CMD_REJOIN, outsider_bit, 1'b0, "REJOIN of another line");

  // the next sync symbol clears, with no row accepted
  epoch_before = cwk_model_epoch();
  reg_write(REG_EVENT_STATUS, 32'hFF);
  case_sync();
  if (cwk_model_epoch() != (epoch_before + 1) % 256) fail("no clearing pass after the JOIN");
  case_entries_cleared(joiner_bit, "clearing pass");
  check_coef_image(case_tones);
  case_state(joiner, LINE_IDLE, "after the clearing pass, before the boundary");
  case_event(EVENT_JOIN_DONE, 1'b0, "after the clearing pass, before the boundary");
  case_command(CMD_REJOIN, joiner_bit, 1'b1, "REJOIN between the clearing pass and activation");

  case_data();
  case_state(joiner, LINE_ACTIVE, "boundary after the clearing pass");
  case_event(EVENT_JOIN_DONE, 1'b1, "boundary after the clearing pass");
  case_command(CMD_JOIN, joiner_bit, 1'b1, "JOIN of an active line");
  case_entries_cleared(joiner_bit, "after activation");
endtask

task automatic test_join_refusals();
  /*verilator no_inline_task*/
  if (JOIN_EN) join_refusals_batch();
  else join_refusals_clear();
endtask

// ----------------------------------------------------------------------------
// A collapse that reaches a quarter on the last tone of a symbol
// ----------------------------------------------------------------------------
// Row L is zero, so L's output is its own input and collapses when L is
// silent, while column L is applied to every other line and shows the mask
// in the next symbol's outputs.
task automatic test_collapse_last_tone();
  /*verilator no_inline_task*/
  int unsigned              line;
  line_set_t                line_bit;
  int unsigned              quarter;
  int unsigned              row;
  int unsigned              column;
  logic        [DATA_W-1:0] word;
  logic        [      31:0] value;

  line     = NUM_LINES - 1;
  line_bit = line_set_t'(1 << line);
  case_bring_up(0, ALL_LINES);
  quarter = case_tones / 4;
  for (int unsigned t = 0; t < case_tones; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      word = gen_coef_word(rng, 4096);
      for (int k = 0; k < NUM_LANES; k++) begin
        pair_of_slot(w, k, row, column);
        if (row == line) word[32*k+:32] = '0;
      end
      tb.u_coef_ram.poke(t * COEF_STRIDE + w, word);
      cwk_model_ram_write(MODEL_RAM_COEF, int'(t * COEF_STRIDE + w), word);
    end
  end
  if (case_nonzero_entries(line_bit) == 0) fail("column of the collapsing line is all zero");
  case_data();

  // one tone short of a quarter keeps the line
  reg_write(REG_EVENT_STATUS, 32'hFF);
  if (quarter > 1) begin
    case_symbol(data_symbol(), line_bit, case_tones - quarter + 1, 0, line_bit);
    case_symbol(data_symbol());
    wait_traffic();
    case_state(line, LINE_ACTIVE, "a quarter less one tone");
    case_event(EVENT_LEAVE_DISORDER, 1'b0, "a quarter less one tone");
    reg_read(REG_LINE_EFFECTIVE, value);
    if (!value[line]) fail("line left the effective set one tone short of a quarter");
  end

  // a quarter on the last tone, and the next symbol right behind it
  case_symbol(data_symbol(), line_bit, case_tones - quarter, 0, line_bit);
  case_symbol(data_symbol());
  wait_traffic();
  reg_read(REG_LINE_EFFECTIVE, value);
  if (value[line]) fail("line still effective in the symbol after its collapse");
  case_state(line, LINE_FROZEN, "a quarter on the last tone");
  case_event(EVENT_LEAVE_DISORDER, 1'b1, "a quarter on the last tone");
  case_stat(line, STAT_COLLAPSE_COUNT, value);
  wait_pass_done(PASS_BOUND);
  case_data();
  check_coef_image(case_tones);
endtask

// ----------------------------------------------------------------------------
// An impulse on every line's sync symbol at once
// ----------------------------------------------------------------------------
task automatic test_impulse_all_lines();
  /*verilator no_inline_task*/
  logic        [DATA_W-1:0] snapshot     [];
  logic        [      31:0] average      [NUM_LINES];
  logic        [      31:0] accepted     [NUM_LINES];
  logic        [      31:0] gated        [NUM_LINES];
  logic        [      31:0] value;
  logic        [      31:0] passes;
  logic        [      31:0] gate;
  int                       epoch_before;
  int unsigned              moved;

  case_bring_up(256, ALL_LINES);
  for (int r = 0; r < NUM_STEP_EXP_REGS; r++) reg_write(REG_STEP_EXP0 + 12'(4 * r), CASE_STEP_EXP);
  repeat (SEEDING_SYNCS + 1) case_sync();

  // a clean sync symbol moves coefficients at this step size
  case_snapshot(snapshot);
  case_sync();
  moved = case_changed_words(snapshot);
  $display("a clean sync symbol moved %0d coefficient words", moved);
  if (moved == 0)
    fail("a clean sync symbol moved no coefficient, so the impulse case shows nothing");

  case_snapshot(snapshot);
  for (int line = 0; line < NUM_LINES; line++) begin
    case_stat(line, STAT_ENERGY_AVG, average[line]);
    case_stat(line, STAT_ACCEPTED_COUNT, accepted[line]);
    case_stat(line, STAT_GATED_COUNT, gated[line]);
  end
  reg_read(REG_PASS_COUNT, passes);
  reg_read(REG_GATE, gate);
  epoch_before = cwk_model_epoch();

  // impulse on every line, a first refusal that lifts each average by the
  // margin
  case_symbol(sync_symbol(), '0, 0, CASE_IMPULSE_NOISE);
  wait_traffic();
  repeat (CASE_SETTLE) @(posedge tb.clk);
  reg_observe(REG_STATUS, value);
  if (value[STATUS_PASS]) fail("a pass runs after the impulse");
  if (cwk_model_pass_pending() != 0) fail("the model started a pass after the impulse");
  reg_read(REG_PASS_COUNT, value);
  if (value != passes) fail($sformatf("PASS_COUNT went from %0d to %0d", passes, value));
  reg_read(REG_EPOCH, value);
  for (int line = 0; line < NUM_LINES; line++) begin
    case_stat(line, STAT_ENERGY_AVG, value);
    if (value != average[line] + 32'(gate[7:0])) begin
      fail($sformatf("line %0d average went from %0d to %0d, margin %0d", line, average[line],
                     value, gate[7:0]));
    end
    case_stat(line, STAT_ACCEPTED_COUNT, value);
    if (value != accepted[line]) fail($sformatf("line %0d row accepted under the impulse", line));
    case_stat(line, STAT_GATED_COUNT, value);
    if (value != gated[line] + 1) fail($sformatf("line %0d row not gated under the impulse", line));
  end
  moved = case_changed_words(snapshot);
  if (moved != 0) fail($sformatf("%0d coefficient words moved under the impulse", moved));
  check_coef_image(case_tones);
  check_tap_image(case_tones);

  // the next clean sync symbol is judged against the lifted averages
  case_sync();
  if (cwk_model_epoch() != (epoch_before + 1) % 256) fail("no pass after the clean sync symbol");
  for (int line = 0; line < NUM_LINES; line++) begin
    case_stat(line, STAT_ACCEPTED_COUNT, value);
    if (value != accepted[line] + 1) begin
      fail($sformatf("line %0d row not accepted after the impulse", line));
    end
  end
  check_coef_image(case_tones);
  check_tap_image(case_tones);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic dispatch_join_cases(input string name, output bit found);
  /*verilator no_inline_task*/
  case (name)
    "join_collapse", "join_silent", "join_feq_off", "join_refusals", "collapse_last_tone",
        "impulse_all_lines":
    found = 1'b1;
    default: found = 1'b0;
  endcase
  if (!found) return;

  // These cases take JOIN as the interface specification gives it, whatever
  // the release default of the model.
  cwk_model_set_join_built(1);
  case (name)
    "join_collapse":      test_join_collapse();
    "join_silent":        test_join_silent();
    "join_feq_off":       test_join_feq_off();
    "join_refusals":      test_join_refusals();
    "collapse_last_tone": test_collapse_last_tone();
    default:              test_impulse_all_lines();
  endcase
endtask
