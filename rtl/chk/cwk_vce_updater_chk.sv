// ============================================================================
// cwk_vce_updater_chk.sv : updater assertions
// ============================================================================

// Assertions disable on the asynchronous reset, which lint reports as a
// synchronous use of rst_n.
/* verilator lint_off SYNCASYNCNET */
module cwk_vce_updater_chk
  import cwk_vce_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,
  input logic                        mon_upd_valid,
  input verdict_t                    mon_upd_verdict,
  input logic                        lc_upd_fold_start,
  input logic      [     LINE_W-1:0] lc_upd_fold_line,
  input line_set_t                   lc_upd_fold_active,
  input logic      [ TONE_CNT_W-1:0] lc_upd_fold_tone_count,
  input logic                        upd_lc_busy,
  input logic                        fold_q,
  input logic                        upd_store_coef_rd_req,
  input logic      [COEF_ADDR_W-1:0] upd_store_coef_rd_addr,
  input logic                        store_upd_coef_rd_gnt,
  input logic                        store_upd_coef_rd_valid,
  input logic      [     DATA_W-1:0] ram_upd_coef,
  input logic                        upd_store_tap_rd_req,
  input logic      [ TAP_ADDR_W-1:0] upd_store_tap_rd_addr,
  input logic                        store_upd_tap_rd_gnt,
  input logic                        store_upd_tap_rd_valid,
  input logic      [     DATA_W-1:0] ram_upd_tap,
  input logic                        upd_store_commit_req,
  input logic      [     TONE_W-1:0] upd_store_commit_tone,
  input logic                        store_upd_commit_gnt,
  input logic                        upd_store_coef_wr_en,
  input logic      [COEF_ADDR_W-1:0] upd_store_coef_wr_addr,
  input logic      [     DATA_W-1:0] upd_store_coef_wr_data,
  input logic                        upd_store_tap_wr_en,
  input logic      [ TAP_ADDR_W-1:0] upd_store_tap_wr_addr,
  input logic      [     DATA_W-1:0] upd_store_tap_wr_data,
  input logic                        upd_all_pass_active,
  input logic      [ TONE_CNT_W-1:0] upd_store_read_below,
  input logic      [ TONE_CNT_W-1:0] upd_store_commit_below,
  input logic                        upd_store_pass_done,
  input line_set_t                   upd_lc_cleared,
  input logic                        upd_lc_batch_done,
  input logic                        lc_upd_batch_start,
  input logic                        store_upd_fill_busy
);

  localparam line_set_t LINE_MASK = line_set_t'((1 << NUM_LINES) - 1);
  localparam int WORD_CNT_W = TONE_CNT_W + LANE_CYCLE_W + 1;
  localparam int BURST_CNT_W = LANE_CYCLE_W + 1;
  localparam int TAP_READS = FEQ_TRACK_EN ? 2 * NUM_BEATS : NUM_BEATS;
  localparam int TAP_CNT_W = 3;

  logic coef_fire;
  logic tap_fire;
  logic commit_fire;
  logic verdict_start;

  assign coef_fire = upd_store_coef_rd_req && store_upd_coef_rd_gnt;
  assign tap_fire = upd_store_tap_rd_req && store_upd_tap_rd_gnt;
  assign commit_fire = upd_store_commit_req && store_upd_commit_gnt;
  assign verdict_start = mon_upd_valid && (((mon_upd_verdict.accepted | mon_upd_verdict.clear) &
                                             LINE_MASK) != '0);

  logic unused_verdict;
  assign unused_verdict = ^{
    mon_upd_verdict.batch,
    mon_upd_verdict.walsh,
    mon_upd_verdict.power_est
  };

  // --------------------------------------------------------------------------
  // Pass start and end
  // --------------------------------------------------------------------------
  a_no_start_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_start |-> !upd_all_pass_active)
  else $error("verdict with accepted rows while a pass runs");

  a_no_verdict_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) mon_upd_valid |=> !verdict_start)
  else $error("verdict with accepted rows right after another verdict");

  a_start_raises_active :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_start |-> ##2 upd_all_pass_active)
  else $error("accepted verdict did not start a pass");

  a_malformed_only_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_upd_valid && mon_upd_verdict.malformed |-> mon_upd_verdict.accepted == '0)
  else $error("malformed verdict with accepted rows");

  a_sets_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_upd_valid |-> ((mon_upd_verdict.effective & mon_upd_verdict.joining) == '0))
  else $error("line both effective and joining in a verdict");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) upd_store_pass_done |-> $fell(
      upd_all_pass_active
  ))
  else $error("pass done without the end of a pass");

  a_active_falls_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_all_pass_active ##1 !upd_all_pass_active |-> upd_store_pass_done)
  else $error("pass ended without its done pulse");

  // --------------------------------------------------------------------------
  // Fold passes
  // --------------------------------------------------------------------------
  a_fold_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    lc_upd_fold_start |-> !upd_all_pass_active && !upd_lc_busy && !mon_upd_valid)
  else $error("fold pass start while a pass runs or a verdict arrives");

  a_fold_start_raises_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    lc_upd_fold_start |=> upd_all_pass_active && fold_q)
  else $error("fold pass start did not start a fold pass");

  a_one_fold :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_all_pass_active && fold_q |-> !lc_upd_fold_start && !verdict_start)
  else $error("second pass started during a fold pass");

  a_fold_line_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
    lc_upd_fold_start |-> !lc_upd_fold_active[lc_upd_fold_line] &&
                          lc_upd_fold_tone_count != '0 &&
                          lc_upd_fold_tone_count <= TONE_CNT_W'(MAX_TONES))
  else $error("fold pass of an active line or of no tones");

  a_fold_no_tap_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    fold_q && upd_all_pass_active |-> !upd_store_tap_wr_en && !upd_store_tap_rd_req)
  else $error("fold pass touched the tap RAM");

  a_fold_clears_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_pass_done && fold_q |-> upd_lc_cleared == '0 && !upd_lc_batch_done)
  else $error("fold pass reported cleared lines or a finished batch");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !upd_all_pass_active |-> !upd_store_coef_rd_req && !upd_store_tap_rd_req &&
                             !upd_store_commit_req && !upd_store_coef_wr_en)
  else $error("request outside a pass");

  // --------------------------------------------------------------------------
  // Join batch bound
  // --------------------------------------------------------------------------
  // Passes that can update the records are counted here from their verdicts,
  // apart from the estimator's own count, and the Walsh indices that each row
  // has contributed are kept with them. A symbol whose line-valid mask leaves
  // out a JOINING line adds no index, and an adding pass of another tone count
  // than the last one, or after a zero fill, starts the indices again. The
  // count restarts at a batch start and after a completed batch. The verdict
  // comes one cycle before the estimator's setup, so a fill seen in the
  // verdict cycle counts for this pass.
  if (JOIN_EN) begin : g_batch_bound
    localparam int BATCH_PASSES = 48;
    localparam int BATCH_CNT_W = $clog2(BATCH_PASSES + 2);

    logic                              record_pass;
    logic                              all_present;
    logic                              adding;
    logic                              restart;
    logic      [ TONE_CNT_W-1:0]       last_tones_q;
    logic                              have_last_q;
    logic                              fill_seen_q;
    logic      [BATCH_CNT_W-1:0]       batch_passes_q;
    logic      [  MAX_LINES-1:0][15:0] indices_q;
    line_set_t                         rows_q;
    line_set_t                         rows_full;

    assign record_pass = verdict_start && !upd_all_pass_active && !upd_lc_busy &&
                         (mon_upd_verdict.batch_lines & LINE_MASK) != '0 &&
                         !mon_upd_verdict.malformed;
    assign all_present = (mon_upd_verdict.batch_lines & ~mon_upd_verdict.joining & LINE_MASK) ==
                         '0;
    assign adding      = record_pass && all_present;
    assign restart     = adding && have_last_q &&
                         (mon_upd_verdict.tone_count != last_tones_q || fill_seen_q ||
                          store_upd_fill_busy);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_tones_q <= '0;
        have_last_q  <= 1'b0;
        fill_seen_q  <= 1'b0;
      end else if (lc_upd_batch_start) begin
        have_last_q <= 1'b0;
        fill_seen_q <= 1'b0;
      end else if (adding) begin
        last_tones_q <= mon_upd_verdict.tone_count;
        have_last_q  <= 1'b1;
        fill_seen_q  <= 1'b0;
      end else if (store_upd_fill_busy) begin
        fill_seen_q <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        batch_passes_q <= '0;
      end else if (lc_upd_batch_start || upd_lc_batch_done) begin
        batch_passes_q <= '0;
      end else if (record_pass && batch_passes_q != BATCH_CNT_W'(BATCH_PASSES + 1)) begin
        batch_passes_q <= batch_passes_q + BATCH_CNT_W'(1);
      end
    end

    a_batch_pass_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      batch_passes_q <= BATCH_CNT_W'(BATCH_PASSES))
    else $error("join batch ran more than 48 record-updating passes");

    // Rows of the pass that must hold every index: its effective and joining
    // sets and every line JOINING at the end of its sync symbol.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        indices_q <= '0;
        rows_q    <= '0;
      end else begin
        if (lc_upd_batch_start) begin
          indices_q <= '0;
        end else if (adding) begin
          for (int row = 0; row < MAX_LINES; row++) begin
            if (restart) begin
              indices_q[row] <= '0;
            end
            if (mon_upd_verdict.accepted[row] &&
                (mon_upd_verdict.effective[row] || mon_upd_verdict.joining[row])) begin
              indices_q[row][mon_upd_verdict.walsh] <= 1'b1;
            end
          end
        end
        if (record_pass) begin
          rows_q <= (mon_upd_verdict.effective | mon_upd_verdict.joining |
                     mon_upd_verdict.batch_lines) & LINE_MASK;
        end
      end
    end

    always_comb begin
      for (int row = 0; row < MAX_LINES; row++) begin
        rows_full[row] = !rows_q[row] || (&indices_q[row]);
      end
    end

    a_batch_done_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
      upd_lc_batch_done |-> (&rows_full) || batch_passes_q >= BATCH_CNT_W'(BATCH_PASSES))
    else $error("join batch completed with an incomplete row before its 48th pass");
  end else begin : g_no_batch_bound
    logic unused_batch;
    assign unused_batch = ^{lc_upd_batch_start, store_upd_fill_busy, mon_upd_verdict.batch_lines};
  end

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_coef_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_coef_rd_req && !store_upd_coef_rd_gnt |=>
      upd_store_coef_rd_req && $stable(
      upd_store_coef_rd_addr
  ))
  else $error("coefficient read request dropped before its grant");

  a_tap_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_tap_rd_req && !store_upd_tap_rd_gnt |=>
      upd_store_tap_rd_req && $stable(
      upd_store_tap_rd_addr
  ))
  else $error("error read request dropped before its grant");

  a_commit_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_commit_req && !store_upd_commit_gnt |=>
      upd_store_commit_req && $stable(
      upd_store_commit_tone
  ))
  else $error("commit request dropped before its grant");

  a_coef_data_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    coef_fire |-> ##RAM_RD_LAT store_upd_coef_rd_valid)
  else $error("coefficient read data not on the bus RAM_RD_LAT cycles after the grant");

  a_tap_data_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    tap_fire |-> ##RAM_RD_LAT store_upd_tap_rd_valid)
  else $error("error read data not on the bus RAM_RD_LAT cycles after the grant");

  a_coef_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_coef_rd_req |->
      upd_store_coef_rd_addr[LANE_CYCLE_W-1:0] < LANE_CYCLE_W'(COEF_WORDS))
  else $error("coefficient read past the tone's words");

  // --------------------------------------------------------------------------
  // Pass bookkeeping
  // --------------------------------------------------------------------------
  line_set_t                   moving_rows_q;
  line_set_t                   moving_cols_q;
  line_set_t                   clear_q;
  line_set_t                   joining_q;
  line_set_t                   batch_q;
  logic      [ TONE_CNT_W-1:0] tone_count_q;
  logic      [ WORD_CNT_W-1:0] coef_reads_q;
  logic      [ WORD_CNT_W-1:0] tap_reads_q;
  logic      [ TONE_CNT_W-1:0] next_commit_q;
  logic      [BURST_CNT_W-1:0] burst_left_q;
  logic      [COEF_ADDR_W-1:0] burst_addr_q;
  logic      [ TONE_CNT_W-1:0] bursts_ended_q;
  logic                        pass_start;
  logic                        fold_pass_q;
  logic      [ WORD_CNT_W-1:0] reads_per_tone;

  assign pass_start     = (verdict_start && !upd_all_pass_active) || lc_upd_fold_start;
  assign reads_per_tone = fold_pass_q ? WORD_CNT_W'(2 * COEF_WORDS) : WORD_CNT_W'(COEF_WORDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moving_rows_q  <= '0;
      moving_cols_q  <= '0;
      clear_q        <= '0;
      joining_q      <= '0;
      batch_q        <= '0;
      tone_count_q   <= '0;
      coef_reads_q   <= '0;
      tap_reads_q    <= '0;
      next_commit_q  <= '0;
      burst_left_q   <= '0;
      burst_addr_q   <= '0;
      bursts_ended_q <= '0;
      fold_pass_q    <= 1'b0;
    end else if (pass_start && lc_upd_fold_start) begin
      moving_rows_q  <= lc_upd_fold_active & LINE_MASK;
      moving_cols_q  <= lc_upd_fold_active & LINE_MASK;
      clear_q        <= '0;
      joining_q      <= '0;
      batch_q        <= '0;
      tone_count_q   <= lc_upd_fold_tone_count;
      fold_pass_q    <= 1'b1;
      coef_reads_q   <= '0;
      tap_reads_q    <= '0;
      next_commit_q  <= '0;
      burst_left_q   <= '0;
      bursts_ended_q <= '0;
    end else if (pass_start) begin
      moving_rows_q  <= mon_upd_verdict.accepted & mon_upd_verdict.effective &
                        ~mon_upd_verdict.joining & LINE_MASK;
      moving_cols_q <= mon_upd_verdict.effective & ~mon_upd_verdict.joining & LINE_MASK;
      clear_q <= mon_upd_verdict.clear & LINE_MASK;
      joining_q <= JOIN_EN ? (mon_upd_verdict.joining & LINE_MASK) : '0;
      batch_q <= JOIN_EN ? (mon_upd_verdict.batch_lines & LINE_MASK) : '0;
      tone_count_q <= mon_upd_verdict.tone_count;
      fold_pass_q <= 1'b0;
      coef_reads_q <= '0;
      tap_reads_q <= '0;
      next_commit_q <= '0;
      burst_left_q <= '0;
      bursts_ended_q <= '0;
    end else begin
      if (coef_fire) begin
        coef_reads_q <= coef_reads_q + WORD_CNT_W'(1);
      end
      if (tap_fire) begin
        tap_reads_q <= tap_reads_q + WORD_CNT_W'(1);
      end
      if (commit_fire) begin
        next_commit_q <= next_commit_q + TONE_CNT_W'(1);
        burst_left_q  <= BURST_CNT_W'(COEF_WORDS);
        burst_addr_q  <= {upd_store_commit_tone, LANE_CYCLE_W'(0)};
      end else if (upd_store_coef_wr_en) begin
        burst_left_q <= burst_left_q - BURST_CNT_W'(1);
        burst_addr_q <= burst_addr_q + COEF_ADDR_W'(1);
        if (burst_left_q == BURST_CNT_W'(1)) begin
          bursts_ended_q <= bursts_ended_q + TONE_CNT_W'(1);
        end
      end
    end
  end

  a_coef_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_coef_rd_req |-> coef_reads_q < WORD_CNT_W'(tone_count_q) * reads_per_tone)
  else $error("coefficient read request after the pass's reads are done");

  // A tracking pass reads each tone's words once, a fold pass twice.
  logic [COEF_ADDR_W-1:0] coef_read_expected;

  always_comb begin
    logic [WORD_CNT_W-1:0] tone_read;
    tone_read = coef_reads_q % reads_per_tone;
    coef_read_expected = {
      TONE_W'(coef_reads_q / reads_per_tone), LANE_CYCLE_W'(tone_read % WORD_CNT_W'(COEF_WORDS))
    };
  end

  a_coef_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_coef_rd_req |-> upd_store_coef_rd_addr == coef_read_expected)
  else
    $error(
        "coefficient read %h out of order, expected %h", upd_store_coef_rd_addr, coef_read_expected
    );

  // The store's host tap lock reaches three tones past read_below, so a tap
  // RAM read may run at most two tones ahead of the coefficient reads.
  localparam int TAP_READ_AHEAD = 2;

  a_tap_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_tap_rd_req |->
      {1'b0, upd_store_tap_rd_addr[GROUP_W+:TONE_W]} <=
      upd_store_read_below + TONE_CNT_W'(TAP_READ_AHEAD))
  else
    $error(
        "tap RAM read of tone %0d, more than two tones ahead of read_below %0d",
        upd_store_tap_rd_addr[GROUP_W+:TONE_W],
        upd_store_read_below
    );

  a_tap_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_tap_rd_req |-> tap_reads_q < WORD_CNT_W'(tone_count_q) * WORD_CNT_W'(TAP_READS))
  else $error("tap RAM read request after the pass's reads are done");

  // A tone reads its G error words, then with FEQ tracking its G tap words.
  logic [TAP_ADDR_W-1:0] tap_read_expected;

  always_comb begin
    int unsigned index;
    index = int'(tap_reads_q) % TAP_READS;
    tap_read_expected = {
      index < NUM_BEATS, TONE_W'(tap_reads_q / WORD_CNT_W'(TAP_READS)), GROUP_W'(index % NUM_BEATS)
    };
  end

  a_tap_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_tap_rd_req |-> upd_store_tap_rd_addr == tap_read_expected)
  else
    $error("tap RAM read %h out of order, expected %h", upd_store_tap_rd_addr, tap_read_expected);

  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_fire |-> TONE_CNT_W'(upd_store_commit_tone) == next_commit_q)
  else $error("commit out of ascending tone order");

  a_commit_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_commit_req |-> TONE_CNT_W'(upd_store_commit_tone) < upd_store_read_below)
  else $error("commit of a tone not yet read");

  a_one_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_fire |-> burst_left_q == '0 || (burst_left_q == BURST_CNT_W'(1) && upd_store_coef_wr_en))
  else $error("commit granted during a burst");

  a_burst_writes :
  assert property (@(posedge clk) disable iff (!rst_n) upd_store_coef_wr_en == (burst_left_q != '0))
  else $error("coefficient writes not exactly COEF_WORDS consecutive cycles after a grant");

  a_burst_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_coef_wr_en |-> upd_store_coef_wr_addr == burst_addr_q)
  else $error("commit write address out of sequence");

  a_commit_below :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_all_pass_active |-> upd_store_commit_below == bursts_ended_q)
  else $error("commit_below differs from the bursts ended");

  a_progress_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_all_pass_active |-> upd_store_commit_below <= upd_store_read_below &&
                            upd_store_read_below <= tone_count_q)
  else $error("progress counters out of order");

  a_done_all_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_pass_done |-> upd_store_commit_below == tone_count_q)
  else $error("pass done before every tone was committed");

  // --------------------------------------------------------------------------
  // Tap writes
  // --------------------------------------------------------------------------
  // With FEQ tracking a commit writes its tone's G tap words, in group order,
  // on its first coefficient write cycles. Without it, and in a fold pass, no
  // tap word is written.
  logic [TAP_CNT_W-1:0] tap_writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_writes_q <= '0;
    end else if (commit_fire) begin
      tap_writes_q <= '0;
    end else if (upd_store_tap_wr_en) begin
      tap_writes_q <= tap_writes_q + TAP_CNT_W'(1);
    end
  end

  a_tap_write_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_store_tap_wr_en |-> upd_store_coef_wr_en && burst_left_q > BURST_CNT_W'(1))
  else $error("tap write outside a commit window or on its last coefficient write");

  if (FEQ_TRACK_EN) begin : g_tap_writes
    a_tap_write_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
      upd_store_tap_wr_en |-> upd_store_tap_wr_addr == {
        1'b0, burst_addr_q[COEF_ADDR_W-1:LANE_CYCLE_W], GROUP_W'(tap_writes_q)
      })
    else $error("tap write address %h out of sequence", upd_store_tap_wr_addr);

    a_tap_writes_per_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
      upd_store_coef_wr_en && burst_left_q == BURST_CNT_W'(1) |->
        tap_writes_q == (fold_pass_q ? '0 : TAP_CNT_W'(NUM_BEATS)))
    else $error("commit wrote %0d tap words, expected %0d", tap_writes_q, NUM_BEATS);
  end else begin : g_no_tap_writes
    a_no_tap_write :
    assert property (@(posedge clk) disable iff (!rst_n) !upd_store_tap_wr_en)
    else $error("tap write without FEQ tracking");
  end

  // --------------------------------------------------------------------------
  // Entries that must not move
  // --------------------------------------------------------------------------
  // Commit writes follow the order of the reads, so the words read are
  // queued and each write is compared with the head. An entry that is not
  // tracked, not cleared and not joining must be written as it was read, and
  // a cleared entry must be written as zero.
  typedef struct packed {
    logic [COEF_ADDR_W-1:0] addr;
    logic [DATA_W-1:0]      data;
  } read_word_t;

  // The capture sweep of a fold pass writes nothing, so its words are
  // dropped from the queue.
  read_word_t read_addr_queue[$];
  read_word_t read_word_queue[$];
  logic       read_kept;

  assign read_kept = !fold_pass_q || (coef_reads_q % WORD_CNT_W'(2 * COEF_WORDS)) >=
                                     WORD_CNT_W'(COEF_WORDS);

  typedef enum logic [1:0] {
    ENTRY_FROZEN,
    ENTRY_FREE,
    ENTRY_CLEARED
  } entry_kind_e;

  // output and input line of a lane's entry in a coefficient word
  function automatic void entry_lines(input int unsigned word, input int unsigned lane,
                                      output int unsigned out_line, output int unsigned in_line);
    int unsigned beat;
    int unsigned cycle;
    int unsigned pair;
    beat     = word / PAIRS_PER_BEAT;
    cycle    = word % PAIRS_PER_BEAT;
    pair     = (cycle < beat * NUM_LANES + lane) ? cycle : cycle + 1;
    out_line = NUM_LANES * (pair / NUM_LANES) + lane;
    in_line  = NUM_LANES * beat + (pair % NUM_LANES);
  endfunction

  function automatic entry_kind_e entry_kind(input int unsigned word, input int unsigned lane,
                                             input line_set_t rows, input line_set_t cols,
                                             input line_set_t cleared, input line_set_t joining);
    int unsigned out_line;
    int unsigned in_line;
    entry_lines(word, lane, out_line, in_line);
    if (out_line >= NUM_LINES || in_line >= NUM_LINES || out_line == in_line) begin
      return ENTRY_FROZEN;
    end
    if (cleared[out_line] || cleared[in_line]) begin
      return ENTRY_CLEARED;
    end
    if ((rows[out_line] && cols[in_line]) || joining[out_line] || joining[in_line]) begin
      return ENTRY_FREE;
    end
    return ENTRY_FROZEN;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_queue.delete();
      read_word_queue.delete();
    end else begin
      if (coef_fire) begin
        read_addr_queue.push_back({upd_store_coef_rd_addr, DATA_W'(read_kept)});
      end
      if (store_upd_coef_rd_valid) begin
        if (read_addr_queue.size() == 0) begin
          $error("coefficient read data without a read");
        end else if (read_addr_queue[0].data[0]) begin
          read_word_queue.push_back({read_addr_queue.pop_front().addr, ram_upd_coef});
        end else begin
          void'(read_addr_queue.pop_front());
        end
      end
      if (upd_store_coef_wr_en) begin
        if (read_word_queue.size() == 0) begin
          $error("commit write of a word the pass did not read: %h", upd_store_coef_wr_addr);
        end else if (read_word_queue[0].addr != upd_store_coef_wr_addr) begin
          $error("commit write %h out of read order, expected %h", upd_store_coef_wr_addr,
                 read_word_queue[0].addr);
        end else begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            entry_kind_e kind;
            kind = entry_kind(
              int'(upd_store_coef_wr_addr[LANE_CYCLE_W-1:0]),
              lane,
              moving_rows_q,
              moving_cols_q,
              clear_q,
              joining_q | batch_q
            );
            if (kind == ENTRY_FROZEN) begin
              a_frozen_entry :
              assert (upd_store_coef_wr_data[32*lane+:32] == read_word_queue[0].data[32*lane+:32])
              else
                $error(
                    "entry that must not move changed: addr %h lane %0d",
                    upd_store_coef_wr_addr,
                    lane
                );
            end
            if (kind == ENTRY_CLEARED) begin
              a_cleared_entry :
              assert (upd_store_coef_wr_data[32*lane+:32] == '0)
              else $error("cleared entry not zero: addr %h lane %0d", upd_store_coef_wr_addr, lane);
            end
          end
        end
        if (read_word_queue.size() != 0) begin
          void'(read_word_queue.pop_front());
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Joining entries at batch completion
  // --------------------------------------------------------------------------
  // The pass that completes a batch leaves zero in every entry (i, j) with i
  // or j JOINING at the end of its sync symbol and row i short of a full
  // record. Commit words that break this are counted over the pass and judged
  // at its done pulse, when the completion is known.
  if (JOIN_EN) begin : g_join_zero
    logic [WORD_CNT_W-1:0] short_written_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        short_written_q <= '0;
      end else if (pass_start) begin
        short_written_q <= '0;
      end else if (upd_store_coef_wr_en && !fold_pass_q) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          int unsigned out_line;
          int unsigned in_line;
          entry_lines(int'(upd_store_coef_wr_addr[LANE_CYCLE_W-1:0]), lane, out_line, in_line);
          if (out_line < NUM_LINES && in_line < NUM_LINES && out_line != in_line &&
              (batch_q[out_line] || batch_q[in_line]) &&
              !(&g_batch_bound.indices_q[out_line]) &&
              upd_store_coef_wr_data[32*lane+:32] != '0) begin
            short_written_q <= short_written_q + WORD_CNT_W'(1);
          end
        end
      end
    end

    a_join_short_zeroed :
    assert property (@(posedge clk) disable iff (!rst_n)
      upd_lc_batch_done |-> short_written_q == '0)
    else $error("completed batch left short rows' joining entries in %0d words", short_written_q);
  end

  // A tap word keeps every exponent, and the whole tap of every line that
  // does not track, as read. Tap writes follow the order of the tap reads.
  typedef struct packed {
    logic [TAP_ADDR_W-1:0] addr;
    logic [DATA_W-1:0]     data;
  } read_tap_t;

  logic      [TAP_ADDR_W-1:0] tap_addr_queue[$];
  read_tap_t                  tap_word_queue[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_addr_queue.delete();
      tap_word_queue.delete();
    end else begin
      if (tap_fire) begin
        tap_addr_queue.push_back(upd_store_tap_rd_addr);
      end
      if (store_upd_tap_rd_valid) begin
        if (tap_addr_queue.size() == 0) begin
          $error("tap RAM read data without a read");
        end else if (!tap_addr_queue[0][TAP_ADDR_W-1]) begin
          tap_word_queue.push_back({tap_addr_queue.pop_front(), ram_upd_tap});
        end else begin
          void'(tap_addr_queue.pop_front());
        end
      end
      if (upd_store_tap_wr_en) begin
        if (tap_word_queue.size() == 0) begin
          $error("tap write of a word the pass did not read: %h", upd_store_tap_wr_addr);
        end else if (tap_word_queue[0].addr != upd_store_tap_wr_addr) begin
          $error("tap write %h out of read order, expected %h", upd_store_tap_wr_addr,
                 tap_word_queue[0].addr);
        end else begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            int unsigned        line;
            logic        [31:0] tap_old;
            logic        [31:0] tap_new;
            line    = NUM_LANES * int'(upd_store_tap_wr_addr[GROUP_W-1:0]) + lane;
            tap_old = tap_word_queue[0].data[32*lane+:32];
            tap_new = upd_store_tap_wr_data[32*lane+:32];
            a_tap_exponent_kept :
            assert (tap_new[31:28] == tap_old[31:28])
            else $error("tap exponent changed: addr %h lane %0d", upd_store_tap_wr_addr, lane);
            if (line >= NUM_LINES || !moving_rows_q[line]) begin
              a_frozen_tap :
              assert (tap_new == tap_old)
              else
                $error(
                    "tap that must not move changed: addr %h lane %0d", upd_store_tap_wr_addr, lane
                );
            end
          end
        end
        if (tap_word_queue.size() != 0) begin
          void'(tap_word_queue.pop_front());
        end
      end
    end
  end

endmodule

bind cwk_vce_updater cwk_vce_updater_chk u_updater_chk (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .mon_upd_valid          (mon_upd_valid),
  .mon_upd_verdict        (mon_upd_verdict),
  .lc_upd_fold_start      (lc_upd_fold_start),
  .lc_upd_fold_line       (lc_upd_fold_line),
  .lc_upd_fold_active     (lc_upd_fold_active),
  .lc_upd_fold_tone_count (lc_upd_fold_tone_count),
  .upd_lc_busy            (upd_lc_busy),
  .fold_q                 (fold_q),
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
  .upd_store_pass_done    (upd_store_pass_done),
  .upd_lc_cleared         (upd_lc_cleared),
  .upd_lc_batch_done      (upd_lc_batch_done),
  .lc_upd_batch_start     (lc_upd_batch_start),
  .store_upd_fill_busy    (store_upd_fill_busy)
);
