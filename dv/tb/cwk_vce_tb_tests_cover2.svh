// ============================================================================
// cwk_vce_tb_tests_cover2.svh : rare meetings of host writes and commits
// ============================================================================

// Fold set of the model, to know when a frozen line may rejoin
import "DPI-C" cwk_model_fold_set = function int cover2_model_fold_set();

localparam int COVER2_TONES = 4;
localparam int COVER2_MAGNITUDE = 2048;
localparam int COVER2_PORT_LIMIT = 20_000;
localparam int COVER2_RACE_EARLY = 24;
localparam int COVER2_RACE_LATE = 16;
localparam int COVER2_RACE_PHASES = 4;
localparam int COVER2_COLLAPSE_EARLY = 12;
localparam int COVER2_COLLAPSE_LATE = 2;
localparam int COVER2_FOLD_SYMBOLS = 24;

// ============================================================================
// Port records
// ============================================================================
// Every coefficient RAM access and every egress beat is logged with its
// cycle, numbered as tb.cycle reads at the falling edge.
typedef struct {
  longint unsigned cycle;
  bit              write;
  int unsigned     address;
} cover2_access_t;

typedef struct {
  longint unsigned cycle;
  tuser_out_t      user;
} cover2_egress_t;

cover2_access_t cover2_accesses[$];
cover2_egress_t cover2_egress[$];
bit cover2_logging = 1'b0;
bit cover2_logger_started = 1'b0;

