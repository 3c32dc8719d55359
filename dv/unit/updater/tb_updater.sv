// ============================================================================
// tb_updater.sv : updater unit testbench
// ============================================================================

module tb_updater;
  import cwk_vce_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int COEF_DEPTH = MAX_TONES * COEF_STRIDE;
  localparam int ERR_DEPTH = MAX_TONES * 4;
  localparam int SYMBOL_CYCLES = 143_750;
  localparam int PASS_LIMIT = 8 * SYMBOL_CYCLES;
  localparam int TONE_PERIOD = 70;
  localparam int CANC_BUSY = 60;
  localparam int MAX_ERRORS = 20;
  localparam int TAP_READS = FEQ_TRACK_EN ? 2 * NUM_BEATS : NUM_BEATS;

  localparam line_set_t LINE_MASK = line_set_t'((1 << NUM_LINES) - 1);

  typedef enum int {
    SLOTS_LOADED,
    SLOTS_RANDOM,
    SLOTS_ALL
  } slot_mode_e;

  typedef enum int {
    COMMIT_SHORT,
    COMMIT_LONG
  } commit_mode_e;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  cfg_t                           cfg;
  scale_table_t                   scales;
  logic                           mon_upd_valid = 1'b0;
  verdict_t                       mon_upd_verdict;
  logic                           lc_upd_batch_start = 1'b0;
  logic                           store_upd_fill_busy = 1'b0;
  line_set_t                      upd_lc_cleared;
  logic                           upd_lc_batch_done;
  logic                           upd_store_coef_rd_req;
  logic         [COEF_ADDR_W-1:0] upd_store_coef_rd_addr;
  logic                           store_upd_coef_rd_gnt;
  logic                           store_upd_coef_rd_valid;
  logic         [     DATA_W-1:0] ram_upd_coef;
  logic                           upd_store_tap_rd_req;
  logic         [ TAP_ADDR_W-1:0] upd_store_tap_rd_addr;
  logic                           store_upd_tap_rd_gnt;
  logic                           store_upd_tap_rd_valid;
  logic         [     DATA_W-1:0] ram_upd_tap;
  logic                           upd_store_commit_req;
  logic         [     TONE_W-1:0] upd_store_commit_tone;
  logic                           store_upd_commit_gnt;
  logic                           upd_store_coef_wr_en;
  logic         [COEF_ADDR_W-1:0] upd_store_coef_wr_addr;
  logic         [     DATA_W-1:0] upd_store_coef_wr_data;
  logic                           upd_store_tap_wr_en;
  logic         [ TAP_ADDR_W-1:0] upd_store_tap_wr_addr;
  logic         [     DATA_W-1:0] upd_store_tap_wr_data;
  logic                           upd_all_pass_active;
  logic         [ TONE_CNT_W-1:0] upd_store_read_below;
  logic         [ TONE_CNT_W-1:0] upd_store_commit_below;
  logic                           upd_store_pass_done;
  logic                           lc_upd_fold_start = 1'b0;
  logic         [     LINE_W-1:0] lc_upd_fold_line = '0;
  line_set_t                      lc_upd_fold_active = '0;
  logic         [ TONE_CNT_W-1:0] lc_upd_fold_tone_count = '0;
  logic                           upd_lc_busy;

  logic                           unused_outputs;
  assign unused_outputs = ^{upd_store_commit_tone};

  cwk_vce_updater u_dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg                    (cfg),
    .scales                 (scales),
    .mon_upd_valid          (mon_upd_valid),
    .mon_upd_verdict        (mon_upd_verdict),
    .lc_upd_batch_start     (lc_upd_batch_start),
    .store_upd_fill_busy    (store_upd_fill_busy),
    .upd_lc_cleared         (upd_lc_cleared),
    .upd_lc_batch_done      (upd_lc_batch_done),
    .lc_upd_fold_start      (lc_upd_fold_start),
    .lc_upd_fold_line       (lc_upd_fold_line),
    .lc_upd_fold_active     (lc_upd_fold_active),
    .lc_upd_fold_tone_count (lc_upd_fold_tone_count),
    .upd_lc_busy            (upd_lc_busy),
    .upd_store_coef_rd_req  (upd_store_coef_rd_req),
    .upd_store_coef_rd_addr (upd_store_coef_rd_addr),
    .store_upd_coef_rd_gnt  (store_upd_coef_rd_gnt),
    .store_upd_coef_rd_valid(store_upd_coef_rd_valid),
    .ram_upd_coef           (ram_upd_coef),
    .upd_store_tap_rd_req   (upd_store_tap_rd_req),
    .upd_store_tap_rd_addr  (upd_store_tap_rd_addr),
    .store_upd_tap_rd_gnt   (store_upd_tap_rd_gnt),
    .store_upd_tap_rd_valid (store_upd_tap_rd_valid),
    .ram_upd_tap            (ram_upd_tap),
    .upd_store_commit_req   (upd_store_commit_req),
    .upd_store_commit_tone  (upd_store_commit_tone),
    .store_upd_commit_gnt   (store_upd_commit_gnt),
    .upd_store_coef_wr_en   (upd_store_coef_wr_en),
    .upd_store_coef_wr_addr (upd_store_coef_wr_addr),
    .upd_store_coef_wr_data (upd_store_coef_wr_data),
    .upd_store_tap_wr_en    (upd_store_tap_wr_en),
    .upd_store_tap_wr_addr  (upd_store_tap_wr_addr),
    .upd_store_tap_wr_data  (upd_store_tap_wr_data),
    .upd_all_pass_active    (upd_all_pass_active),
    .upd_store_read_below   (upd_store_read_below),
    .upd_store_commit_below (upd_store_commit_below),
    .upd_store_pass_done    (upd_store_pass_done)
  );

  // ==========================================================================
  // Memories
  // ==========================================================================
  logic         [DATA_W-1:0] coef_mem                   [COEF_DEPTH];
  logic         [DATA_W-1:0] before_mem                 [COEF_DEPTH];
  logic         [DATA_W-1:0] expect_mem                 [COEF_DEPTH];
  logic         [DATA_W-1:0] err_mem                    [ ERR_DEPTH];
  logic         [DATA_W-1:0] tap_mem                    [ ERR_DEPTH];
  logic         [DATA_W-1:0] expect_tap_mem             [ ERR_DEPTH];

  int unsigned               cycle;
  int                        errors = 0;
  slot_mode_e                coef_mode = SLOTS_ALL;
  slot_mode_e                tap_mode = SLOTS_ALL;
  int                        coef_pct = 100;
  int                        tap_pct = 100;
  commit_mode_e              commit_mode = COMMIT_SHORT;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // ==========================================================================
  // Store model: read slots
  // ==========================================================================
  // Loaded slots follow the canceller: each tone period of about 70 cycles
  // starts with 60 coefficient reads, and the ingress reads one tap word at
  // each beat. The host takes a free slot now and then.
  int   phase_q;
  int   period_q;
  logic coef_free_q;
  logic tap_free_q;

  function automatic logic draw_free(input slot_mode_e mode, input int pct, input logic loaded);
    case (mode)
      SLOTS_LOADED: return loaded && ($urandom_range(0, 31) != 0);
      SLOTS_RANDOM: return $urandom_range(0, 99) < pct;
      default:      return 1'b1;
    endcase
  endfunction

  always @(posedge clk) begin
    int next_phase;
    next_phase = phase_q + 1;
    if (next_phase >= period_q) begin
      next_phase = 0;
      period_q <= TONE_PERIOD - 1 + $urandom_range(0, 2);
    end
    phase_q <= next_phase;
    coef_free_q <= draw_free(coef_mode, coef_pct, next_phase >= CANC_BUSY);
    tap_free_q <= draw_free(
        tap_mode,
        tap_pct,
        !(next_phase == 0 || next_phase == 17 || next_phase == 35 || next_phase == 52)
    );
  end

  assign store_upd_coef_rd_gnt = upd_store_coef_rd_req && coef_free_q;
  assign store_upd_tap_rd_gnt  = upd_store_tap_rd_req && tap_free_q;

  // ==========================================================================
  // Store model: read and write data paths
  // ==========================================================================
  // One port register and two SRAM cycles. A read of a word written in the
  // same cycle returns the old data.
  logic                   coef_v1;
  logic                   coef_v2;
  logic                   coef_v3;
  logic [COEF_ADDR_W-1:0] coef_a1;
  logic [     DATA_W-1:0] coef_d2;
  logic [     DATA_W-1:0] coef_d3;
  logic                   tap_v1;
  logic                   tap_v2;
  logic                   tap_v3;
  logic [ TAP_ADDR_W-1:0] tap_a1;
  logic [     DATA_W-1:0] tap_d2;
  logic [     DATA_W-1:0] tap_d3;
  logic                   wr_v1;
  logic [COEF_ADDR_W-1:0] wr_a1;
  logic [     DATA_W-1:0] wr_d1;
  logic                   tap_wr_v1;
  logic [ TAP_ADDR_W-1:0] tap_wr_a1;
  logic [     DATA_W-1:0] tap_wr_d1;
  logic [     DATA_W-1:0] bus_noise;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_v1   <= 1'b0;
      coef_v2   <= 1'b0;
      coef_v3   <= 1'b0;
      tap_v1    <= 1'b0;
      tap_v2    <= 1'b0;
      tap_v3    <= 1'b0;
      wr_v1     <= 1'b0;
      tap_wr_v1 <= 1'b0;
    end else begin
      coef_v1 <= store_upd_coef_rd_gnt;
      coef_a1 <= upd_store_coef_rd_addr;
      coef_v2 <= coef_v1;
      if (coef_v1) begin
        coef_d2 <= coef_mem[coef_a1];
      end
      coef_v3 <= coef_v2;
      coef_d3 <= coef_d2;

      tap_v1  <= store_upd_tap_rd_gnt;
      tap_a1  <= upd_store_tap_rd_addr;
      tap_v2  <= tap_v1;
      if (tap_v1) begin
        if (tap_a1[TAP_ADDR_W-1]) begin
          tap_d2 <= err_mem[tap_a1[TAP_ADDR_W-2:0]];
        end else if (FEQ_TRACK_EN) begin
          tap_d2 <= tap_mem[tap_a1[TAP_ADDR_W-2:0]];
        end else begin
          fail($sformatf("tap read without FEQ tracking at %h", tap_a1));
        end
      end
      tap_v3 <= tap_v2;
      tap_d3 <= tap_d2;

      wr_v1  <= upd_store_coef_wr_en;
      wr_a1  <= upd_store_coef_wr_addr;
      wr_d1  <= upd_store_coef_wr_data;
      if (wr_v1) begin
        coef_mem[wr_a1] <= wr_d1;
      end

      tap_wr_v1 <= upd_store_tap_wr_en;
      tap_wr_a1 <= upd_store_tap_wr_addr;
      tap_wr_d1 <= upd_store_tap_wr_data;
      if (tap_wr_v1) begin
        if (tap_wr_a1[TAP_ADDR_W-1]) begin
          fail($sformatf("tap write into the error buffer at %h", tap_wr_a1));
        end else begin
          tap_mem[tap_wr_a1[TAP_ADDR_W-2:0]] <= tap_wr_d1;
        end
      end
    end
  end

  // other clients' data is on the shared bus when the pass's is not
  always @(posedge clk) begin
    bus_noise <= {$urandom(), $urandom(), $urandom(), $urandom()};
  end

  assign store_upd_coef_rd_valid = coef_v3;
  assign ram_upd_coef            = coef_v3 ? coef_d3 : bus_noise;
  assign store_upd_tap_rd_valid  = tap_v3;
  assign ram_upd_tap             = tap_v3 ? tap_d3 : ~bus_noise;

  // ==========================================================================
  // Store model: commit grant
  // ==========================================================================
  // A short wait stands for the arbitration, a long one for a tone that the
  // canceller still holds in flight.
  logic commit_armed_q;
  int   commit_wait_q;
  logic commit_now_q;

  function automatic int draw_commit_wait();
    if (commit_mode == COMMIT_LONG) begin
      return $urandom_range(0, 400);
    end
    return ($urandom_range(0, 63) == 0) ? $urandom_range(0, 250) : $urandom_range(0, 3);
  endfunction

  assign store_upd_commit_gnt = upd_store_commit_req &&
                                (commit_armed_q ? (commit_wait_q == 0) : commit_now_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_armed_q <= 1'b0;
      commit_wait_q  <= 0;
    end else begin
      commit_now_q <= ($urandom_range(0, 3) == 0);
      if (store_upd_commit_gnt) begin
        commit_armed_q <= 1'b0;
      end else if (upd_store_commit_req && !commit_armed_q) begin
        commit_armed_q <= 1'b1;
        commit_wait_q  <= draw_commit_wait();
      end else if (commit_armed_q && commit_wait_q > 0) begin
        commit_wait_q <= commit_wait_q - 1;
      end
    end
  end

  // ==========================================================================
  // Reference update, written from the update pass arithmetic
  // ==========================================================================
  verdict_t ref_verdict;
  cfg_t     ref_cfg;
  longint   stat_changed = 0;
  longint   stat_left = 0;
  longint   stat_right = 0;
  longint   stat_nonzero = 0;
  longint   stat_sat = 0;
  longint   stat_leak = 0;

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value < low) begin
      return low;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  function automatic longint floor_div_pow2(input longint value, input int shift);
    longint divisor;
    longint quotient;
    divisor  = longint'(1) << shift;
    quotient = value / divisor;
    if ((value % divisor != 0) && (value < 0)) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  // round(v, m): nearest integer to v / 2^m, ties to even
  function automatic longint round_even(input longint value, input int shift);
    longint quotient;
    longint twice_rest;
    longint divisor;
    divisor    = longint'(1) << shift;
    quotient   = floor_div_pow2(value, shift);
    twice_rest = 2 * (value - quotient * divisor);
    if (twice_rest > divisor || (twice_rest == divisor && (quotient % 2 != 0))) begin
      quotient = quotient + 1;
    end
    return quotient;
  endfunction

  function automatic int lead_of(input logic [31:0] power);
    for (int position = 31; position >= 0; position--) begin
      if (power[position]) begin
        return position;
      end
    end
    return 0;
  endfunction

  function automatic int walsh_sign(input int line, input int index);
    int ones;
    ones = 0;
    for (int position = 0; position < 4; position++) begin
      ones += ((line >> position) & (index >> position) & 1);
    end
    return (ones % 2 != 0) ? -1 : 1;
  endfunction

  function automatic int step_exp_of(input int line);
    return int'(ref_cfg.step_exp[line*STEP_EXP_W+:STEP_EXP_W]);
  endfunction

  function automatic longint update_part(input longint coef, input longint error, input int in_line,
                                         input int out_line, input int scale);
    longint clip;
    longint step;
    longint delta;
    longint leak;
    longint result;
    int     shift;
    clip = longint'(ref_cfg.clip_track);
    step = walsh_sign(in_line, int'(ref_verdict.walsh)) * clamp(error, -clip, clip);
    shift = 16 + scale - step_exp_of(out_line) -
        lead_of(ref_verdict.power_est[out_line*STAT_W+:STAT_W]) / 2 -
        (ref_verdict.batch ? int'(ref_cfg.batch_shift) : 0);
    if (shift >= 0) begin
      delta = step * (longint'(1) << shift);
      stat_left++;
    end else begin
      delta = round_even(step, -shift);
      stat_right++;
    end
    leak = 0;
    if (ref_cfg.leak_shift != 0) begin
      leak = floor_div_pow2(coef, int'(ref_cfg.leak_shift));
      if (leak != 0) begin
        stat_leak++;
      end
    end
    if (delta != 0) begin
      stat_nonzero++;
    end
    result = coef - leak - delta;
    if (result > 32767 || result < -32768) begin
      stat_sat++;
    end
    return clamp(result, -32768, 32767);
  endfunction

  // --------------------------------------------------------------------------
  // Joining estimator and row clears
  // --------------------------------------------------------------------------
  // Records of the Walsh indices each row has summed, and the row flags of
  // the pass under check, all formed from the verdict and the records.
  logic      [15:0] rec_model            [MAX_LINES];
  line_set_t        ref_contrib;
  line_set_t        ref_final;
  line_set_t        ref_empty;
  line_set_t        ref_zero;
  bit               ref_complete;
  bit               ref_limit;
  int               ref_batch_passes = 0;
  int               ref_last_tones = 0;
  bit               ref_have_last = 1'b0;
  bit               ref_fill_seen = 1'b0;
  longint           stat_restart = 0;
  longint           stat_accum = 0;
  longint           stat_final = 0;
  longint           stat_final_sat = 0;
  longint           stat_final_right = 0;
  longint           stat_final_tie = 0;
  longint           stat_final_left = 0;
  longint           stat_wrap = 0;
  longint           stat_zeroed = 0;
  longint           stat_cleared = 0;
  longint           stat_complete = 0;
  longint           stat_limit = 0;

  // A pass of a well-formed sync symbol that ends with a line joining can
  // update the records. Its rows contribute only when the line-valid mask
  // held every line still JOINING. It completes the batch when every
  // effective or joining row and every line still JOINING has a full record,
  // and the 48th such pass from the batch start completes it whatever the
  // records hold. An adding pass of another tone count than the batch's last
  // one, or after a zero fill, takes every record as empty.
  function automatic void join_flags();
    line_set_t        member;
    line_set_t        batch_lines;
    bit               all_present;
    bit               all_done;
    bit               counted;
    bit               adding;
    logic      [15:0] after       [MAX_LINES];
    member      = (ref_verdict.effective | ref_verdict.joining) & LINE_MASK;
    batch_lines = ref_verdict.batch_lines & LINE_MASK;
    all_present = (batch_lines & ~ref_verdict.joining) == '0;
    all_done    = 1'b1;
    adding      = JOIN_EN && batch_lines != '0 && !ref_verdict.malformed && all_present;
    if (adding) begin
      if (ref_have_last && (int'(ref_verdict.tone_count) != ref_last_tones || ref_fill_seen)) begin
        stat_restart++;
        for (int row = 0; row < MAX_LINES; row++) begin
          rec_model[row] = '0;
        end
      end
      ref_last_tones = int'(ref_verdict.tone_count);
      ref_have_last  = 1'b1;
      ref_fill_seen  = 1'b0;
    end
    for (int row = 0; row < MAX_LINES; row++) begin
      ref_contrib[row] = JOIN_EN && all_present && ref_verdict.accepted[row] && member[row] &&
          !rec_model[row][ref_verdict.walsh];
      after[row] = rec_model[row] | (ref_contrib[row] ? (16'd1 << ref_verdict.walsh) : 16'd0);
      ref_final[row] = ref_contrib[row] && after[row] == 16'hFFFF;
      ref_empty[row] = rec_model[row] == 16'd0;
      if ((member[row] || batch_lines[row]) && after[row] != 16'hFFFF) begin
        all_done = 1'b0;
      end
    end
    counted = JOIN_EN && batch_lines != '0 && !ref_verdict.malformed;
    if (counted) begin
      ref_batch_passes++;
    end
    ref_limit    = counted && ref_batch_passes == 48;
    ref_complete = counted && (all_done || ref_limit);
    // every row with a short record loses its entries of the JOINING lines
    for (int row = 0; row < MAX_LINES; row++) begin
      ref_zero[row] = ref_complete && row < NUM_LINES && after[row] != 16'hFFFF;
    end
    if (ref_complete) begin
      stat_complete++;
    end
    if (ref_complete && !all_done) begin
      stat_limit++;
    end
    // the pass's indices enter the records when it starts
    if (JOIN_EN && batch_lines != '0) begin
      for (int row = 0; row < MAX_LINES; row++) begin
        if (ref_contrib[row]) begin
          rec_model[row][ref_verdict.walsh] = 1'b1;
        end
      end
    end
  endfunction

  // S' = S + w r modulo 2^16, and the estimate sat(-S' 2^n) or sat(round(-S', -n))
  function automatic longint join_part(input longint coef, input longint error, input int in_line,
                                       input int out_line, input int scale);
    longint sum;
    longint value;
    longint remainder;
    int     shift;
    sum = (ref_empty[out_line] ? 0 : coef) + walsh_sign(in_line, int'(ref_verdict.walsh)) * error;
    if (sum > 32767) begin
      sum -= 65536;
      stat_wrap++;
    end else if (sum < -32768) begin
      sum += 65536;
      stat_wrap++;
    end
    if (!ref_final[out_line]) begin
      stat_accum++;
      return sum;
    end
    stat_final++;
    shift = 10 + scale - int'(ref_cfg.pilot_shift);
    if (shift >= 0) begin
      value = -sum * (longint'(1) << shift);
      stat_final_left++;
    end else begin
      value = round_even(-sum, -shift);
      stat_final_right++;
      remainder = -sum - floor_div_pow2(-sum, -shift) * (longint'(1) << -shift);
      if (2 * remainder == (longint'(1) << -shift)) begin
        stat_final_tie++;
      end
    end
    if (value > 32767 || value < -32768) begin
      stat_final_sat++;
    end
    return clamp(value, -32768, 32767);
  endfunction

  function automatic logic [DATA_W-1:0] reference_word(input logic [DATA_W-1:0] old_word,
                                                       input int tone, input int word);
    logic   [DATA_W-1:0] new_word;
    int                  per_beat;
    int                  beat;
    int                  lane_cycle;
    int                  pair;
    int                  out_line;
    int                  in_line;
    int                  scale;
    logic   [      31:0] error;
    longint              coef_re;
    longint              coef_im;
    new_word   = old_word;
    per_beat   = 4 * NUM_BEATS - 1;
    beat       = word / per_beat;
    lane_cycle = word % per_beat;
    scale      = int'(scales[tone/16]);
    for (int lane = 0; lane < 4; lane++) begin
      pair     = (lane_cycle < 4 * beat + lane) ? lane_cycle : lane_cycle + 1;
      out_line = 4 * (pair / 4) + lane;
      in_line  = 4 * beat + pair % 4;
      if (out_line >= NUM_LINES || in_line >= NUM_LINES || out_line == in_line) begin
        continue;
      end
      error   = err_mem[tone*4+out_line/4][32*(out_line%4)+:32];
      coef_re = longint'($signed(old_word[32*lane+:16]));
      coef_im = longint'($signed(old_word[32*lane+16+:16]));
      if (ref_verdict.clear[out_line] || ref_verdict.clear[in_line]) begin
        stat_cleared++;
        new_word[32*lane+:32] = '0;
      end else if (ref_verdict.accepted[out_line] && ref_verdict.effective[out_line] &&
          ref_verdict.effective[in_line] && !ref_verdict.joining[out_line] &&
          !ref_verdict.joining[in_line]) begin
        stat_changed++;
        new_word[32*lane+:16] =
            16'(update_part(coef_re, longint'($signed(error[15:0])), in_line, out_line, scale));
        new_word[32*lane+16+:16] =
            16'(update_part(coef_im, longint'($signed(error[31:16])), in_line, out_line, scale));
      end else if (JOIN_EN && (ref_verdict.batch_lines[out_line] ||
                               ref_verdict.batch_lines[in_line]) && ref_zero[out_line]) begin
        stat_zeroed++;
        new_word[32*lane+:32] = '0;
      end else if (JOIN_EN && (ref_verdict.joining[out_line] || ref_verdict.joining[in_line]) &&
                   ref_contrib[out_line]) begin
        new_word[32*lane+:16] =
            16'(join_part(coef_re, longint'($signed(error[15:0])), in_line, out_line, scale));
        new_word[32*lane+16+:16] =
            16'(join_part(coef_im, longint'($signed(error[31:16])), in_line, out_line, scale));
      end
    end
    return new_word;
  endfunction

  // FEQ tracking: m <- sat(m - round(m u, PILOT_SHIFT + 1 + FEQ_MU_SHIFT), 14)
  longint stat_tap_changed = 0;
  longint stat_tap_moved = 0;
  longint stat_tap_sat = 0;
  longint stat_tap_tie = 0;

  function automatic longint tap_part(input longint mant, input longint product, input int shift);
    longint result;
    longint divisor;
    divisor = longint'(1) << shift;
    if (shift > 0 && 2 * (product - floor_div_pow2(product, shift) * divisor) == divisor) begin
      stat_tap_tie++;
    end
    result = mant - round_even(product, shift);
    if (result != mant) begin
      stat_tap_moved++;
    end
    if (result > 8191 || result < -8192) begin
      stat_tap_sat++;
    end
    return clamp(result, -8192, 8191);
  endfunction

  function automatic logic [DATA_W-1:0] reference_tap_word(input logic [DATA_W-1:0] old_word,
                                                           input int tone, input int group);
    logic   [DATA_W-1:0] new_word;
    logic   [      31:0] tap;
    logic   [      31:0] error;
    int                  line;
    int                  shift;
    longint              mant_re;
    longint              mant_im;
    longint              step_re;
    longint              step_im;
    new_word = old_word;
    shift    = int'(ref_cfg.pilot_shift) + 1 + int'(ref_cfg.feq_mu_shift);
    for (int lane = 0; lane < 4; lane++) begin
      line = 4 * group + lane;
      if (line < NUM_LINES && ref_verdict.accepted[line] && ref_verdict.effective[line] &&
          !ref_verdict.joining[line]) begin
        stat_tap_changed++;
        tap = old_word[32*lane+:32];
        error = err_mem[tone*4+group][32*lane+:32];
        mant_re = longint'($signed(tap[13:0]));
        mant_im = longint'($signed(tap[27:14]));
        step_re = walsh_sign(line, int'(ref_verdict.walsh)) * longint'($signed(error[15:0]));
        step_im = walsh_sign(line, int'(ref_verdict.walsh)) * longint'($signed(error[31:16]));
        new_word[32*lane+:14] =
            14'(tap_part(mant_re, mant_re * step_re - mant_im * step_im, shift));
        new_word[32*lane+14+:14] =
            14'(tap_part(mant_im, mant_re * step_im + mant_im * step_re, shift));
      end
    end
    return new_word;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  // The test sequence opens a pass by changing sb_pass, which clears the
  // counters here.
  logic sb_armed;
  logic sb_fold;
  int   sb_tones;
  int   sb_pass;
  int   sb_seen;
  int   sb_writes;
  int   sb_reads;
  int   sb_missed;
  int   sb_missed_start;
  int   sb_offered;
  int   sb_tap_writes;

  // A fold pass reads every tone twice
  function automatic int sb_tone_reads();
    return sb_fold ? 2 * COEF_WORDS : COEF_WORDS;
  endfunction

  always @(posedge clk) begin
    if (sb_pass != sb_seen) begin
      sb_seen         <= sb_pass;
      sb_writes       <= 0;
      sb_reads        <= 0;
      sb_missed       <= 0;
      sb_missed_start <= 0;
      sb_offered      <= 0;
      sb_tap_writes   <= 0;
    end else if (rst_n && sb_armed) begin
      if (upd_store_coef_rd_req && store_upd_coef_rd_gnt) begin
        if (int'(upd_store_coef_rd_addr) != (sb_reads / sb_tone_reads()) * COEF_STRIDE +
            (sb_reads % sb_tone_reads()) % COEF_WORDS) begin
          fail($sformatf("read %0d at %h out of order", sb_reads, upd_store_coef_rd_addr));
        end
        sb_reads <= sb_reads + 1;
      end
      if (coef_free_q && sb_reads < sb_tones * sb_tone_reads()) begin
        sb_offered <= sb_offered + 1;
        if (!upd_store_coef_rd_req) begin
          if (sb_reads == 0) begin
            sb_missed_start <= sb_missed_start + 1;
          end else begin
            sb_missed <= sb_missed + 1;
          end
        end
      end
      if (upd_store_coef_wr_en) begin
        int expect_addr;
        expect_addr = (sb_writes / COEF_WORDS) * COEF_STRIDE + sb_writes % COEF_WORDS;
        if (int'(upd_store_coef_wr_addr) != expect_addr) begin
          fail($sformatf(
               "write %0d at %h, expected %h", sb_writes, upd_store_coef_wr_addr, expect_addr));
        end else if (upd_store_coef_wr_data !== expect_mem[expect_addr]) begin
          fail($sformatf(
               "word %h: got %h expected %h (read %h)",
               expect_addr,
               upd_store_coef_wr_data,
               expect_mem[expect_addr],
               before_mem[expect_addr]
               ));
        end
        sb_writes <= sb_writes + 1;
      end
      if (upd_store_tap_wr_en) begin
        int expect_addr;
        expect_addr = (sb_tap_writes / NUM_BEATS) * 4 + sb_tap_writes % NUM_BEATS;
        if (!FEQ_TRACK_EN) begin
          fail($sformatf("tap write at %h without FEQ tracking", upd_store_tap_wr_addr));
        end else if (int'(upd_store_tap_wr_addr) != expect_addr) begin
          fail($sformatf(
               "tap write %0d at %h, expected %h", sb_tap_writes, upd_store_tap_wr_addr, expect_addr
               ));
        end else if (upd_store_tap_wr_data !== expect_tap_mem[expect_addr]) begin
          fail($sformatf(
               "tap word %h: got %h expected %h (read %h)",
               expect_addr,
               upd_store_tap_wr_data,
               expect_tap_mem[expect_addr],
               tap_mem[expect_addr]
               ));
        end
        sb_tap_writes <= sb_tap_writes + 1;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic logic [15:0] random_part(input int small_range);
    case ($urandom_range(
        0, 11
    ))
      0:       return 16'h8000;
      1:       return 16'h7FFF;
      2:       return 16'h0000;
      3:       return 16'h0001;
      4:       return 16'hFFFF;
      5, 6, 7: return 16'($urandom_range(0, 2 * small_range) - small_range);
      default: return 16'($urandom());
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] random_word(input int small_range);
    logic [DATA_W-1:0] word;
    for (int part = 0; part < 8; part++) begin
      word[16*part+:16] = random_part(small_range);
    end
    return word;
  endfunction

  // Taps with mantissas near unity, at full scale, or anywhere
  function automatic logic [31:0] random_tap();
    logic [31:0] tap;
    tap[31:28] = 4'($urandom());
    for (int part = 0; part < 2; part++) begin
      logic [13:0] mant;
      case ($urandom_range(
          0, 9
      ))
        0:       mant = 14'h1FFF;
        1:       mant = 14'h2000;
        2:       mant = 14'h0000;
        3, 4:    mant = 14'($urandom_range(0, 8192) - 4096);
        default: mant = 14'($urandom());
      endcase
      tap[14*part+:14] = mant;
    end
    return tap;
  endfunction

  function automatic logic [DATA_W-1:0] random_tap_word();
    logic [DATA_W-1:0] word;
    for (int lane = 0; lane < 4; lane++) begin
      word[32*lane+:32] = random_tap();
    end
    return word;
  endfunction

  function automatic logic [31:0] random_power();
    case ($urandom_range(
        0, 19
    ))
      0:       return 32'd0;
      1:       return 32'hFFFF_FFFF;
      2:       return 32'd1;
      default: return $urandom() >> $urandom_range(0, 31);
    endcase
  endfunction

  function automatic logic [14:0] random_clip();
    case ($urandom_range(
        0, 7
    ))
      0:       return 15'd0;
      1:       return 15'h7FFF;
      2:       return 15'd1;
      3:       return 15'h0400;
      4:       return 15'($urandom_range(0, 4096));
      default: return 15'($urandom());
    endcase
  endfunction

  // Settings and verdict of one pass. A centred pass picks step exponents
  // that put most shifts near zero, where rounding and saturation both act.
  task automatic randomize_pass(input int tone_count);
    int        exp_max;
    bit        centred;
    line_set_t effective;
    line_set_t joining;
    line_set_t accepted;
    exp_max          = (1 << STEP_EXP_W) - 1;
    centred          = $urandom_range(0, 1) == 1;

    cfg              = '0;
    cfg.tone_count   = TONE_CNT_W'(MAX_TONES);
    cfg.batch_shift  = 4'($urandom_range(0, 15));
    cfg.leak_shift   = ($urandom_range(0, 2) == 0) ? 4'd0 : 4'($urandom_range(1, 15));
    cfg.clip_track   = random_clip();
    cfg.clip_join    = 15'h3FFF;
    // Shifts near the middle move most taps by a few units and hit ties.
    cfg.pilot_shift  = 4'($urandom_range(0, 15));
    cfg.feq_mu_shift = 4'($urandom_range(0, 15));
    if ($urandom_range(0, 1) == 1) begin
      cfg.pilot_shift  = 4'($urandom_range(8, 14));
      cfg.feq_mu_shift = 4'($urandom_range(4, 10));
    end

    effective = '0;
    joining   = '0;
    accepted  = '0;
    for (int line = 0; line < MAX_LINES; line++) begin
      if ($urandom_range(0, 9) < 7) begin
        effective[line] = 1'b1;
      end else if ($urandom_range(0, 2) == 0) begin
        joining[line] = 1'b1;
      end
      if ((effective[line] || joining[line]) && $urandom_range(0, 9) < 8) begin
        accepted[line] = 1'b1;
      end
    end
    if ((accepted & LINE_MASK) == '0) begin
      accepted[$urandom_range(0, NUM_LINES-1)] = 1'b1;
    end
    // rows above the build's lines carry no meaning
    if (NUM_LINES < MAX_LINES) begin
      accepted[MAX_LINES-1] = $urandom_range(0, 1) == 1;
    end

    mon_upd_verdict           = '0;
    mon_upd_verdict.effective = effective;
    mon_upd_verdict.joining   = joining;
    mon_upd_verdict.accepted  = accepted;
    // lines JOINING at the end of the sync symbol: the joining set, now and
    // then with a joiner that the line-valid mask left out
    if ($urandom_range(0, 4) != 0) begin
      mon_upd_verdict.batch_lines = joining;
      for (int line = 0; line < NUM_LINES; line++) begin
        if (!effective[line] && !joining[line] && $urandom_range(0, 2 * NUM_LINES) == 0) begin
          mon_upd_verdict.batch_lines[line] = 1'b1;
        end
      end
      for (int line = 0; line < NUM_LINES; line++) begin
        if ((mon_upd_verdict.batch_lines & LINE_MASK) == '0 && !effective[line]) begin
          mon_upd_verdict.batch_lines[line] = 1'b1;
        end
      end
    end
    // lines to clear are out of service, or joiners that dropped out
    if ($urandom_range(0, 3) == 0) begin
      for (int line = 0; line < MAX_LINES; line++) begin
        if (!effective[line] && $urandom_range(0, 2) == 0) begin
          mon_upd_verdict.clear[line] = 1'b1;
        end
      end
    end
    // a malformed symbol only clears
    if ((mon_upd_verdict.clear & LINE_MASK) != '0 && $urandom_range(0, 2) == 0) begin
      mon_upd_verdict.malformed = 1'b1;
      mon_upd_verdict.accepted  = '0;
    end
    mon_upd_verdict.batch      = $urandom_range(0, 1) == 1;
    mon_upd_verdict.walsh      = 4'($urandom_range(0, 15));
    mon_upd_verdict.tone_count = TONE_CNT_W'(tone_count);

    for (int line = 0; line < MAX_LINES; line++) begin
      logic [31:0] power;
      int          step_exp;
      power    = random_power();
      step_exp = $urandom_range(0, exp_max);
      if (centred) begin
        step_exp = 16 + 3 - lead_of(power) / 2 -
            (mon_upd_verdict.batch ? int'(cfg.batch_shift) : 0) - $urandom_range(0, 22) + 17;
        step_exp = int'(clamp(longint'(step_exp), 0, longint'(exp_max)));
      end
      mon_upd_verdict.power_est[line*STAT_W+:STAT_W] = power;
      cfg.step_exp[line*STEP_EXP_W+:STEP_EXP_W]      = STEP_EXP_W'(step_exp);
    end

    for (int group = 0; group < NUM_SCALE_GROUPS; group++) begin
      scales[group] = scale_t'($urandom_range(0, 7));
    end
  endtask

  task automatic fill_memories();
    for (int addr = 0; addr < COEF_DEPTH; addr++) begin
      coef_mem[addr] = random_word(2048);
    end
    for (int addr = 0; addr < ERR_DEPTH; addr++) begin
      err_mem[addr] = random_word(1024);
      tap_mem[addr] = random_tap_word();
    end
  endtask

  task automatic refresh_errors(input int tone_count);
    for (int addr = 0; addr < tone_count * 4; addr++) begin
      err_mem[addr] = random_word(1024);
      tap_mem[addr] = random_tap_word();
    end
  endtask

  task automatic compute_expected(input int tone_count);
    ref_verdict = mon_upd_verdict;
    ref_cfg     = cfg;
    join_flags();
    for (int addr = 0; addr < COEF_DEPTH; addr++) begin
      before_mem[addr] = coef_mem[addr];
      expect_mem[addr] = coef_mem[addr];
    end
    for (int tone = 0; tone < tone_count; tone++) begin
      for (int word = 0; word < COEF_WORDS; word++) begin
        int addr;
        addr             = tone * COEF_STRIDE + word;
        expect_mem[addr] = reference_word(coef_mem[addr], tone, word);
      end
    end
    for (int addr = 0; addr < ERR_DEPTH; addr++) begin
      expect_tap_mem[addr] = tap_mem[addr];
    end
    if (FEQ_TRACK_EN) begin
      for (int tone = 0; tone < tone_count; tone++) begin
        for (int group = 0; group < NUM_BEATS; group++) begin
          expect_tap_mem[tone*4+group] = reference_tap_word(tap_mem[tone*4+group], tone, group);
        end
      end
    end
  endtask

  task automatic send_verdict();
    @(posedge clk);
    mon_upd_valid <= 1'b1;
    @(posedge clk);
    mon_upd_valid <= 1'b0;
  endtask

  task automatic arm_scoreboard(input int tone_count, input bit fold = 1'b0);
    sb_fold  = fold;
    sb_armed = 1'b1;
    sb_tones = tone_count;
    sb_pass  = sb_pass + 1;
  endtask

  task automatic check_memory(input int tone_count, input string label);
    for (int addr = 0; addr < COEF_DEPTH; addr++) begin
      if (coef_mem[addr] !== expect_mem[addr]) begin
        fail($sformatf(
             "%s: RAM word %h holds %h, expected %h", label, addr, coef_mem[addr], expect_mem[addr]
             ));
        break;
      end
    end
    if (sb_writes != tone_count * COEF_WORDS) begin
      fail($sformatf(
           "%s: %0d commit writes, expected %0d", label, sb_writes, tone_count * COEF_WORDS));
    end
    for (int addr = 0; addr < ERR_DEPTH; addr++) begin
      if (tap_mem[addr] !== expect_tap_mem[addr]) begin
        fail($sformatf(
             "%s: tap word %h holds %h, expected %h",
             label,
             addr,
             tap_mem[addr],
             expect_tap_mem[addr]
             ));
        break;
      end
    end
    if (sb_tap_writes != ((FEQ_TRACK_EN && !sb_fold) ? tone_count * NUM_BEATS : 0)) begin
      fail($sformatf("%s: %0d tap writes for %0d tones", label, sb_tap_writes, tone_count));
    end
  endtask

  // ==========================================================================
  // Passes
  // ==========================================================================
  task automatic run_pass(input int tone_count, input string label, input bit loaded_check,
                          input bit mid_verdict, input bit mid_batch_start = 1'b0);
    int unsigned start_cycle;
    int unsigned length;
    int unsigned watchdog;
    bit          done;
    bit          stale;
    compute_expected(tone_count);
    stale = 1'b0;
    if ($test$plusargs("verbose")) begin
      $display("%s: verdict %p records %p", label, mon_upd_verdict, rec_model);
    end
    arm_scoreboard(tone_count);
    send_verdict();
    @(posedge clk);
    start_cycle = cycle;
    watchdog    = 40 * tone_count * COEF_WORDS + 20_000;
    done        = 1'b0;
    #0.1;
    if (!upd_all_pass_active) begin
      fail($sformatf("%s: pass did not start", label));
    end
    while (!done) begin
      @(posedge clk);
      if (upd_store_pass_done) begin
        done = 1'b1;
        if (upd_lc_cleared !== (ref_verdict.clear & LINE_MASK)) begin
          fail($sformatf(
               "%s: cleared set %h, expected %h",
               label,
               upd_lc_cleared,
               ref_verdict.clear & LINE_MASK
               ));
        end
        if (upd_lc_batch_done !== (ref_complete && !stale)) begin
          fail($sformatf(
               "%s: batch done %0d, expected %0d", label, upd_lc_batch_done, ref_complete && !stale
               ));
        end
      end else if (mid_batch_start && cycle - start_cycle == 60) begin
        // A batch that starts during the pass clears the records, and the
        // pass no longer completes a batch.
        lc_upd_batch_start <= 1'b1;
        @(posedge clk);
        lc_upd_batch_start <= 1'b0;
        stale            = 1'b1;
        ref_batch_passes = 0;
        ref_have_last    = 1'b0;
        for (int row = 0; row < MAX_LINES; row++) begin
          rec_model[row] = '0;
        end
      end else if (cycle - start_cycle > watchdog) begin
        fail($sformatf("%s: watchdog after %0d cycles", label, watchdog));
        done = 1'b1;
      end else if (mid_verdict && cycle - start_cycle == 100) begin
        // A verdict without accepted rows during the pass is ignored, and
        // step settings written during the pass apply from the next pass.
        verdict_t held;
        held = mon_upd_verdict;
        mon_upd_verdict.accepted <= '0;
        mon_upd_verdict.clear    <= '0;
        mon_upd_verdict.walsh    <= ~held.walsh;
        mon_upd_valid            <= 1'b1;
        cfg.step_exp             <= ~cfg.step_exp;
        cfg.batch_shift          <= ~cfg.batch_shift;
        cfg.leak_shift           <= ~cfg.leak_shift;
        cfg.clip_track           <= ~cfg.clip_track;
        cfg.pilot_shift          <= ~cfg.pilot_shift;
        cfg.feq_mu_shift         <= ~cfg.feq_mu_shift;
        @(posedge clk);
        mon_upd_valid   <= 1'b0;
        mon_upd_verdict <= held;
      end
    end
    length = cycle - start_cycle;
    @(posedge clk);
    @(posedge clk);
    sb_armed = 1'b0;
    if (upd_all_pass_active) begin
      fail($sformatf("%s: active after the done pulse", label));
    end
    if (upd_store_commit_below != TONE_CNT_W'(tone_count) ||
        upd_store_read_below != TONE_CNT_W'(tone_count)) begin
      fail($sformatf(
           "%s: progress %0d/%0d at the end, expected %0d",
           label,
           upd_store_read_below,
           upd_store_commit_below,
           tone_count
           ));
    end
    check_memory(tone_count, label);
    $display("%s: %0d tones, %0d cycles (%0d per tone), %0d of %0d free read slots unused", label,
             tone_count, length, length / tone_count, sb_missed_start + sb_missed, sb_offered);
    // Only a tone that needs a whole tone period of free slots hides the
    // commit round trip, so small builds are not held to this. Slots before
    // the first coefficient read are counted apart: the verdict, the setup
    // and the first tone's tap RAM reads take about TAP_READS + 7 cycles.
    if (loaded_check && COEF_WORDS >= TONE_PERIOD - CANC_BUSY &&
        (sb_missed > NUM_BEATS + 4 || sb_missed_start > TAP_READS + 8)) begin
      fail($sformatf(
           "%s: %0d free coefficient slots left unused, %0d before the first read",
           label,
           sb_missed,
           sb_missed_start
           ));
    end
    if (loaded_check && tone_count == MAX_TONES && length > PASS_LIMIT) begin
      fail($sformatf("%s: pass of %0d cycles exceeds 8 symbols", label, length));
    end
  endtask

  task automatic set_modes(input int choice);
    case (choice % 4)
      0: begin
        coef_mode   = SLOTS_LOADED;
        tap_mode    = SLOTS_LOADED;
        commit_mode = COMMIT_SHORT;
      end
      1: begin
        coef_mode   = SLOTS_RANDOM;
        tap_mode    = SLOTS_RANDOM;
        coef_pct    = $urandom_range(3, 100);
        tap_pct     = $urandom_range(3, 100);
        commit_mode = COMMIT_LONG;
      end
      2: begin
        coef_mode   = SLOTS_ALL;
        tap_mode    = SLOTS_RANDOM;
        tap_pct     = $urandom_range(20, 100);
        commit_mode = COMMIT_SHORT;
      end
      default: begin
        coef_mode   = SLOTS_RANDOM;
        tap_mode    = SLOTS_ALL;
        coef_pct    = $urandom_range(30, 100);
        commit_mode = ($urandom_range(0, 1) == 1) ? COMMIT_LONG : COMMIT_SHORT;
      end
    endcase
  endtask

  function automatic int random_tone_count();
    int limit;
    limit = (MAX_TONES < 80) ? MAX_TONES : 80;
    case ($urandom_range(
        0, 5
    ))
      0:       return 1;
      1:       return 2;
      2:       return limit;
      default: return $urandom_range(1, limit);
    endcase
  endfunction

  // Directed passes: steps that saturate every moving entry, all-zero
  // coefficients and errors, and full-scale coefficients and errors.
  task automatic run_directed(input int kind);
    int    tone_count;
    string label;
    tone_count = (MAX_TONES < 16) ? MAX_TONES : 16;
    set_modes(2);
    randomize_pass(tone_count);
    // every line in service, so nothing to clear and no joiner
    mon_upd_verdict.effective   = LINE_MASK;
    mon_upd_verdict.joining     = '0;
    mon_upd_verdict.accepted    = LINE_MASK;
    mon_upd_verdict.clear       = '0;
    mon_upd_verdict.malformed   = 1'b0;
    mon_upd_verdict.batch_lines = '0;
    case (kind)
      0: begin
        label                     = "directed saturation";
        mon_upd_verdict.batch     = 1'b0;
        mon_upd_verdict.power_est = '0;
        cfg.step_exp              = '0;
        cfg.clip_track            = 15'h7FFF;
        cfg.pilot_shift           = 4'd0;
        cfg.feq_mu_shift          = 4'd0;
        for (int addr = 0; addr < tone_count * 4; addr++) begin
          err_mem[addr] = random_word(1024);
          tap_mem[addr] = random_tap_word();
        end
      end
      1: begin
        label = "directed zero";
        for (int addr = 0; addr < tone_count * 4; addr++) begin
          err_mem[addr] = '0;
          tap_mem[addr] = random_tap_word();
        end
        for (int addr = 0; addr < tone_count * COEF_STRIDE; addr++) begin
          coef_mem[addr] = '0;
        end
      end
      default: begin
        label            = "directed full scale";
        cfg.clip_track   = 15'h7FFF;
        cfg.leak_shift   = 4'd1;
        cfg.pilot_shift  = 4'd14;
        cfg.feq_mu_shift = 4'd15;
        for (int addr = 0; addr < tone_count * 4; addr++) begin
          for (int part = 0; part < 8; part++) begin
            err_mem[addr][16*part+:16] = ($urandom_range(0, 1) == 1) ? 16'h8000 : 16'h7FFF;
          end
          for (int lane = 0; lane < 4; lane++) begin
            tap_mem[addr][32*lane+:32] = {
              4'($urandom()),
              ($urandom_range(0, 1) == 1) ? 14'h2000 : 14'h1FFF,
              ($urandom_range(0, 1) == 1) ? 14'h2000 : 14'h1FFF
            };
          end
        end
        for (int addr = 0; addr < tone_count * COEF_STRIDE; addr++) begin
          for (int part = 0; part < 8; part++) begin
            coef_mem[addr][16*part+:16] = ($urandom_range(0, 1) == 1) ? 16'h8000 : 16'h7FFF;
          end
        end
      end
    endcase
    run_pass(tone_count, label, 1'b0, 1'b0);
  endtask

  // A join batch from its start to its completion. The Walsh indices come in
  // a shuffled order with repeats, and rows are refused now and then. Variant
  // 1 loses a joiner, which collapses on one sync symbol and is cleared by its
  // pass, and masks an effective line after a few passes, so its partly
  // summed row is zeroed at completion. Variant 2 starts a new batch in the
  // middle of a pass. Variant 3 ends on a malformed sync symbol that only
  // clears. Variant 4 loses a joiner through a pass that only clears, on a
  // sync symbol whose line-valid mask leaves out every other line, so the
  // remaining joiners contribute nothing there and the batch runs on.
  task automatic run_batch(input int variant);
    int        tone_count;
    int        order      [$];
    int        passes;
    int        dropout;
    int        leaver;
    line_set_t effective;
    line_set_t joining;
    bit        completed;
    string     label;
    tone_count           = (MAX_TONES < 8) ? MAX_TONES : 8;
    joining              = '0;
    joining[NUM_LINES-1] = 1'b1;
    if (NUM_LINES > 4) begin
      joining[$urandom_range(0, NUM_LINES-2)] = 1'b1;
    end
    effective = LINE_MASK & ~joining;
    leaver    = -1;
    dropout   = -1;
    if ((variant == 1 && NUM_LINES > 2) || variant == 4) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        if (joining[line] && line != NUM_LINES - 1) begin
          leaver = line;
        end
      end
      if (leaver < 0) begin
        leaver       = 0;
        joining[0]   = 1'b1;
        effective[0] = 1'b0;
      end
      for (int line = 0; line < NUM_LINES; line++) begin
        if (effective[line]) begin
          dropout = line;
        end
      end
    end

    // start of the batch
    @(posedge clk);
    lc_upd_batch_start <= 1'b1;
    @(posedge clk);
    lc_upd_batch_start <= 1'b0;
    ref_batch_passes = 0;
    ref_have_last    = 1'b0;
    for (int row = 0; row < MAX_LINES; row++) begin
      rec_model[row] = '0;
    end

    for (int index = 0; index < 16; index++) begin
      order.push_back(index);
    end
    order.shuffle();
    for (int repeat_count = 0; repeat_count < 4; repeat_count++) begin
      order.insert($urandom_range(1, order.size() - 1), order[$urandom_range(0, 15)]);
    end
    if (variant == 2) begin
      int again[$];
      for (int index = 0; index < 16; index++) begin
        again.push_back(index);
      end
      again.shuffle();
      while (order.size() > 8) begin
        void'(order.pop_back());
      end
      order = {order, again};
    end

    completed = 1'b0;
    passes    = 0;
    while (!completed && passes < 48) begin
      int walsh;
      // past the planned order, an index that a member row still lacks
      walsh = $urandom_range(0, 15);
      if (passes < order.size()) begin
        walsh = order[passes];
      end else begin
        for (int line = 0; line < NUM_LINES; line++) begin
          if ((effective[line] || joining[line]) && rec_model[line] != 16'hFFFF) begin
            for (int index = 15; index >= 0; index--) begin
              if (!rec_model[line][index]) begin
                walsh = index;
              end
            end
          end
        end
      end
      set_modes(passes);
      randomize_pass(tone_count);
      mon_upd_verdict.effective = effective;
      mon_upd_verdict.joining   = joining;
      mon_upd_verdict.clear     = '0;
      mon_upd_verdict.malformed = 1'b0;
      mon_upd_verdict.batch     = 1'b1;
      mon_upd_verdict.walsh     = 4'(walsh);
      mon_upd_verdict.accepted  = '0;
      for (int line = 0; line < MAX_LINES; line++) begin
        mon_upd_verdict.accepted[line] = (effective[line] || joining[line]) &&
            $urandom_range(0, 31) != 0;
      end
      if ((mon_upd_verdict.accepted & LINE_MASK) == '0) begin
        mon_upd_verdict.accepted = effective | joining;
      end
      // n = 10 + s - PILOT_SHIFT stays at or above zero in variant 0, below
      // zero in variant 1, and is drawn per pass in the others
      cfg.pilot_shift = 4'($urandom_range(8, 14));
      if (variant == 0) begin
        cfg.pilot_shift = 4'($urandom_range(8, 10));
      end
      if (variant == 1 || (variant > 1 && $urandom_range(0, 1) == 1)) begin
        cfg.pilot_shift = 4'd14;
        for (int group = 0; group < NUM_SCALE_GROUPS; group++) begin
          scales[group] = scale_t'($urandom_range(0, 3));
        end
      end
      if (variant == 1 && passes == 5 && leaver >= 0) begin
        mon_upd_verdict.clear[leaver] = 1'b1;
      end
      if (variant == 1 && passes == 6 && leaver >= 0) begin
        joining[leaver]         = 1'b0;
        mon_upd_verdict.joining = joining;
      end
      if (variant == 1 && passes >= 3 && dropout >= 0) begin
        effective[dropout]                = 1'b0;
        mon_upd_verdict.effective         = effective;
        mon_upd_verdict.accepted[dropout] = 1'b0;
      end
      if (variant == 3 && passes == 10) begin
        mon_upd_verdict.malformed          = 1'b1;
        mon_upd_verdict.accepted           = '0;
        mon_upd_verdict.clear              = '0;
        mon_upd_verdict.clear[NUM_LINES-1] = 1'b1;
        if (NUM_LINES > 2) begin
          mon_upd_verdict.clear[NUM_LINES-1] = 1'b0;
          for (int line = 0; line < NUM_LINES; line++) begin
            if (!effective[line] && !joining[line]) begin
              mon_upd_verdict.clear[line] = 1'b1;
            end
          end
          if ((mon_upd_verdict.clear & LINE_MASK) == '0) begin
            mon_upd_verdict.clear[0] = 1'b1;
          end
        end
      end
      mon_upd_verdict.batch_lines = joining;
      if (variant == 4 && passes == 4) begin
        // the leaver has gone to IDLE and only clears, and the line-valid
        // mask leaves out the joiners that remain
        mon_upd_verdict.effective     = '0;
        mon_upd_verdict.joining       = '0;
        mon_upd_verdict.accepted      = '0;
        mon_upd_verdict.clear         = '0;
        mon_upd_verdict.clear[leaver] = 1'b1;
        joining[leaver]               = 1'b0;
        mon_upd_verdict.batch_lines   = joining;
      end
      refresh_errors(tone_count);
      label = $sformatf("batch %0d pass %0d index %0d", variant, passes, walsh);
      run_pass(tone_count, label, 1'b0, 1'b0, variant == 2 && passes == 7);
      if (variant == 4 && passes == 4 && JOIN_EN && ref_complete) begin
        fail("clear-only pass completed a batch whose joiner lacks indices");
      end
      if (ref_complete && !(variant == 2 && passes == 7)) begin
        completed = 1'b1;
      end
      passes++;
      if (variant == 3 && passes == 11) begin
        // the malformed symbol's clear stands for lines that left for good
        for (int line = 0; line < NUM_LINES; line++) begin
          if (ref_verdict.clear[line]) begin
            effective[line] = 1'b0;
            joining[line]   = 1'b0;
          end
        end
        if (joining == '0) begin
          break;
        end
      end
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    $display("batch %0d: %0d passes, completed %0d", variant, passes, completed);
    if (JOIN_EN && !completed && joining != '0) begin
      fail($sformatf("batch %0d did not complete in %0d passes", variant, passes));
    end
    if (!JOIN_EN && completed) begin
      fail("batch completed without the estimator");
    end
  endtask

  // A join batch that only the pass limit ends. Row gated is refused on every
  // odd Walsh index, so its record stops at 16'h5555, and the 48th pass that
  // can update the records completes the batch with the row's joining entries
  // zeroed. Variant 1 mixes in passes that cannot update the records: clear-only
  // passes of malformed sync symbols and tracking passes with no line joining.
  // With two lines there is no idle line, so those passes clear the gated row,
  // and only in its first Walsh period, so that it sums again afterwards.
  // Variant 2 gates a joiner, starts a new batch between passes after 30
  // counted passes, and another one inside a pass from the 21st pass of the
  // new batch on.
  typedef enum int {
    BOUND_RECORD,
    BOUND_MALFORMED,
    BOUND_NO_JOINER
  } bound_pass_e;

  function automatic int gated_partials(input int tone_count, input int gated,
                                        input line_set_t joining);
    int count;
    count = 0;
    for (int tone = 0; tone < tone_count; tone++) begin
      for (int in_line = 0; in_line < NUM_LINES; in_line++) begin
        if (in_line == gated || !(joining[gated] || joining[in_line])) begin
          continue;
        end
        if (entry_of(tone, gated, in_line) != '0) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  task automatic run_bounded(input int variant);
    int          tone_count;
    int          counted;
    int          total;
    int          batches;
    int          gated;
    int          idle;
    int          clear_line;
    int          partial;
    bit          completed;
    bit          mid_start;
    bit          restarted;
    bound_pass_e kind;
    line_set_t   effective;
    line_set_t   joining;
    string       label;
    tone_count           = (MAX_TONES < 8) ? MAX_TONES : 8;
    joining              = '0;
    joining[NUM_LINES-1] = 1'b1;
    if (NUM_LINES > 4) begin
      joining[$urandom_range(1, NUM_LINES-2)] = 1'b1;
    end
    effective = LINE_MASK & ~joining;
    gated     = (variant == 2) ? NUM_LINES - 1 : 0;
    idle      = -1;
    if (variant == 1 && NUM_LINES > 2) begin
      idle            = NUM_LINES - 2;
      joining[idle]   = 1'b0;
      effective[idle] = 1'b0;
    end
    clear_line = (idle >= 0) ? idle : gated;

    // start of the batch
    @(posedge clk);
    lc_upd_batch_start <= 1'b1;
    @(posedge clk);
    lc_upd_batch_start <= 1'b0;
    ref_batch_passes = 0;
    ref_have_last    = 1'b0;
    for (int row = 0; row < MAX_LINES; row++) begin
      rec_model[row] = '0;
    end

    counted   = 0;
    total     = 0;
    batches   = 1;
    partial   = 0;
    completed = 1'b0;
    while (!completed && total < 160) begin
      kind = BOUND_RECORD;
      if (variant == 1 && total % 5 == 2) begin
        kind = (total % 2 == 1 && (idle >= 0 || counted < 8)) ? BOUND_MALFORMED : BOUND_NO_JOINER;
      end
      // A short pass can end before the batch start lands, so the start is
      // tried again on the passes that follow.
      mid_start = variant == 2 && batches == 2 && counted >= 20;

      set_modes(total);
      randomize_pass(tone_count);
      mon_upd_verdict.effective   = effective;
      mon_upd_verdict.joining     = joining;
      mon_upd_verdict.clear       = '0;
      mon_upd_verdict.malformed   = 1'b0;
      mon_upd_verdict.batch       = 1'b1;
      mon_upd_verdict.batch_lines = joining;
      mon_upd_verdict.walsh       = 4'(counted % 16);
      mon_upd_verdict.accepted    = (effective | joining) & LINE_MASK;
      if (counted % 2 == 1) begin
        mon_upd_verdict.accepted[gated] = 1'b0;
      end
      case (kind)
        BOUND_MALFORMED: begin
          mon_upd_verdict.malformed         = 1'b1;
          mon_upd_verdict.accepted          = '0;
          mon_upd_verdict.clear[clear_line] = 1'b1;
          mon_upd_verdict.walsh             = 4'($urandom_range(0, 15));
        end
        BOUND_NO_JOINER: begin
          mon_upd_verdict.joining     = '0;
          mon_upd_verdict.batch       = 1'b0;
          mon_upd_verdict.batch_lines = '0;
          mon_upd_verdict.accepted    = effective;
          mon_upd_verdict.walsh       = 4'($urandom_range(0, 15));
        end
        default: ;
      endcase
      refresh_errors(tone_count);
      if (kind == BOUND_RECORD && counted == 47) begin
        partial = gated_partials(tone_count, gated, joining);
      end

      label = $sformatf("bounded %0d batch %0d pass %0d (counted %0d)", variant, batches, total,
                        counted);
      run_pass(tone_count, label, 1'b0, 1'b0, mid_start);
      restarted = mid_start && ref_batch_passes == 0;
      total++;
      if (kind == BOUND_RECORD) begin
        counted++;
      end
      if (ref_complete && !restarted) begin
        completed = 1'b1;
        if (!ref_limit || counted != 48) begin
          fail($sformatf("%s: batch completed after %0d counted passes", label, counted));
        end
      end
      if (restarted) begin
        counted = 0;
        batches++;
      end
      if (variant == 2 && batches == 1 && counted == 30) begin
        @(posedge clk);
        lc_upd_batch_start <= 1'b1;
        @(posedge clk);
        lc_upd_batch_start <= 1'b0;
        ref_batch_passes = 0;
        ref_have_last    = 1'b0;
        for (int row = 0; row < MAX_LINES; row++) begin
          rec_model[row] = '0;
        end
        counted = 0;
        batches++;
      end
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end

    $display("bounded %0d: %0d passes, %0d batches, completed %0d, gated row %0d record %h",
             variant, total, batches, completed, gated, rec_model[gated]);
    if (!completed) begin
      fail($sformatf("bounded %0d: batch did not complete in %0d passes", variant, total));
    end
    if (partial == 0) begin
      fail($sformatf("bounded %0d: gated row held no partial sum before the last pass", variant));
    end
    if (gated_partials(tone_count, gated, joining) != 0) begin
      fail($sformatf("bounded %0d: gated row %0d kept joining entries", variant, gated));
    end
  endtask

  // A join batch in which the line-valid mask leaves out a JOINING line on
  // some sync symbols. Such a symbol adds to no record. Variant 0 has two
  // joiners summed over four Walsh indices, then the first leaves and the
  // mask leaves out the second until the 48th pass completes the batch, with
  // every entry of the second zeroed. Variant 1 leaves out the second joiner
  // on the first five sync symbols only, so the batch completes on its
  // records and the joiners' slots start from zero, not from the old words.
  // Variant 2 leaves out the only joiner on every sync symbol, so the 48th
  // pass zeroes all its old words.
  function automatic int line_entries(input int tone_count, input int line);
    int count;
    count = 0;
    for (int tone = 0; tone < tone_count; tone++) begin
      for (int other = 0; other < NUM_LINES; other++) begin
        if (other == line) begin
          continue;
        end
        count += (entry_of(tone, line, other) != '0) ? 1 : 0;
        count += (entry_of(tone, other, line) != '0) ? 1 : 0;
      end
    end
    return count;
  endfunction

  task automatic run_masked(input int variant);
    int        tone_count;
    int        first;
    int        second;
    int        passes;
    int        record_passes;
    int        held;
    bit        completed;
    line_set_t effective;
    line_set_t joining;
    line_set_t in_mask;
    string     label;
    tone_count      = (MAX_TONES < 8) ? MAX_TONES : 8;
    second          = NUM_LINES - 1;
    first           = (variant == 2) ? -1 : NUM_LINES - 2;
    joining         = '0;
    joining[second] = 1'b1;
    if (first >= 0) begin
      joining[first] = 1'b1;
    end
    effective = LINE_MASK & ~joining;

    // old words of up to 8,000 a part in the joiners' rows and columns
    for (int tone = 0; tone < tone_count; tone++) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        for (int other = 0; other < NUM_LINES; other++) begin
          if (other != line && (joining[line] || joining[other])) begin
            set_entry(tone, line, other, {16'($urandom_range(1, 8000)),
                                          16'(-$urandom_range(1, 8000))});
          end
        end
      end
    end

    @(posedge clk);
    lc_upd_batch_start <= 1'b1;
    @(posedge clk);
    lc_upd_batch_start <= 1'b0;
    ref_batch_passes = 0;
    ref_have_last    = 1'b0;
    for (int row = 0; row < MAX_LINES; row++) begin
      rec_model[row] = '0;
    end

    completed     = 1'b0;
    passes        = 0;
    record_passes = 0;
    held          = 0;
    while (!completed && passes < 60) begin
      in_mask = effective | joining;
      if ((variant == 0 && passes >= 4) || (variant == 1 && passes < 5) || variant == 2) begin
        in_mask[second] = 1'b0;
      end

      set_modes(passes);
      randomize_pass(tone_count);
      mon_upd_verdict.effective   = effective;
      mon_upd_verdict.joining     = joining & in_mask;
      mon_upd_verdict.clear       = '0;
      mon_upd_verdict.malformed   = 1'b0;
      mon_upd_verdict.batch       = 1'b1;
      mon_upd_verdict.walsh       = 4'(record_passes % 16);
      mon_upd_verdict.accepted    = (effective | joining) & in_mask;
      if (variant == 0 && passes == 4) begin
        // the first joiner has left on LEAVE and its row is cleared
        joining[first]                  = 1'b0;
        mon_upd_verdict.joining[first]  = 1'b0;
        mon_upd_verdict.accepted[first] = 1'b0;
        mon_upd_verdict.clear[first]    = 1'b1;
      end
      mon_upd_verdict.batch_lines = joining;
      refresh_errors(tone_count);
      if (passes == 47) begin
        held = line_entries(tone_count, second);
      end

      label = $sformatf("masked %0d pass %0d", variant, passes);
      run_pass(tone_count, label, 1'b0, 1'b0);
      if (in_mask[second]) begin
        record_passes++;
      end
      passes++;
      completed = ref_complete;
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end

    $display("masked %0d: %0d passes, completed %0d at the limit %0d, joiner %0d entries %0d",
             variant, passes, completed, ref_limit, second, line_entries(tone_count, second));
    if (!completed) begin
      fail($sformatf("masked %0d: batch did not complete in %0d passes", variant, passes));
    end else if (variant == 1 && (ref_limit || passes != 21)) begin
      fail($sformatf("masked %0d: batch completed after %0d passes, expected 21", variant, passes));
    end else if (variant != 1 && (!ref_limit || passes != 48)) begin
      fail($sformatf("masked %0d: batch completed after %0d passes, expected 48", variant, passes));
    end
    if (variant != 1 && held == 0) begin
      fail($sformatf("masked %0d: joiner held no word before the last pass", variant));
    end
    if (variant != 1 && line_entries(tone_count, second) != 0) begin
      fail($sformatf("masked %0d: joiner %0d kept words in its row or column", variant, second));
    end
  endtask

  // A verdict without accepted rows, or with rows only above the build's
  // lines, starts nothing.
  task automatic check_no_start();
    randomize_pass(4);
    mon_upd_verdict.accepted = mon_upd_verdict.accepted & ~LINE_MASK;
    mon_upd_verdict.clear    = mon_upd_verdict.clear & ~LINE_MASK;
    send_verdict();
    repeat (20) begin
      @(posedge clk);
      if (upd_all_pass_active || upd_store_coef_rd_req || upd_store_tap_rd_req ||
          upd_store_commit_req || upd_store_coef_wr_en || upd_store_tap_wr_en) begin
        fail("verdict without accepted rows started a pass");
      end
    end
  endtask

  // Reset in the middle of a pass, then a verdict in the first cycle after
  // the reset ends.
  task automatic check_reset_in_pass(input int delay);
    int tone_count;
    tone_count = (MAX_TONES < 48) ? MAX_TONES : 48;
    set_modes(2);
    randomize_pass(tone_count);
    refresh_errors(tone_count);
    compute_expected(tone_count);
    arm_scoreboard(tone_count);
    send_verdict();
    repeat (delay) @(posedge clk);
    #0.3 rst_n = 1'b0;
    sb_armed         = 1'b0;
    ref_batch_passes = 0;
    ref_have_last    = 1'b0;
    for (int row = 0; row < MAX_LINES; row++) begin
      rec_model[row] = '0;
    end
    repeat (3) begin
      @(posedge clk);
      #0.1;
      if (upd_all_pass_active || upd_store_coef_rd_req || upd_store_tap_rd_req ||
          upd_store_commit_req || upd_store_coef_wr_en || upd_store_tap_wr_en ||
          upd_store_pass_done) begin
        fail("updater output active in reset");
      end
    end
    @(posedge clk);
    rst_n <= 1'b1;
    randomize_pass(tone_count);
    refresh_errors(tone_count);
    compute_expected(tone_count);
    arm_scoreboard(tone_count);
    mon_upd_valid <= 1'b1;
    @(posedge clk);
    mon_upd_valid <= 1'b0;
    @(posedge clk);
    #0.1;
    if (!upd_all_pass_active) begin
      fail("verdict in the first cycle after reset did not start a pass");
    end
    while (!upd_store_pass_done) begin
      @(posedge clk);
    end
    @(posedge clk);
    @(posedge clk);
    sb_armed = 1'b0;
    check_memory(tone_count, "after reset");
  endtask

  // ==========================================================================
  // Fold reference, written from the leave fold arithmetic
  // ==========================================================================
  // Entry (i, j) of a tone is placed by the coefficient RAM layout. The table
  // is built once by walking every word and lane.
  int     place_word           [MAX_LINES][MAX_LINES];
  int     place_lane           [MAX_LINES][MAX_LINES];
  longint stat_folded = 0;
  longint stat_fold_moved = 0;
  longint stat_fold_tie = 0;
  longint stat_fold_sat = 0;
  longint stat_fold_kept = 0;
  longint stat_fold_passes = 0;

  task automatic build_places();
    int per_beat;
    per_beat = 4 * NUM_BEATS - 1;
    for (int i = 0; i < MAX_LINES; i++) begin
      for (int j = 0; j < MAX_LINES; j++) begin
        place_word[i][j] = -1;
        place_lane[i][j] = -1;
      end
    end
    for (int word = 0; word < COEF_WORDS; word++) begin
      for (int lane = 0; lane < 4; lane++) begin
        int beat;
        int lane_cycle;
        int pair;
        int out_line;
        int in_line;
        beat       = word / per_beat;
        lane_cycle = word % per_beat;
        pair       = (lane_cycle < 4 * beat + lane) ? lane_cycle : lane_cycle + 1;
        out_line   = 4 * (pair / 4) + lane;
        in_line    = 4 * beat + pair % 4;
        if (out_line < NUM_LINES && in_line < NUM_LINES) begin
          place_word[out_line][in_line] = word;
          place_lane[out_line][in_line] = lane;
        end
      end
    end
    for (int i = 0; i < NUM_LINES; i++) begin
      for (int j = 0; j < NUM_LINES; j++) begin
        if (i != j && place_word[i][j] < 0) begin
          fail($sformatf("entry (%0d, %0d) has no place in the layout", i, j));
        end
      end
    end
  endtask

  function automatic logic [31:0] entry_of(input int tone, input int out_line, input int in_line);
    return coef_mem[tone*COEF_STRIDE+place_word[out_line][in_line]][
        32*place_lane[out_line][in_line]+:32];
  endfunction

  task automatic set_entry(input int tone, input int out_line, input int in_line,
                           input logic [31:0] value);
    coef_mem[tone*COEF_STRIDE+place_word[out_line][in_line]][
        32*place_lane[out_line][in_line]+:32] = value;
  endtask

  // sat(C - round(P, 15 + s), 16) for one part
  function automatic longint fold_part(input longint coef, input longint product, input int shift);
    longint divisor;
    longint rest;
    longint value;
    divisor = longint'(1) << shift;
    rest    = product - floor_div_pow2(product, shift) * divisor;
    if (2 * rest == divisor) begin
      stat_fold_tie++;
    end
    value = coef - round_even(product, shift);
    if (value > 32767 || value < -32768) begin
      stat_fold_sat++;
    end
    if (value != coef) begin
      stat_fold_moved++;
    end
    return clamp(value, -32768, 32767);
  endfunction

  task automatic compute_fold_expected(input int tone_count, input int line,
                                       input line_set_t active);
    for (int addr = 0; addr < COEF_DEPTH; addr++) begin
      before_mem[addr] = coef_mem[addr];
      expect_mem[addr] = coef_mem[addr];
    end
    for (int addr = 0; addr < ERR_DEPTH; addr++) begin
      expect_tap_mem[addr] = tap_mem[addr];
    end
    for (int tone = 0; tone < tone_count; tone++) begin
      int shift;
      shift = 15 + int'(scales[tone/16]);
      for (int i = 0; i < NUM_LINES; i++) begin
        for (int j = 0; j < NUM_LINES; j++) begin
          logic   [31:0] column;
          logic   [31:0] row;
          logic   [31:0] entry;
          longint        product_re;
          longint        product_im;
          int            addr;
          if (i == j) begin
            continue;
          end
          if (!active[i] || !active[j]) begin
            stat_fold_kept++;
            continue;
          end
          column = entry_of(tone, i, line);
          row = entry_of(tone, line, j);
          entry = entry_of(tone, i, j);
          product_re = longint'($signed(column[15:0])) * longint'($signed(row[15:0])) -
              longint'($signed(column[31:16])) * longint'($signed(row[31:16]));
          product_im = longint'($signed(column[15:0])) * longint'($signed(row[31:16])) +
              longint'($signed(column[31:16])) * longint'($signed(row[15:0]));
          addr = tone * COEF_STRIDE + place_word[i][j];
          stat_folded++;
          expect_mem[addr][32*place_lane[i][j]+:16] =
              16'(fold_part(longint'($signed(entry[15:0])), product_re, shift));
          expect_mem[addr][32*place_lane[i][j]+16+:16] =
              16'(fold_part(longint'($signed(entry[31:16])), product_im, shift));
        end
      end
    end
  endtask

  // A fold pass of line L over the lines of set A. The request's fields
  // change after its cycle, so the pass must have latched them.
  task automatic run_fold(input int tone_count, input string label, input int line,
                          input line_set_t active);
    int unsigned start_cycle;
    int unsigned length;
    int unsigned watchdog;
    bit          done;
    compute_fold_expected(tone_count, line, active);
    arm_scoreboard(tone_count, 1'b1);
    @(posedge clk);
    lc_upd_fold_start      <= 1'b1;
    lc_upd_fold_line       <= LINE_W'(line);
    lc_upd_fold_active     <= active;
    lc_upd_fold_tone_count <= TONE_CNT_W'(tone_count);
    @(posedge clk);
    lc_upd_fold_start      <= 1'b0;
    lc_upd_fold_line       <= LINE_W'($urandom());
    lc_upd_fold_active     <= line_set_t'($urandom());
    lc_upd_fold_tone_count <= TONE_CNT_W'($urandom());
    start_cycle = cycle;
    watchdog    = 80 * tone_count * COEF_WORDS + 20_000;
    done        = 1'b0;
    stat_fold_passes++;
    #0.1;
    if (!upd_all_pass_active || !upd_lc_busy) begin
      fail($sformatf("%s: fold pass did not start", label));
    end
    while (!done) begin
      @(posedge clk);
      if (upd_store_pass_done) begin
        done = 1'b1;
        if (upd_lc_cleared !== '0 || upd_lc_batch_done !== 1'b0) begin
          fail($sformatf(
               "%s: fold pass reported cleared lines %h or a batch %0d",
               label,
               upd_lc_cleared,
               upd_lc_batch_done
               ));
        end
      end else if (cycle - start_cycle > watchdog) begin
        fail($sformatf("%s: watchdog after %0d cycles", label, watchdog));
        done = 1'b1;
      end
    end
    length = cycle - start_cycle;
    @(posedge clk);
    @(posedge clk);
    sb_armed = 1'b0;
    if (upd_all_pass_active || upd_lc_busy) begin
      fail($sformatf("%s: active after the done pulse", label));
    end
    if (upd_store_commit_below != TONE_CNT_W'(tone_count) ||
        upd_store_read_below != TONE_CNT_W'(tone_count)) begin
      fail($sformatf(
           "%s: progress %0d/%0d at the end, expected %0d",
           label,
           upd_store_read_below,
           upd_store_commit_below,
           tone_count
           ));
    end
    check_memory(tone_count, label);
    $display("%s: line %0d over %h, %0d tones, %0d cycles (%0d per tone)", label, line,
             active & LINE_MASK, tone_count, length, length / tone_count);
  endtask

  function automatic line_set_t random_fold_set(input int line);
    line_set_t active;
    active = '0;
    for (int i = 0; i < NUM_LINES; i++) begin
      if (i != line && $urandom_range(0, 9) < 7) begin
        active[i] = 1'b1;
      end
    end
    return active;
  endfunction

  // Random folds over random coefficients and scales, then directed ones:
  // rounding ties, full-scale entries that saturate, an empty set A, and a
  // fold between two tracking passes.
  task automatic run_folds(input int count);
    int        tone_count;
    int        line;
    line_set_t active;
    for (int n = 0; n < count; n++) begin
      tone_count = random_tone_count();
      line       = $urandom_range(0, NUM_LINES - 1);
      set_modes(n);
      for (int group = 0; group < NUM_SCALE_GROUPS; group++) begin
        scales[group] = scale_t'($urandom_range(0, 7));
      end
      for (int addr = 0; addr < tone_count * COEF_STRIDE; addr++) begin
        coef_mem[addr] = random_word(($urandom_range(0, 1) == 1) ? 32767 : 2048);
      end
      active = random_fold_set(line);
      if (n % 4 == 1) begin
        active = LINE_MASK & ~(line_set_t'(1) << line);
      end
      run_fold(tone_count, $sformatf("fold %0d mode %0d", n, n % 4), line, active);
    end

    // ties: P is an odd multiple of 2^(14+s) in one part and zero in the other
    tone_count = (MAX_TONES < 32) ? MAX_TONES : 32;
    line       = $urandom_range(0, NUM_LINES - 1);
    set_modes(2);
    for (int group = 0; group < NUM_SCALE_GROUPS; group++) begin
      scales[group] = scale_t'($urandom_range(0, 7));
    end
    for (int tone = 0; tone < tone_count; tone++) begin
      int scale;
      scale = int'(scales[tone/16]);
      for (int i = 0; i < NUM_LINES; i++) begin
        if (i == line) begin
          continue;
        end
        if ($urandom_range(0, 1) == 1) begin
          set_entry(tone, i, line, {16'd0, 16'((2 * $urandom_range(0, 7) + 1) << scale)});
        end else begin
          set_entry(tone, i, line, {16'((2 * $urandom_range(0, 7) + 1) << scale), 16'd0});
        end
        set_entry(tone, line, i, ($urandom_range(0, 1
                  ) == 1) ? {16'd0, 16'h4000} : {16'h4000, 16'd0});
        for (int j = 0; j < NUM_LINES; j++) begin
          if (j != i && j != line) begin
            set_entry(tone, i, j, {16'($urandom_range(0, 64) - 32), 16'($urandom_range(0, 64) - 32)
                      });
          end
        end
      end
    end
    run_fold(tone_count, "fold ties", line, LINE_MASK & ~(line_set_t'(1) << line));

    // full scale: every part at -2^15 or 2^15 - 1
    set_modes(3);
    line = $urandom_range(0, NUM_LINES - 1);
    for (int addr = 0; addr < tone_count * COEF_STRIDE; addr++) begin
      for (int part = 0; part < 8; part++) begin
        coef_mem[addr][16*part+:16] = ($urandom_range(0, 1) == 1) ? 16'h8000 : 16'h7FFF;
      end
    end
    run_fold(tone_count, "fold full scale", line, random_fold_set(line));

    // an empty set moves nothing
    set_modes(1);
    run_fold(tone_count, "fold empty set", $urandom_range(0, NUM_LINES - 1), '0);

    // tracking pass, fold, tracking pass
    set_modes(0);
    randomize_pass(tone_count);
    refresh_errors(tone_count);
    run_pass(tone_count, "pass before a fold", 1'b0, 1'b0);
    line = $urandom_range(0, NUM_LINES - 1);
    run_fold(tone_count, "fold between passes", line, random_fold_set(line));
    randomize_pass(tone_count);
    refresh_errors(tone_count);
    run_pass(tone_count, "pass after a fold", 1'b0, 1'b0);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    int seed;
    int passes;
    bit full_pass;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("passes=%d", passes)) begin
      passes = 24;
    end
    full_pass        = $test$plusargs("full_pass");
    rst_n            = 1'b0;
    cycle            = 0;
    phase_q          = 0;
    period_q         = TONE_PERIOD;
    coef_free_q      = 1'b0;
    tap_free_q       = 1'b0;
    coef_v1          = 1'b0;
    coef_v2          = 1'b0;
    coef_v3          = 1'b0;
    tap_v1           = 1'b0;
    tap_v2           = 1'b0;
    tap_v3           = 1'b0;
    wr_v1            = 1'b0;
    tap_wr_v1        = 1'b0;
    commit_armed_q   = 1'b0;
    commit_wait_q    = 0;
    commit_now_q     = 1'b0;
    sb_armed         = 1'b0;
    sb_fold          = 1'b0;
    sb_tones         = 0;
    sb_pass          = 0;
    sb_seen          = 0;
    sb_writes        = 0;
    sb_reads         = 0;
    sb_missed        = 0;
    sb_missed_start  = 0;
    sb_offered       = 0;
    sb_tap_writes    = 0;
    ref_batch_passes = 0;
    ref_have_last    = 1'b0;
    for (int row = 0; row < MAX_LINES; row++) begin
      rec_model[row] = '0;
    end
    void'($urandom(seed));
    $display("updater test: %0d lines, %0d tones, FEQ tracking %0d, joining %0d, seed %0d",
             NUM_LINES, MAX_TONES, FEQ_TRACK_EN, JOIN_EN, seed);

    cfg             = '0;
    scales          = '0;
    mon_upd_verdict = '0;
    fill_memories();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    for (int pass = 0; pass < passes; pass++) begin
      int tone_count;
      tone_count = random_tone_count();
      set_modes(pass);
      randomize_pass(tone_count);
      refresh_errors(tone_count);
      run_pass(tone_count, $sformatf("pass %0d mode %0d", pass, pass % 4), pass % 4 == 0,
               pass % 5 == 3);
      repeat ($urandom_range(0, 3)) @(posedge clk);

      // zero fill between passes
      if ($urandom_range(0, 7) == 0) begin
        store_upd_fill_busy <= 1'b1;
        repeat ($urandom_range(1, 4)) @(posedge clk);
        store_upd_fill_busy <= 1'b0;
        ref_fill_seen = 1'b1;
        @(posedge clk);
      end
    end

    for (int kind = 0; kind < 3; kind++) begin
      run_directed(kind);
    end
    for (int variant = 0; variant < 5; variant++) begin
      run_batch(variant);
    end
    build_places();
    if (JOIN_EN) begin
      for (int variant = 0; variant < 3; variant++) begin
        run_bounded(variant);
      end
      for (int variant = (NUM_LINES > 2) ? 0 : 1; variant < 3; variant++) begin
        run_masked(variant);
      end
    end
    run_folds(12);
    check_no_start();
    check_reset_in_pass(200 + $urandom_range(0, 600));
    check_reset_in_pass($urandom_range(0, 8));

    if (full_pass) begin
      set_modes(0);
      randomize_pass(MAX_TONES);
      refresh_errors(MAX_TONES);
      run_pass(MAX_TONES, "full pass, loaded slots", 1'b1, 1'b0);
      set_modes(0);
      run_fold(MAX_TONES, "full fold, loaded slots", NUM_LINES - 1, random_fold_set(NUM_LINES - 1));
    end

    $display(
        "entries changed %0d: left shifts %0d, right shifts %0d, non-zero steps %0d, leak %0d, saturated %0d",
        stat_changed, stat_left, stat_right, stat_nonzero, stat_leak, stat_sat);
    if (stat_left == 0 || stat_right == 0 || stat_nonzero == 0 || stat_sat == 0 ||
        stat_leak == 0) begin
      fail("the random settings missed a class of update");
    end
    $display(
        "join sums %0d, estimates %0d (left %0d, right %0d, ties %0d, saturated %0d), wraps %0d, zeroed %0d, cleared %0d, completions %0d (%0d at the pass limit), restarts %0d",
        stat_accum, stat_final, stat_final_left, stat_final_right, stat_final_tie, stat_final_sat,
        stat_wrap, stat_zeroed, stat_cleared, stat_complete, stat_limit, stat_restart);
    if (stat_cleared == 0) begin
      fail("no entry was cleared");
    end
    if (JOIN_EN && (stat_accum == 0 || stat_final == 0 || stat_final_left == 0 ||
                    stat_final_right == 0 || stat_final_sat == 0 || stat_wrap == 0 ||
                    stat_complete == 0 || stat_limit < 3 || stat_restart == 0 ||
                    (NUM_LINES > 2 && stat_zeroed == 0))) begin
      fail("the batches missed a class of join update");
    end
    if (FEQ_TRACK_EN) begin
      $display("taps tracked %0d: parts moved %0d, saturated %0d, rounding ties %0d",
               stat_tap_changed, stat_tap_moved, stat_tap_sat, stat_tap_tie);
      if (stat_tap_moved == 0 || stat_tap_sat == 0 || stat_tap_tie == 0 ||
          stat_tap_moved == 2 * stat_tap_changed) begin
        fail("the random settings missed a class of tap update");
      end
    end
    $display(
        "fold passes %0d: entries folded %0d, parts moved %0d, kept %0d, ties %0d, saturated %0d",
        stat_fold_passes, stat_folded, stat_fold_moved, stat_fold_kept, stat_fold_tie,
        stat_fold_sat);
    if (stat_fold_kept == 0 || (NUM_LINES > 2 && (stat_fold_moved == 0 || stat_fold_tie == 0 ||
                                                  stat_fold_sat == 0))) begin
      fail("the folds missed a class of entry");
    end
    if (errors != 0) begin
      $fatal(1, "updater test FAILED with %0d errors", errors);
    end
    $display("updater test PASSED");
    $finish;
  end

endmodule
