// ============================================================================
// cwk_vce_tb_tests_update.svh : update path and acceptance tests
// ============================================================================

// Channel calls that the model package does not import
import "DPI-C" function void cwk_chan_set_direct_taps(input int direct);
import "DPI-C" function real cwk_model_error_energy(input int line);

// ----------------------------------------------------------------------------
// Channel stimulus and residual measure
// ----------------------------------------------------------------------------
localparam real CHAN_NOISE_DB = -60.0;
localparam real CHAN_AMPLITUDE = 4096.0;
localparam real TARGET_DB = 45.0;
localparam real TARGET_SHARE = 0.95;
localparam real MATCH_DB = 1.0;
localparam real ROBUST_DB = 1.0;
localparam real LEAVE_DB = 3.0;
localparam real IMPULSE_SHARE = 0.1;
localparam real IMPULSE_ABOVE_DB = 20.0;
localparam int CHAN_STEP_EXP = 32'h0707_0707;
localparam logic [31:0] CHAN_UPDATE_CTRL = 32'h0005_0005;
localparam logic [31:0] CHAN_CLIP_TRACK = 32'h7FFF;
localparam logic [31:0] CHAN_GATE = 32'h0000_040C;
localparam int PASS_BOUND = 400_000;
localparam int SEEDING_SYNCS = 3;
localparam int FOLD_OFFSET = 8;

int unsigned chan_tones;

// Output and input line of lane k in word w of a tone
function automatic void pair_of_slot(input int unsigned word, input int unsigned lane,
                                     output int unsigned row, output int unsigned column);
  int unsigned beat;
  int unsigned cycle;
  int unsigned position;
  beat     = word / (4 * NUM_BEATS - 1);
  cycle    = word % (4 * NUM_BEATS - 1);
  position = (cycle < 4 * beat + lane) ? cycle : cycle + 1;
  row      = 4 * (position / 4) + lane;
  column   = 4 * beat + position % 4;
endfunction

function automatic logic [DATA_W-1:0] chan_tap_word(input int unsigned tone,
                                                    input int unsigned beat);
  logic [DATA_W-1:0] word;
  word = '0;
  for (int k = 0; k < NUM_LANES; k++) begin
    if (4 * beat + k < NUM_LINES)
      word[32*k+:32] = 32'(cwk_chan_tap(int'(4 * beat + k), int'(tone)));
  end
  return word;
endfunction

// Ideal coefficients at the given scale, or with first_order above zero the
// first-order estimate -first_order G, each part then moved by up to +-perturb
function automatic logic [DATA_W-1:0] chan_coef_word(
    input int unsigned tone, input int unsigned word_index, input int perturb,
    input int unsigned scale = 0, input real first_order = 0.0);
  logic        [DATA_W-1:0] word;
  int unsigned              row;
  int unsigned              column;
  logic        [      31:0] start;
  int                       part;
  word = '0;
  for (int k = 0; k < NUM_LANES; k++) begin
    pair_of_slot(word_index, k, row, column);
    if (row < NUM_LINES && column < NUM_LINES) begin
      if (first_order > 0.0) begin
        start = 32'(cwk_chan_first_order_coef(int'(row), int'(column), int'(tone), int'(scale),
                                              first_order));
      end else begin
        start = 32'(cwk_chan_ideal_coef(int'(row), int'(column), int'(tone), int'(scale)));
      end
      for (int half = 0; half < 2; half++) begin
        part = int'($signed(start[16*half+:16]));
        if (perturb > 0) part += rng_range(rng, -perturb, perturb);
        if (part > 32767) part = 32767;
        if (part < -32768) part = -32768;
        word[32*k+16*half+:16] = 16'(part);
      end
    end
  end
  return word;
endfunction