task automatic cover2_log_start();
  /*verilator no_inline_task*/
  cover2_accesses.delete();
  cover2_egress.delete();
  cover2_logging = 1'b1;
  if (cover2_logger_started) return;
  cover2_logger_started = 1'b1;
  fork
    forever begin
      @(negedge tb.clk);
      if (cover2_logging && tb.rst_n) begin
        if (tb.coef_ram_rd_en === 1'b1) begin
          cover2_accesses.push_back('{tb.cycle, 1'b0, int'(tb.coef_ram_rd_addr)});
        end
        if (tb.coef_ram_wr_en === 1'b1) begin
          cover2_accesses.push_back('{tb.cycle, 1'b1, int'(tb.coef_ram_wr_addr)});
        end
        if (tb.m_axis_tvalid === 1'b1 && tb.m_axis_tready === 1'b1) begin
          cover2_egress.push_back('{tb.cycle, tuser_out_t'(tb.m_axis_tuser)});
        end
      end
    end
  join_none
endtask

// First and last logged access of one kind to words first..last of the RAM,
// within cycles from..to, and their count
function automatic void cover2_span(input bit write, input int unsigned first,
                                    input int unsigned last, input longint unsigned from,
                                    input longint unsigned to, output longint unsigned earliest,
                                    output longint unsigned latest, output int unsigned count);
  earliest = 0;
  latest   = 0;
  count    = 0;
  foreach (cover2_accesses[n]) begin
    if (cover2_accesses[n].write != write) continue;
    if (cover2_accesses[n].address < first || cover2_accesses[n].address > last) continue;
    if (cover2_accesses[n].cycle < from || cover2_accesses[n].cycle > to) continue;
    if (count == 0) earliest = cover2_accesses[n].cycle;
    latest = cover2_accesses[n].cycle;
    count++;
  end
endfunction

// Waits for an access to one word, from the falling edge after the call
task automatic cover2_wait_access(input bit write, input int unsigned address,
                                  output longint unsigned cycle, output bit seen);
  /*verilator no_inline_task*/
  seen  = 1'b0;
  cycle = 0;
  for (int n = 0; n < COVER2_PORT_LIMIT && !seen; n++) begin
    @(negedge tb.clk);
    if (write && tb.coef_ram_wr_en === 1'b1 && int'(tb.coef_ram_wr_addr) == address) seen = 1'b1;
    if (!write && tb.coef_ram_rd_en === 1'b1 && int'(tb.coef_ram_rd_addr) == address) seen = 1'b1;
  end
  cycle = tb.cycle;
  if (!seen) fail($sformatf("no %s of coefficient word %0d", write ? "write" : "read", address));
endtask

// Waits for an ingress (egress) beat with TLAST to be accepted
task automatic cover2_wait_last(input bit egress, output longint unsigned cycle);
  /*verilator no_inline_task*/
  bit seen;
  seen = 1'b0;
  for (int n = 0; n < COVER2_PORT_LIMIT && !seen; n++) begin
    @(negedge tb.clk);
    if (egress) seen = tb.m_axis_tvalid === 1'b1 && tb.m_axis_tready === 1'b1 && tb.m_axis_tlast;
    else seen = tb.s_axis_tvalid === 1'b1 && tb.s_axis_tready === 1'b1 && tb.s_axis_tlast;
  end
  cycle = tb.cycle;
  if (!seen) fail($sformatf("no %s beat with TLAST", egress ? "egress" : "ingress"));
endtask

// Epoch tag of a tone of a symbol as it left; -1 when it did not leave
function automatic int cover2_tag(input int unsigned symbol, input int unsigned tone);
  foreach (cover2_egress[n]) begin
    if (int'(cover2_egress[n].user.in.symbol) == int'(symbol & 32'hFFFF) &&
        int'(cover2_egress[n].user.in.tone) == int'(tone) && !cover2_egress[n].user.bypass) begin
      return int'(cover2_egress[n].user.epoch);
    end
  end
  return -1;
endfunction

function automatic logic [DATA_W-1:0] cover2_new_word(input int unsigned address);
  bit   [DATA_W-1:0] old_word;
  logic [DATA_W-1:0] word;
  cwk_model_ram_read(MODEL_RAM_COEF, int'(address), old_word);
  do word = gen_coef_word(rng, COVER2_MAGNITUDE); while (word == old_word);
  return word;
endfunction

task automatic cover2_host_setup(input int unsigned address, input logic [DATA_W-1:0] word);
  /*verilator no_inline_task*/
  reg_write(REG_HOST_ADDR, host_address(MODEL_RAM_COEF, address));
  for (int part = 0; part < NUM_HOST_DATA_REGS; part++) begin
    reg_write(REG_HOST_WDATA0 + 12'(4 * part), word[32*part+:32]);
  end
endtask

// Lines in service with unity taps, and seeded for update passes
task automatic cover2_pass_bring_up();
  /*verilator no_inline_task*/
  case_bring_up(COVER2_MAGNITUDE / 8, ALL_LINES);
  for (int r = 0; r < NUM_STEP_EXP_REGS; r++) reg_write(REG_STEP_EXP0 + 12'(4 * r), CASE_STEP_EXP);
  repeat (SEEDING_SYNCS + 1) case_sync();
  if (cwk_model_epoch() == 0) fail("no update pass ran after the seeding sync symbols");
endtask

// ============================================================================
// Host coefficient write to a tone in flight
// ============================================================================
// The HOST_CMD write is aimed just after the canceller's read of the tone's
// first word, and names a word that the canceller reads later in the same
// tone. The tone leaves with the old word and the next symbol uses the new
// one, which the model checks.
task automatic test_cover2_host_flight();
  /*verilator no_inline_task*/
  int unsigned                  tones;
  int unsigned                  targets      [2][2];
  int unsigned                  tone;
  int unsigned                  word_index;
  int unsigned                  address;
  int unsigned                  count;
  longint unsigned              first_read;
  longint unsigned              command;
  longint unsigned              word_read;
  longint unsigned              flight_end;
  longint unsigned              host_written;
  longint unsigned              unused;
  logic            [DATA_W-1:0] word;
  bit                           seen;
  bit                           error;

  tones   = min_int(COVER2_TONES, MAX_TONES);
  targets = '{'{1 % tones, COEF_WORDS - 1}, '{tones - 1, COEF_WORDS / 2}};
  set_tone_count(tones);
  backdoor_taps(tones, TAPS_UNITY);
  backdoor_coefs(tones, COVER2_MAGNITUDE);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);
  send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
  wait_traffic();

  foreach (targets[i]) begin
    tone       = targets[i][0];
    word_index = targets[i][1];
    address    = tone * COEF_STRIDE + word_index;
    word       = cover2_new_word(address);
    cover2_host_setup(address, word);
    cover_idle();
    cover2_log_start();

    // write aimed into the flight of the tone
    fork
      send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
      begin
        cover2_wait_access(1'b0, tone * COEF_STRIDE, first_read, seen);
        command = first_read + 3;
        cover_write_at(command, REG_HOST_CMD, 32'd1, 1'b1, error);
      end
    join
    if (error) fail($sformatf("host write to tone %0d in flight refused", tone));
    host_wait();
    wait_traffic();
    cover2_logging = 1'b0;

    // order on the RAM ports
    cover2_span(1'b0, address, address, command, tb.cycle, unused, word_read, count);
    if (count == 0)
      fail($sformatf("tone %0d word %0d not read after the host write", tone, word_index));
    cover2_span(1'b0, tone * COEF_STRIDE, tone * COEF_STRIDE + COEF_WORDS - 1, first_read, tb.cycle,
                unused, flight_end, count);
    cover2_span(1'b1, address, address, command, tb.cycle, host_written, unused, count);
    if (count != 1) fail($sformatf("host word written %0d times", count));
    else if (host_written <= flight_end) begin
      fail($sformatf(
           "host write in cycle %0d, before the tone's last read in cycle %0d",
           host_written,
           flight_end
           ));
    end
    $display("tone %0d word %0d: HOST_CMD in cycle %0d, word read in %0d, written in %0d", tone,
             word_index, command, word_read, host_written);

    if (tb.u_coef_ram.peek(address) !== word) begin
      fail($sformatf("tone %0d word %0d does not hold the host word", tone, word_index));
    end

    // the next symbol uses the new word
    send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
    wait_traffic();
  end
  check_coef_image(tones);
endtask

// ============================================================================
// Host coefficient write to a tone read but not committed by the pass
// ============================================================================
// After the sync symbol has left, every coefficient read is the pass's. The
// HOST_CMD write is aimed after the pass's read of a chosen word of the tone.
// The model writes a host word into every image it holds, so the checked
// write already gives the specified outcome: the host word stays.
task automatic test_cover2_host_uncommitted();
  /*verilator no_inline_task*/
  int unsigned                  plans        [3][3];
  int unsigned                  tone;
  int unsigned                  trigger;
  int unsigned                  address;
  int unsigned                  count;
  longint unsigned              egress_end;
  longint unsigned              trigger_read;
  longint unsigned              command;
  longint unsigned              commit_first;
  longint unsigned              commit_last;
  longint unsigned              host_written;
  longint unsigned              unused;
  logic            [DATA_W-1:0] word;
  bit                           seen;
  bit                           error;

  cover2_pass_bring_up();

  // tone, word read before the write, word written
  plans = '{
      '{2 % case_tones, COEF_WORDS - 1, 0},
      '{(case_tones / 2 + 1) % case_tones, 0, COEF_WORDS - 1},
      '{case_tones - 1, COEF_WORDS / 2, COEF_WORDS / 2}
  };
  foreach (plans[i]) begin
    tone    = plans[i][0];
    trigger = tone * COEF_STRIDE + plans[i][1];
    address = tone * COEF_STRIDE + plans[i][2];
    word    = cover2_new_word(address);
    cover2_host_setup(address, word);
    cover2_log_start();

    fork
      case_symbol(sync_symbol());
      begin
        cover2_wait_last(1'b1, egress_end);
        cover2_wait_access(1'b0, trigger, trigger_read, seen);
        command = trigger_read + 3;
        cover_write_at(command, REG_HOST_CMD, 32'd1, 1'b1, error);
      end
    join
    if (error) fail($sformatf("host write to tone %0d during the pass refused", tone));
    host_wait();
    wait_pass_done(PASS_BOUND);
    wait_traffic();
    cover2_logging = 1'b0;

    // the commit of the tone after the access phase, then the host write
    cover2_span(1'b1, address, address, command, tb.cycle, unused, host_written, count);
    if (count != 2) fail($sformatf("tone %0d: host word written %0d times", tone, count));
    cover2_span(1'b1, tone * COEF_STRIDE, tone * COEF_STRIDE + COEF_WORDS - 1, egress_end,
                host_written - 1, commit_first, commit_last, count);
    if (count != COEF_WORDS) begin
      fail($sformatf("tone %0d: %0d words written before the host write", tone, count));
    end else if (commit_first <= command) begin
      fail($sformatf(
           "tone %0d committed in cycle %0d, before the HOST_CMD access phase in %0d",
           tone,
           commit_first,
           command
           ));
    end
    $display(
        "tone %0d: read of word %0d in cycle %0d, HOST_CMD in %0d, commit %0d to %0d, host write in %0d",
        tone, plans[i][1], trigger_read, command, commit_first, commit_last, host_written);
    if (tb.u_coef_ram.peek(address) !== word) begin
      fail($sformatf(
           "tone %0d word %0d does not hold the host word after the pass", tone, plans[i][2]));
    end
  end
  check_coef_image(case_tones);
  case_data();
endtask

// ============================================================================
// Commit ready in the cycle of the tone's first beat
// ============================================================================
// The first commit write of tone 0 after a sync symbol is measured on an
// idle block, and a data symbol is then started at offsets around it, with
// the sync symbol itself started at several phases from the falling edge
// seen, so the pass's slots shift against the data symbol. A first beat
// before the race, or at it, passes with the old tag and the commit waits for
// the tone to leave flight. A later one is held and leaves with the new tag.
// The model checks the data against the tag seen.
task automatic test_cover2_commit_race();
  /*verilator no_inline_task*/
  longint unsigned last_in;
  longint unsigned commit;
  longint unsigned commit_last;
  longint unsigned reads_last;
  longint unsigned reads_first;
  longint unsigned first;
  longint unsigned delay;
  longint unsigned start;
  longint unsigned unused;
  int unsigned     symbol;
  int unsigned     count;
  int              old_tag;
  int              tag;
  int              first_new;
  int unsigned     old_seen;
  int unsigned     new_seen;
  bit              seen;
  bit              late;

  cover2_pass_bring_up();

  // commit delay on an idle block
  fork
    case_symbol(sync_symbol());
    begin
      cover2_wait_last(1'b0, last_in);
      cover2_wait_access(1'b1, 0, commit, seen);
    end
  join
  delay = commit - last_in;
  $display("commit of tone 0 starts %0d cycles after the sync symbol's last beat", delay);
  wait_pass_done(PASS_BOUND);
  wait_traffic();

  old_seen = 0;
  new_seen = 0;
  for (int phase = 0; phase < COVER2_RACE_PHASES; phase++) begin
    first_new = COVER2_RACE_LATE + 1;
    for (int offset = -COVER2_RACE_EARLY; offset <= COVER2_RACE_LATE; offset++) begin
      old_tag      = cwk_model_epoch();
      cover2_log_start();
      cover_plan(start);
      cover_until(start + longint'(phase), late);
      fork
        case_symbol(sync_symbol());
        begin
          cover2_wait_last(1'b0, last_in);
          first = last_in + delay + longint'(offset);
          cover_until(first - 1, late);
          if (late)
            fail($sformatf("offset %0d: data symbol cannot start in cycle %0d", offset, first));
          symbol = data_symbol();
          send_symbol(symbol, case_tones, ALL_LINES, DATA_RANDOM);
        end
      join
      wait_traffic();
      wait_pass_done(PASS_BOUND);
      cover2_logging = 1'b0;

      // tag of tone 0 and the order of its reads and commit
      tag = cover2_tag(symbol, 0);
      cover2_span(1'b1, 0, COEF_WORDS - 1, last_in, tb.cycle, commit, commit_last, count);
      cover2_span(1'b0, 0, COEF_WORDS - 1, first, tb.cycle, reads_first, reads_last, count);
      if (tag == old_tag) begin
        old_seen++;
        if (offset > first_new) fail($sformatf("offset %0d: old tag after a new one", offset));
        if (commit <= reads_last) begin
          fail($sformatf(
               "offset %0d: old tag, yet the commit started in cycle %0d before the last read in %0d",
               offset,
               commit,
               reads_last
               ));
        end
      end else if (tag == (old_tag + 1) % 256) begin
        new_seen++;
        if (first_new > offset) first_new = offset;
        cover2_span(1'b0, 0, COEF_WORDS - 1, commit_last, tb.cycle, reads_first, unused, count);
        if (count < COEF_WORDS) begin
          fail($sformatf("offset %0d: new tag, yet tone 0 was read within its commit", offset));
        end
      end else begin
        fail($sformatf("offset %0d: tone 0 left with tag %0d, epoch %0d", offset, tag, old_tag));
      end
    end
    $display("phase %0d: tone 0 kept the old tag up to offset %0d", phase, first_new - 1);
  end
  if (old_seen == 0 || new_seen == 0) begin
    fail($sformatf("the sweep saw %0d old and %0d new tags, so no race was met", old_seen, new_seen
         ));
  end
  check_coef_image(case_tones);
endtask

// ============================================================================
// Collapse in the cycle after a LINE_CMD access phase
// ============================================================================
// Line 1 sends zero from tone 0, so it collapses on the first tone's result.
// LEAVE is aimed at cycles around the rise of irq for LEAVE_DISORDER. A
// command checked before the finding is taken (the line is ACTIVE), and one
// checked in the finding's cycle or later meets FROZEN and is refused. The
// model cannot time the check against the collapse, so the bus write
// bypasses it. A refused command is handed to the model after the symbol,
// which then judges it against FROZEN. An accepted LEAVE of a line that has
// become FROZEN changes nothing at the boundary, so the model is not told.
task automatic test_cover2_collapse_cmd();
  /*verilator no_inline_task*/
  int unsigned            tones;
  int unsigned            line;
  line_set_t              line_bit;
  line_set_t              steady;
  longint unsigned        first;
  longint unsigned        rise;
  longint unsigned        command;
  int                     rise_offset;
  int                     last_taken;
  int                     first_refused;
  logic            [31:0] value;
  logic            [31:0] pending;
  bit                     error;
  bit                     refused;

  tones      = min_int(COVER2_TONES, MAX_TONES);
  case_tones = tones;
  line       = 1;
  line_bit   = line_set_t'(1 << line);
  steady     = line_set_t'(1);
  set_tone_count(tones);
  backdoor_taps(tones, TAPS_UNITY);
  backdoor_coefs(tones, 0);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, steady | line_bit);
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_LEAVE_DISORDER));

  last_taken    = -1000;
  first_refused = 1000;
  for (int trial = -1; trial <= COVER2_COLLAPSE_EARLY + COVER2_COLLAPSE_LATE; trial++) begin
    cover2_restore_line(line, steady);
    cover_idle();
    cover_plan(first);

    // the first trial only measures the rise of irq
    fork
      cover2_send_silent_at(first, line_bit, steady);
      if (trial >= 0) begin
        command = first + longint'(rise_offset) - longint'(COVER2_COLLAPSE_EARLY) + longint'(trial);
        cover_write_at(command, REG_LINE_CMD, {13'd0, CMD_LEAVE, line_bit}, 1'b0, error);
      end
      cover_irq_rise(first + 1, 400, rise);
    join
    cover_idle();
    if (trial < 0) begin
      reg_write(REG_EVENT_STATUS, 32'h0000_00FF);
      rise_offset = int'(rise - first);
      $display("irq rises %0d cycles after the first beat of the collapsing symbol", rise_offset);
      continue;
    end
    if (error) fail("LEAVE answered with PSLVERR");

    // outcome of the command
    reg_observe(REG_EVENT_STATUS, value);
    reg_observe(REG_LINE_PENDING, pending);
    refused = value[EVENT_CMD_ERROR];
    if (!value[EVENT_LEAVE_DISORDER]) fail("no LEAVE_DISORDER for the silent line");
    if (refused == pending[line]) begin
      fail($sformatf(
           "LEAVE %0d cycles from the irq rise: CMD_ERROR %0b and pending %0b",
           int'(command) - int'(rise),
           refused,
           pending[line]
           ));
    end
    if (refused) begin
      if (int'(command - rise) < first_refused) first_refused = int'(command - rise);
      check_write(REG_LINE_CMD, {13'd0, CMD_LEAVE, line_bit}, 4'hF, error);
    end else if (int'(command - rise) > last_taken) begin
      last_taken = int'(command - rise);
    end
    $display("LEAVE with access phase %0d cycles from the irq rise: %s", int'(command - rise),
             refused ? "refused" : "taken");

    // the model's verdict and the line's state after the next boundary
    case_symbol(data_symbol(), '0, 0, 0, steady);
    wait_traffic();
    reg_read(REG_EVENT_STATUS, value);
    case_state(line, LINE_FROZEN, "collapse after a LEAVE");
    reg_read(REG_LINE_PENDING, value);
    reg_write(REG_EVENT_STATUS, 32'h0000_00FF);
  end
  if (last_taken >= first_refused) begin
    fail($sformatf(
         "LEAVE taken %0d cycles from the irq rise, yet refused at %0d", last_taken, first_refused
         ));
  end
  if (last_taken == -1000 || first_refused == 1000) fail("the sweep did not cross the collapse");
  else
    $display("LEAVE is judged against FROZEN from %0d cycles before the irq rise", -first_refused);
  reg_write(REG_EVENT_ENABLE, 32'd0);
  check_irq();
endtask

// A symbol with the silent lines sending zero, started as cover_send_at does
task automatic cover2_send_silent_at(input longint unsigned first_cycle, input line_set_t silent,
                                     input line_set_t steady);
  /*verilator no_inline_task*/
  bit late;
  cover_until(first_cycle - 1, late);
  if (late) fail($sformatf("symbol cannot start in cycle %0d", first_cycle));
  case_symbol(data_symbol(), silent, 0, 0, steady);
  @(negedge tb.clk);
  if (!(tb.s_axis_tvalid && tb.s_axis_tready)) begin
    fail($sformatf("first beat not accepted in cycle %0d", first_cycle));
  end
endtask

// Brings a frozen line back: its fold boundary passes, then REJOIN
task automatic cover2_restore_line(input int unsigned line, input line_set_t steady);
  /*verilator no_inline_task*/
  logic [31:0] value;
  int          symbols;

  reg_read(REG_LINE_STATE, value);
  if (value[2*line+:2] == 2'(LINE_ACTIVE)) return;
  symbols = 0;
  while (((cover2_model_fold_set() >> line) & 1) != 0 && symbols < COVER2_FOLD_SYMBOLS) begin
    case_symbol(data_symbol(), '0, 0, 0, steady);
    symbols++;
    wait_traffic();
  end
  reg_read(REG_LINE_FOLD, value);
  if (value[line]) fail($sformatf("line %0d still in the fold set", line));
  line_cmd(CMD_REJOIN, line_set_t'(1 << line));
  case_symbol(data_symbol(), '0, 0, 0, steady);
  wait_traffic();
  case_state(line, LINE_ACTIVE, "REJOIN after the fold boundary");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic dispatch_cover2(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "cover_host_flight":      test_cover2_host_flight();
    "cover_host_uncommitted": test_cover2_host_uncommitted();
    "cover_commit_race":      test_cover2_commit_race();
    "cover_collapse_cmd":     test_cover2_collapse_cmd();
    default:                  found = 1'b0;
  endcase
endtask
