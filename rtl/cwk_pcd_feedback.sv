// ============================================================================
// cwk_pcd_feedback.sv : precoder feedback contexts, prefetch and v buffers
// ============================================================================

module cwk_pcd_feedback
  import cwk_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tones, beats and aborts from the ingress
    input logic        ing_all_start_valid,
    input tone_start_t ing_all_start,
    input logic        ing_fb_beat_valid,
    input tone_beat_t  ing_fb_beat,
    input logic        ing_all_abort_valid,
    input tone_abort_t ing_all_abort,

    // feedback RAM reads through the coefficient store
    output logic                 fb_store_rd_en,
    output logic [FB_ADDR_W-1:0] fb_store_rd_addr,
    input  logic                 store_fb_rd_valid,
    input  logic [   DATA_W-1:0] store_fb_rd_data,

    // context release and finished tones
    output logic       fb_ing_ctx_release,
    output logic       fb_ff_done_valid,
    output tone_done_t fb_ff_done,

    // v buffer reads of the feedforward
    input  logic                ff_fb_v_rd_en,
    input  logic   [SLOT_W-1:0] ff_fb_v_rd_slot,
    input  logic   [BEAT_W-1:0] ff_fb_v_rd_beat,
    output vbeat_t              fb_ff_v_rd_data,

    output logic fb_reg_busy
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int CTX_W = $clog2(FB_CONTEXTS);
  localparam int CTX_CNT_W = $clog2(FB_CONTEXTS + 1);
  localparam int BUF_LINES = NUM_BEATS * NUM_LANES;
  localparam int BUF_W = $clog2(BUF_LINES);
  localparam int ROW_CNT_W = LINE_W + 1;
  localparam int RD_WORD_W = $clog2(FB_WORDS + 1);
  // Four words cover the RAM round trip within one row period of a context.
  localparam int PREFETCH_DEPTH = 4;
  localparam int PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int WORD_IDX_W = 2;

  // ==========================================================================
  // Records
  // ==========================================================================
  // Control state of a context, reset
  typedef struct packed {
    logic                  valid;
    logic                  aborted;
    logic                  header;
    logic                  row0;
    logic [SLOT_W-1:0]     slot;
    logic [BEAT_CNT_W-1:0] beats;
    logic [ROW_CNT_W-1:0]  rows;
    logic [RD_WORD_W-1:0]  rd_word;
    logic [LINE_W-1:0]     rx_row;
    logic [WORD_IDX_W-1:0] rx_word;
  } ctx_ctrl_t;

  // Tone parameters of a context, loaded at start and from the header word
  typedef struct packed {
    logic [TONE_W-1:0]                tone;
    line_set_t                        effective;
    logic                             linear;
    logic [FB_ADDR_W-1:0]             rd_addr;
    logic [MAX_LINES-1:0][LINE_W-1:0] order;
    logic [TAG_W-1:0]                 tag;
    logic [SCALE_W-1:0]               scale_b;
    logic [SCALE_W-1:0]               scale_p;
  } ctx_tone_t;

  // A prefetched B word with what the lanes need to take it
  typedef struct packed {
    logic [NUM_LANES-1:0][LINE_W-1:0] lane_line;
    logic [NUM_LANES-1:0]             lane_en;
    logic [ROW_CNT_W-1:0]             need;
    logic [LINE_W-1:0]                row_line;
    logic                             first;
    logic                             last;
    coef_word_t                       coef;
  } fb_word_t;

  // Read in flight to the RAM
  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
    logic             header;
  } rd_tag_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [CTX_W-1:0] ring_add(input logic [CTX_W-1:0] ctx, input int step);
    int sum;
    sum = int'(ctx) + step;
    return CTX_W'((sum >= FB_CONTEXTS) ? sum - FB_CONTEXTS : sum);
  endfunction

  function automatic logic [BUF_W-1:0] buf_line(input logic [LINE_W-1:0] line);
    return BUF_W'({1'b0, line} % (LINE_W + 1)'(BUF_LINES));
  endfunction

  function automatic logic [BEAT_W-1:0] line_beat(input logic [LINE_W-1:0] line);
    return BEAT_W'(line >> 2);
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  ctx_ctrl_t                 ctx_q     [FB_CONTEXTS];
  ctx_ctrl_t                 ctx_d     [FB_CONTEXTS];
  ctx_tone_t                 ctx_tone_q[FB_CONTEXTS];
  sample_t                   ctx_u_q   [FB_CONTEXTS] [BUF_LINES];
  logic      [   CODE_W-1:0] ctx_code_q[FB_CONTEXTS] [BUF_LINES];
  logic      [    CTX_W-1:0] head_q;
  logic      [CTX_CNT_W-1:0] count_q;
  logic      [    CTX_W-1:0] tail;

  assign tail = ring_add(head_q, int'(count_q));

  // context state as vectors
  logic [FB_CONTEXTS-1:0]                 ctx_valid;
  logic [FB_CONTEXTS-1:0]                 ctx_aborted;
  logic [FB_CONTEXTS-1:0]                 ctx_live;
  logic [FB_CONTEXTS-1:0][    SLOT_W-1:0] ctx_slot;
  logic [FB_CONTEXTS-1:0][BEAT_CNT_W-1:0] ctx_beats;

  always_comb begin
    for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
      ctx_valid[ctx]   = ctx_q[ctx].valid;
      ctx_aborted[ctx] = ctx_q[ctx].aborted;
      ctx_live[ctx]    = ctx_q[ctx].valid && !ctx_q[ctx].aborted;
      ctx_slot[ctx]    = ctx_q[ctx].slot;
      ctx_beats[ctx]   = ctx_q[ctx].beats;
    end
  end

  // ==========================================================================
  // Context of a beat and of an abort
  // ==========================================================================
  // The ingress sends the first beat with the start, so it goes to the
  // context being opened. Live contexts hold distinct slots.
  logic [CTX_W-1:0] beat_ctx;
  logic             beat_hit;
  logic [CTX_W-1:0] abort_ctx;
  logic             abort_hit;

  always_comb begin
    beat_ctx  = tail;
    beat_hit  = ing_fb_beat_valid && ing_all_start_valid;
    abort_ctx = '0;
    abort_hit = 1'b0;
    for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
      if (ing_fb_beat_valid && !ing_all_start_valid && ctx_live[ctx]
          && (ctx_slot[ctx] == ing_fb_beat.slot)) begin
        beat_ctx = CTX_W'(ctx);
        beat_hit = 1'b1;
      end
      if (ing_all_abort_valid && ctx_live[ctx] && (ctx_slot[ctx] == ing_all_abort.slot)) begin
        abort_ctx = CTX_W'(ctx);
        abort_hit = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Feedback RAM reads, oldest context first
  // ==========================================================================
  rd_tag_t                      rd_tag_q        [ RAM_RD_LAT];
  logic    [   FB_CONTEXTS-1:0] rd_pending;
  logic    [PREFETCH_CNT_W-1:0] rd_words_pending[FB_CONTEXTS];
  logic    [PREFETCH_CNT_W-1:0] fifo_count      [FB_CONTEXTS];
  logic    [   FB_CONTEXTS-1:0] fifo_empty;
  logic    [   FB_CONTEXTS-1:0] fifo_full;
  logic    [   FB_CONTEXTS-1:0] rd_eligible;
  logic                         rd_issue;
  logic    [         CTX_W-1:0] rd_ctx;

  // B words requested and not yet in the FIFO count against its depth
  always_comb begin
    for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
      rd_pending[ctx]       = 1'b0;
      rd_words_pending[ctx] = '0;
      for (int stage = 0; stage < RAM_RD_LAT; stage++) begin
        if (rd_tag_q[stage].valid && (rd_tag_q[stage].ctx == CTX_W'(ctx))) begin
          rd_pending[ctx] = 1'b1;
          if (!rd_tag_q[stage].header) begin
            rd_words_pending[ctx] = rd_words_pending[ctx] + PREFETCH_CNT_W'(1);
          end
        end
      end
      rd_eligible[ctx] = ctx_live[ctx]
                      && (ctx_q[ctx].rd_word < RD_WORD_W'(FB_WORDS))
                      && ((ctx_q[ctx].rd_word == '0)
                       || ((fifo_count[ctx] + rd_words_pending[ctx]) < PREFETCH_CNT_W'(PREFETCH_DEPTH)));
    end
  end

  always_comb begin
    rd_issue = 1'b0;
    rd_ctx   = head_q;
    for (int age = FB_CONTEXTS - 1; age >= 0; age--) begin
      if ((age < int'(count_q)) && rd_eligible[ring_add(head_q, age)]) begin
        rd_issue = 1'b1;
        rd_ctx   = ring_add(head_q, age);
      end
    end
  end

  // A starting tone reads its header at once when no older context takes
  // the port, which saves a cycle of its chain. Every context keeps the
  // address of its next read in a register, so no adder follows the choice.
  logic                 rd_start;
  logic [FB_ADDR_W-1:0] start_base;

  assign start_base = FB_ADDR_W'(ing_all_start.tone) * FB_ADDR_W'(FB_STRIDE);
  assign rd_start = ing_all_start_valid && !rd_issue;
  assign fb_store_rd_en = rd_issue || rd_start;
  assign fb_store_rd_addr = rd_issue ? ctx_tone_q[rd_ctx].rd_addr : start_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < RAM_RD_LAT; stage++) begin
        rd_tag_q[stage] <= '0;
      end
    end else begin
      if (rd_issue) begin
        rd_tag_q[0] <= '{valid: 1'b1, ctx: rd_ctx, header: ctx_q[rd_ctx].rd_word == '0};
      end else begin
        rd_tag_q[0] <= '{valid: rd_start, ctx: tail, header: 1'b1};
      end
      for (int stage = 1; stage < RAM_RD_LAT; stage++) begin
        rd_tag_q[stage] <= rd_tag_q[stage-1];
      end
    end
  end

  // ==========================================================================
  // Read returns
  // ==========================================================================
  rd_tag_t                                ret_tag;
  header_t                                ret_header;
  logic                                   ret_valid;
  logic                                   ret_header_valid;
  logic                                   ret_word_valid;
  fb_word_t                               ret_word;
  logic      [    LINE_W-1:0]             ret_row;
  logic      [WORD_IDX_W-1:0]             ret_word_index;
  logic      [ MAX_LINES-1:0][LINE_W-1:0] ret_order;
  line_set_t                              ret_effective;

  // Returns of an aborted context are dropped.
  assign ret_tag          = rd_tag_q[RAM_RD_LAT-1];
  assign ret_header       = header_t'(store_fb_rd_data);
  assign ret_valid        = store_fb_rd_valid && ret_tag.valid && !ctx_q[ret_tag.ctx].aborted;
  assign ret_header_valid = ret_valid && ret_tag.header;
  assign ret_word_valid   = ret_valid && !ret_tag.header;
  assign ret_row          = ctx_q[ret_tag.ctx].rx_row;
  assign ret_word_index   = ctx_q[ret_tag.ctx].rx_word;
  assign ret_order        = ctx_tone_q[ret_tag.ctx].order;
  assign ret_effective    = ctx_tone_q[ret_tag.ctx].effective;

  // Word j of row k holds B_k,m for m = 4j + lane. Only m < k of an
  // effective line takes part, and the word needs v up to m = 4j + 3 or k - 1.
  // Every lane of the row of a line that is not effective is cleared, so its
  // sum is zero and the row stage leaves 4u.
  always_comb begin
    logic [LINE_W-1:0] position;

    ret_word.coef = coef_word_t'(store_fb_rd_data);
    ret_word.first = ret_word_index == '0;
    ret_word.last = ret_word_index == WORD_IDX_W'((ret_row - LINE_W'(1)) >> 2);
    ret_word.row_line = ret_order[ret_row];
    ret_word.need     = ret_word.last ? ROW_CNT_W'(ret_row)
                                      : ROW_CNT_W'({ret_word_index, 2'b00}) + ROW_CNT_W'(NUM_LANES);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      position = LINE_W'({ret_word_index, 2'b00}) + LINE_W'(lane);
      ret_word.lane_line[lane] = ret_order[position];
      ret_word.lane_en[lane]   = (position < ret_row) && ret_effective[ret_order[position]]
                              && ret_effective[ret_order[ret_row]];
    end
  end

  // ==========================================================================
  // Prefetch FIFOs
  // ==========================================================================
  logic     [FB_CONTEXTS-1:0] fifo_push;
  logic     [FB_CONTEXTS-1:0] fifo_pop;
  fb_word_t                   fifo_head [FB_CONTEXTS];

  for (genvar ctx = 0; ctx < FB_CONTEXTS; ctx++) begin : g_prefetch
    assign fifo_push[ctx] = ret_word_valid && (ret_tag.ctx == CTX_W'(ctx));

    cwk_fifo_sync #(
        .WIDTH($bits(fb_word_t)),
        .DEPTH(PREFETCH_DEPTH)
    ) u_prefetch_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (fifo_push[ctx]),
        .push_data(ret_word),
        .pop      (fifo_pop[ctx]),
        .pop_data (fifo_head[ctx]),
        .empty    (fifo_empty[ctx]),
        .full     (fifo_full[ctx]),
        .count    (fifo_count[ctx])
    );
  end

  // ==========================================================================
  // Row stage feedback
  // ==========================================================================
  logic                       row_v_valid;
  logic     [      CTX_W-1:0] row_v_ctx;
  logic     [     SLOT_W-1:0] row_v_slot;
  logic     [     LINE_W-1:0] row_v_line;
  vsample_t                   row_v_value;

  // ==========================================================================
  // Lane arbitration, oldest ready context first
  // ==========================================================================
  // A context offers its row 0, which has no words, ahead of its FIFO. A
  // word is ready when the v it needs are written or leave the row stage in
  // this cycle, and when the u of its row has arrived.
  fb_word_t                   offer       [FB_CONTEXTS];
  logic     [FB_CONTEXTS-1:0] offer_ready;
  logic     [  ROW_CNT_W-1:0] rows_avail  [FB_CONTEXTS];

  always_comb begin
    for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
      if (ctx_q[ctx].row0) begin
        offer[ctx]          = fifo_head[ctx];
        offer[ctx].lane_en  = '0;
        offer[ctx].need     = '0;
        offer[ctx].row_line = ctx_tone_q[ctx].order[0];
        offer[ctx].first    = 1'b1;
        offer[ctx].last     = 1'b1;
      end else begin
        offer[ctx] = fifo_head[ctx];
      end
      rows_avail[ctx] = ctx_q[ctx].rows + ROW_CNT_W'(row_v_valid && (row_v_ctx == CTX_W'(ctx)));
      offer_ready[ctx] = ctx_live[ctx]
                      && (ctx_q[ctx].row0 || (ctx_q[ctx].header && !fifo_empty[ctx]))
                      && (rows_avail[ctx] >= offer[ctx].need)
                      && (BEAT_CNT_W'(line_beat(offer[ctx].row_line)) < ctx_beats[ctx]);
    end
  end

  logic                                   issue_valid;
  logic       [    CTX_W-1:0]             issue_ctx;
  logic                                   issue_row0;
  logic                                   issue_first;
  logic                                   issue_last;
  logic       [   LINE_W-1:0]             issue_line;
  coef_word_t                             issue_coef;
  logic       [NUM_LANES-1:0]             issue_lane_en;
  logic       [NUM_LANES-1:0][LINE_W-1:0] issue_lane_line;
  vbeat_t                                 issue_v;

  always_comb begin
    issue_valid = 1'b0;
    issue_ctx   = head_q;
    for (int age = FB_CONTEXTS - 1; age >= 0; age--) begin
      if ((age < int'(count_q)) && offer_ready[ring_add(head_q, age)]) begin
        issue_valid = 1'b1;
        issue_ctx   = ring_add(head_q, age);
      end
    end
    issue_row0      = ctx_q[issue_ctx].row0;
    issue_first     = offer[issue_ctx].first;
    issue_last      = offer[issue_ctx].last;
    issue_line      = offer[issue_ctx].row_line;
    issue_coef      = offer[issue_ctx].coef;
    issue_lane_en   = offer[issue_ctx].lane_en;
    issue_lane_line = offer[issue_ctx].lane_line;
  end

  // ==========================================================================
  // v buffers of the tone slots
  // ==========================================================================
  vsample_t v_buf_q[TONE_SLOTS][BUF_LINES];

  always_ff @(posedge clk) begin
    if (row_v_valid) begin
      v_buf_q[row_v_slot][buf_line(row_v_line)] <= row_v_value;
    end
  end

  // The v of the row stage is forwarded, the others come from the buffer.
  always_comb begin
    logic [SLOT_W-1:0] slot;
    slot = ctx_q[issue_ctx].slot;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (row_v_valid && (row_v_ctx == issue_ctx) && (row_v_line == issue_lane_line[lane])) begin
        issue_v[lane] = row_v_value;
      end else begin
        issue_v[lane] = v_buf_q[slot][buf_line(issue_lane_line[lane])];
      end
    end
  end

  // Lines at or above NUM_LINES read as zero.
  always_ff @(posedge clk) begin
    if (ff_fb_v_rd_en) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (NUM_LANES * int'(ff_fb_v_rd_beat) + lane < NUM_LINES) begin
          fb_ff_v_rd_data[lane] <= v_buf_q[ff_fb_v_rd_slot][BUF_W'({ff_fb_v_rd_beat, 2'(lane)})];
        end else begin
          fb_ff_v_rd_data[lane] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // MAC lanes and row stage
  // ==========================================================================
  logic                          sum_valid;
  logic        [      CTX_W-1:0] sum_ctx;
  logic        [     LINE_W-1:0] sum_line;
  logic signed [      ACC_W-1:0] sum_re;
  logic signed [      ACC_W-1:0] sum_im;
  logic        [FB_CONTEXTS-1:0] mac_ctx_busy;
  logic                          row_lookup_valid;
  logic        [      CTX_W-1:0] row_lookup_ctx;
  logic        [     LINE_W-1:0] row_lookup_line;

  cwk_pcd_feedback_mac u_mac (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_valid     (issue_valid),
      .issue_ctx       (issue_ctx),
      .issue_first     (issue_first),
      .issue_last      (issue_last),
      .issue_line      (issue_line),
      .issue_coef      (issue_coef),
      .issue_v         (issue_v),
      .issue_lane_en   (issue_lane_en),
      .sum_valid_q     (sum_valid),
      .sum_ctx_q       (sum_ctx),
      .sum_line_q      (sum_line),
      .sum_re_q        (sum_re),
      .sum_im_q        (sum_im),
      .row_lookup_valid(row_lookup_valid),
      .row_lookup_ctx  (row_lookup_ctx),
      .row_lookup_line (row_lookup_line),
      .mac_ctx_busy    (mac_ctx_busy)
  );

  // The row stage finds its u, code and tone flags in registers loaded one
  // cycle ahead, which keeps the context multiplexers off its adder.
  sample_t               row_u_q;
  logic    [ CODE_W-1:0] row_code_q;
  logic                  row_effective_q;
  logic                  row_linear_q;
  logic    [SCALE_W-1:0] row_scale_b_q;
  logic    [ SLOT_W-1:0] row_slot_q;

  always_ff @(posedge clk) begin
    if (row_lookup_valid) begin
      row_u_q         <= ctx_u_q[row_lookup_ctx][buf_line(row_lookup_line)];
      row_code_q      <= ctx_code_q[row_lookup_ctx][buf_line(row_lookup_line)];
      row_effective_q <= ctx_tone_q[row_lookup_ctx].effective[row_lookup_line];
      row_linear_q    <= ctx_tone_q[row_lookup_ctx].linear;
      row_scale_b_q   <= ctx_tone_q[row_lookup_ctx].scale_b;
      row_slot_q      <= ctx_q[row_lookup_ctx].slot;
    end
  end

  cwk_pcd_feedback_row u_row (
      .clk          (clk),
      .rst_n        (rst_n),
      .sum_valid    (sum_valid),
      .sum_ctx      (sum_ctx),
      .sum_line     (sum_line),
      .sum_re       (sum_re),
      .sum_im       (sum_im),
      .row_u        (row_u_q),
      .row_code     (row_code_q),
      .row_effective(row_effective_q),
      .row_linear   (row_linear_q),
      .row_scale_b  (row_scale_b_q),
      .row_slot     (row_slot_q),
      .v_valid      (row_v_valid),
      .v_ctx        (row_v_ctx),
      .v_slot       (row_v_slot),
      .v_line       (row_v_line),
      .v_value      (row_v_value)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_reg_busy <= 1'b0;
    end else begin
      fb_reg_busy <= issue_valid && !issue_row0;
    end
  end

  // ==========================================================================
  // Finished tones, released in admission order
  // ==========================================================================
  // An aborted context waits until its reads and lane words have drained,
  // so nothing of the old tone reaches the context once it is reopened.
  logic [FB_CONTEXTS-1:0] ctx_finished;
  logic                   done_pop;

  always_comb begin
    for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
      ctx_finished[ctx] = ctx_valid[ctx]
                       && (ctx_aborted[ctx]
                         ? (fifo_empty[ctx] && !rd_pending[ctx] && !mac_ctx_busy[ctx]
                            && !(row_v_valid && (row_v_ctx == CTX_W'(ctx))))
                         : (ctx_q[ctx].rows == ROW_CNT_W'(NUM_LINES)));
    end
  end

  assign done_pop = (count_q != '0) && ctx_finished[head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_ff_done_valid   <= 1'b0;
      fb_ing_ctx_release <= 1'b0;
    end else begin
      fb_ff_done_valid   <= done_pop;
      fb_ing_ctx_release <= done_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (done_pop) begin
      fb_ff_done.slot      <= ctx_q[head_q].slot;
      fb_ff_done.tone      <= ctx_tone_q[head_q].tone;
      fb_ff_done.effective <= ctx_tone_q[head_q].effective;
      fb_ff_done.scale_p   <= ctx_tone_q[head_q].scale_p;
      fb_ff_done.tag       <= ctx_tone_q[head_q].tag;
      fb_ff_done.aborted   <= ctx_q[head_q].aborted;
      fb_ff_done.beats     <= ctx_q[head_q].aborted ? ctx_q[head_q].beats : BEAT_CNT_W'(NUM_BEATS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (done_pop) begin
        head_q <= ring_add(head_q, 1);
      end
      if (ing_all_start_valid != done_pop) begin
        count_q <= ing_all_start_valid ? count_q + CTX_CNT_W'(1) : count_q - CTX_CNT_W'(1);
      end
    end
  end

  // ==========================================================================
  // Context control
  // ==========================================================================
  always_comb begin
    for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
      ctx_d[ctx] = ctx_q[ctx];

      // open
      if (ing_all_start_valid && (tail == CTX_W'(ctx))) begin
        ctx_d[ctx]         = '0;
        ctx_d[ctx].valid   = 1'b1;
        ctx_d[ctx].slot    = ing_all_start.slot;
        ctx_d[ctx].rd_word = RD_WORD_W'(rd_start);
        ctx_d[ctx].rx_row  = LINE_W'(1);
      end

      // beats and abort
      if (beat_hit && (beat_ctx == CTX_W'(ctx))) begin
        ctx_d[ctx].beats = BEAT_CNT_W'(ing_fb_beat.beat) + BEAT_CNT_W'(1);
      end
      if (abort_hit && (abort_ctx == CTX_W'(ctx))) begin
        ctx_d[ctx].aborted = 1'b1;
        ctx_d[ctx].row0    = 1'b0;
        ctx_d[ctx].beats   = ing_all_abort.beats;
      end

      // RAM reads and returns
      if (rd_issue && (rd_ctx == CTX_W'(ctx))) begin
        ctx_d[ctx].rd_word = ctx_q[ctx].rd_word + RD_WORD_W'(1);
      end
      if (ret_header_valid && (ret_tag.ctx == CTX_W'(ctx))) begin
        ctx_d[ctx].header = 1'b1;
        ctx_d[ctx].row0   = 1'b1;
      end
      if (fifo_push[ctx]) begin
        if (ret_word.last) begin
          ctx_d[ctx].rx_row  = ctx_q[ctx].rx_row + LINE_W'(1);
          ctx_d[ctx].rx_word = '0;
        end else begin
          ctx_d[ctx].rx_word = ctx_q[ctx].rx_word + WORD_IDX_W'(1);
        end
      end

      // lanes and rows
      if (issue_valid && (issue_ctx == CTX_W'(ctx)) && issue_row0) begin
        ctx_d[ctx].row0 = 1'b0;
      end
      if (row_v_valid && (row_v_ctx == CTX_W'(ctx))) begin
        ctx_d[ctx].rows = ctx_q[ctx].rows + ROW_CNT_W'(1);
      end

      // close
      if (done_pop && (head_q == CTX_W'(ctx))) begin
        ctx_d[ctx].valid = 1'b0;
      end

      // An aborted context drains its FIFO, the lanes never take it.
      fifo_pop[ctx] = (issue_valid && (issue_ctx == CTX_W'(ctx)) && !issue_row0)
                   || (ctx_aborted[ctx] && !fifo_empty[ctx]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
        ctx_q[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
        ctx_q[ctx] <= ctx_d[ctx];
      end
    end
  end

  // ==========================================================================
  // Tone parameters and points
  // ==========================================================================
  // The stride is a multiple of eight, so the word after the header sets
  // bit 0 of the tone's base.
  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < FB_CONTEXTS; ctx++) begin
      if (ing_all_start_valid && (tail == CTX_W'(ctx))) begin
        ctx_tone_q[ctx].rd_addr <= start_base | FB_ADDR_W'(rd_start);
      end else if (rd_issue && (rd_ctx == CTX_W'(ctx))) begin
        ctx_tone_q[ctx].rd_addr <= ctx_tone_q[ctx].rd_addr + FB_ADDR_W'(1);
      end

      if (ing_all_start_valid && (tail == CTX_W'(ctx))) begin
        ctx_tone_q[ctx].tone      <= ing_all_start.tone;
        ctx_tone_q[ctx].effective <= ing_all_start.effective;
        ctx_tone_q[ctx].linear    <= ing_all_start.linear;
        ctx_tone_q[ctx].tag       <= '0;
        ctx_tone_q[ctx].scale_b   <= '0;
        ctx_tone_q[ctx].scale_p   <= '0;
      end else if (ret_header_valid && (ret_tag.ctx == CTX_W'(ctx))) begin
        ctx_tone_q[ctx].order   <= ret_header.order;
        ctx_tone_q[ctx].tag     <= ret_header.tag;
        ctx_tone_q[ctx].scale_b <= ret_header.scale_b;
        ctx_tone_q[ctx].scale_p <= ret_header.scale_p;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_hit) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        ctx_u_q[beat_ctx][BUF_W'({ing_fb_beat.beat, 2'(lane)})] <= ing_fb_beat.data[lane];
        ctx_code_q[beat_ctx][BUF_W'({ing_fb_beat.beat, 2'(lane)})] <= ing_fb_beat.codes[lane];
      end
    end
  end

  // the full flags are watched by the checker only
  logic unused_feedback;

  assign unused_feedback = ^{fifo_full, ret_header.tone, ret_header.reserved_hi,
                             ret_header.reserved_p, ret_header.reserved_b};

endmodule