// Update settings of every acceptance run: STEP_EXP 7, BATCH_SHIFT 5, no
// leakage, FEQ_MU_SHIFT 5, no tracking clip, gate margin 9 dB and PERSIST 4
task automatic acceptance_settings();
  /*verilator no_inline_task*/
  for (int r = 0; r < NUM_STEP_EXP_REGS; r++) begin
    reg_write(REG_STEP_EXP0 + 12'(4 * r), CHAN_STEP_EXP);
  end
  reg_write(REG_UPDATE_CTRL, CHAN_UPDATE_CTRL);
  reg_write(REG_CLIP_TRACK, CHAN_CLIP_TRACK);
  reg_write(REG_GATE, CHAN_GATE);
endtask

// Channel taps from the direct paths and coefficients for them as
// chan_coef_word gives them, every tone group at one scale and every line in
// service
task automatic chan_bring_up(input int unsigned channel_seed, input int unsigned tones,
                             input int perturb, input bit via_host,
                             input int unsigned scale = 0, input real first_order = 0.0);
  /*verilator no_inline_task*/
  logic        [DATA_W-1:0] word;
  int unsigned              scales[8];
  chan_tones = tones;
  set_sync_log2(4);
  next_symbol = 17;
  set_tone_count(tones);
  acceptance_settings();
  scales = '{default: scale};
  write_scales(scales);
  cwk_chan_init(int'(channel_seed), NUM_LINES, int'(tones), -45.0, -25.0, CHAN_NOISE_DB,
                CHAN_AMPLITUDE);
  cwk_chan_set_direct_taps(1);
  cwk_chan_set_pilot(int'(pilot_seed), int'(pilot_shift), int'(sync_log2));
  for (int unsigned t = 0; t < tones; t++) begin
    for (int unsigned b = 0; b < NUM_BEATS; b++) begin
      word = chan_tap_word(t, b);
      if (via_host) begin
        host_write(MODEL_RAM_TAP, t * 4 + b, word);
      end else begin
        tb.u_tap_ram.poke(t * 4 + b, word);
        cwk_model_ram_write(MODEL_RAM_TAP, int'(t * 4 + b), word);
      end
    end
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      word = chan_coef_word(t, w, perturb, scale, first_order);
      if (via_host) begin
        host_write(MODEL_RAM_COEF, t * COEF_STRIDE + w, word);
      end else begin
        tb.u_coef_ram.poke(t * COEF_STRIDE + w, word);
        cwk_model_ram_write(MODEL_RAM_COEF, int'(t * COEF_STRIDE + w), word);
      end
    end
  end
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);
  cwk_chan_dbl_config_from_model();
endtask

// One symbol of channel samples. Lines of silent_mask stop sending from
// beat silent_from on.
task automatic send_chan_symbol(input int unsigned symbol, input int silent_from = -1,
                                input int silent_mask = 0);
  /*verilator no_inline_task*/
  in_beat_t                 beat;
  bit          [DATA_W-1:0] data;
  bit                       sync;
  int unsigned              total;
  sync  = is_sync(symbol);
  total = chan_tones * NUM_BEATS;
  for (int unsigned n = 0; n < total; n++) begin
    if (int'(n) == silent_from) cwk_chan_set_silent(silent_mask);
    void'(cwk_chan_beat(
        int'(symbol),
        int'(n / NUM_BEATS),
        int'(n % NUM_BEATS),
        int'(sync),
        int'((symbol >> sync_log2) & 15),
        data
    ));
    beat.data = data;
    beat.user = pack_user(symbol, sync, ALL_LINES, n / NUM_BEATS, n % NUM_BEATS);
    beat.last = n == total - 1;
    tb.u_src.push(beat);
  end
endtask

// A sync symbol of the channel and its pass; the double-precision run takes
// the same symbol when asked
task automatic chan_sync(input bit with_double);
  /*verilator no_inline_task*/
  int unsigned symbol;
  symbol = sync_symbol();
  send_chan_symbol(symbol);
  wait_traffic();
  wait_pass_done(PASS_BOUND);
  if (with_double) void'(cwk_chan_dbl_sync(int'(symbol), cwk_model_effective(), 0, 0));
endtask

