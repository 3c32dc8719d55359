// ============================================================================
// cwk_pcd_tb_tests.sv : test sequences of the precoder testbench
// ============================================================================

module cwk_pcd_tb_tests;

  import cwk_pcd_pkg::*;
  import cwk_pcd_tb_pkg::*;
  import cwk_pcd_tb_model_pkg::*;

  localparam int DRAIN_CYCLES = 400_000;
  localparam int POLL_LIMIT = 200_000;
  localparam int IMAGE_REPORTS = 8;

  localparam int STATUS_FILL = 0;
  localparam int HOST_STATUS_DONE = 1;
  localparam int EVENT_MALFORMED = 0;
  localparam int EVENT_PACKET_DROP = 1;
  localparam int EVENT_OUTPUT_SAT = 2;
  localparam int EVENT_FILL_DONE = 3;
  localparam int EVENT_HOST_DONE = 4;

  // ==========================================================================
  // State
  // ==========================================================================
  string       test_name = "";
  int unsigned seed;
  rng_t        rng;
  int unsigned failures = 0;
  bit          last_slverr = 1'b0;
  int unsigned tone_count;
  int unsigned next_symbol = 1;
  int unsigned next_tag = 1;
  line_set_t   line_enable = '0;


  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  function automatic int unsigned min_int(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic void result(input string name, input string value);
    $display("RESULT %s %s", name, value);
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  // Writes are checked by the scoreboard at the edge that ends them.
  bit access_busy = 1'b0;

  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data,
                     output bit aborted);
    /*verilator no_inline_task*/
    bit error;
    while (access_busy) @(posedge tb.clk);
    access_busy = 1'b1;
    tb.u_apb.access(write, address, data, strobe, read_data, error, aborted);
    last_slverr = error;
    access_busy = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    /*verilator no_inline_task*/
    logic [31:0] unused;
    bit          aborted;
    apb(1'b1, address, data, strobe, unused, aborted);
  endtask

  function automatic void check_read(input logic [11:0] address, input logic [31:0] data,
                                     input bit error);
    int expected;
    int expected_data;
    int mask;
    expected = pcd_model_apb_read(int'(address), expected_data, mask);
    if (error != (expected == MODEL_SLVERR)) begin
      fail($sformatf("read 0x%03h: PSLVERR %0d, model %0d", address, error, expected));
    end else if (!error && ((data & mask) !== (expected_data & mask))) begin
      fail($sformatf("read 0x%03h: data 0x%08h, model 0x%08h under mask 0x%08h", address, data,
                     expected_data, mask));
    end
  endfunction

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    /*verilator no_inline_task*/
    bit aborted;
    apb(1'b0, address, '0, '0, data, aborted);
    if (!aborted) check_read(address, data, last_slverr);
  endtask

  // A timing-dependent value, read without a check
  task automatic reg_observe(input logic [11:0] address, output logic [31:0] data);
    /*verilator no_inline_task*/
    bit aborted;
    apb(1'b0, address, '0, '0, data, aborted);
    if (!aborted && last_slverr) fail($sformatf("read 0x%03h: PSLVERR", address));
  endtask

  task automatic set_lines(input line_set_t lines);
    /*verilator no_inline_task*/
    reg_write(REG_LINE_ENABLE, 32'(lines));
    line_enable = lines & ALL_LINES;
  endtask

  task automatic set_tone_count(input int unsigned count);
    /*verilator no_inline_task*/
    reg_write(REG_TONE_COUNT, 32'(count));
    if (!last_slverr) tone_count = count;
  endtask

  // ==========================================================================
  // Fill, commits and host reads
  // ==========================================================================
  task automatic wait_fill();
    /*verilator no_inline_task*/
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      reg_observe(REG_STATUS, status);
      polls++;
    end while (status[STATUS_FILL] && polls < POLL_LIMIT && tb.rst_n);
    if (status[STATUS_FILL]) fail("identity fill never ended");
    pcd_model_fill_done();
  endtask

  // Waits until COMMIT_COUNT has caught up with the accepted packets
  task automatic wait_commits(input int unsigned max_cycles = 2_000_000);
    /*verilator no_inline_task*/
    logic [31:0] count;
    int          expected;
    int          mask;
    int unsigned waited;
    if (pcd_model_outstanding_packets() == 0) return;
    void'(pcd_model_apb_read(int'(REG_COMMIT_COUNT), expected, mask));
    expected = expected + pcd_model_outstanding_packets();
    waited   = 0;
    do begin
      reg_observe(REG_COMMIT_COUNT, count);
      repeat (8) @(posedge tb.clk);
      waited += 12;
    end while (int'(count) != expected && waited < max_cycles && tb.rst_n);
    if (int'(count) != expected) begin
      fail($sformatf("COMMIT_COUNT %0d, %0d packets accepted", count, expected));
    end
    pcd_model_commits_done();
  endtask

  task automatic host_read(input bit ff_ram, input int unsigned address,
                           output logic [DATA_W-1:0] word);
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] part;
    int          polls;
    word = '0;
    reg_write(REG_HOST_ADDR, {ff_ram, 14'd0, 17'(address)});
    reg_write(REG_HOST_CMD, 32'd1);
    if (last_slverr) return;
    polls = 0;
    do begin
      reg_observe(REG_HOST_STATUS, status);
      polls++;
    end while (!status[HOST_STATUS_DONE] && polls < POLL_LIMIT && tb.rst_n);
    if (!status[HOST_STATUS_DONE]) begin
      fail("host read never completed");
      return;
    end
    pcd_model_host_done();
    for (int i = 0; i < 4; i++) begin
      reg_read(REG_HOST_RDATA0 + 12'(4 * i), part);
      word[32*i+:32] = part;
    end
  endtask

  // Compares the words of both RAMs that the block uses with the model
  task automatic check_images(input int unsigned tones);
    /*verilator no_inline_task*/
    logic        [DATA_W-1:0] seen;
    logic        [DATA_W-1:0] expected;
    int unsigned              wrong;
    wrong = 0;
    for (int unsigned t = 0; t < tones; t++) begin
      for (int w = 0; w < WB + WP; w++) begin
        if (w < WB) begin
          seen     = tb.u_fb_ram.peek(fb_address(t, w));
          expected = model_image(MODEL_RAM_FB, fb_address(t, w));
        end else begin
          seen     = tb.u_ff_ram.peek(ff_address(t, w - WB));
          expected = model_image(MODEL_RAM_FF, ff_address(t, w - WB));
        end
        if (seen !== expected) begin
          wrong++;
          if (wrong <= IMAGE_REPORTS) begin
            fail($sformatf("tone %0d %s word %0d: %032h, model %032h", t,
                           (w < WB) ? "feedback" : "feedforward", (w < WB) ? w : w - WB, seen,
                           expected));
          end
        end
      end
    end
    if (wrong != 0) fail($sformatf("%0d RAM words differ from the model", wrong));
    else $display("RAM images of %0d tones match the model", tones);
  endtask

  // ==========================================================================
  // Packets
  // ==========================================================================
  function automatic int take_tag();
    next_tag = (next_tag % 255) + 1;
    return int'(next_tag);
  endfunction

  task automatic send_packet(input int unsigned tone, input int magnitude = 4096,
                             input int max_scale = 2, input packet_kind_e kind = PKT_OK);
    /*verilator no_inline_task*/
    coef_beat_t beats[$];
    build_packet(rng, tone, take_tag(), magnitude, max_scale, kind, beats);
    foreach (beats[i]) tb.u_coef_src.push(beats[i]);
  endtask

  task automatic load_sets(input int unsigned tones, input int magnitude = 4096,
                           input int max_scale = 2);
    /*verilator no_inline_task*/
    for (int unsigned t = 0; t < tones; t++) send_packet(t, magnitude, max_scale);
    tb.u_coef_src.wait_idle();
    wait_commits();
  endtask

  // ==========================================================================
  // Symbols
  // ==========================================================================
  function automatic int unsigned take_symbol();
    return (next_symbol++) & 32'hFFFF;
  endfunction

  task automatic send_symbol(input logic sync = 1'b0, input line_set_t valid = ALL_LINES,
                             input data_kind_e kind = DATA_POINTS,
                             input code_kind_e codes = CODES_RANDOM,
                             input frame_kind_e frame = FRAME_OK,
                             input int unsigned error_beat = 0);
    /*verilator no_inline_task*/
    in_beat_t    beats[$];
    int unsigned symbol;
    symbol = take_symbol();
    if (frame != FRAME_OK) begin
      $display("[%0t] symbol %0d of %0d tones: %s at beat %0d", $time, symbol, tone_count,
               frame.name(), error_beat);
    end
    build_symbol(rng, symbol, sync, tone_count, valid, kind, codes, frame, error_beat, beats);
    foreach (beats[i]) tb.u_src.push(beats[i]);
  endtask

  task automatic wait_traffic();
    /*verilator no_inline_task*/
    bit done;
    tb.u_src.wait_idle();
    tb.u_scoreboard.drain(DRAIN_CYCLES, done);
    if (!done) fail("traffic did not drain");
  endtask

  task automatic wait_beats_in(input longint unsigned count);
    /*verilator no_inline_task*/
    while (tb.u_scoreboard.beats_in < count && tb.rst_n) @(posedge tb.clk);
  endtask

  task automatic wait_packets(input longint unsigned count);
    /*verilator no_inline_task*/
    while (tb.u_scoreboard.packets_accepted + tb.u_scoreboard.packets_dropped < count && tb.rst_n) begin
      @(posedge tb.clk);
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
    tone_count  = MAX_TONES;
    line_enable = '0;
  endtask

  task automatic check_irq();
    /*verilator no_inline_task*/
    int expected;
    repeat (4) @(posedge tb.clk);
    expected = pcd_model_irq();
    if (tb.irq !== expected[0]) fail($sformatf("irq %0b, model %0d", tb.irq, expected));
  endtask

  // Counters and status once traffic has drained and packets committed
  task automatic check_counters();
    /*verilator no_inline_task*/
    logic [31:0] value;
    wait_commits();
    repeat (16) @(posedge tb.clk);
    for (int address = 'h0A0; address <= 'h0C0; address += 4) reg_read(12'(address), value);
    reg_read(REG_STATUS, value);
    reg_read(REG_EVENT_STATUS, value);
    reg_read(REG_LINE_EFFECTIVE, value);
    reg_read(REG_TONE_COUNT_CUR, value);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "cwk_pcd_tb_tests_body.svh"
  `include "cwk_pcd_tb_tests_sets.svh"
  `include "cwk_pcd_tb_tests_targets.svh"
  `include "cwk_pcd_tb_tests_meet.svh"

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task automatic finish_test();
    /*verilator no_inline_task*/
    bit done;
    tb.u_src.wait_idle();
    tb.u_scoreboard.drain(DRAIN_CYCLES, done);
    if (!done) fail("beats still owed at the end");
    if (pcd_model_pending_beats() != 0) begin
      fail($sformatf("model still expects %0d beats", pcd_model_pending_beats()));
    end
    if (pcd_model_error_count() != 0) begin
      fail($sformatf("model reports %0d errors, last: %s", pcd_model_error_count(),
                     pcd_model_last_error()));
    end
    if (tb.u_scoreboard.mismatches != 0) begin
      fail($sformatf("%0d egress mismatches", tb.u_scoreboard.mismatches));
    end
    if (tb.u_scoreboard.set_errors != 0) begin
      fail($sformatf("%0d coefficient set errors", tb.u_scoreboard.set_errors));
    end
    if (tb.u_scoreboard.apb_errors != 0) begin
      fail($sformatf("%0d register write errors", tb.u_scoreboard.apb_errors));
    end
    if (tb.u_scoreboard.watchdog_fired) fail("egress watchdog fired");
    $display(
        "SUMMARY %s seed %0d: beats in %0d out %0d bypassed %0d lost in reset %0d, tones %0d aborted %0d, packets %0d dropped %0d, set snapshots %0d",
        test_name, seed, tb.u_scoreboard.beats_in, tb.u_scoreboard.beats_out,
        tb.u_scoreboard.beats_bypassed, tb.u_scoreboard.beats_lost, tb.u_scoreboard.tones_started,
        tb.u_scoreboard.tones_aborted, tb.u_scoreboard.packets_accepted,
        tb.u_scoreboard.packets_dropped, tb.u_scoreboard.snapshots);
    if (failures == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s (%0d failures)", test_name, failures);
  endtask

  task automatic run(input string name, input int unsigned run_seed);
    /*verilator no_inline_task*/
    bit found;
    test_name = name;
    seed      = run_seed;
    rng       = rng_seed(seed, 3);

    model_start();
    tb.u_fb_ram.load_random(seed);
    tb.u_ff_ram.load_random(seed + 1);
    tb.u_src.configure(SRC_BACK_TO_BACK, seed);
    tb.u_sink.configure(SINK_ALWAYS, seed);
    tb.u_coef_src.configure(seed, 0, 8);
    apply_reset(8);

    found = 1'b1;
    case (name)
      "reg_first_cycle": test_reg_first_cycle();
      "reset_traffic":   test_reset_traffic();
      default:           found = 1'b0;
    endcase
    if (!found) begin
      wait_fill();
      found = 1'b1;
      case (name)
        "smoke":           test_smoke();
        "reg_access":      test_reg_access();
        "identity":        test_identity();
        "random_coef":     test_random_coef();
        "modulo_codes":    test_modulo_codes();
        "sync_linear":     test_sync_linear();
        "ctrl_linear":     test_ctrl_linear();
        "line_boundary":   test_line_boundary();
        "config_race":     test_config_race();
        "line_full_load":  test_line_full_load();
        "sync_after_data": test_sync_after_data();
        "malformed":       test_malformed();
        "frame_in_flight": test_frame_in_flight();
        "packet_flight":   test_packet_flight();
        "packet_b2b":      test_packet_b2b();
        "packet_faults":   test_packet_faults();
        "packet_traffic":  test_packet_traffic();
        "commit_hold":     test_commit_hold();
        "commit_race":     test_commit_race();
        "tone_count":      test_tone_count();
        "backpressure":    test_backpressure();
        "full_scale":      test_full_scale();
        "host_read":       test_host_read();
        "full_load":       test_full_load();
        "latency":         test_latency();
        "accuracy":        test_accuracy();
        "meet_event_clear":   test_meet_event_clear();
        "meet_counter_clear": test_meet_counter_clear();
        "meet_host_commit":   test_meet_host_commit();
        "held_restart":       test_held_restart();
        default:           found = 1'b0;
      endcase
    end
    if (!found) fail($sformatf("unknown test %s", name));
    finish_test();
  endtask

endmodule
