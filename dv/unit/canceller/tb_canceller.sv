// ============================================================================
// tb_canceller.sv : canceller unit testbench
// ============================================================================

module tb_canceller;

  import cwk_vce_pkg::*;
  import canc_ref_pkg::*;

  // ==========================================================================
  // Sizes and run settings
  // ==========================================================================
  localparam int PPB = PAIRS_PER_BEAT;
  localparam int W = COEF_WORDS;
  localparam int L = CANC_LEAD;
  localparam longint WATCHDOG = 400000;
  localparam int META_W = $bits(slot_meta_t);
  localparam int ZBEAT_W = $bits(zbeat_t);

  // gap modes between the beats of a tone
  localparam int GAP_B2B = 0;
  localparam int GAP_PACED = 1;
  localparam int GAP_RANDOM = 2;

  // data modes for samples and coefficients
  localparam int DATA_RANDOM = 0;
  localparam int DATA_FULL = 1;
  localparam int DATA_ZERO = 2;
  localparam int DATA_SMALL = 3;

  // record kinds
  localparam int REC_TONE = 0;
  localparam int REC_ABORT = 1;
  localparam int REC_SYM = 2;

  int unsigned                    seed;
  int                             symbols_per_phase;

  // ==========================================================================
  // Device
  // ==========================================================================
  logic                           clk;
  logic                           rst_n;
  scale_table_t                   scales;
  line_set_t                      lc_canc_effective;
  logic                           feq_canc_valid;
  slot_meta_t                     feq_canc_meta;
  zbeat_t                         feq_canc_beat;
  logic                           canc_store_rd_en;
  logic         [COEF_ADDR_W-1:0] canc_store_rd_addr;
  logic         [     DATA_W-1:0] ram_canc_coef;
  logic                           canc_store_flight_end;
  logic         [     TONE_W-1:0] canc_store_flight_tone;
  logic                           canc_ing_lanes_free;
  logic                           ing_canc_tone_admit;
  logic                           canc_all_res_valid;
  result_t                        canc_all_res;
  logic                           canc_reg_busy;
  logic         [            2:0] canc_reg_sat_count;

  cwk_vce_canceller u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .scales                (scales),
      .lc_canc_effective     (lc_canc_effective),
      .feq_canc_valid        (feq_canc_valid),
      .feq_canc_meta         (feq_canc_meta),
      .feq_canc_beat         (feq_canc_beat),
      .canc_store_rd_en      (canc_store_rd_en),
      .canc_store_rd_addr    (canc_store_rd_addr),
      .ram_canc_coef         (ram_canc_coef),
      .canc_store_flight_end (canc_store_flight_end),
      .canc_store_flight_tone(canc_store_flight_tone),
      .ing_canc_tone_admit   (ing_canc_tone_admit),
      .canc_ing_lanes_free   (canc_ing_lanes_free),
      .canc_all_res_valid    (canc_all_res_valid),
      .canc_all_res          (canc_all_res),
      .canc_reg_busy         (canc_reg_busy),
      .canc_reg_sat_count    (canc_reg_sat_count)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  typedef struct {
    int               tone;
    logic             sync;
    int               symbol;
    logic [15:0]      effective;
    int               scale;
    logic [16*34-1:0] z;
    int               gap_mode;
    longint           admit_first;
    longint           admit_last;
    longint           last_record;
    int               delivered;
    int               reads;
    bit               ended;
    bit               aborted;
    bit               computed;
    logic [16*32-1:0] y;
    bit [15:0]        saturated;
  } tone_t;

  typedef struct {
    bit         valid;
    slot_meta_t meta;
    zbeat_t     beat;
    int         id;
  } slot_t;

  typedef struct {
    int         kind;
    int         id;
    int         group;
    slot_meta_t meta;
  } expect_t;

  tone_t           tones           [int];
  slot_t           slot_at         [longint];
  logic    [127:0] ram_at          [longint];
  logic    [127:0] mem             [longint];
  expect_t         expect_q        [$];

  longint          cycle;
  int              errors;
  int              current;
  bit              expect_open;
  longint          last_flight_end;
  int              next_id;
  int              symbol_index;
  int              sym_ends_sent;
  int              sym_ends_seen;
  int              coef_mode;
  bit              commit_rewrite;

  // statistics
  longint          reads_total;
  longint          busy_total;
  int              tones_done;
  int              tones_aborted;
  int              records_seen;
  int              sat_records;
  int              latency_max     [3];
  int              latency_last_max[3];
  int              spacing_checked;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic bit coin();
    return $urandom_range(1, 0) == 1;
  endfunction

  function automatic int draw(input int low, input int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic logic [16:0] z_part(input int mode);
    case (mode)
      DATA_FULL:  return coin() ? 17'h0FFFF : 17'h10000;
      DATA_ZERO:  return '0;
      DATA_SMALL: return 17'(draw(-1000, 1000));
      default:    return 17'($urandom);
    endcase
  endfunction

  function automatic logic [15:0] coef_part(input int mode);
    case (mode)
      DATA_FULL:  return coin() ? 16'h7FFF : 16'h8000;
      DATA_ZERO:  return '0;
      DATA_SMALL: return 16'(draw(-256, 256));
      default:    return 16'($urandom);
    endcase
  endfunction

  function automatic longint coef_addr(input int tone, input int word);
    return (longint'(tone) << COEF_STRIDE_LOG2) + longint'(word);
  endfunction

  task automatic write_tone_coefs(input int tone, input int mode);
    logic [127:0] word;
    for (int w = 0; w < W; w++) begin
      for (int lane = 0; lane < 4; lane++) begin
        word[32*lane+:16]    = coef_part(mode);
        word[32*lane+16+:16] = coef_part(mode);
      end
      mem[coef_addr(tone, w)] = word;
    end
  endtask

  function automatic logic [127:0] mem_read(input longint addr);
    if (!mem.exists(addr)) begin
      mem[addr] = {$urandom, $urandom, $urandom, $urandom};
    end
    return mem[addr];
  endfunction

  // ==========================================================================
  // Reference result of one tone
  // ==========================================================================
  task automatic compute_tone(input int id);
    logic [127:0] words[];
    logic [16*32-1:0] y;
    bit [15:0] saturated;
    words = new[W];
    for (int w = 0; w < W; w++) begin
      words[w] = mem_read(coef_addr(tones[id].tone, w));
    end
    tone_outputs(tones[id].z, words, tones[id].effective, tones[id].scale, y, saturated);
    tones[id].y         = y;
    tones[id].saturated = saturated;
    tones[id].computed  = 1'b1;
  endtask

  // ==========================================================================
  // Cycle loop: inputs, RAM model and checks
  // ==========================================================================
  task automatic apply_inputs();
    slot_t slot;
    ing_canc_tone_admit = 1'b0;
    feq_canc_valid = 1'b0;
    feq_canc_meta  = META_W'({$urandom, $urandom});
    feq_canc_beat  = ZBEAT_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
    if (slot_at.exists(cycle)) begin
      slot           = slot_at[cycle];
      feq_canc_valid = 1'b1;
      feq_canc_meta  = slot.meta;
      feq_canc_beat  = slot.beat;
    end
    if (ram_at.exists(cycle)) begin
      ram_canc_coef = ram_at[cycle];
      ram_at.delete(cycle);
    end else begin
      ram_canc_coef = {$urandom, $urandom, $urandom, $urandom};
    end
  endtask

  task automatic check_slot_and_reads();
    slot_t slot;
    bit    abort_now;
    bit    expect_read;
    bit    expect_end;
    bit    flight_done;
    int    tone;
    int    word;
    int    group;
    slot.valid = 1'b0;
    abort_now  = 1'b0;
    if (slot_at.exists(cycle)) begin
      slot = slot_at[cycle];
      slot_at.delete(cycle);
    end

    // slot arrival
    if (slot.valid && slot.meta.has_beat) begin
      group = int'(slot.meta.group);
      if (group == 0) begin
        if (current >= 0 && !tones[current].ended) begin
          fail("first beat while the previous tone is still in the lanes");
        end
        if (cycle - last_flight_end < 2) begin
          fail("first beat before the free cycle after the previous tone");
        end
        current = slot.id;
      end else if (slot.id != current) begin
        fail("beat of a tone that is not open");
      end
      tones[current].delivered++;
    end
    if (slot.valid && slot.meta.abort) begin
      abort_now = 1'b1;
    end
    if (slot.valid && $test$plusargs("trace")) begin
      $display("cycle %0d slot beat %0b group %0d abort %0b sym %0b tone %0d", cycle,
               slot.meta.has_beat, slot.meta.group, slot.meta.abort, slot.meta.sym_end,
               slot.meta.tone);
    end

    // lanes free is low while the open tone still expects a beat
    if (canc_ing_lanes_free && expect_open) begin
      fail("lanes free while the open tone still expects a beat");
    end

    // reads follow the schedule exactly
    expect_read = (current >= 0) && !tones[current].ended && !abort_now
               && (tones[current].reads < tones[current].delivered * PPB);
    if (canc_store_rd_en !== expect_read) begin
      fail($sformatf("read enable %0b, expected %0b", canc_store_rd_en, expect_read));
    end
    flight_done = 1'b0;
    if (canc_store_rd_en === 1'b1) begin
      reads_total++;
      tone = int'(canc_store_rd_addr[COEF_ADDR_W-1:COEF_STRIDE_LOG2]);
      word = int'(canc_store_rd_addr[COEF_STRIDE_LOG2-1:0]);
      ram_at[cycle+longint'(RAM_RD_LAT)] = mem_read(longint'(canc_store_rd_addr));
      if (current >= 0) begin
        if (tone != tones[current].tone || word != tones[current].reads) begin
          fail($sformatf(
               "read tone %0d word %0d, expected tone %0d word %0d",
               tone,
               word,
               tones[current].tone,
               tones[current].reads
               ));
        end
        tones[current].reads++;
        flight_done = tones[current].reads == W;
      end
    end
    if (canc_reg_busy === 1'b1) begin
      busy_total++;
    end

    // flight end in the cycle of the last read or of the abort
    expect_end = flight_done || (abort_now && current >= 0 && !tones[current].ended);
    if (canc_store_flight_end !== expect_end) begin
      fail($sformatf("flight end %0b, expected %0b", canc_store_flight_end, expect_end));
    end else if (expect_end && (int'(canc_store_flight_tone) != tones[current].tone)) begin
      fail("flight end names the wrong tone");
    end
    if (expect_end) begin
      last_flight_end = cycle;
      tones[current].ended = 1'b1;
      if (abort_now) begin
        tones[current].aborted = 1'b1;
        tones_aborted++;
      end else begin
        compute_tone(current);
      end
      // a commit right after the flight ends must not reach this tone's reads
      if (commit_rewrite && coin()) begin
        write_tone_coefs(tones[current].tone, coef_mode);
      end
    end

    expect_open = (current >= 0) && !tones[current].ended && (tones[current].delivered < NUM_BEATS);
  endtask

  task automatic check_records();
    expect_t        exp;
    tone_t          t;
    int             sat_expect;
    int             line;
    logic    [31:0] y_expect;
    if (canc_all_res_valid !== 1'b1) begin
      if (canc_all_res_valid !== 1'b0) begin
        fail("result valid unknown");
      end
      if (canc_reg_sat_count !== 3'd0) begin
        fail("saturation count without a result beat");
      end
      return;
    end
    records_seen++;
    if ($test$plusargs("trace")) begin
      $display("cycle %0d record beat %0b group %0d abort %0b sym %0b tone %0d", cycle,
               canc_all_res.has_beat, canc_all_res.group, canc_all_res.aborted,
               canc_all_res.sym_end, canc_all_res.tone);
    end
    if (expect_q.size() == 0) begin
      fail("result record with none expected");
      return;
    end
    exp = expect_q.pop_front();
    case (exp.kind)
      REC_TONE: begin
        t = tones[exp.id];
        if (!t.computed) begin
          fail("tone record before the tone left the lanes");
        end
        if (!canc_all_res.has_beat || canc_all_res.aborted || canc_all_res.sym_end
            || canc_all_res.malformed) begin
          fail("tone record with wrong kind");
        end
        if ((int'(canc_all_res.tone) != t.tone) || (int'(canc_all_res.group) != exp.group)
            || (canc_all_res.last != (exp.group == NUM_BEATS - 1))
            || (canc_all_res.sync != t.sync) || (int'(canc_all_res.symbol) != t.symbol)) begin
          fail($sformatf(
               "tone record meta tone %0d group %0d, expected tone %0d group %0d",
               canc_all_res.tone,
               canc_all_res.group,
               t.tone,
               exp.group
               ));
        end
        sat_expect = 0;
        for (int lane = 0; lane < 4; lane++) begin
          line     = 4 * exp.group + lane;
          y_expect = t.y[32*line+:32];
          if (canc_all_res.y[lane] !== y_expect) begin
            fail(
                $sformatf(
                "tone %0d line %0d: y %h, expected %h", t.tone, line, canc_all_res.y[lane], y_expect
                ));
          end
          sat_expect += int'(t.saturated[line]);
        end
        if (int'(canc_reg_sat_count) != sat_expect) begin
          fail($sformatf("saturation count %0d, expected %0d", canc_reg_sat_count, sat_expect));
        end
        if (sat_expect != 0) begin
          sat_records++;
        end
        if (exp.group == NUM_BEATS - 1) begin
          tones[exp.id].last_record = cycle;
          tones_done++;
          if (cycle - t.admit_first > longint'(latency_max[t.gap_mode])) begin
            latency_max[t.gap_mode] = int'(cycle - t.admit_first);
          end
          if (cycle - t.admit_last > longint'(latency_last_max[t.gap_mode])) begin
            latency_last_max[t.gap_mode] = int'(cycle - t.admit_last);
          end
        end
      end
      REC_ABORT: begin
        if (canc_all_res.has_beat || !canc_all_res.aborted || canc_all_res.sym_end
            || (canc_all_res.tone != exp.meta.tone) || (canc_all_res.group != exp.meta.group)
            || (canc_all_res.symbol != exp.meta.symbol) || (canc_all_res.sync != exp.meta.sync)) begin
          fail("abort record differs");
        end
      end
      default: begin
        if (canc_all_res.has_beat || canc_all_res.aborted || !canc_all_res.sym_end
            || (canc_all_res.malformed != exp.meta.malformed)
            || (canc_all_res.tone != exp.meta.tone) || (canc_all_res.group != exp.meta.group)
            || (canc_all_res.symbol != exp.meta.symbol) || (canc_all_res.sync != exp.meta.sync)) begin
          fail("symbol-end record differs");
        end
        sym_ends_seen++;
      end
    endcase
    if (exp.kind != REC_TONE && canc_reg_sat_count !== 3'd0) begin
      fail("saturation count on a marker record");
    end
  endtask

  initial begin
    int unsigned loop_seed;
    if (!$value$plusargs("seed=%d", loop_seed)) begin
      loop_seed = 1;
    end
    process::self().srandom(loop_seed + 32'h5A5A);
    cycle = 0;
    forever begin
      @(negedge clk);
      cycle++;
      apply_inputs();
      #0.5;
      if (!rst_n) begin
        continue;
      end
      check_slot_and_reads();
      check_records();
      if (cycle > WATCHDOG) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  end

  // ==========================================================================
  // Driver
  // ==========================================================================
  // The driver acts in the second half of a cycle, after the checks have
  // seen the cycle's outputs. An admission in cycle a delivers its slot in
  // cycle a + CANC_LEAD.
  task automatic next_cycle();
    @(negedge clk);
    #0.7;
  endtask

  task automatic admit(input slot_meta_t meta, input zbeat_t beat, input int id);
    slot_t slot;
    slot.valid = 1'b1;
    slot.meta  = meta;
    slot.beat  = beat;
    slot.id    = id;
    slot_at[cycle+longint'(L)] = slot;
    if (meta.has_beat && meta.group == '0) ing_canc_tone_admit = 1'b1;
  endtask

  function automatic zbeat_t beat_of_tone(input int id, input int group);
    zbeat_t beat;
    for (int lane = 0; lane < 4; lane++) begin
      beat[lane] = tones[id].z[34*(4*group+lane)+:34];
    end
    return beat;
  endfunction

  task automatic wait_gap(input int gap_mode);
    int gap;
    case (gap_mode)
      GAP_B2B:   gap = 1;
      GAP_PACED: gap = draw(17, 18);
      default:   gap = draw(1, 25);
    endcase
    repeat (gap) next_cycle();
  endtask

  task automatic new_symbol_settings(input int eff_mode);
    logic [15:0] effective;
    case (eff_mode)
      0:       effective = 16'hFFFF;
      1:       effective = 16'($urandom);
      2:       effective = 16'h0000;
      default: effective = 16'(1 << draw(0, 15)) | 16'(1 << draw(0, 15));
    endcase
    lc_canc_effective = effective;
    foreach (scales[group]) begin
      scales[group] = scale_t'($urandom);
    end
  endtask

  task automatic run_symbol(int ntones, input int gap_mode, input bit allow_abort, input int zmode,
                            input int eff_mode, input bit source_always);
    int         base;
    int         abort_tone;
    int         abort_beats;
    bit         sym_sent;
    bit         malformed;
    bit         sync;
    slot_meta_t meta;
    int         id;

    // the next symbol starts once the previous symbol end has left
    while (sym_ends_seen != sym_ends_sent) begin
      next_cycle();
    end
    repeat (draw(1, 4)) next_cycle();
    new_symbol_settings(eff_mode);
    if (ntones > MAX_TONES) begin
      ntones = MAX_TONES;
    end
    symbol_index++;
    sync        = draw(0, 3) == 0;
    base        = (MAX_TONES > ntones) ? draw(0, MAX_TONES - ntones) : 0;
    abort_tone  = -1;
    abort_beats = 0;
    if (allow_abort && (NUM_BEATS > 1) && (ntones > 0) && coin()) begin
      abort_tone  = draw(0, ntones - 1);
      abort_beats = draw(1, NUM_BEATS - 1);
    end
    malformed = (abort_tone >= 0) || (draw(0, 7) == 0);
    sym_sent  = 1'b0;

    for (int t = 0; t < ((abort_tone >= 0) ? abort_tone + 1 : ntones); t++) begin
      id = next_id;
      next_id = next_id + 1;
      tones[id] = '{
          tone: base + t,
          sync: sync,
          symbol: symbol_index % 65536,
          effective: lc_canc_effective,
          scale: 0,
          z: '0,
          gap_mode: gap_mode,
          admit_first: 0,
          admit_last: 0,
          last_record: 0,
          delivered: 0,
          reads: 0,
          ended: 1'b0,
          aborted: 1'b0,
          computed: 1'b0,
          y: '0,
          saturated: '0
      };
      if (NUM_SCALE_GROUPS > 1) begin
        tones[id].scale = int'(scales[(base+t)>>SCALE_TONES_LOG2]);
      end else begin
        tones[id].scale = int'(scales[0]);
      end
      for (int line = 0; line < 16; line++) begin
        tones[id].z[34*line+:17]    = z_part(zmode);
        tones[id].z[34*line+17+:17] = z_part(zmode);
      end

      // first beat waits for free lanes
      while (!canc_ing_lanes_free || (!source_always && (draw(
          0, 2
      ) == 0))) begin
        next_cycle();
      end
      write_tone_coefs(base + t, coef_mode);
      tones[id].admit_first = cycle;
      if (t != abort_tone) begin
        for (int group = 0; group < NUM_BEATS; group++) begin
          expect_q.push_back('{kind: REC_TONE, id: id, group: group, meta: '0});
        end
      end

      // loops here end by their bounds, without break, inside timed tasks
      for (int group = 0; group < ((t == abort_tone) ? abort_beats : NUM_BEATS); group++) begin
        if (group != 0) begin
          wait_gap(gap_mode);
        end
        meta          = '0;
        meta.has_beat = 1'b1;
        meta.tone     = TONE_W'(base + t);
        meta.group    = GROUP_W'(group);
        meta.sync     = sync;
        meta.symbol   = SYMBOL_W'(symbol_index);
        meta.feq_en   = 1'($urandom);
        meta.last     = (t == ntones - 1) && (group == NUM_BEATS - 1);
        if ((t == ntones - 1) && (group == NUM_BEATS - 1) && coin()) begin
          meta.sym_end   = 1'b1;
          meta.malformed = malformed;
          sym_sent       = 1'b1;
        end
        admit(meta, beat_of_tone(id, group), id);
        tones[id].admit_last = cycle;
        if (meta.sym_end) begin
          sym_ends_sent++;
          expect_q.push_back('{kind: REC_SYM, id: id, group: 0, meta: meta});
        end
      end

      if (t == abort_tone) begin
        // a framing error after some beats closes the open tone
        wait_gap(GAP_RANDOM);
        meta        = '0;
        meta.abort  = 1'b1;
        meta.tone   = TONE_W'(base + t);
        meta.group  = GROUP_W'(abort_beats);
        meta.sync   = sync;
        meta.symbol = SYMBOL_W'(symbol_index);
        if (coin()) begin
          meta.sym_end   = 1'b1;
          meta.malformed = 1'b1;
          sym_sent       = 1'b1;
        end
        admit(meta, '0, id);
        expect_q.push_back('{kind: REC_ABORT, id: id, group: 0, meta: meta});
        if (meta.sym_end) begin
          sym_ends_sent++;
          expect_q.push_back('{kind: REC_SYM, id: id, group: 0, meta: meta});
        end
      end
      next_cycle();
    end

    if (!sym_sent) begin
      repeat (draw(0, 12)) next_cycle();
      meta           = '0;
      meta.sym_end   = 1'b1;
      meta.malformed = malformed;
      meta.tone      = TONE_W'($urandom);
      meta.group     = GROUP_W'($urandom);
      meta.sync      = sync;
      meta.symbol    = SYMBOL_W'(symbol_index);
      admit(meta, '0, -1);
      sym_ends_sent++;
      expect_q.push_back('{kind: REC_SYM, id: -1, group: 0, meta: meta});
      next_cycle();
    end
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      next_cycle();
      quiet = (expect_q.size() == 0 && slot_at.size() == 0) ? quiet + 1 : 0;
    end
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================
  task automatic reset_block(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    // the ingress and FEQ are reset too, so slots on their way are lost
    slot_at.delete();
    repeat (cycles) @(negedge clk);
    #0.1;
    slot_at.delete();
    expect_q.delete();
    tones.delete();
    current         = -1;
    expect_open     = 1'b0;
    last_flight_end = -10;
    sym_ends_seen   = 0;
    sym_ends_sent   = 0;
    reads_total     = 0;
    busy_total      = 0;
    rst_n           = 1'b1;
    next_cycle();
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic phase(input string name, input int gap_mode, input bit aborts, input int zmode,
                       input int cmode, input bit source_always);
    int done_before;
    done_before = tones_done;
    coef_mode   = cmode;
    for (int s = 0; s < symbols_per_phase; s++) begin
      run_symbol(draw(0, 10) == 0 ? 0 : draw(1, 12), gap_mode, aborts, zmode, draw(0, 3),
                 source_always);
    end
    drain();
    $display("phase %-12s tones %0d, aborted so far %0d, records %0d", name,
             tones_done - done_before, tones_aborted, records_seen);
  endtask

  // back-to-back tones leave exactly one free read cycle between them
  task automatic phase_spacing();
    longint last_end;
    int     gaps_bad;
    coef_mode = DATA_RANDOM;
    while (sym_ends_seen != sym_ends_sent) begin
      next_cycle();
    end
    fork
      run_symbol(24, GAP_B2B, 1'b0, DATA_RANDOM, 0, 1'b1);
      begin
        last_end = -1;
        gaps_bad = 0;
        repeat (24 * (W + 1 + L) + 200) begin
          next_cycle();
          if (canc_store_flight_end && canc_store_rd_en) begin
            last_end = cycle;
          end else if (canc_store_rd_en && last_end >= 0) begin
            if (cycle - last_end != 2) begin
              gaps_bad++;
            end
            spacing_checked++;
            last_end = -1;
          end
        end
        // the lanes free flag cannot rise faster than a slot's lead, so only
        // tones longer than the lead run back to back
        if ((W + 1 >= L + 1) && (gaps_bad != 0)) begin
          fail($sformatf("%0d tone starts missed the cycle after the free cycle", gaps_bad));
        end
      end
    join
    drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("symbols=%d", symbols_per_phase)) begin
      symbols_per_phase = 12;
    end
    process::self().srandom(seed);
    $display("canceller unit test: NUM_LINES %0d MAX_TONES %0d G %0d seed %0d", NUM_LINES,
             MAX_TONES, NUM_BEATS, seed);
    if (!layout_complete()) begin
      fail("coefficient layout does not cover every pair once");
    end

    errors            = 0;
    current           = -1;
    expect_open       = 1'b0;
    last_flight_end   = -10;
    next_id           = 0;
    symbol_index      = draw(0, 1000);
    sym_ends_sent     = 0;
    sym_ends_seen     = 0;
    coef_mode         = DATA_RANDOM;
    commit_rewrite    = 1'b1;
    reads_total       = 0;
    busy_total        = 0;
    tones_done        = 0;
    tones_aborted     = 0;
    records_seen      = 0;
    sat_records       = 0;
    spacing_checked   = 0;
    latency_max       = '{0, 0, 0};
    latency_last_max  = '{0, 0, 0};
    lc_canc_effective = '0;
    foreach (scales[group]) begin
      scales[group] = '0;
    end
    feq_canc_valid = 1'b0;
    feq_canc_meta = '0;
    feq_canc_beat = '0;
    ram_canc_coef = '0;

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    next_cycle();

    phase("b2b", GAP_B2B, 1'b0, DATA_RANDOM, DATA_RANDOM, 1'b1);
    phase_spacing();
    phase("paced", GAP_PACED, 1'b0, DATA_RANDOM, DATA_RANDOM, 1'b1);
    phase("random", GAP_RANDOM, 1'b1, DATA_RANDOM, DATA_RANDOM, 1'b0);
    phase("full-scale", GAP_B2B, 1'b1, DATA_FULL, DATA_FULL, 1'b0);
    phase("zero", GAP_RANDOM, 1'b1, DATA_ZERO, DATA_RANDOM, 1'b0);
    phase("small", GAP_PACED, 1'b1, DATA_SMALL, DATA_SMALL, 1'b0);
    phase("mixed", GAP_RANDOM, 1'b1, DATA_RANDOM, DATA_FULL, 1'b0);

    if (busy_total != reads_total) begin
      fail($sformatf("lane busy %0d cycles for %0d reads", busy_total, reads_total));
    end

    // reset with tones in the lanes, then traffic from the first free cycle
    fork
      run_symbol(6, GAP_B2B, 1'b0, DATA_RANDOM, 0, 1'b1);
    join_none
    repeat (W + 3 * L) next_cycle();
    disable fork;
    reset_block(3);
    phase("after-reset", GAP_B2B, 1'b1, DATA_RANDOM, DATA_RANDOM, 1'b1);
    if (busy_total != reads_total) begin
      fail($sformatf("lane busy %0d cycles for %0d reads after reset", busy_total, reads_total));
    end

    $display("tones %0d, aborted %0d, records %0d, saturated beats %0d, spacing checks %0d",
             tones_done, tones_aborted, records_seen, sat_records, spacing_checked);
    $display("latency first beat to last record: b2b %0d, paced %0d, random %0d",
             latency_max[GAP_B2B], latency_max[GAP_PACED], latency_max[GAP_RANDOM]);
    $display("latency last beat to last record:  b2b %0d, paced %0d, random %0d",
             latency_last_max[GAP_B2B], latency_last_max[GAP_PACED], latency_last_max[GAP_RANDOM]);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