// The design's coefficients and taps, read from the RAM models
task automatic chan_load_design();
  /*verilator no_inline_task*/
  for (int unsigned t = 0; t < chan_tones; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      cwk_chan_load_coef_word(int'(t), int'(w), tb.u_coef_ram.peek(t * COEF_STRIDE + w));
    end
    for (int unsigned b = 0; b < NUM_BEATS; b++) begin
      cwk_chan_load_tap_word(int'(t), int'(b), tb.u_tap_ram.peek(t * 4 + b));
    end
  end
endtask

task automatic chan_measure(input line_set_t effective, output real share, output real mean);
  /*verilator no_inline_task*/
  chan_load_design();
  cwk_chan_set_effective(int'(effective));
  share = cwk_chan_fraction_below(CHAN_DESIGN, TARGET_DB);
  mean  = cwk_chan_mean_residual_db(CHAN_DESIGN);
endtask

// Error floor of the block: E_i of the last sync symbol, summed over lines,
// in power per tone over the reference 2 A^2 of cwk_chan_set_impulse
function automatic real error_floor_sum();
  real sum;
  sum = 0.0;
  for (int line = 0; line < NUM_LINES; line++) begin
    sum += cwk_model_error_energy(line) /
        (real'(chan_tones) * 2.0 * CHAN_AMPLITUDE * CHAN_AMPLITUDE);
  end
  return sum;
endfunction

function automatic real floor_db(input real sum, input int syncs);
  return 10.0 * $log10(sum / real'(NUM_LINES * syncs));
endfunction

// Seeds the impulse gate with three sync symbols of pilots
task automatic seed_gate_pilots(input int unsigned tones);
  /*verilator no_inline_task*/
  for (int i = 0; i < SEEDING_SYNCS; i++) begin
    send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
    wait_traffic();
  end
endtask

// ----------------------------------------------------------------------------
// Egress held while a pass runs
// ----------------------------------------------------------------------------
task automatic test_pass_backpressure();
  /*verilator no_inline_task*/
  localparam int HOLD_CYCLES = 20_000;
  int unsigned            tones;
  int                     epoch_before;
  longint unsigned        start;
  longint unsigned        out_before;
  logic            [31:0] status;

  tones = min_int(32, MAX_TONES);
  set_sync_log2(4);
  next_symbol = 17;
  bring_up(tones, TAPS_UNITY, 256, ALL_LINES, 1'b1);
  seed_gate_pilots(tones);

  epoch_before = cwk_model_epoch();
  start        = tb.u_scoreboard.beats_in;
  send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
  send_data_symbols(4, tones, ALL_LINES, DATA_SMALL);
  wait_beats_in(start + tones * NUM_BEATS);
  tb.u_sink.hold(HOLD_CYCLES);
  repeat (2) @(posedge tb.clk);
  out_before = tb.u_scoreboard.beats_out;

  // the pass must be running inside the hold
  repeat (400) @(posedge tb.clk);
  reg_observe(REG_STATUS, status);
  if (!status[STATUS_PASS]) fail("no update pass running 400 cycles into the egress hold");
  repeat (HOLD_CYCLES - 500) @(posedge tb.clk);
  reg_observe(REG_STATUS, status);
  if (tb.u_scoreboard.beats_out != out_before) fail("egress beats left while ready was held low");
  $display("egress hold of %0d cycles: pass %s at its end", HOLD_CYCLES,
           status[STATUS_PASS] ? "still running" : "finished");

  wait_traffic();
  wait_pass_done(PASS_BOUND);
  if (cwk_model_epoch() != (epoch_before + 1) % 256) fail("the held pass did not complete once");
  reg_read(REG_PASS_COUNT, status);
  check_coef_image(tones);
  check_tap_image(tones);
  send_data_symbols(2, tones, ALL_LINES, DATA_SMALL);
  wait_traffic();
endtask

// ----------------------------------------------------------------------------
// Source always valid: a pass and host accesses still complete
// ----------------------------------------------------------------------------
bit feeding = 1'b0;
longint unsigned source_gaps = 0;

task automatic feed_source(input int unsigned tones);
  /*verilator no_inline_task*/
  repeat (4) @(posedge tb.clk);
  while (feeding) begin
    if (tb.u_src.pending() < 2 * tones * NUM_BEATS) begin
      send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
    end
    @(posedge tb.clk);
    if (feeding && tb.rst_n && !tb.s_axis_tvalid) source_gaps++;
  end
endtask

task automatic test_b2b_pass_host();
  /*verilator no_inline_task*/
  int unsigned                  tones;
  int unsigned                  spare;
  int                           epoch_before;
  longint unsigned              start;
  logic            [DATA_W-1:0] word;
  logic            [DATA_W-1:0] written;
  logic            [      31:0] value;

  // a spare tone outside the count takes the host write, where one exists
  tones = (MAX_TONES >= 32) ? 16 : MAX_TONES;
  spare = tones + 1;
  set_sync_log2(4);
  next_symbol = 17;
  bring_up(min_int(tones + 2, MAX_TONES), TAPS_UNITY, 256, ALL_LINES, 1'b1);
  set_tone_count(tones);
  seed_gate_pilots(tones);

  tb.u_src.configure(SRC_BACK_TO_BACK, seed);
  epoch_before = cwk_model_epoch();
  start        = tb.u_scoreboard.beats_out;
  send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
  send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
  feeding     = 1'b1;
  source_gaps = 0;
  fork
    feed_source(tones);
  join_none

  // a host read and write of a tone outside the count, then the read back
  repeat (50) @(posedge tb.clk);
  if (spare < MAX_TONES) begin
    host_read(MODEL_RAM_COEF, spare * COEF_STRIDE + 1, word);
    written = gen_coef_word(rng, 4096);
    host_write(MODEL_RAM_COEF, spare * COEF_STRIDE + 1, written);
    host_read(MODEL_RAM_COEF, spare * COEF_STRIDE + 1, word);
    if (word !== written) fail($sformatf("host read back %032h, wrote %032h", word, written));
  end else begin
    host_read(MODEL_RAM_COEF, 1, word);
  end
  host_read(MODEL_RAM_TAP, 2, word);

  // the model takes the verdict once the sync symbol has left
  while (tb.u_scoreboard.beats_out < start + tones * NUM_BEATS) @(posedge tb.clk);
  wait_pass_done(PASS_BOUND);
  feeding = 1'b0;
  if (source_gaps != 0) fail($sformatf("the source paused for %0d cycles", source_gaps));
  if (cwk_model_epoch() != (epoch_before + 1) % 256) fail("no pass completed under the stream");
  wait_traffic();
  reg_read(REG_HOST_STATUS, value);
  reg_read(REG_PASS_COUNT, value);
  check_coef_image(tones);
  check_tap_image(tones);
endtask

// ----------------------------------------------------------------------------
// Sync flags too often, and the period limit
// ----------------------------------------------------------------------------
task automatic test_sync_overrun();
  /*verilator no_inline_task*/
  int unsigned        tones;
  int                 epoch_before;
  int                 passes;
  logic        [31:0] overruns;
  logic        [31:0] value;

  // periods under 16 symbols are refused
  for (int log2 = 0; log2 < 4; log2++) begin
    reg_write(REG_SYNC_PERIOD, 32'(log2));
    if (!last_slverr) fail($sformatf("SYNC_PERIOD %0d accepted", log2));
  end
  reg_write(REG_SYNC_PERIOD, 32'h0000_0013, 4'b0001);
  if (!last_slverr) fail("SYNC_PERIOD 3 in a byte write accepted");
  reg_read(REG_SYNC_PERIOD, value);

  tones = min_int(16, MAX_TONES);
  set_sync_log2(4);
  next_symbol = 17;
  bring_up(tones, TAPS_UNITY, 256, ALL_LINES, 1'b1);
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_SYNC_OVERRUN));
  send_data_symbols(1, tones, ALL_LINES, DATA_SMALL);
  wait_traffic();

  // eight sync symbols with consecutive indices, back to back: three seed
  // the gate, one starts a pass and the others overrun it
  epoch_before = cwk_model_epoch();
  for (int i = 0; i < 8; i++) send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
  wait_traffic();
  reg_read(REG_OVERRUN_COUNT, value);
  $display("sync overrun: OVERRUN_COUNT %0d after eight sync symbols", value);
  overruns = value;
  reg_read(REG_EVENT_STATUS, value);
  if (!value[EVENT_SYNC_OVERRUN]) fail("SYNC_OVERRUN not raised");
  check_irq();
  wait_pass_done(PASS_BOUND);
  passes = (cwk_model_epoch() - epoch_before + 256) % 256;
  if (overruns == 0) fail("no sync symbol overran");
  if (SEEDING_SYNCS + passes + int'(overruns) != 8) begin
    fail($sformatf(
         "%0d passes and %0d overruns from five sync symbols after seeding", passes, overruns));
  end
  check_coef_image(tones);
  check_tap_image(tones);

  // the next sync symbol in time runs its pass
  reg_write(REG_EVENT_STATUS, 32'(1 << EVENT_SYNC_OVERRUN));
  send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
  wait_traffic();
  wait_pass_done(PASS_BOUND);
  reg_read(REG_OVERRUN_COUNT, value);
  reg_read(REG_EVENT_STATUS, value);
  check_coef_image(tones);
endtask

// ----------------------------------------------------------------------------
// Pass end swept across the first beat of the next sync symbol
// ----------------------------------------------------------------------------
// A sync symbol overruns when the last commit write of the running pass comes
// in or after the acceptance cycle of its first beat. The first beat of the
// second sync symbol is placed from SWEEP_EARLY cycles before that write to
// SWEEP_LATE cycles after it, each offset measured at the ports, and every
// trial ends with the RAM images and the error buffer checked.
localparam int SWEEP_EARLY = 8;
localparam int SWEEP_LATE = 8;
localparam int SWEEP_TRIES = 4;
localparam int SWEEP_WATCH = 200_000;

// Error buffer, tap RAM region 1, against the model
task automatic check_error_image(input int unsigned tones);
  /*verilator no_inline_task*/
  bit          [DATA_W-1:0] expected;
  logic        [DATA_W-1:0] seen;
  int unsigned              address;
  int unsigned              wrong;
  wrong = 0;
  for (int unsigned t = 0; t < tones; t++) begin
    for (int unsigned b = 0; b < NUM_BEATS; b++) begin
      address = MAX_TONES * 4 + t * 4 + b;
      cwk_model_ram_read(MODEL_RAM_TAP, int'(address), expected);
      seen = tb.u_tap_ram.peek(address);
      if (seen !== expected) begin
        wrong++;
        if (wrong <= IMAGE_REPORTS) begin
          fail($sformatf("error buffer tone %0d group %0d: %032h, model %032h", t, b, seen,
                         expected));
        end
      end
    end
  end
  if (wrong != 0) fail($sformatf("%0d error buffer words differ from the model", wrong));
endtask

// One pass of a sync symbol, and the next sync symbol offered so that its
// first beat is accepted offset cycles after delay cycles past the first
// symbol's last beat. Cycles are tb.cycle at the falling edge.
task automatic sweep_trial(input int unsigned tones, input int offset,
                           input longint unsigned delay, output longint unsigned last_in,
                           output longint unsigned first_in, output longint unsigned pass_end,
                           output bit overran);
  /*verilator no_inline_task*/
  int unsigned     first_symbol;
  int unsigned     second_symbol;
  int unsigned     last_word;
  logic     [31:0] overruns_before;
  logic     [31:0] overruns_after;
  tuser_in_t       user;
  bit              last_seen;
  bit              watched;
  bit              late;

  last_word = (tones - 1) * COEF_STRIDE + COEF_WORDS - 1;
  reg_read(REG_OVERRUN_COUNT, overruns_before);
  first_symbol  = sync_symbol();
  second_symbol = sync_symbol();
  last_in       = 0;
  first_in      = 0;
  pass_end      = 0;
  last_seen     = 1'b0;
  watched       = 1'b0;
  fork
    send_symbol(first_symbol, tones, ALL_LINES, DATA_PILOT);
    begin
      wait (last_seen || watched);
      late = 1'b0;
      @(negedge tb.clk);
      if (tb.cycle + 1 > last_in + delay + longint'(offset)) late = 1'b1;
      while (tb.cycle + 1 < last_in + delay + longint'(offset)) @(negedge tb.clk);
      if (late) $display("offset %0d: second sync symbol offered late", offset);
      send_symbol(second_symbol, tones, ALL_LINES, DATA_PILOT);
    end
    begin
      for (int n = 0; n < SWEEP_WATCH && (first_in == 0 || pass_end == 0); n++) begin
        @(negedge tb.clk);
        user = tb.s_axis_tuser;
        if (tb.s_axis_tvalid === 1'b1 && tb.s_axis_tready === 1'b1) begin
          if (tb.s_axis_tlast === 1'b1 && int'(user.symbol) == int'(first_symbol)) begin
            last_in   = tb.cycle;
            last_seen = 1'b1;
          end
          if (int'(user.symbol) == int'(second_symbol) && user.tone == 0 && user.group == 0 &&
              first_in == 0) begin
            first_in = tb.cycle;
          end
        end
        if (last_seen && pass_end == 0 && tb.coef_ram_wr_en === 1'b1 &&
            int'(tb.coef_ram_wr_addr) == int'(last_word)) begin
          pass_end = tb.cycle;
        end
      end
      watched = 1'b1;
    end
  join
  wait_traffic();
  wait_pass_done(PASS_BOUND);
  reg_read(REG_OVERRUN_COUNT, overruns_after);
  overran = overruns_after != overruns_before;
  check_coef_image(tones);
  check_tap_image(tones);
  check_error_image(tones);
endtask

task automatic test_sync_overrun_sweep();
  /*verilator no_inline_task*/
  int unsigned     tones;
  int              hits          [SWEEP_EARLY+SWEEP_LATE+1];
  int              offset_seen;
  longint unsigned delay;
  longint unsigned last_in;
  longint unsigned first_in;
  longint unsigned pass_end;
  bit              overran;

  tones = min_int(16, MAX_TONES);
  set_sync_log2(4);
  next_symbol = 17;
  bring_up(tones, TAPS_UNITY, 256, ALL_LINES, 1'b1);
  seed_gate_pilots(tones);
  foreach (hits[i]) hits[i] = 0;

  // pass length on an idle block, the second symbol well after it
  sweep_trial(tones, 4000, 0, last_in, first_in, pass_end, overran);
  if (pass_end == 0 || overran) fail("calibration pass did not end before the next sync symbol");
  delay = pass_end - last_in;
  $display("pass ends %0d cycles after the sync symbol's last beat", delay);

  for (int offset = -SWEEP_EARLY; offset <= SWEEP_LATE; offset++) begin
    for (int attempt = 0; attempt < SWEEP_TRIES && hits[offset+SWEEP_EARLY] == 0; attempt++) begin
      sweep_trial(tones, offset, delay, last_in, first_in, pass_end, overran);
      if (first_in == 0 || pass_end == 0) begin
        fail($sformatf("offset %0d: first beat or pass end not seen", offset));
        break;
      end
      offset_seen = int'(first_in) - int'(pass_end);
      $display("RESULT sync_overrun_sweep offset=%0d first_beat=%0d pass_end=%0d overran=%0d",
               offset_seen, first_in, pass_end, overran);
      if (overran != (offset_seen <= 0)) begin
        fail($sformatf(
             "first beat %0d cycles after the pass's last commit write: overrun %0d, rule %0d",
             offset_seen, overran, offset_seen <= 0));
      end
      if (offset_seen >= -SWEEP_EARLY && offset_seen <= SWEEP_LATE) begin
        hits[offset_seen+SWEEP_EARLY]++;
      end
      if (offset_seen != offset) delay = pass_end - last_in;
    end
  end
  foreach (hits[i]) begin
    if (hits[i] == 0) fail($sformatf("offset %0d never placed", i - SWEEP_EARLY));
  end
endtask

// ----------------------------------------------------------------------------
// Tone count raised with lines in service
// ----------------------------------------------------------------------------
task automatic test_tone_raise();
  /*verilator no_inline_task*/
  int unsigned            low;
  int unsigned            middle;
  int unsigned            high;
  int unsigned            nonzero;
  longint unsigned        start;
  logic            [31:0] value;

  low    = min_int(16, MAX_TONES / 4);
  middle = min_int(32, MAX_TONES / 2);
  high   = min_int(48, MAX_TONES);
  bring_up(high, TAPS_RANDOM, 4096, ALL_LINES, 1'b1);
  set_tone_count(low);
  send_data_symbols(2, low, ALL_LINES, DATA_RANDOM);
  wait_traffic();

  // raised at idle, then while a symbol is half-way in
  set_tone_count(middle);
  send_data_symbols(2, middle, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  start = tb.u_scoreboard.beats_in;
  send_data_symbols(1, middle, ALL_LINES, DATA_RANDOM);
  wait_beats_in(start + middle * NUM_BEATS / 2);
  set_tone_count(high);
  send_data_symbols(2, high, ALL_LINES, DATA_RANDOM);
  wait_traffic();
  reg_read(REG_TONE_COUNT_CUR, value);

  nonzero = 0;
  for (int unsigned t = low; t < high; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      if (tb.u_coef_ram.peek(t * COEF_STRIDE + w) !== '0) nonzero++;
    end
  end
  if (nonzero != 0) fail($sformatf("%0d coefficient words of added tones not zero", nonzero));
  check_coef_image(high);
endtask

// ----------------------------------------------------------------------------
// A converged line masked for 32 sync symbols, then unmasked
// ----------------------------------------------------------------------------
task automatic test_mask_converged();
  /*verilator no_inline_task*/
  localparam int MASKED_LINE = 5;
  localparam int MASKED_SYNCS = 32;
  localparam int RECOVERY_SYNCS = 16;
  int unsigned              tones;
  logic        [DATA_W-1:0] snapshot     [];
  logic        [DATA_W-1:0] word;
  int unsigned              row;
  int unsigned              column;
  int unsigned              moved;
  real                      share_before;
  real                      mean_before;
  real                      share_after;
  real                      mean_after;
  real                      share_masked;
  real                      mean_masked;
  real                      line_before  [NUM_LINES];
  real                      worst;

  tones = min_int(32, MAX_TONES);
  chan_bring_up(seed + 100, tones, 0, 1'b0);
  for (int i = 0; i < SEEDING_SYNCS + 8; i++) chan_sync(1'b0);
  chan_measure(ALL_LINES, share_before, mean_before);
  for (int line = 0; line < NUM_LINES; line++) begin
    line_before[line] = cwk_chan_line_residual_db(CHAN_DESIGN, line);
  end

  snapshot = new[tones * COEF_WORDS];
  for (int unsigned t = 0; t < tones; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      snapshot[t*COEF_WORDS+w] = tb.u_coef_ram.peek(t * COEF_STRIDE + w);
    end
  end

  line_cmd(CMD_MASK, line_set_t'(1 << MASKED_LINE));
  for (int i = 0; i < MASKED_SYNCS; i++) chan_sync(1'b0);

  moved = 0;
  for (int unsigned t = 0; t < tones; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      word = tb.u_coef_ram.peek(t * COEF_STRIDE + w);
      for (int k = 0; k < NUM_LANES; k++) begin
        pair_of_slot(w, k, row, column);
        if ((row == MASKED_LINE || column == MASKED_LINE) && row < NUM_LINES &&
            column < NUM_LINES && word[32*k+:32] !== snapshot[t*COEF_WORDS+w][32*k+:32]) begin
          moved++;
        end
      end
    end
  end
  if (moved != 0) fail($sformatf("%0d entries of the masked row and column moved", moved));
  chan_measure(ALL_LINES & ~line_set_t'(1 << MASKED_LINE), share_masked, mean_masked);

  line_cmd(CMD_UNMASK, line_set_t'(1 << MASKED_LINE));
  for (int i = 0; i < SEEDING_SYNCS + RECOVERY_SYNCS; i++) chan_sync(1'b0);
  chan_measure(ALL_LINES, share_after, mean_after);
  worst = -100.0;
  for (int line = 0; line < NUM_LINES; line++) begin
    if (cwk_chan_line_residual_db(CHAN_DESIGN, line) - line_before[line] > worst) begin
      worst = cwk_chan_line_residual_db(CHAN_DESIGN, line) - line_before[line];
    end
  end
  $display(
      "RESULT mask_converged share_45db_before=%0.3f masked=%0.3f after=%0.3f mean_db_before=%0.2f masked=%0.2f after=%0.2f worst_line_change_db=%0.2f recovery_updates=%0d target_share=%0.2f",
      share_before, share_masked, share_after, mean_before, mean_masked, mean_after, worst,
      RECOVERY_SYNCS, TARGET_SHARE);
  if (share_after < TARGET_SHARE) fail("residual not back at target after unmasking");
  for (int line = 0; line < NUM_LINES; line++) begin
    if (cwk_chan_line_residual_db(CHAN_DESIGN, line) > -TARGET_DB) begin
      fail($sformatf(
           "line %0d residual %0.2f dB after unmasking",
           line,
           cwk_chan_line_residual_db(
               CHAN_DESIGN, line
           )
           ));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Tracking from a perturbed or nearly converged start, against the
// double-precision run and with impulses against the clean run
// ----------------------------------------------------------------------------
localparam int FLOOR_SYNCS = 16;
localparam int PERTURB_LSB = 256;
localparam int PERTURB_UPDATES = 48;
localparam int NEAR_TONES = 6;
localparam int NEAR_SCALE = 4;
localparam real NEAR_FIRST_ORDER = 0.98;
localparam int NEAR_SYNCS = 96;

typedef struct {
  int unsigned tones;
  int unsigned scale;
  real         first_order;
  int          perturb;
  int          updates;
} track_setup_t;

typedef struct {
  real mean_start;
  real share;
  real mean;
  real floor_level;
  int  hits;
  int  accepted_hits;
  int  gated;
  int  gated_clean;
} track_result_t;

// The same start every time, from the saved generator state
task automatic track_run(input track_setup_t setup, input rng_t start, input bit impulses,
                         input real level_db, output track_result_t result);
  /*verilator no_inline_task*/
  real         floor_sum;
  int unsigned accepted_before[NUM_LINES];
  int unsigned accepted_after [NUM_LINES];
  int unsigned gated_before   [NUM_LINES];
  int unsigned gated_after    [NUM_LINES];
  int          hit;
  rng    = start;
  result = '{default: 0};
  chan_bring_up(seed + 200, setup.tones, setup.perturb, 1'b1, setup.scale, setup.first_order);
  chan_measure(ALL_LINES, result.share, result.mean_start);
  cwk_chan_dbl_reset(CHAN_DESIGN);
  if (impulses) cwk_chan_set_impulse(int'(ALL_LINES), IMPULSE_SHARE, level_db);

  // rows with an impulse and the gate's verdicts, from LINE_STATS
  floor_sum = 0.0;
  join_verdicts(accepted_before, gated_before);
  for (int i = 0; i < SEEDING_SYNCS + setup.updates; i++) begin
    chan_sync(1'b1);
    join_verdicts(accepted_after, gated_after);
    for (int line = 0; line < NUM_LINES; line++) begin
      hit = cwk_chan_impulse_hit(int'((next_symbol - 1) & 32'hFFFF), line);
      result.hits += hit;
      if (hit != 0 && accepted_after[line] != accepted_before[line]) result.accepted_hits++;
      if (gated_after[line] != gated_before[line]) begin
        result.gated++;
        if (hit == 0) result.gated_clean++;
      end
    end
    accepted_before = accepted_after;
    gated_before    = gated_after;
    if (i >= SEEDING_SYNCS + setup.updates - FLOOR_SYNCS) floor_sum += error_floor_sum();
  end
  result.floor_level = floor_db(floor_sum, FLOOR_SYNCS);
  chan_measure(ALL_LINES, result.share, result.mean);
  cwk_chan_set_impulse(0, 0.0, 0.0);
endtask

// Checks of the clean run against its start and the double-precision run
task automatic track_check_clean(input track_result_t clean, input real mean_double);
  /*verilator no_inline_task*/
  if (clean.mean >= clean.mean_start) fail("tracking did not lower the residual");
  if (clean.share < TARGET_SHARE) fail("under 95 % of pairs at -45 dB after tracking");
  if (clean.mean - mean_double > MATCH_DB || mean_double - clean.mean > MATCH_DB) begin
    fail("mean residual more than 1 dB from the double-precision run");
  end
endtask

task automatic track_check_impulse(input track_result_t clean, input track_result_t impulse);
  /*verilator no_inline_task*/
  if (impulse.hits == 0) fail("no impulse hit a sync symbol");
  if (impulse.mean - clean.mean > ROBUST_DB) begin
    fail("residual after tracking with impulses more than 1 dB above the clean run");
  end
endtask

// Clean run against the double-precision run, then the same start from reset
// with impulses 20 dB above the clean floor against the clean run
task automatic track_test(input string clean_kind, input string impulse_kind,
                          input track_setup_t setup);
  /*verilator no_inline_task*/
  track_result_t clean;
  track_result_t impulse;
  rng_t          start;
  real           share_double;
  real           mean_double;

  start = rng;
  track_run(setup, start, 1'b0, 0.0, clean);
  share_double = cwk_chan_fraction_below(CHAN_DOUBLE, TARGET_DB);
  mean_double  = cwk_chan_mean_residual_db(CHAN_DOUBLE);
  $display(
      "RESULT %s updates=%0d start_mean_db=%0.2f design_share_45db=%0.3f design_mean_db=%0.2f double_share_45db=%0.3f double_mean_db=%0.2f difference_db=%0.2f limit_db=%0.1f target_share=%0.2f gated_rows=%0d",
      clean_kind, setup.updates, clean.mean_start, clean.share, clean.mean, share_double,
      mean_double, clean.mean - mean_double, MATCH_DB, TARGET_SHARE, clean.gated);
  track_check_clean(clean, mean_double);

  apply_reset(8);
  track_run(setup, start, 1'b1, clean.floor_level + IMPULSE_ABOVE_DB, impulse);
  $display(
      "RESULT %s clean_mean_db=%0.2f impulse_mean_db=%0.2f difference_db=%0.2f limit_db=%0.1f error_floor_db=%0.2f impulse_db=%0.2f impulse_rows=%0d accepted_impulse_rows=%0d gated_rows=%0d gated_clean_rows=%0d",
      impulse_kind, clean.mean, impulse.mean, impulse.mean - clean.mean, ROBUST_DB,
      clean.floor_level, clean.floor_level + IMPULSE_ABOVE_DB, impulse.hits,
      impulse.accepted_hits, impulse.gated, impulse.gated_clean);
  track_check_impulse(clean, impulse);
endtask

task automatic test_track_perturbed();
  /*verilator no_inline_task*/
  track_test("track_perturbed", "track_impulse", '{
      tones: min_int(32, MAX_TONES),
      scale: 0,
      first_order: 0.0,
      perturb: PERTURB_LSB,
      updates: PERTURB_UPDATES
  });
endtask

// Tracking from near convergence, every coefficient at 98 % of its first-order
// estimate at scale 4, and 96 sync symbols in all
task automatic test_track_near();
  /*verilator no_inline_task*/
  track_test("track_near", "track_near_impulse", '{
      tones: min_int(NEAR_TONES, MAX_TONES),
      scale: NEAR_SCALE,
      first_order: NEAR_FIRST_ORDER,
      perturb: 0,
      updates: NEAR_SYNCS - SEEDING_SYNCS
  });
endtask

// ----------------------------------------------------------------------------
// Reset in mid-pass, and transfers in the first cycle after it
// ----------------------------------------------------------------------------
task automatic test_reset_mid_pass();
  /*verilator no_inline_task*/
  int unsigned            tones;
  longint unsigned        start;
  longint unsigned        writes;
  logic            [31:0] status;
  logic            [31:0] value;

  tones = min_int(32, MAX_TONES);
  set_sync_log2(4);
  next_symbol = 17;
  bring_up(tones, TAPS_UNITY, 256, ALL_LINES, 1'b1);
  seed_gate_pilots(tones);
  start = tb.u_scoreboard.beats_in;
  send_symbol(sync_symbol(), tones, ALL_LINES, DATA_PILOT);
  send_data_symbols(3, tones, ALL_LINES, DATA_SMALL);
  wait_beats_in(start + tones * NUM_BEATS + tones * 2);
  reg_observe(REG_STATUS, status);
  if (!status[STATUS_PASS]) fail("no pass running at the reset point");

  // a symbol and a register access wait at release
  #1;
  tb.rst_n = 1'b0;
  tb.u_src.flush();
  next_symbol = 1;
  sync_log2   = 8;
  send_symbol(data_symbol(), MAX_TONES, ALL_LINES, DATA_RANDOM);
  repeat (4) @(posedge tb.clk);
  @(negedge tb.clk);
  tb.rst_n    = 1'b1;
  tone_count  = MAX_TONES;
  pilot_seed  = PILOT_SEED_RESET;
  pilot_shift = PILOT_SHIFT_RESET;
  writes      = tb.u_coef_ram.write_count;
  reg_read(REG_STATUS, status);
  reg_read(REG_EPOCH, value);
  reg_read(REG_PASS_COUNT, value);
  reg_read(REG_LINE_STATE, value);
  repeat (2000) @(posedge tb.clk);
  if (tb.u_coef_ram.write_count != writes) begin
    fail($sformatf("%0d coefficient writes after reset", tb.u_coef_ram.write_count - writes));
  end
  reg_read(REG_STATUS, status);
  wait_traffic();

  // the RAMs hold a mix of two epochs, which the model takes over
  for (int unsigned t = 0; t < tones; t++) begin
    for (int unsigned w = 0; w < COEF_WORDS; w++) begin
      cwk_model_ram_write(MODEL_RAM_COEF, int'(t * COEF_STRIDE + w), tb.u_coef_ram.peek(
                          t * COEF_STRIDE + w));
    end
    for (int unsigned b = 0; b < NUM_BEATS; b++) begin
      cwk_model_ram_write(MODEL_RAM_TAP, int'(t * 4 + b), tb.u_tap_ram.peek(t * 4 + b));
    end
  end
  set_tone_count(tones);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);
  send_data_symbols(2, tones, ALL_LINES, DATA_RANDOM);
  wait_traffic();
endtask

// ----------------------------------------------------------------------------
// Pass length and lane busy at full load
// ----------------------------------------------------------------------------
task automatic test_pass_length();
  /*verilator no_inline_task*/
  localparam int DATA_SYMBOLS = 9;
  longint unsigned        start;
  longint unsigned        sync_end;
  longint unsigned        pass_end;
  int                     lane_start;
  logic            [31:0] busy;
  real                    length;
  real                    percent;

  set_sync_log2(4);
  next_symbol = 17;
  backdoor_taps(MAX_TONES, TAPS_UNITY);
  backdoor_coefs(MAX_TONES, 256);
  set_feq(1'b1);
  line_cmd(CMD_REJOIN, ALL_LINES);
  seed_gate_pilots(MAX_TONES);

  // sync symbol and data symbols at one symbol per 143,750 cycles
  reg_write(REG_EVENT_STATUS, 32'hFF);
  reg_write(REG_EVENT_ENABLE, 32'(1 << EVENT_EPOCH));
  reg_write(REG_COUNTER_CLEAR, 32'd1);
  lane_start = cwk_model_lane_cycles();
  tb.u_src.configure(SRC_FIXED_RATE, seed);
  start = tb.u_scoreboard.beats_in;
  send_symbol(sync_symbol(), MAX_TONES, ALL_LINES, DATA_PILOT);
  send_data_symbols(DATA_SYMBOLS, MAX_TONES, ALL_LINES, DATA_SMALL);
  wait_beats_in(start + MAX_TONES * NUM_BEATS);
  sync_end = tb.cycle;
  while (!tb.irq && tb.cycle < sync_end + 10 * SYMBOL_CYCLES) @(posedge tb.clk);
  pass_end = tb.cycle;
  length   = real'(pass_end - sync_end) / real'(SYMBOL_CYCLES);
  $display("RESULT pass_length_symbols=%0.2f cycles=%0d limit=8", length, pass_end - sync_end);
  if (!tb.irq) fail("no pass ended within 10 symbols");
  else if (length > 8.0) fail("pass longer than 8 symbols");

  wait_traffic();
  wait_pass_done(PASS_BOUND);
  reg_observe(REG_LANE_BUSY_COUNT, busy);
  percent = 100.0 * real'(busy) / (real'(DATA_SYMBOLS + 1) * real'(SYMBOL_CYCLES));
  $display("RESULT lane_busy_during_pass_percent=%0.2f busy=%0d limit=%0d", percent, busy,
           LANE_BUSY_LIMIT);
  if (int'(busy) != cwk_model_lane_cycles() - lane_start) begin
    fail($sformatf(
         "LANE_BUSY_COUNT %0d while a pass ran, model counts %0d lane cycles",
         busy,
         cwk_model_lane_cycles() - lane_start
         ));
  end
  if (percent > real'(LANE_BUSY_LIMIT)) fail("lane busy over the limit while a pass ran");
  tb.u_src.configure(SRC_BACK_TO_BACK, seed);
  check_coef_image(MAX_TONES);
endtask
