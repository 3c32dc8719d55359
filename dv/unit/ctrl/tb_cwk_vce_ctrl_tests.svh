// ============================================================================
// tb_cwk_vce_ctrl_tests.svh : directed and random register tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
function automatic logic [31:0] step_exp_reset_word(input int index);
  logic [31:0] word = '0;
  for (int q = 0; q < 4; q++) begin
    if (4 * index + q < NUM_LINES) word[8*q+:8] = 8'h14;
  end
  return word;
endfunction

function automatic logic [1:0] state_of(input int line);
  return lc_reg_state[2*line+:2];
endfunction

task automatic line_cmd(input logic [2:0] op, input logic [15:0] lines);
  write_ok(A_LINE_CMD, {13'd0, op, lines});
endtask

// Command written, then the cycle after it holds CMD_ERROR or not
task automatic line_cmd_expect(input logic [2:0] op, input logic [15:0] lines, input bit refused);
  write_ok(A_LINE_CMD, {13'd0, op, lines});
  @(negedge clk);
  @(negedge clk);
  expect_eq($sformatf("CMD_ERROR for op %0d lines 0x%04h", op, lines), lc_reg_cmd_error, refused);
endtask

// A fold pass stand-in for tests that only need folds to end
bit auto_fold_end = 1'b0;

initial begin
  forever begin
    @(posedge clk);
    if (rst_n && auto_fold_end && lc_upd_fold_start) begin
      @(negedge clk);
      @(negedge clk);
      upd_lc_pass_done = 1'b1;
      @(negedge clk);
      upd_lc_pass_done = 1'b0;
    end
  end
end

task automatic clear_events();
  write_ok(A_EVENT_STATUS, 32'hFF);
endtask

task automatic walk_reads();
  logic [31:0] data;
  bit          error;
  for (int address = 0; address < 12'h400; address += 4) begin
    apb(1'b0, 12'(address), '0, 4'h0, data, error);
  end
  for (int address = 'h400; address < 'h1000; address += 'h0FC) begin
    apb(1'b0, 12'(address), '0, 4'h0, data, error);
    expect_eq($sformatf("unmapped read 0x%03h", address), error, 1'b1);
  end
endtask

// ============================================================================
// Reset and the first access after it
// ============================================================================
task automatic t_first_access();
  logic   [31:0] data;
  bit            error;
  longint        release_cycle;

  // an access phase already waiting when reset ends
  rst_n = 1'b0;
  fork
    apb(1'b0, A_ID, '0, 4'h0, data, error);
    begin
      repeat (5) @(posedge clk);
      #1;
      rst_n         = 1'b1;
      release_cycle = cycle;
    end
  join
  expect_eq("waiting access completes after reset", last_access, release_cycle + 1);
  expect_eq("waiting access data", data, 32'h5643_4531);
  expect_eq("waiting access error", error, 1'b0);

  // a setup phase in the last cycle of reset
  begin
    longint start;
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    start = cycle;
    fork
      begin
        goto_cycle(start + 3);
        apb(1'b0, A_BUILD, '0, 4'h0, data, error);
      end
      begin
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        #1;
        release_cycle = cycle;
      end
    join
    expect_eq("setup in the last reset cycle", last_setup, release_cycle - 1);
    expect_eq("access after a setup in reset", last_access, release_cycle + 1);
    expect_eq("read after a setup in reset", data, {
              6'd0, FEQ_TRACK_EN, JOIN_EN, 3'd0, 13'(MAX_TONES), 3'd0, 5'(NUM_LINES)});
  end

  // a waiting write takes effect exactly once
  host_hold = 1'b1;
  rst_n     = 1'b0;
  fork
    apb(1'b1, A_HOST_CMD, 32'h1, 4'hF, data, error);
    begin
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end
  join
  expect_eq("waiting HOST_CMD accepted once", error, 1'b0);
  read_expect(A_HOST_STATUS, 32'h1);
  host_hold = 1'b0;
  idle(host_latency + 2);
  read_expect(A_HOST_STATUS, 32'h2);

  // a write whose setup phase is the first cycle after reset
  apply_reset();
  release_cycle = cycle;
  write_ok(A_CTRL, 32'h1);
  expect_eq("first setup cycle", last_setup, release_cycle);
  expect_eq("first access without wait", last_access, release_cycle + 1);
  read_expect(A_CTRL, 32'h1);

  // a read in the first cycle after reset sees the reset value
  apply_reset();
  release_cycle = cycle;
  read_expect(A_CTRL, 32'h0);
  expect_eq("first read access cycle", last_access, release_cycle + 1);
  apply_reset();
  release_cycle = cycle;
  read_expect(A_CYCLE_COUNT, 32'd0);
endtask

// ============================================================================
// Reset values of Section 9.2
// ============================================================================
task automatic t_reset_values();
  apply_reset();
  read_expect(A_ID, 32'h5643_4531);
  read_expect(A_BUILD, {6'd0, FEQ_TRACK_EN, JOIN_EN, 3'd0, 13'(MAX_TONES), 3'd0, 5'(NUM_LINES)});
  read_expect(A_CTRL, 32'h0);
  read_expect(A_COUNTER_CLEAR, 32'h0);
  read_expect(A_TONE_COUNT, 32'(MAX_TONES));
  read_expect(A_STATUS, 32'h0);
  read_expect(A_TONE_COUNT_CUR, 32'(MAX_TONES));
  read_expect(A_SYNC_PERIOD, 32'd8);
  read_expect(A_PILOT_SHIFT, 32'd12);
  read_expect(A_PILOT_SEED, 32'h7F_FFFF);
  read_expect(A_LINE_CMD, 32'h0);
  read_expect(A_LINE_STATE, 32'h0);
  read_expect(A_LINE_MASK, 32'h0);
  read_expect(A_LINE_EFFECTIVE, 32'h0);
  read_expect(A_LINE_PENDING, 32'h0);
  read_expect(A_LINE_FOLD, 32'h0);
  read_expect(A_EVENT_STATUS, 32'h0);
  read_expect(A_EVENT_ENABLE, 32'h0);
  read_expect(A_HOST_ADDR, 32'h0);
  read_expect(A_HOST_CMD, 32'h0);
  read_expect(A_HOST_STATUS, 32'h0);
  for (int n = 0; n < 4; n++) begin
    read_expect(A_HOST_WDATA + 12'(4 * n), 32'h0);
    read_expect(A_HOST_RDATA + 12'(4 * n), 32'h0);
  end
  for (int address = A_SYMBOL_COUNT; address <= A_SAT_COUNT; address += 4) begin
    if (12'(address) != A_CYCLE_COUNT) read_expect(12'(address), 32'h0);
  end
  read_expect(A_EPOCH, 32'h0);
  for (int n = 0; n < 4; n++) read_expect(A_STEP_EXP + 12'(4 * n), step_exp_reset_word(n));
  read_expect(A_UPDATE_CTRL, 32'h0008_0004);
  read_expect(A_CLIP_TRACK, 32'h0400);
  read_expect(A_CLIP_JOIN, 32'h3FFF);
  read_expect(A_GATE, 32'h0000_0410);
  read_expect(A_COLLAPSE_THRESH, 32'h0001_0000);
  for (int n = 0; n < 16; n++) read_expect(A_TONE_SCALE + 12'(4 * n), 32'h0);
  expect_eq("irq after reset", irq, 1'b0);

  // whole map, unmapped holes included, against the model
  walk_reads();
endtask

// ============================================================================
// Access types
// ============================================================================
task automatic t_access_types();
  logic [11:0] read_only_list[] = '{
      A_ID,
      A_BUILD,
      A_STATUS,
      A_TONE_COUNT_CUR,
      A_LINE_STATE,
      A_LINE_MASK,
      A_LINE_EFFECTIVE,
      A_LINE_PENDING,
      A_LINE_FOLD,
      A_HOST_STATUS,
      A_HOST_RDATA,
      A_HOST_RDATA + 12'hC,
      A_SYMBOL_COUNT,
      A_MALFORMED_COUNT,
      A_OVERRUN_COUNT,
      A_PASS_COUNT,
      A_LANE_BUSY_COUNT,
      A_CYCLE_COUNT,
      A_SAT_COUNT,
      A_EPOCH,
      A_LINE_STATS,
      A_LINE_STATS + 12'h14,
      12'h3F4
  };
  logic [11:0] unmapped_list[] = '{
      12'h048,
      12'h04C,
      12'h05C,
      12'h06C,
      12'h090,
      12'h09C,
      12'h0E4,
      12'h0FC,
      12'h140,
      12'h1FC,
      12'h218,
      12'h21C,
      12'h3FC,
      12'h400,
      12'hFFC,
      12'h009,
      12'h002,
      12'h203
  };
  logic [31:0] data;
  bit error;

  apply_reset();
  foreach (read_only_list[n]) begin
    write_refused(read_only_list[n], 32'h0);
    write_refused(read_only_list[n], 32'hFFFF_FFFF, 4'h0);
  end
  foreach (unmapped_list[n]) begin
    apb(1'b0, unmapped_list[n], '0, 4'h0, data, error);
    expect_eq($sformatf("unmapped read 0x%03h", unmapped_list[n]), error, 1'b1);
    write_refused(unmapped_list[n], 32'h1234_5678);
  end
  read_expect(A_COUNTER_CLEAR, 32'h0);
  read_expect(A_LINE_CMD, 32'h0);
  read_expect(A_HOST_CMD, 32'h0);

  // read-write fields, reserved bits read 0
  write_ok(A_CTRL, 32'hFFFF_FFFF);
  read_expect(A_CTRL, 32'h1);
  write_ok(A_EVENT_ENABLE, 32'hFFFF_FFFF);
  read_expect(A_EVENT_ENABLE, 32'hFF);
  write_ok(A_HOST_ADDR, 32'h8000_0001);
  read_expect(A_HOST_ADDR, 32'h8000_0001);
  write_ok(A_HOST_ADDR, 32'h7FFF_FFFF);
  read_expect(A_HOST_ADDR, 32'h0001_FFFF);
  write_ok(A_UPDATE_CTRL, 32'hFFFF_FFFF);
  read_expect(A_UPDATE_CTRL, 32'h000F_0F0F);
  write_ok(A_CLIP_TRACK, 32'hFFFF_FFFF);
  read_expect(A_CLIP_TRACK, 32'h7FFF);
  write_ok(A_CLIP_JOIN, 32'hFFFF_8000);
  read_expect(A_CLIP_JOIN, 32'h0);
  write_ok(A_GATE, 32'hFFFF_FFFF);
  read_expect(A_GATE, 32'hFFF);
  write_ok(A_COLLAPSE_THRESH, 32'hFFFF_FFFF);
  read_expect(A_COLLAPSE_THRESH, 32'hFFFF_FFFF);
  for (int n = 0; n < 4; n++) begin
    write_ok(A_HOST_WDATA + 12'(4 * n), 32'hA5A5_0000 | 32'(n));
    read_expect(A_HOST_WDATA + 12'(4 * n), 32'hA5A5_0000 | 32'(n));
    write_ok(A_STEP_EXP + 12'(4 * n), 32'hFFFF_FFFF);
  end
  if (NUM_LINES == 16) read_expect(A_STEP_EXP + 12'hC, 32'h1F1F_1F1F);
  if (SCALE_GROUPS == 128) begin
    write_ok(A_TONE_SCALE + 12'h3C, 32'hFFFF_FFFF);
    read_expect(A_TONE_SCALE + 12'h3C, 32'h7777_7777);
  end

  // whole map with all ones, all zeros and random data, against the model
  for (int pass = 0; pass < 3; pass++) begin
    for (int address = 0; address < 12'h400; address += 4) begin
      logic [31:0] value;
      value = (pass == 0) ? 32'hFFFF_FFFF : (pass == 1) ? 32'h0 : $urandom;
      apb(1'b1, 12'(address), value, 4'hF, data, error);
      apb(1'b0, 12'(address), '0, 4'h0, data, error);
    end
  end
endtask

// ============================================================================
// Byte strobes
// ============================================================================
task automatic t_strobes();
  apply_reset();
  write_ok(A_COLLAPSE_THRESH, 32'h1122_3344);
  write_ok(A_COLLAPSE_THRESH, 32'hAABB_CCDD, 4'b0001);
  read_expect(A_COLLAPSE_THRESH, 32'h1122_33DD);
  write_ok(A_COLLAPSE_THRESH, 32'hAABB_CCDD, 4'b0100);
  read_expect(A_COLLAPSE_THRESH, 32'h11BB_33DD);
  write_ok(A_COLLAPSE_THRESH, 32'hAABB_CCDD, 4'b1010);
  read_expect(A_COLLAPSE_THRESH, 32'hAABB_CCDD);
  write_ok(A_COLLAPSE_THRESH, 32'h0, 4'b0000);
  read_expect(A_COLLAPSE_THRESH, 32'hAABB_CCDD);

  // value checks apply to the merged register
  write_ok(A_PILOT_SEED, 32'h0, 4'b0001);
  read_expect(A_PILOT_SEED, 32'h7F_FF00);
  write_refused(A_PILOT_SEED, 32'h0, 4'b0110);
  read_expect(A_PILOT_SEED, 32'h7F_FF00);
  if (MAX_TONES >= 256) begin
    write_ok(A_TONE_COUNT, 32'h0, 4'b0001);
    read_expect(A_TONE_COUNT, 32'(MAX_TONES) & 32'hF00);
    write_refused(A_TONE_COUNT, 32'h0, 4'b0010);
  end else begin
    write_refused(A_TONE_COUNT, 32'h0, 4'b0001);
  end
  write_ok(A_GATE, 32'h0000_0055, 4'b0001);
  read_expect(A_GATE, 32'h0000_0455);

  // commands refuse partial strobes and raise no event
  clear_events();
  write_refused(A_LINE_CMD, {13'd0, OP_MASK, 16'h0001}, 4'b0111);
  write_refused(A_LINE_CMD, {13'd0, OP_MASK, 16'h0001}, 4'b0000);
  write_refused(A_HOST_CMD, 32'h1, 4'b1110);
  idle(3);
  read_expect(A_LINE_PENDING, 32'h0);
  read_expect(A_HOST_STATUS, 32'h0);
  read_expect(A_EVENT_STATUS, 32'h0);

  // W1C and clear honour the strobes
  write_ok(A_EVENT_ENABLE, 32'hFF);
  @(negedge clk);
  ing_reg_malformed = 1'b1;
  ing_reg_symbol    = 1'b1;
  @(negedge clk);
  ing_reg_malformed = 1'b0;
  ing_reg_symbol    = 1'b0;
  write_ok(A_EVENT_STATUS, 32'hFF, 4'b0000);
  read_expect(A_EVENT_STATUS, 32'h1);
  write_ok(A_COUNTER_CLEAR, 32'h1, 4'b1110);
  read_expect(A_SYMBOL_COUNT, 32'h1);
  write_ok(A_EVENT_STATUS, 32'h1, 4'b0001);
  read_expect(A_EVENT_STATUS, 32'h0);
endtask

// ============================================================================
// Refused writes of Section 9.3
// ============================================================================
task automatic t_refusals();
  logic [31:0] status;

  apply_reset();
  clear_events();

  // TONE_COUNT
  write_refused(A_TONE_COUNT, 32'h0);
  write_refused(A_TONE_COUNT, 32'(MAX_TONES + 1));
  write_refused(A_TONE_COUNT, 32'hFFF);
  write_ok(A_TONE_COUNT, 32'h1);
  read_expect(A_TONE_COUNT, 32'h1);
  write_ok(A_TONE_COUNT, 32'(MAX_TONES));
  write_ok(A_TONE_COUNT, 32'hFFFF_0000 | 32'(MAX_TONES / 2));
  read_expect(A_TONE_COUNT, 32'(MAX_TONES / 2));
  @(negedge clk);
  store_reg_fill_busy = 1'b1;
  write_refused(A_TONE_COUNT, 32'h3);
  read_expect(A_STATUS, 32'h1);
  @(negedge clk);
  store_reg_fill_busy = 1'b0;
  write_ok(A_TONE_COUNT, 32'h3);
  read_expect(A_TONE_COUNT, 32'h3);

  // a raised count counts as a zero fill until the store offers it
  write_ok(A_TONE_COUNT, 32'(MAX_TONES / 2));
  @(negedge clk);
  store_reg_tone_count = TONE_CNT_W'(MAX_TONES / 2);
  idle(2);
  write_ok(A_TONE_COUNT, 32'(MAX_TONES));
  write_refused(A_TONE_COUNT, 32'h1);
  idle(3);
  write_refused(A_TONE_COUNT, 32'h1);
  @(negedge clk);
  store_reg_tone_count = TONE_CNT_W'(MAX_TONES);
  write_ok(A_TONE_COUNT, 32'h3);
  read_expect(A_TONE_COUNT, 32'h3);

  // SYNC_PERIOD
  write_refused(A_SYNC_PERIOD, 32'd3);
  write_refused(A_SYNC_PERIOD, 32'd0);
  write_refused(A_SYNC_PERIOD, 32'd13);
  write_refused(A_SYNC_PERIOD, 32'd15);
  write_ok(A_SYNC_PERIOD, 32'd4);
  write_ok(A_SYNC_PERIOD, 32'd12);
  read_expect(A_SYNC_PERIOD, 32'd12);

  // PILOT_SHIFT
  write_refused(A_PILOT_SHIFT, 32'd15);
  write_ok(A_PILOT_SHIFT, 32'd14);
  write_ok(A_PILOT_SHIFT, 32'd0);
  read_expect(A_PILOT_SHIFT, 32'd0);

  // PILOT_SEED
  write_refused(A_PILOT_SEED, 32'h0);
  write_refused(A_PILOT_SEED, 32'h8000_0000);
  write_ok(A_PILOT_SEED, 32'h1);
  read_expect(A_PILOT_SEED, 32'h1);

  // LINE_CMD
  write_refused(A_LINE_CMD, {13'd0, 3'd5, 16'h0001});
  write_refused(A_LINE_CMD, {13'd0, 3'd7, 16'h0001});
  write_refused(A_LINE_CMD, {13'd0, OP_REJOIN, 16'h0001}, 4'b1011);

  // GATE
  write_refused(A_GATE, 32'h0000_0010);
  write_ok(A_GATE, 32'h0000_01FF);
  read_expect(A_GATE, 32'h0000_01FF);

  // HOST_CMD while busy, outside the RAM, partial strobes
  host_hold = 1'b1;
  write_ok(A_HOST_ADDR, 32'h8000_0000 | 32'(TAP_WORDS_ALL - 1));
  write_ok(A_HOST_CMD, 32'h0);
  write_refused(A_HOST_CMD, 32'h0);
  host_hold = 1'b0;
  idle(host_latency + 2);
  read_expect(A_HOST_STATUS, 32'h2);
  write_ok(A_HOST_ADDR, 32'h8000_0000 | 32'(TAP_WORDS_ALL));
  write_refused(A_HOST_CMD, 32'h0);
  write_ok(A_HOST_ADDR, 32'h8001_FFFF);
  write_refused(A_HOST_CMD, 32'h1);
  if (COEF_WORDS_ALL < (1 << 17)) begin
    write_ok(A_HOST_ADDR, 32'(COEF_WORDS_ALL));
    write_refused(A_HOST_CMD, 32'h1);
  end
  write_ok(A_HOST_ADDR, 32'(COEF_WORDS_ALL - 1));
  write_refused(A_HOST_CMD, 32'h1, 4'b0111);
  read_expect(A_HOST_STATUS, 32'h2);

  // TONE_SCALE while a line is ACTIVE
  write_ok(A_TONE_SCALE, 32'h0000_0005);
  line_cmd(OP_REJOIN, 16'h0001);
  idle(2);
  boundary();
  write_refused(A_TONE_SCALE, 32'h0000_0007);
  write_refused(A_TONE_SCALE + 12'h3C, 32'h0000_0007);
  read_expect(A_TONE_SCALE, 32'h0000_0005);
  line_cmd(OP_LEAVE, 16'h0001);
  idle(2);
  boundary();
  write_ok(A_TONE_SCALE, 32'h0000_0006);
  read_expect(A_TONE_SCALE, 32'h0000_0006);

  // refused writes raise no event: only the one finished host read remains
  read_value(A_EVENT_STATUS, status);
  expect_eq("events after refusals", status, 32'h40);
endtask

// ============================================================================
// Events and interrupt
// ============================================================================
task automatic t_events();
  longint setup;
  longint access;

  apply_reset();
  write_ok(A_EVENT_ENABLE, 32'hFF);

  // each source sets its bit
  @(negedge clk);
  ing_reg_malformed = 1'b1;
  @(negedge clk);
  ing_reg_malformed = 1'b0;
  ef_reg_overrun    = 1'b1;
  @(negedge clk);
  ef_reg_overrun  = 1'b0;
  store_reg_epoch = 1'b1;
  @(negedge clk);
  store_reg_epoch    = 1'b0;
  canc_reg_sat_count = 3'd2;
  @(negedge clk);
  canc_reg_sat_count = 3'd0;
  @(negedge clk);
  expect_eq("irq from enabled events", irq, 1'b1);
  read_expect(A_EVENT_STATUS, 32'h8D);
  line_cmd_expect(OP_LEAVE, 16'h0001, 1'b1);
  read_expect(A_EVENT_STATUS, 32'h8F);
  line_cmd(OP_REJOIN, 16'h0001);
  idle(2);
  boundary();
  idle(2);
  collapse_at(cycle + 2, 16'h0001);
  idle(2);
  read_expect(A_EVENT_STATUS, 32'h9F);
  write_ok(A_HOST_CMD, 32'h0);
  idle(host_latency + 3);
  read_expect(A_EVENT_STATUS, 32'hDF);

  // enables gate the interrupt only
  write_ok(A_EVENT_ENABLE, 32'h00);
  idle(2);
  expect_eq("irq with no enable", irq, 1'b0);
  write_ok(A_EVENT_ENABLE, 32'h20);
  idle(2);
  expect_eq("irq with JOIN_DONE enabled only", irq, 1'b0);
  write_ok(A_EVENT_ENABLE, 32'h02);
  idle(2);
  expect_eq("irq with CMD_ERROR enabled", irq, 1'b1);
  write_ok(A_EVENT_STATUS, 32'h02);
  idle(2);
  expect_eq("irq after clearing CMD_ERROR", irq, 1'b0);
  write_ok(A_EVENT_STATUS, 32'hFF);
  read_expect(A_EVENT_STATUS, 32'h0);
  write_ok(A_EVENT_ENABLE, 32'hFF);

  // event in the cycle of its clear stays set, one cycle before is cleared
  for (int offset = -1; offset <= 1; offset++) begin
    write_ok(A_EVENT_STATUS, 32'hFF);
    setup  = cycle + 3;
    access = setup + 1;
    fork
      begin
        goto_cycle(setup - 1);
        write_ok(A_EVENT_STATUS, 32'h01);
      end
      begin
        goto_cycle(access + offset);
        ing_reg_malformed = 1'b1;
        @(negedge clk);
        ing_reg_malformed = 1'b0;
      end
    join
    expect_eq("clear access cycle", last_access, access);
    read_expect(A_EVENT_STATUS, (offset >= 0) ? 32'h1 : 32'h0);
  end

  // irq follows the status by one cycle
  write_ok(A_EVENT_STATUS, 32'hFF);
  @(negedge clk);
  store_reg_epoch = 1'b1;
  @(negedge clk);
  store_reg_epoch = 1'b0;
  expect_eq("irq in the cycle the status is set", irq, 1'b0);
  @(negedge clk);
  expect_eq("irq one cycle later", irq, 1'b1);
  write_ok(A_EVENT_STATUS, 32'hFF);
endtask

// ============================================================================
// Counters
// ============================================================================
task automatic t_counters();
  logic   [31:0] value;
  longint        clear_access;
  longint        setup;

  apply_reset();
  for (int n = 0; n < 5; n++) begin
    @(negedge clk);
    ing_reg_symbol     = 1'b1;
    ing_reg_malformed  = n[0];
    ef_reg_overrun     = n == 3;
    store_reg_epoch    = n < 2;
    canc_reg_busy      = 1'b1;
    canc_reg_sat_count = 3'(n);
  end
  @(negedge clk);
  ing_reg_symbol     = 1'b0;
  ing_reg_malformed  = 1'b0;
  ef_reg_overrun     = 1'b0;
  store_reg_epoch    = 1'b0;
  canc_reg_busy      = 1'b0;
  canc_reg_sat_count = 3'd0;
  read_expect(A_SYMBOL_COUNT, 32'd5);
  read_expect(A_MALFORMED_COUNT, 32'd2);
  read_expect(A_OVERRUN_COUNT, 32'd1);
  read_expect(A_PASS_COUNT, 32'd2);
  read_expect(A_LANE_BUSY_COUNT, 32'd5);
  read_expect(A_SAT_COUNT, 32'd10);

  // cycle counter counts every cycle since the clear
  write_ok(A_COUNTER_CLEAR, 32'h1);
  clear_access = last_access;
  idle(7);
  read_value(A_CYCLE_COUNT, value);
  expect_eq("cycles since clear", value, 32'(last_access - clear_access - 2));
  read_expect(A_SYMBOL_COUNT, 32'd0);
  read_expect(A_SAT_COUNT, 32'd0);

  // an increment in the cycle of the clear is lost, the next one counts
  for (int offset = 0; offset <= 1; offset++) begin
    setup = cycle + 3;
    fork
      begin
        goto_cycle(setup - 1);
        write_ok(A_COUNTER_CLEAR, 32'h1);
      end
      begin
        goto_cycle(setup + 1 + offset);
        ing_reg_symbol     = 1'b1;
        canc_reg_sat_count = 3'd4;
        @(negedge clk);
        ing_reg_symbol     = 1'b0;
        canc_reg_sat_count = 3'd0;
      end
    join
    read_expect(A_SYMBOL_COUNT, 32'(offset));
    read_expect(A_SAT_COUNT, 32'(4 * offset));
  end

  // writes of 0 or with bit 0 off do not clear
  write_ok(A_COUNTER_CLEAR, 32'hFFFF_FFFE);
  read_expect(A_SAT_COUNT, 32'd4);
endtask

// ============================================================================
// Status inputs
// ============================================================================
task automatic t_status();
  apply_reset();
  @(negedge clk);
  store_reg_fill_busy   = 1'b1;
  upd_reg_pass_active   = 1'b1;
  store_reg_tone_count  = TONE_CNT_W'(MAX_TONES / 4);
  store_reg_epoch_value = 8'hA7;
  read_expect(A_STATUS, 32'h3);
  read_expect(A_TONE_COUNT_CUR, 32'(MAX_TONES / 4));
  read_expect(A_EPOCH, 32'hA7);
  @(negedge clk);
  store_reg_fill_busy  = 1'b0;
  upd_reg_pass_active  = 1'b0;
  store_reg_tone_count = TONE_CNT_W'(MAX_TONES);
  read_expect(A_STATUS, 32'h0);

  // statistics of every line, absent lines read 0
  for (int line = 0; line < MAX_LINES; line++) begin
    read_expect(A_LINE_STATS + 12'(32 * line), (line < NUM_LINES) ? 32'h0F00_0000 | 32'(line) : 0);
    read_expect(A_LINE_STATS + 12'(32 * line + 12),
                (line < NUM_LINES) ? 32'h3000_0000 | 32'(line) : 0);
    read_expect(A_LINE_STATS + 12'(32 * line + 20),
                (line < NUM_LINES) ? 32'h5000_0000 | 32'(line) : 0);
  end
endtask

// ============================================================================
// Host RAM window
// ============================================================================
task automatic t_host();
  logic [      16:0] address;
  logic [DATA_W-1:0] word;
  int                requests_before;

  apply_reset();
  clear_events();
  requests_before = host_requests;
  address         = 17'(COEF_WORDS_ALL - 3);
  write_ok(A_HOST_ADDR, 32'(address));
  for (int n = 0; n < 4; n++) write_ok(A_HOST_WDATA + 12'(4 * n), 32'hC0DE_0000 | 32'(n));
  host_hold = 1'b1;
  write_ok(A_HOST_CMD, 32'h1);
  read_expect(A_HOST_STATUS, 32'h1);
  read_expect(A_STATUS, 32'h4);
  expect_eq("host write address", reg_store_host_addr, address);
  expect_eq("host write flag", reg_store_host_write, 1'b1);
  expect_eq("host write ram", reg_store_host_ram, 1'b0);
  expect_eq("host write data", reg_store_host_wdata, {
            32'hC0DE_0003, 32'hC0DE_0002, 32'hC0DE_0001, 32'hC0DE_0000});

  // the next access may be set up while this one is busy
  write_ok(A_HOST_WDATA, 32'h1234_5678);
  write_ok(A_HOST_ADDR, 32'h8000_0000 | 32'(TAP_WORDS_ALL - 1));
  write_refused(A_HOST_CMD, 32'h0);
  expect_eq("host address held", reg_store_host_addr, address);
  expect_eq("host data held", reg_store_host_wdata[31:0], 32'hC0DE_0000);
  idle(4);
  host_hold = 1'b0;
  idle(host_latency + 2);
  read_expect(A_HOST_STATUS, 32'h2);
  read_expect(A_HOST_RDATA, 32'h0);
  read_expect(A_EVENT_STATUS, 32'h40);

  // a read of the last tap word
  address = 17'(TAP_WORDS_ALL - 1);
  word    = ram_word(address, 1'b1);
  write_ok(A_HOST_CMD, 32'h0);
  read_expect(A_HOST_STATUS, 32'h1);
  idle(host_latency + 2);
  read_expect(A_HOST_STATUS, 32'h2);
  for (int n = 0; n < 4; n++) read_expect(A_HOST_RDATA + 12'(4 * n), word[32*n+:32]);
  expect_eq("host requests", host_requests - requests_before, 2);
endtask

// ============================================================================
// Line commands and the symbol boundary
// ============================================================================
task automatic t_line_cmds();
  apply_reset();
  clear_events();

  // REJOIN from IDLE, acting at the boundary
  line_cmd_expect(OP_REJOIN, 16'h0003, 1'b0);
  read_expect(A_LINE_PENDING, 32'h0003);
  read_expect(A_LINE_STATE, 32'h0);
  boundary();
  @(negedge clk);
  read_expect(A_LINE_STATE, {28'd0, S_ACTIVE, S_ACTIVE});
  read_expect(A_LINE_EFFECTIVE, 32'h0003);
  read_expect(A_LINE_PENDING, 32'h0);

  // illegal states, and JOIN without the FEQ, refused whole
  line_cmd_expect(OP_LEAVE, 16'h0004, 1'b1);
  line_cmd_expect(OP_LEAVE, 16'h0005, 1'b1);
  line_cmd_expect(OP_REJOIN, 16'h0001, 1'b1);
  line_cmd_expect(OP_JOIN, 16'h0004, 1'b1);
  write_ok(A_CTRL, 32'h1);
  line_cmd_expect(OP_JOIN, 16'h0005, 1'b1);
  write_ok(A_CTRL, 32'h0);
  read_expect(A_LINE_PENDING, 32'h0);

  // MASK and a state command for one line both act
  line_cmd_expect(OP_MASK, 16'h0001, 1'b0);
  line_cmd_expect(OP_LEAVE, 16'h0001, 1'b0);
  line_cmd_expect(OP_MASK, 16'h0001, 1'b1);
  line_cmd_expect(OP_UNMASK, 16'h0001, 1'b1);
  line_cmd_expect(OP_REJOIN, 16'h0001, 1'b1);
  line_cmd_expect(OP_MASK, 16'h0002, 1'b0);
  read_expect(A_LINE_PENDING, 32'h0003);
  boundary();
  @(negedge clk);
  read_expect(A_LINE_STATE, {28'd0, S_ACTIVE, S_FROZEN});
  read_expect(A_LINE_MASK, 32'h0003);
  read_expect(A_LINE_EFFECTIVE, 32'h0);

  // REJOIN from FROZEN, masks that are already set, the valid mask
  line_cmd_expect(OP_REJOIN, 16'h0001, 1'b0);
  line_cmd_expect(OP_MASK, 16'h0001, 1'b0);
  line_cmd_expect(OP_UNMASK, 16'h0002, 1'b0);
  boundary(16'hFFFD);
  @(negedge clk);
  read_expect(A_LINE_STATE, {28'd0, S_ACTIVE, S_ACTIVE});
  read_expect(A_LINE_MASK, 32'h0001);
  read_expect(A_LINE_EFFECTIVE, 32'h0);
  line_cmd_expect(OP_UNMASK, 16'h0001, 1'b0);
  boundary(16'hFFFE);
  @(negedge clk);
  read_expect(A_LINE_EFFECTIVE, 32'h0002);

  // line bits outside the build are ignored
  if (NUM_LINES < MAX_LINES) begin
    line_cmd_expect(OP_LEAVE, 16'h8000, 1'b0);
    line_cmd_expect(OP_REJOIN, 16'h8000, 1'b0);
    read_expect(A_LINE_PENDING, 32'h0);
  end

  // the command acts at the first boundary at least two cycles after its access
  for (int offset = -1; offset <= 3; offset++) begin
    longint setup;
    bit     acts_now;
    setup    = cycle + 4;
    acts_now = offset >= 2;
    fork
      begin
        goto_cycle(setup - 1);
        write_ok(A_LINE_CMD, {13'd0, OP_MASK, 16'h0001});
      end
      boundary_at(setup + 1 + offset);
    join
    idle(2);
    expect_eq($sformatf("mask at boundary %0d cycles after the access", offset), lc_reg_mask[0],
              acts_now);
    expect_eq("pending after that boundary", lc_reg_pending[0], !acts_now);
    boundary();
    @(negedge clk);
    expect_eq("mask after the next boundary", lc_reg_mask[0], 1'b1);
    line_cmd(OP_UNMASK, 16'h0001);
    idle(2);
    boundary();
    idle(2);
  end

  // the effective set is formed at the boundary and held for the symbol
  write_ok(A_LINE_CMD, {13'd0, OP_LEAVE, 16'h0002});
  idle(2);
  fork
    boundary();
    begin
      @(negedge clk);
      expect_eq("effective in the boundary cycle", lc_all_effective, 16'h0003);
      @(negedge clk);
      expect_eq("effective after the boundary", lc_all_effective, 16'h0001);
    end
  join
  line_cmd(OP_LEAVE, 16'h0001);
  idle(20);
  expect_eq("effective held inside the symbol", lc_all_effective, 16'h0001);
  boundary();
  @(negedge clk);
  expect_eq("effective after LEAVE", lc_all_effective, 16'h0000);
endtask

// ============================================================================
// Leaving in disorder
// ============================================================================
task automatic t_collapse();
  longint setup;

  apply_reset();
  clear_events();
  auto_fold_end = 1'b1;
  line_cmd(OP_REJOIN, 16'h0007);
  idle(2);
  boundary();
  @(negedge clk);
  expect_eq("three lines effective", lc_all_effective, 16'h0007);

  // ACTIVE line goes FROZEN at once, keeps its mask bit, leaves at the boundary
  collapse_at(cycle + 2, 16'h0001);
  expect_eq("collapsed line frozen", state_of(0), S_FROZEN);
  expect_eq("effective held after collapse", lc_all_effective, 16'h0007);
  expect_eq("mask unchanged", lc_reg_mask, 16'h0000);
  read_expect(A_EVENT_STATUS, 32'h10);
  boundary();
  @(negedge clk);
  expect_eq("collapsed line not effective", lc_all_effective, 16'h0006);

  // a collapse in the cycle of the boundary already leaves the new symbol
  line_cmd(OP_REJOIN, 16'h0001);
  idle(2);
  boundary();
  @(negedge clk);
  expect_eq("line 0 back", lc_all_effective, 16'h0007);
  fork
    boundary_at(cycle + 2);
    collapse_at(cycle + 2, 16'h0004);
  join
  expect_eq("collapse at the boundary", lc_all_effective, 16'h0003);
  expect_eq("line 2 frozen", state_of(2), S_FROZEN);
  line_cmd(OP_REJOIN, 16'h0004);
  idle(2);
  boundary();

  // a collapse of a line that is not ACTIVE changes nothing
  clear_events();
  collapse_at(cycle + 2, 16'h0008);
  idle(2);
  read_expect(A_EVENT_STATUS, 32'h0);
  expect_eq("idle line stays idle", state_of(3), S_IDLE);

  // a pending LEAVE on a collapsed line ends FROZEN
  line_cmd(OP_LEAVE, 16'h0002);
  collapse_at(cycle + 3, 16'h0002);
  boundary();
  @(negedge clk);
  expect_eq("LEAVE after collapse", state_of(1), S_FROZEN);

  // a command meeting a collapse of its line sees the FROZEN state and the
  // fold set that the line has just entered, so REJOIN is refused too
  for (int op = 0; op < 2; op++) begin
    if (state_of(2) != S_ACTIVE) begin
      line_cmd(OP_REJOIN, 16'h0004);
      idle(2);
      boundary();
    end
    setup = cycle + 4;
    fork
      begin
        goto_cycle(setup - 1);
        write_ok(A_LINE_CMD, {13'd0, (op == 0) ? OP_LEAVE : OP_REJOIN, 16'h0004});
      end
      collapse_at(setup + 2, 16'h0004);
    join
    expect_eq("command checked after the collapse", lc_reg_cmd_error, 1'b1);
    idle(2);
    boundary();
    idle(2);
    expect_eq("line after the boundary", state_of(2), S_FROZEN);
  end
  idle(4);
  auto_fold_end = 1'b0;
endtask

// ============================================================================
// Join batches, row clears and activation
// ============================================================================
task automatic pass_end(input line_set_t cleared, input bit batch_done);
  @(negedge clk);
  upd_lc_pass_done  = 1'b1;
  upd_lc_cleared    = cleared;
  upd_lc_batch_done = batch_done;
  @(negedge clk);
  upd_lc_pass_done  = 1'b0;
  upd_lc_cleared    = '0;
  upd_lc_batch_done = 1'b0;
endtask

task automatic t_join();
  apply_reset();
  clear_events();
  line_cmd(OP_REJOIN, 16'h0003);
  idle(2);
  boundary();
  write_ok(A_CTRL, 32'h1);

  if (JOIN_EN) begin
    // two JOINs before the boundary form one batch, and a REJOIN of
    // another line meanwhile is legal
    line_cmd_expect(OP_JOIN, 16'h0004, 1'b0);
    line_cmd_expect(OP_JOIN, 16'h0008, 1'b0);
    line_cmd_expect(OP_JOIN, 16'h0004, 1'b1);
    read_expect(A_LINE_PENDING, 32'h000C);
    boundary(16'hFFF7);
    idle(1);
    expect_eq("batch started", lc_all_batch, 1'b1);
    expect_eq("joining set of the valid lines", lc_all_joining, 16'h0004);
    read_expect(A_LINE_STATE, {24'd0, S_JOINING, S_JOINING, S_ACTIVE, S_ACTIVE});
    read_expect(A_STATUS, 32'h8);

    // a running batch refuses JOIN and REJOIN, a joining line may LEAVE
    line_cmd_expect(OP_JOIN, 16'h0000, 1'b1);
    line_cmd_expect(OP_REJOIN, 16'h0000, 1'b1);
    line_cmd_expect(OP_LEAVE, 16'h0008, 1'b0);
    boundary();
    idle(1);
    expect_eq("left joiner idle", state_of(3), S_IDLE);
    expect_eq("left joiner in the clear set", lc_mon_clear, 16'h0008);
    read_expect(A_LINE_PENDING, 32'h0);

    // the batch completes, then becomes ACTIVE at the next boundary
    clear_events();
    pass_end(16'h0008, 1'b1);
    expect_eq("clear set empty after its pass", lc_mon_clear, 16'h0000);
    expect_eq("still joining before the boundary", state_of(2), S_JOINING);
    boundary();
    idle(1);
    expect_eq("batch active", state_of(2), S_ACTIVE);
    expect_eq("no batch", lc_all_batch, 1'b0);
    read_expect(A_EVENT_STATUS, 32'h20);
    clear_events();

    // a joiner found collapsed drops to IDLE without LEAVE_DISORDER, and is
    // refused JOIN and REJOIN until its clearing pass ends
    line_cmd_expect(OP_JOIN, 16'h0008, 1'b0);
    boundary();
    collapse_at(cycle + 3, 16'h0008);
    expect_eq("collapsed joiner idle", state_of(3), S_IDLE);
    expect_eq("collapsed joiner in the clear set", lc_mon_clear, 16'h0008);
    read_expect(A_EVENT_STATUS, 32'h0);
    line_cmd_expect(OP_JOIN, 16'h0008, 1'b1);
    line_cmd_expect(OP_REJOIN, 16'h0008, 1'b1);
    pass_end(16'h0000, 1'b0);
    line_cmd_expect(OP_REJOIN, 16'h0008, 1'b1);
    pass_end(16'h0008, 1'b0);
    line_cmd_expect(OP_REJOIN, 16'h0008, 1'b0);
    boundary();
    idle(1);
    expect_eq("rejoined", state_of(3), S_ACTIVE);

    // pending commands act before a finished batch becomes ACTIVE
    clear_events();
    line_cmd_expect(OP_JOIN, 16'h0010, 1'b0);
    boundary();
    pass_end(16'h0000, 1'b1);
    line_cmd_expect(OP_LEAVE, 16'h0010, 1'b0);
    boundary();
    idle(1);
    expect_eq("leave before activation", state_of(4), S_IDLE);
    read_expect(A_EVENT_STATUS, 32'h0);
  end else begin
    // the line is cleared in the next pass and becomes ACTIVE after it
    line_cmd_expect(OP_JOIN, 16'h0004, 1'b0);
    boundary();
    idle(1);
    expect_eq("joined line keeps its state", state_of(2), S_IDLE);
    expect_eq("joined line in the clear set", lc_mon_clear, 16'h0004);
    read_expect(A_LINE_PENDING, 32'h0);
    line_cmd_expect(OP_REJOIN, 16'h0004, 1'b1);
    boundary();
    pass_end(16'h0004, 1'b0);
    line_cmd_expect(OP_REJOIN, 16'h0004, 1'b1);
    expect_eq("no JOIN_DONE before the boundary", lc_reg_join_done, 1'b0);
    clear_events();
    boundary();
    idle(1);
    expect_eq("cleared line active", state_of(2), S_ACTIVE);
    read_expect(A_EVENT_STATUS, 32'h20);
  end
endtask

// ============================================================================
// Leave fold
// ============================================================================
int                         fold_starts;
longint                     last_fold_cycle;
logic      [    LINE_W-1:0] last_fold_line;
line_set_t                  last_fold_active;
logic      [TONE_CNT_W-1:0] last_fold_tones;

initial fold_starts = 0;

always @(posedge clk) begin
  if (rst_n && lc_upd_fold_start) begin
    fold_starts++;
    last_fold_cycle  = cycle;
    last_fold_line   = lc_upd_fold_line;
    last_fold_active = lc_upd_fold_active;
    last_fold_tones  = lc_upd_fold_tone_count;
  end
end

task automatic boundary_index(input int index, input line_set_t valid = '1);
  ing_lc_sym_index = SYMBOL_W'(index);
  boundary(valid);
endtask

// A fold boundary inside the verdict window of the symbol before it. The
// window is open for wait_cycles from the boundary cycle, and the verdict can
// start a pass as it closes.
task automatic boundary_verdict(input int index, input int wait_cycles, input bit pass_starts,
                                output longint at);
  ing_lc_sym_index = SYMBOL_W'(index);
  @(negedge clk);
  if (!lc_ing_sym_ready) fail("boundary driven while not ready");
  at                  = cycle;
  ing_lc_sym_start    = 1'b1;
  ing_lc_sym_valid    = '1;
  mon_lc_verdict_wait = wait_cycles > 0;
  for (int n = 1; n <= 6; n++) begin
    @(negedge clk);
    ing_lc_sym_start    = 1'b0;
    mon_lc_counts_final = n > 3;
    if (n == wait_cycles) begin
      mon_lc_verdict_wait = 1'b0;
      upd_lc_busy         = pass_starts;
    end
  end
endtask

task automatic expect_fold(input string what, input int starts, input int line,
                           input line_set_t active, input int tones);
  expect_eq({what, ": fold starts"}, fold_starts, starts);
  expect_eq({what, ": fold line"}, last_fold_line, line);
  expect_eq({what, ": set A"}, last_fold_active, active);
  expect_eq({what, ": tone count"}, last_fold_tones, tones);
endtask

// Boundaries that must not start a fold: the set and the start count hold
task automatic expect_no_fold(input string what, input int index, input int starts,
                              input logic [31:0] set);
  boundary_index(index);
  idle(2);
  expect_eq($sformatf("%s, index %0d: fold starts", what, index), fold_starts, starts);
  read_expect(A_LINE_FOLD, set);
endtask

task automatic t_fold();
  int     starts;
  int     tones;
  longint at;

  apply_reset();
  clear_events();
  write_ok(A_CTRL, 32'h1);
  line_cmd(OP_REJOIN, 16'h000F);
  idle(2);
  boundary_index(1);
  idle(1);
  read_expect(A_LINE_FOLD, 32'h0);

  // two lines leave while a pass runs: both enter the set, nothing starts
  starts      = fold_starts;
  upd_lc_busy = 1'b1;
  line_cmd(OP_LEAVE, 16'h0006);
  idle(2);
  boundary_index(8);
  idle(2);
  read_expect(A_LINE_FOLD, 32'h0006);
  expect_eq("no fold start while a pass runs", fold_starts, starts);
  upd_lc_busy = 1'b0;

  // sync period 256: offsets that are no nonzero multiple of 8
  expect_no_fold("period 256", 0, starts, 32'h0006);
  expect_no_fold("period 256", 1, starts, 32'h0006);
  expect_no_fold("period 256", 4, starts, 32'h0006);
  expect_no_fold("period 256", 12, starts, 32'h0006);
  expect_no_fold("period 256", 255, starts, 32'h0006);
  expect_no_fold("period 256", 256, starts, 32'h0006);
  expect_no_fold("period 256", 259, starts, 32'h0006);
  expect_no_fold("period 256", 1024, starts, 32'h0006);

  // a verdict on its way at the boundary that starts a pass as it arrives,
  // and a pass seen since the boundary's first beat: both defer the fold
  boundary_verdict(256 + 16, 3, 1'b1, at);
  expect_eq("no fold start behind a verdict that starts a pass", fold_starts, starts);
  read_expect(A_LINE_FOLD, 32'h0006);
  upd_lc_busy      = 1'b0;
  ing_lc_pass_seen = 1'b1;
  boundary_verdict(256 + 24, 0, 1'b0, at);
  expect_eq("no fold start after a pass seen since the first beat", fold_starts, starts);
  read_expect(A_LINE_FOLD, 32'h0006);
  ing_lc_pass_seen = 1'b0;

  // lowest line first, over the ACTIVE and FROZEN lines, masked or not,
  // decided once a verdict that starts no pass has arrived
  line_cmd(OP_MASK, 16'h0001);
  idle(2);
  tones                 = (MAX_TONES > 77) ? 77 : MAX_TONES;
  ing_lc_sym_tone_count = TONE_CNT_W'(tones);
  boundary_verdict(256 + 40, 4, 1'b0, at);
  idle(1);
  expect_fold("fold at offset 40", starts + 1, 1, 16'h000D, tones);
  expect_eq("fold start after the verdict window", last_fold_cycle, at + 5);
  read_expect(A_LINE_FOLD, 32'h0004);
  expect_eq("masked line out of the effective set", lc_all_effective, 16'h0008);
  ing_lc_sym_tone_count = TONE_CNT_W'(MAX_TONES);

  // JOIN and REJOIN refused for the line being folded and for the line
  // waiting in the set, accepted once the pass has ended
  line_cmd_expect(OP_REJOIN, 16'h0002, 1'b1);
  line_cmd_expect(OP_JOIN, 16'h0002, 1'b1);
  line_cmd_expect(OP_REJOIN, 16'h0004, 1'b1);
  line_cmd_expect(OP_JOIN, 16'h0004, 1'b1);
  pass_end(16'h0000, 1'b0);
  line_cmd_expect(OP_REJOIN, 16'h0006, 1'b1);
  line_cmd_expect(OP_REJOIN, 16'h0002, 1'b0);
  read_expect(A_LINE_PENDING, 32'h0002);

  // the REJOIN acts first, so the rejoined line is in A
  boundary_index(248);
  idle(2);
  expect_fold("fold at offset 248", starts + 2, 2, 16'h000B, MAX_TONES);
  read_expect(A_LINE_FOLD, 32'h0000);
  expect_eq("rejoined line active", state_of(1), S_ACTIVE);
  line_cmd_expect(OP_REJOIN, 16'h0004, 1'b1);
  pass_end(16'h0000, 1'b0);

  // sync period 16: only offset 8 is a fold boundary
  write_ok(A_SYNC_PERIOD, 32'h4);
  collapse_at(cycle + 2, 16'h0008);
  idle(1);
  read_expect(A_LINE_FOLD, 32'h0008);
  expect_no_fold("period 16", 16, starts + 2, 32'h0008);
  expect_no_fold("period 16", 4, starts + 2, 32'h0008);
  expect_no_fold("period 16", 15, starts + 2, 32'h0008);
  expect_no_fold("period 16", 256, starts + 2, 32'h0008);
  expect_no_fold("period 16", 32 + 12, starts + 2, 32'h0008);
  upd_lc_busy = 1'b1;
  expect_no_fold("period 16 with a pass running", 24, starts + 2, 32'h0008);
  upd_lc_busy = 1'b0;
  boundary_index(256 + 8);
  idle(2);
  expect_fold("fold at offset 8 of period 16", starts + 3, 3, 16'h0007, MAX_TONES);
  line_cmd_expect(OP_JOIN, 16'h0008, 1'b1);
  pass_end(16'h0000, 1'b0);
  write_ok(A_SYNC_PERIOD, 32'h8);

  // a LEAVE and a collapse in the same boundary, folded in line order over
  // the other lines ACTIVE or FROZEN
  line_cmd_expect(OP_REJOIN, 16'h000C, 1'b0);
  boundary_index(3);
  line_cmd(OP_LEAVE, 16'h0004);
  idle(2);
  ing_lc_sym_index = 16'd16;
  fork
    boundary_at(cycle + 2);
    collapse_at(cycle + 2, 16'h0002);
  join
  idle(2);
  expect_fold("fold of the collapsed line first", starts + 4, 1, 16'h000D, MAX_TONES);
  read_expect(A_LINE_FOLD, 32'h0004);
  pass_end(16'h0000, 1'b0);
  boundary_index(24);
  idle(2);
  expect_fold("then the line that left", starts + 5, 2, 16'h000B, MAX_TONES);
  pass_end(16'h0000, 1'b0);

  // the JOIN of a folded line is accepted after its pass
  line_cmd_expect(OP_JOIN, 16'h0004, 1'b0);
  boundary_index(5);

  // no other line: the line leaves the set at a fold boundary without a pass
  apply_reset();
  write_ok(A_CTRL, 32'h1);
  starts = fold_starts;
  line_cmd(OP_REJOIN, 16'h0001);
  idle(2);
  boundary_index(1);
  line_cmd(OP_LEAVE, 16'h0001);
  idle(2);
  expect_no_fold("no other line", 8, starts, 32'h0000);
  line_cmd_expect(OP_REJOIN, 16'h0003, 1'b0);
  boundary_index(9);

  // one other line: the same, and the next line waits for a later fold
  // boundary
  line_cmd(OP_LEAVE, 16'h0003);
  idle(2);
  expect_no_fold("two lines leave", 2, starts, 32'h0003);
  expect_no_fold("one other line", 16, starts, 32'h0002);
  line_cmd_expect(OP_REJOIN, 16'h0001, 1'b0);
  line_cmd_expect(OP_REJOIN, 16'h0002, 1'b1);
  expect_no_fold("next line waits", 17, starts, 32'h0002);
  expect_eq("dropped line rejoined", state_of(0), S_ACTIVE);
  expect_no_fold("one other line", 32, starts, 32'h0000);
  line_cmd_expect(OP_REJOIN, 16'h0002, 1'b0);
  boundary_index(33);

  // A of FROZEN lines only
  line_cmd_expect(OP_REJOIN, 16'h0004, 1'b0);
  boundary_index(35);
  line_cmd(OP_LEAVE, 16'h0007);
  idle(2);
  expect_no_fold("three lines leave", 58, starts, 32'h0007);
  boundary_index(64);
  idle(2);
  expect_fold("fold over FROZEN lines", starts + 1, 0, 16'h0006, MAX_TONES);
  read_expect(A_LINE_FOLD, 32'h0006);

  // reset clears the set and the line being folded
  apply_reset();
  read_expect(A_LINE_FOLD, 32'h0000);
  line_cmd_expect(OP_REJOIN, 16'h0001, 1'b0);
endtask

// ============================================================================
// Random traffic against the model
// ============================================================================
bit random_stop;

// Symbol indices weighted to the offsets that decide a fold boundary
function automatic logic [SYMBOL_W-1:0] random_symbol();
  case ($urandom_range(
      3, 0
  ))
    0:       return SYMBOL_W'($urandom);
    1:       return SYMBOL_W'($urandom_range(63, 0) * 16);
    default: return SYMBOL_W'($urandom_range(511, 0) * 8);
  endcase
endfunction

// The verdict window of the monitor opens two cycles before the counts
// become final and closes four cycles after, as the end record's summary and
// verdict pass. A symbol stays open at least seven cycles, so no boundary
// meets a noted fold.
task automatic random_environment();
  int quiet  = 0;
  int window = 0;
  while (!random_stop) begin
    @(negedge clk);
    ing_reg_symbol     = 1'b0;
    ing_reg_malformed  = 1'b0;
    ef_reg_overrun     = 1'b0;
    store_reg_epoch    = 1'b0;
    canc_reg_sat_count = 3'd0;
    ing_lc_sym_start   = 1'b0;
    mon_lc_collapse    = '0;
    upd_lc_pass_done   = 1'b0;
    upd_lc_cleared     = '0;
    upd_lc_batch_done  = 1'b0;
    canc_reg_busy      = $urandom_range(1, 0) == 1;
    if (!rst_n) begin
      quiet               = 0;
      window              = 0;
      mon_lc_counts_final = 1'b1;
      mon_lc_verdict_wait = 1'b0;
      continue;
    end
    if ($urandom_range(19, 0) == 0) upd_lc_busy = !upd_lc_busy;
    if ($urandom_range(19, 0) == 0) ing_lc_pass_seen = !ing_lc_pass_seen;
    if (quiet == 2) window = 6;
    mon_lc_verdict_wait = window > 0;
    if (window > 0) window--;

    ing_reg_malformed = $urandom_range(15, 0) == 0;
    ef_reg_overrun    = $urandom_range(15, 0) == 0;
    store_reg_epoch   = $urandom_range(15, 0) == 0;
    if ($urandom_range(7, 0) == 0) canc_reg_sat_count = 3'($urandom_range(4, 0));
    if ($urandom_range(49, 0) == 0) store_reg_fill_busy = !store_reg_fill_busy;
    if ($urandom_range(49, 0) == 0) upd_reg_pass_active = !upd_reg_pass_active;
    if ($urandom_range(99, 0) == 0) store_reg_epoch_value = 8'($urandom);
    if ($urandom_range(99, 0) == 0)
      store_reg_tone_count = TONE_CNT_W'($urandom_range(MAX_TONES, 1));
    if ($urandom_range(39, 0) == 0) begin
      upd_lc_pass_done  = 1'b1;
      upd_lc_cleared    = 16'($urandom) | lc_mon_clear;
      upd_lc_batch_done = $urandom_range(1, 0) == 1;
    end
    if (quiet > 0) begin
      mon_lc_counts_final = 1'b0;
      quiet--;
    end else begin
      mon_lc_counts_final = 1'b1;
      if ($urandom_range(29, 0) == 0) begin
        mon_lc_collapse = 16'($urandom) & 16'($urandom);
      end
      if ($urandom_range(9, 0) == 0) begin
        ing_lc_sym_start      = 1'b1;
        ing_lc_sym_index      = random_symbol();
        ing_reg_symbol        = 1'b1;
        ing_lc_sym_tone_count = TONE_CNT_W'($urandom_range(MAX_TONES, 1));
        ing_lc_sym_valid      = ($urandom_range(3, 0) == 0) ? 16'($urandom) : '1;
        quiet                 = $urandom_range(10, 7);
      end
    end
  end
  ing_lc_sym_start  = 1'b0;
  mon_lc_collapse   = '0;
  upd_lc_pass_done  = 1'b0;
  upd_lc_cleared    = '0;
  upd_lc_batch_done = 1'b0;
  upd_lc_busy       = 1'b0;
  ing_lc_pass_seen  = 1'b0;
  mon_lc_verdict_wait = 1'b0;
endtask

task automatic random_access();
  logic [31:0] data;
  logic [31:0] value;
  logic [11:0] address;
  logic [ 3:0] strobe;
  bit          error;
  int          kind;

  kind   = $urandom_range(99, 0);
  value  = $urandom;
  strobe = ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF;
  if (kind < 30) begin
    logic [2:0] op = ($urandom_range(9, 0) == 0) ? 3'($urandom) : 3'($urandom_range(4, 0));
    address = A_LINE_CMD;
    value   = {13'd0, op, 16'($urandom) & 16'($urandom) & 16'($urandom)};
    strobe  = ($urandom_range(15, 0) == 0) ? 4'($urandom) : 4'hF;
    apb(1'b1, address, value, strobe, data, error);
  end else if (kind < 50) begin
    address = 12'($urandom_range(255, 0) * 4);
    apb(1'b0, address, '0, 4'h0, data, error);
  end else if (kind < 65) begin
    logic [11:0] writable[] = '{
        A_CTRL,
        A_TONE_COUNT,
        A_SYNC_PERIOD,
        A_PILOT_SHIFT,
        A_PILOT_SEED,
        A_EVENT_ENABLE,
        A_HOST_WDATA,
        A_HOST_WDATA + 12'h8,
        A_STEP_EXP,
        A_UPDATE_CTRL,
        A_CLIP_TRACK,
        A_CLIP_JOIN,
        A_GATE,
        A_COLLAPSE_THRESH,
        A_TONE_SCALE + 12'h4
    };
    address = writable[$urandom_range(writable.size()-1, 0)];
    if (address == A_TONE_COUNT || address == A_SYNC_PERIOD) value = value & 32'h1F;
    apb(1'b1, address, value, strobe, data, error);
  end else if (kind < 72) begin
    apb(1'b1, A_EVENT_STATUS, value, strobe, data, error);
  end else if (kind < 82) begin
    if ($urandom_range(1, 0) == 0) begin
      value = {value[31], 14'd0, 17'(value[16:0] % 17'(TAP_WORDS_ALL + 2))};
      apb(1'b1, A_HOST_ADDR, value, 4'hF, data, error);
    end else begin
      host_latency = $urandom_range(6, 0);
      apb(1'b1, A_HOST_CMD, value, strobe, data, error);
    end
  end else if (kind < 84) begin
    apb(1'b1, A_COUNTER_CLEAR, value, strobe, data, error);
  end else if (kind < 90) begin
    apb(1'b1, A_TONE_SCALE + 12'($urandom_range(15, 0) * 4), value, strobe, data, error);
  end else if (kind < 95) begin
    apb(1'b1, 12'($urandom), value, strobe, data, error);
  end else begin
    idle($urandom_range(6, 1));
  end
endtask

task automatic t_random(input int accesses, input bit with_reset);
  apply_reset();
  random_stop = 1'b0;
  fork
    random_environment();
    begin
      for (int n = 0; n < accesses; n++) begin
        random_access();
        if (with_reset && $urandom_range(299, 0) == 0) begin
          apply_reset($urandom_range(3, 1));
          read_expect(A_LINE_STATE, 32'h0);
        end
      end
      random_stop = 1'b1;
    end
  join
  idle(8);
endtask

// ============================================================================
// Reset in mid-traffic
// ============================================================================
task automatic t_reset_mid();
  apply_reset();
  write_ok(A_TONE_SCALE, 32'h7);
  write_ok(A_CLIP_JOIN, 32'h55);
  line_cmd(OP_REJOIN, 16'h0003);
  idle(2);
  boundary();
  line_cmd(OP_MASK, 16'h0001);
  line_cmd(OP_LEAVE, 16'h0002);
  write_ok(A_EVENT_ENABLE, 32'hFF);
  write_refused(A_TONE_SCALE, 32'h1);
  host_hold = 1'b1;
  write_ok(A_HOST_CMD, 32'h1);
  @(negedge clk);
  ing_reg_malformed = 1'b1;
  @(negedge clk);
  ing_reg_malformed = 1'b0;
  idle(2);
  expect_eq("irq before reset", irq, 1'b1);
  host_hold = 1'b0;
  apply_reset(2);
  read_expect(A_LINE_STATE, 32'h0);
  read_expect(A_LINE_PENDING, 32'h0);
  read_expect(A_LINE_MASK, 32'h0);
  read_expect(A_HOST_STATUS, 32'h0);
  read_expect(A_EVENT_STATUS, 32'h0);
  expect_eq("irq after reset", irq, 1'b0);
  walk_reads();
endtask

// ============================================================================
// Sequence
// ============================================================================
initial begin
  int    seed;
  string test;

  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("test=%s", test)) test = "all";
  void'($urandom(seed));
  $display("tb_cwk_vce_ctrl: seed %0d, test %s, %0d lines, %0d tones", seed, test, NUM_LINES,
           MAX_TONES);

  init_inputs();
  if (test == "all") begin
    t_first_access();
    t_reset_values();
    t_access_types();
    t_strobes();
    t_refusals();
    t_events();
    t_counters();
    t_status();
    t_host();
    // the directed line cases use lines 0 to 2
    if (NUM_LINES >= 4) begin
      t_line_cmds();
      t_collapse();
      t_join();
      t_fold();
    end
    t_reset_mid();
    t_random(3000, 1'b0);
    t_random(3000, 1'b1);
  end else begin
    fail($sformatf("unknown test %s", test));
  end

  $display("tb_cwk_vce_ctrl: %0d checks, %0d errors, %0d fold pass starts", checks, errors,
           fold_starts);
  if (NUM_LINES >= 4 && fold_starts == 0) fail("no fold pass started");
  if (errors != 0 || checks == 0) $fatal(1, "tb_cwk_vce_ctrl FAILED");
  $display("tb_cwk_vce_ctrl PASSED");
  $finish;
end

// Cycle watchdog
initial begin
  repeat (400000) @(posedge clk);
  $fatal(1, "tb_cwk_vce_ctrl: watchdog expired at cycle %0d", cycle);
end
