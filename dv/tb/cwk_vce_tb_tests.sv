// ============================================================================
// cwk_vce_tb_tests.sv : test sequences of the top-level testbench
// ============================================================================

module cwk_vce_tb_tests;

  import cwk_vce_pkg::*;
  import cwk_vce_tb_pkg::*;
  import cwk_vce_tb_regs_pkg::*;
  import cwk_vce_tb_model_pkg::*;

  localparam line_set_t ALL_LINES = line_set_t'((32'd1 << NUM_LINES) - 1);

  localparam int DRAIN_CYCLES = 400_000;
  localparam int POLL_LIMIT = 20_000;
  localparam int IMAGE_REPORTS = 8;

  // ==========================================================================
  // State
  // ==========================================================================
  string              test_name = "";
  int unsigned        seed;
  rng_t               rng;
  int unsigned        failures = 0;
  bit                 last_slverr = 1'b0;

  // Configuration as written, mirrored for stimulus
  int unsigned        sync_log2;
  logic        [22:0] pilot_seed = PILOT_SEED_RESET;
  int unsigned        pilot_shift = PILOT_SHIFT_RESET;
  int unsigned        tone_count;
  int unsigned        next_symbol;


  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  function automatic int unsigned min_int(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  // Every access runs in one agent process, so the access and its check
  // against the model are built once however many tests call them.
  typedef enum int {
    ACCESS_WRITE   = 0,
    ACCESS_READ    = 1,
    ACCESS_OBSERVE = 2
  } access_kind_e;

  access_kind_e        request_kind;
  logic         [11:0] request_address;
  logic         [31:0] request_data;
  logic         [ 3:0] request_strobe;
  int unsigned         request_ticket = 0;
  int unsigned         response_ticket = 0;
  logic         [31:0] response_data;
  bit                  response_error;
  bit                  access_busy = 1'b0;


  task automatic register_access(input access_kind_e kind, input logic [11:0] address,
                                 input logic [31:0] data, input logic [3:0] strobe);
    /*verilator no_inline_task*/
    wait (!access_busy);
    access_busy     = 1'b1;
    request_kind    = kind;
    request_address = address;
    request_data    = data;
    request_strobe  = strobe;
    request_ticket++;
    wait (response_ticket == request_ticket);
    last_slverr = response_error;
    access_busy = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    /*verilator no_inline_task*/
    register_access(ACCESS_WRITE, address, data, strobe);
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    /*verilator no_inline_task*/
    register_access(ACCESS_READ, address, '0, '0);
    data = response_data;
  endtask

  // Observation of a timing-dependent value, such as the epoch counter,
  // which the model cannot predict cycle by cycle
  task automatic reg_observe(input logic [11:0] address, output logic [31:0] data);
    /*verilator no_inline_task*/
    register_access(ACCESS_OBSERVE, address, '0, '0);
    data = response_data;
  endtask

  function automatic void check_write(input logic [11:0] address, input logic [31:0] data,
                                      input logic [3:0] strobe, input bit error);
    int expected;
    expected = cwk_model_apb_write(int'(address), int'(data), int'(strobe));
    if (expected == MODEL_UNCHECKED) begin
      cwk_model_apb_write_outcome(int'(error));
    end else if (error != (expected == MODEL_SLVERR)) begin
      fail($sformatf(
           "write 0x%03h data 0x%08h strobe %04b: PSLVERR %0d, model %0d",
           address,
           data,
           strobe,
           error,
           expected
           ));
    end
  endfunction

  // A read the model cannot fully predict is still a mapped register, so
  // its PSLVERR must be low.
  function automatic void check_read(input logic [11:0] address, input logic [31:0] data,
                                     input bit error);
    int expected;
    int expected_data;
    int mask;
    expected = cwk_model_apb_read_mask(int'(address), expected_data, mask);
    if (error != (expected == MODEL_SLVERR)) begin
      fail($sformatf("read 0x%03h: PSLVERR %0d, model %0d", address, error, expected));
    end else if (!error && ((data & mask) !== (expected_data & mask))) begin
      fail($sformatf(
           "read 0x%03h: data 0x%08h, model 0x%08h under mask 0x%08h",
           address,
           data,
           expected_data,
           mask
           ));
    end
  endfunction

  initial begin
    bit aborted;
    forever begin
      wait (request_ticket != response_ticket);
      tb.u_apb.access(request_kind == ACCESS_WRITE, request_address, request_data, request_strobe,
                      response_data, response_error, aborted);
      if (!aborted) begin
        case (request_kind)
          ACCESS_WRITE: check_write(request_address, request_data, request_strobe, response_error);
          ACCESS_READ:  check_read(request_address, response_data, response_error);
          default: begin
            if (response_error) fail($sformatf("read 0x%03h: PSLVERR", request_address));
          end
        endcase
      end
      response_ticket = request_ticket;
    end
  end

  task automatic line_cmd(input line_cmd_e op, input line_set_t lines);
    /*verilator no_inline_task*/
    reg_write(REG_LINE_CMD, {13'd0, op, lines});
  endtask

  // ==========================================================================
  // Host RAM window
  // ==========================================================================
  task automatic do_host_wait();
    /*verilator no_inline_task*/
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      reg_read(REG_HOST_STATUS, status);
      polls++;
      if (!tb.rst_n) return;
    end while (!status[HOST_STATUS_DONE] && polls < POLL_LIMIT);
    if (!status[HOST_STATUS_DONE]) fail("host access never completed");
    cwk_model_host_done();
  endtask

  function automatic logic [31:0] host_address(input int ram, input int unsigned address);
    return {ram == MODEL_RAM_TAP, 14'd0, 17'(address)};
  endfunction

  task automatic do_host_write(input int ram, input int unsigned address,
                               input logic [DATA_W-1:0] word);
    /*verilator no_inline_task*/
    reg_write(REG_HOST_ADDR, host_address(ram, address));
    for (int i = 0; i < NUM_HOST_DATA_REGS; i++) begin
      reg_write(REG_HOST_WDATA0 + 12'(4 * i), word[32*i+:32]);
    end
    reg_write(REG_HOST_CMD, 32'd1);
    if (last_slverr) fail($sformatf("host write to RAM %0d word %0d refused", ram, address));
    else do_host_wait();
  endtask

  task automatic do_host_read(input int ram, input int unsigned address,
                              output logic [DATA_W-1:0] word);
    /*verilator no_inline_task*/
    logic [31:0] part;
    word = '0;
    reg_write(REG_HOST_ADDR, host_address(ram, address));
    reg_write(REG_HOST_CMD, 32'd0);
    if (last_slverr) begin
      fail($sformatf("host read of RAM %0d word %0d refused", ram, address));
      return;
    end
    do_host_wait();
    for (int i = 0; i < NUM_HOST_DATA_REGS; i++) begin
      reg_read(REG_HOST_RDATA0 + 12'(4 * i), part);
      word[32*i+:32] = part;
    end
  endtask

  // ==========================================================================
  // Words of the RAMs
  // ==========================================================================
  task automatic do_write_taps(input int unsigned first_tone, input int unsigned tones,
                               input tap_kind_e kind);
    /*verilator no_inline_task*/
    logic [DATA_W-1:0] word;
    for (int unsigned t = first_tone; t < first_tone + tones; t++) begin
      for (int unsigned b = 0; b < NUM_BEATS; b++) begin
        word = gen_tap_word(rng, kind);
        do_host_write(MODEL_RAM_TAP, t * 4 + b, word);
      end
    end
  endtask

  task automatic do_write_coefs(input int unsigned first_tone, input int unsigned tones,
                                input int unsigned magnitude);
    /*verilator no_inline_task*/
    logic [DATA_W-1:0] word;
    for (int unsigned t = first_tone; t < first_tone + tones; t++) begin
      for (int unsigned w = 0; w < COEF_WORDS; w++) begin
        do_host_write(MODEL_RAM_COEF, t * COEF_STRIDE + w, gen_coef_word(rng, int'(magnitude)));
      end
    end
  endtask

  // Direct load of both images, for runs too long for the host window
  task automatic backdoor_coefs(input int unsigned tones, input int unsigned magnitude);
    /*verilator no_inline_task*/
    logic [DATA_W-1:0] word;
    for (int unsigned t = 0; t < tones; t++) begin
      for (int unsigned w = 0; w < COEF_WORDS; w++) begin
        word = gen_coef_word(rng, int'(magnitude));
        tb.u_coef_ram.poke(t * COEF_STRIDE + w, word);
        cwk_model_ram_write(MODEL_RAM_COEF, int'(t * COEF_STRIDE + w), word);
      end
    end
  endtask

  task automatic backdoor_taps(input int unsigned tones, input tap_kind_e kind);
    /*verilator no_inline_task*/
    logic [DATA_W-1:0] word;
    for (int unsigned t = 0; t < tones; t++) begin
      for (int unsigned b = 0; b < NUM_BEATS; b++) begin
        word = gen_tap_word(rng, kind);
        tb.u_tap_ram.poke(t * 4 + b, word);
        cwk_model_ram_write(MODEL_RAM_TAP, int'(t * 4 + b), word);
      end
    end
  endtask

  task automatic write_scales(input int unsigned scales[8]);
    /*verilator no_inline_task*/
    logic [31:0] value;
    for (int r = 0; r < NUM_TONE_SCALE_REGS; r++) begin
      value = '0;
      for (int g = 0; g < 8; g++) value[4*g+:3] = 3'(scales[(8*r+g)%8]);
      reg_write(REG_TONE_SCALE0 + 12'(4 * r), value);
    end
  endtask

  // Compares the coefficient RAM with the model's image of epoch E
  task automatic check_coef_image(input int unsigned tones);
    /*verilator no_inline_task*/
    bit          [DATA_W-1:0] expected;
    logic        [DATA_W-1:0] seen;
    int unsigned              wrong;
    wrong = 0;
    for (int unsigned t = 0; t < tones; t++) begin
      for (int unsigned w = 0; w < COEF_WORDS; w++) begin
        cwk_model_ram_read(MODEL_RAM_COEF, int'(t * COEF_STRIDE + w), expected);
        seen = tb.u_coef_ram.peek(t * COEF_STRIDE + w);
        if (seen !== expected) begin
          wrong++;
          if (wrong <= IMAGE_REPORTS) begin
            fail($sformatf(
                 "coefficient RAM tone %0d word %0d: %032h, model %032h", t, w, seen, expected));
          end
        end
      end
    end
    if (wrong != 0) fail($sformatf("%0d coefficient words differ from the model", wrong));
    else $display("coefficient RAM matches the model image of epoch %0d", cwk_model_epoch());
  endtask

  // Compares the taps of region 0 with the model's image of epoch E
  task automatic check_tap_image(input int unsigned tones);
    /*verilator no_inline_task*/
    bit          [DATA_W-1:0] expected;
    logic        [DATA_W-1:0] seen;
    int unsigned              wrong;
    wrong = 0;
    for (int unsigned t = 0; t < tones; t++) begin
      for (int unsigned b = 0; b < NUM_BEATS; b++) begin
        cwk_model_ram_read(MODEL_RAM_TAP, int'(t * 4 + b), expected);
        seen = tb.u_tap_ram.peek(t * 4 + b);
        if (seen !== expected) begin
          wrong++;
          if (wrong <= IMAGE_REPORTS) begin
            fail($sformatf("tap RAM tone %0d group %0d: %032h, model %032h", t, b, seen, expected));
          end
        end
      end
    end
    if (wrong != 0) fail($sformatf("%0d tap words differ from the model", wrong));
    else $display("tap RAM matches the model image of epoch %0d", cwk_model_epoch());
  endtask

  // ==========================================================================
  // Configuration helpers
  // ==========================================================================
  task automatic set_sync_log2(input int unsigned value);
    /*verilator no_inline_task*/
    reg_write(REG_SYNC_PERIOD, 32'(value));
    if (!last_slverr) sync_log2 = value;
  endtask

  task automatic do_set_tone_count(input int unsigned count);
    /*verilator no_inline_task*/
    logic [31:0] status;
    int          polls;
    reg_write(REG_TONE_COUNT, 32'(count));
    if (last_slverr) return;
    polls = 0;
    do begin
      reg_read(REG_STATUS, status);
      polls++;
    end while (status[STATUS_ZERO_FILL] && polls < POLL_LIMIT);
    if (status[STATUS_ZERO_FILL]) fail("zero fill never ended");

    // A write fills when it rises above the count of the last boundary,
    // which can lie below the count written before it.
    cwk_model_zero_fill_done();
    tone_count = count;
  endtask

  task automatic set_feq(input bit enable);
    /*verilator no_inline_task*/
    reg_write(REG_CTRL, {31'd0, enable});
  endtask

  // ==========================================================================
  // Composite operations
  // ==========================================================================
  // Host accesses, RAM loads and tone count changes also run in one agent
  // process, so that their register sequences are built once.
  typedef enum int {
    OP_HOST_WRITE     = 0,
    OP_HOST_READ      = 1,
    OP_HOST_WAIT      = 2,
    OP_WRITE_TAPS     = 3,
    OP_WRITE_COEFS    = 4,
    OP_SET_TONE_COUNT = 5
  } op_kind_e;

  op_kind_e                 op_kind;
  int unsigned              op_first;
  int unsigned              op_second;
  int unsigned              op_third;
  logic        [DATA_W-1:0] op_word;
  int unsigned              op_ticket = 0;
  int unsigned              op_done = 0;
  bit                       op_busy = 1'b0;

  task automatic run_op(input op_kind_e kind, input int unsigned first, input int unsigned second,
                        input int unsigned third, input logic [DATA_W-1:0] word);
    /*verilator no_inline_task*/
    wait (!op_busy);
    op_busy   = 1'b1;
    op_kind   = kind;
    op_first  = first;
    op_second = second;
    op_third  = third;
    op_word   = word;
    op_ticket++;
    wait (op_done == op_ticket);
    op_busy = 1'b0;
  endtask

  task automatic host_wait();
    /*verilator no_inline_task*/
    run_op(OP_HOST_WAIT, 0, 0, 0, '0);
  endtask

  task automatic host_write(input int ram, input int unsigned address,
                            input logic [DATA_W-1:0] word);
    /*verilator no_inline_task*/
    run_op(OP_HOST_WRITE, ram, address, 0, word);
  endtask

  task automatic host_read(input int ram, input int unsigned address,
                           output logic [DATA_W-1:0] word);
    /*verilator no_inline_task*/
    run_op(OP_HOST_READ, ram, address, 0, '0);
    word = op_word;
  endtask

  task automatic write_taps(input int unsigned first_tone, input int unsigned tones,
                            input tap_kind_e kind);
    /*verilator no_inline_task*/
    run_op(OP_WRITE_TAPS, first_tone, tones, int'(kind), '0);
  endtask

  // Magnitude 0 writes zero words
  task automatic write_coefs(input int unsigned first_tone, input int unsigned tones,
                             input int unsigned magnitude);
    /*verilator no_inline_task*/
    run_op(OP_WRITE_COEFS, first_tone, tones, magnitude, '0);
  endtask

  task automatic set_tone_count(input int unsigned count);
    /*verilator no_inline_task*/
    run_op(OP_SET_TONE_COUNT, count, 0, 0, '0);
  endtask

  initial begin
    logic [DATA_W-1:0] word;
    forever begin
      wait (op_ticket != op_done);
      case (op_kind)
        OP_HOST_WRITE:  do_host_write(int'(op_first), op_second, op_word);
        OP_HOST_READ: begin
          do_host_read(int'(op_first), op_second, word);
          op_word = word;
        end
        OP_HOST_WAIT:   do_host_wait();
        OP_WRITE_TAPS:  do_write_taps(op_first, op_second, tap_kind_e'(op_third));
        OP_WRITE_COEFS: do_write_coefs(op_first, op_second, op_third);
        default:        do_set_tone_count(op_first);
      endcase
      op_done = op_ticket;
    end
  end

  // Loads taps and coefficients through the host window and brings the
  // lines into service
  task automatic bring_up(input int unsigned tones, input tap_kind_e taps,
                          input int unsigned magnitude, input line_set_t lines, input bit feq);
    /*verilator no_inline_task*/
    set_tone_count(tones);
    write_taps(0, tones, taps);
    write_coefs(0, tones, magnitude);
    set_feq(feq);
    line_cmd(CMD_REJOIN, lines);
  endtask

  // ==========================================================================
  // Symbols
  // ==========================================================================
  function automatic bit is_sync(input int unsigned symbol);
    return symbol_is_sync(symbol, sync_log2);
  endfunction

  function automatic int unsigned data_symbol();
    while (is_sync(next_symbol & 32'hFFFF)) next_symbol++;
    return (next_symbol++) & 32'hFFFF;
  endfunction

  function automatic int unsigned sync_symbol();
    while (!is_sync(next_symbol & 32'hFFFF)) next_symbol++;
    return (next_symbol++) & 32'hFFFF;
  endfunction

  // Queues one symbol at the source
  task automatic send_symbol(input int unsigned symbol, input int unsigned tones,
                             input line_set_t valid, input data_kind_e kind,
                             input frame_kind_e frame = FRAME_OK,
                             input int unsigned error_beat = 0);
    /*verilator no_inline_task*/
    in_beat_t beats[$];
    build_symbol(rng, symbol, tones, valid, kind, frame, error_beat, sync_log2, pilot_seed,
                 pilot_shift, beats);
    foreach (beats[i]) tb.u_src.push(beats[i]);
  endtask

  task automatic send_data_symbols(input int unsigned count, input int unsigned tones,
                                   input line_set_t valid, input data_kind_e kind);
    /*verilator no_inline_task*/
    for (int unsigned i = 0; i < count; i++) begin
      send_symbol(data_symbol(), tones, valid, kind);
    end
  endtask

  // Waits until the source is empty and every beat has left
  task automatic wait_traffic();
    /*verilator no_inline_task*/
    bit done;
    tb.u_src.wait_idle();
    tb.u_scoreboard.drain(DRAIN_CYCLES, done);
    if (!done) fail("traffic did not drain");
  endtask

  // Waits until the source has handed over a given number of beats
  task automatic wait_beats_in(input longint unsigned count);
    /*verilator no_inline_task*/
    while (tb.u_scoreboard.beats_in < count && tb.rst_n) @(posedge tb.clk);
  endtask

  // ==========================================================================
  // Epochs
  // ==========================================================================
  // The model ends each pass at its last commit write on the coefficient RAM
  // port, which the scoreboard reports.
  task automatic wait_pass_done(input int unsigned max_cycles);
    /*verilator no_inline_task*/
    int unsigned waited;
    waited = 0;
    while (cwk_model_pass_pending() != 0 && waited < max_cycles) begin
      repeat (64) @(posedge tb.clk);
      waited += 64;
    end
    if (cwk_model_pass_pending() != 0) begin
      logic [31:0] status;
      logic [31:0] passes;
      reg_observe(REG_STATUS, status);
      reg_observe(REG_PASS_COUNT, passes);
      fail($sformatf(
           "update pass did not end within %0d cycles (STATUS 0x%08h, PASS_COUNT %0d)",
           max_cycles,
           status,
           passes
           ));
    end
  endtask

  // ==========================================================================
  // Reset and interrupt
  // ==========================================================================
  task automatic apply_reset(input int unsigned cycles);
    /*verilator no_inline_task*/
    #1;
    tb.rst_n = 1'b0;
    repeat (cycles) @(posedge tb.clk);
    @(negedge tb.clk);
    tb.rst_n    = 1'b1;
    sync_log2   = 8;
    tone_count  = MAX_TONES;
    pilot_seed  = PILOT_SEED_RESET;
    pilot_shift = PILOT_SHIFT_RESET;
  endtask

  task automatic check_irq();
    /*verilator no_inline_task*/
    int expected;
    repeat (4) @(posedge tb.clk);
    expected = cwk_model_irq();
    if (expected >= 0 && tb.irq !== expected[0]) begin
      fail($sformatf("irq %0b, model %0d", tb.irq, expected));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "cwk_vce_tb_tests_body.svh"
  `include "cwk_vce_tb_tests_update.svh"
  `include "cwk_vce_tb_tests_join.svh"
  `include "cwk_vce_tb_tests_join_cases.svh"
  `include "cwk_vce_tb_tests_cover.svh"
  `include "cwk_vce_tb_tests_cover2.svh"
  `include "cwk_vce_tb_tests_timing.svh"
  `include "cwk_vce_tb_tests_hostpass.svh"
  `include "cwk_vce_tb_tests_rules.svh"
  `include "cwk_vce_tb_tests_count.svh"
  `include "cwk_vce_tb_tests_joinmask.svh"
  `include "cwk_vce_tb_tests_dip.svh"

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic finish_test();
    /*verilator no_inline_task*/
    bit done;
    tb.u_src.wait_idle();
    tb.u_scoreboard.drain(DRAIN_CYCLES, done);
    if (cwk_model_pass_pending() != 0) wait_pass_done(DRAIN_CYCLES);
    if (!done) fail("beats still owed at the end");
    if (cwk_model_pending_beats() != 0) begin
      fail($sformatf("model still expects %0d beats", cwk_model_pending_beats()));
    end
    if (cwk_model_error_count() != 0) begin
      fail($sformatf(
           "model reports %0d interface errors, last: %s",
           cwk_model_error_count(),
           cwk_model_last_error()
           ));
    end
    if (tb.u_scoreboard.mismatches != 0) begin
      fail($sformatf("%0d egress mismatches", tb.u_scoreboard.mismatches));
    end
    if (tb.u_scoreboard.watchdog_fired) fail("egress watchdog fired");
    $display("SUMMARY %s seed %0d: beats in %0d out %0d bypassed %0d lost in reset %0d", test_name,
             seed, tb.u_scoreboard.beats_in, tb.u_scoreboard.beats_out,
             tb.u_scoreboard.beats_bypassed, tb.u_scoreboard.beats_lost);
    if (failures == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s (%0d failures)", test_name, failures);
  endtask

  task automatic run(input string name, input int unsigned run_seed);
    /*verilator no_inline_task*/
    test_name   = name;
    seed        = run_seed;
    rng         = rng_seed(seed, 3);
    sync_log2   = 8;
    tone_count  = MAX_TONES;
    next_symbol = 1;

    model_start(seed);
    tb.u_coef_ram.load_init();
    tb.u_tap_ram.load_init();
    tb.u_src.configure(SRC_BACK_TO_BACK, seed);
    tb.u_sink.configure(SINK_ALWAYS, seed);
    apply_reset(8);

    case (name)
      "smoke":             test_smoke();
      "reg_access":        test_reg_access();
      "reg_first_cycle":   test_reg_first_cycle();
      "identity":          test_identity();
      "random_coef":       test_random_coef();
      "masked_lines":      test_masked_lines();
      "full_scale":        test_full_scale();
      "full_scale_gain2":  test_full_scale_gain2();
      "malformed":         test_malformed();
      "tone_count":        test_tone_count();
      "line_cmd_traffic":  test_line_cmd_traffic();
      "events_irq":        test_events_irq();
      "reset_traffic":     test_reset_traffic();
      "backpressure":      test_backpressure();
      "random_mixed":      test_random_mixed();
      "latency":           test_latency();
      "lane_busy":         test_lane_busy();
      "update_pass":       test_update_pass();
      "pass_backpressure": test_pass_backpressure();
      "b2b_pass_host":     test_b2b_pass_host();
      "sync_overrun":      test_sync_overrun();
      "sync_overrun_sweep": test_sync_overrun_sweep();
      "tone_raise":        test_tone_raise();
      "mask_converged":    test_mask_converged();
      "track_perturbed":   test_track_perturbed();
      "track_near":        test_track_near();
      "reset_mid_pass":    test_reset_mid_pass();
      "robust":            test_robust();
      "pass_length":       test_pass_length();
      default: begin
        bit found;
        found = 1'b0;
        if (!found) dispatch_join(name, found);
        if (!found) dispatch_join_cases(name, found);
        if (!found) dispatch_cover(name, found);
        if (!found) dispatch_cover2(name, found);
        if (!found) dispatch_timing(name, found);
        if (!found) dispatch_hostpass(name, found);
        if (!found) dispatch_rules(name, found);
        if (!found) dispatch_count(name, found);
        if (!found) dispatch_joinmask(name, found);
        if (!found) dispatch_dip(name, found);
        if (!found) fail($sformatf("unknown test %s", name));
      end
    endcase
    finish_test();
  endtask

endmodule
