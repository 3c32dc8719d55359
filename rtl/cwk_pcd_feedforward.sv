// ============================================================================
// cwk_pcd_feedforward.sv : feedforward sequencer, lanes and rounding
// ============================================================================

module cwk_pcd_feedforward
  import cwk_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // done records from the feedback
    input logic       fb_ff_done_valid,
    input tone_done_t fb_ff_done,

    // v buffer read
    output logic                ff_fb_v_rd_en,
    output logic   [SLOT_W-1:0] ff_fb_v_rd_slot,
    output logic   [BEAT_W-1:0] ff_fb_v_rd_beat,
    input  vbeat_t              fb_ff_v_rd_data,

    // coefficient reads and flight
    output logic                 ff_store_rd_en,
    output logic [FF_ADDR_W-1:0] ff_store_rd_addr,
    input  logic                 store_ff_rd_valid,
    input  logic [   DATA_W-1:0] store_ff_rd_data,
    output logic                 ff_store_flight_end,
    output logic [   SLOT_W-1:0] ff_store_flight_slot,

    // ingress credits
    output logic            ff_ing_slot_release,
    output logic [SLOT_W:0] ff_ing_waiting,

    // tones to the egress
    output logic      ff_egr_valid,
    input  logic      egr_ff_ready,
    output tone_out_t ff_egr_tone,

    // statistics
    output logic            ff_reg_busy,
    output logic [LINE_W:0] ff_reg_sat_count
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int CYCLE_W = (FF_CYCLES > 1) ? $clog2(FF_CYCLES) : 1;
  localparam int WORD_W = (FF_WORDS > 1) ? $clog2(FF_WORDS) : 1;
  localparam int SUM_W = ACC_W + 1;
  localparam int SHIFT_W = 5;
  localparam int ROUND_BASE = COEF_FRAC + V_FRAC;

  // Pipeline from a read to the rounding of its pair: the RAM latency, the
  // multiplier input register, two multiplier stages and the accumulator.
  localparam int CTL_DEPTH = RAM_RD_LAT + 4;
  localparam int BUS_STAGE = RAM_RD_LAT - 1;

  // Tones in the lanes or waiting for the egress
  localparam int OUT_DEPTH = 2;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int PIPE_CNT_W = $clog2(OUT_DEPTH + 1);

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(NUM_BEATS - 1);
  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(FF_CYCLES - 1);
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(FF_WORDS - 1);

  // ==========================================================================
  // Done queue
  // ==========================================================================
  localparam int QUEUE_CNT_W = $clog2(TONE_SLOTS + 1);

  tone_done_t                          queue_head;
  logic       [$bits(tone_done_t)-1:0] queue_head_bits;
  logic                                queue_empty;
  logic                                queue_full;
  logic       [       QUEUE_CNT_W-1:0] queue_count;
  logic                                queue_pop;

  cwk_fifo_sync #(
      .WIDTH($bits(tone_done_t)),
      .DEPTH(TONE_SLOTS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fb_ff_done_valid),
      .push_data(fb_ff_done),
      .pop      (queue_pop),
      .pop_data (queue_head_bits),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );

  assign queue_head     = tone_done_t'(queue_head_bits);
  assign ff_ing_waiting = (SLOT_W + 1)'(queue_count);

  // ==========================================================================
  // Read sequencer
  // ==========================================================================
  // A tone reads its words in input-group order, then leaves one cycle
  // without a read. An aborted tone takes one cycle and no read.
  logic                       busy_q;
  logic                       free_q;
  logic      [    TONE_W-1:0] tone_q;
  logic      [    SLOT_W-1:0] slot_q;
  line_set_t                  effective_q;
  logic      [   SCALE_W-1:0] scale_q;
  logic      [     TAG_W-1:0] tag_q;
  logic      [    BEAT_W-1:0] rd_beat_q;
  logic      [   CYCLE_W-1:0] rd_cycle_q;
  logic      [    WORD_W-1:0] rd_word_q;
  logic      [PIPE_CNT_W-1:0] in_pipe_q;
  logic      [ OUT_CNT_W-1:0] out_count;

  logic                       room;
  logic                       take;
  logic                       take_tone;
  logic                       take_abort;
  logic                       issue;
  logic                       last_read;
  logic      [    TONE_W-1:0] rd_tone;
  logic      [    BEAT_W-1:0] rd_beat;
  logic      [   CYCLE_W-1:0] rd_cycle;
  logic      [    WORD_W-1:0] rd_word;

  // the record of a tone must find room at the egress side when it ends
  assign room       = (32'(in_pipe_q) + 32'(out_count)) < OUT_DEPTH;
  assign take       = !busy_q && !free_q && !queue_empty && room;
  assign take_tone  = take && !queue_head.aborted;
  assign take_abort = take && queue_head.aborted;
  assign queue_pop  = take;

  assign issue      = busy_q || take_tone;
  assign rd_tone    = busy_q ? tone_q : queue_head.tone;
  assign rd_beat    = busy_q ? rd_beat_q : '0;
  assign rd_cycle   = busy_q ? rd_cycle_q : '0;
  assign rd_word    = busy_q ? rd_word_q : '0;
  assign last_read  = issue && (rd_word == LAST_WORD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      free_q <= 1'b0;
    end else begin
      busy_q <= issue && !last_read;
      free_q <= last_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q  <= '0;
      rd_cycle_q <= '0;
      rd_word_q  <= '0;
    end else if (issue) begin
      if (rd_cycle == LAST_CYCLE) begin
        rd_beat_q  <= rd_beat + BEAT_W'(1);
        rd_cycle_q <= '0;
      end else begin
        rd_beat_q  <= rd_beat;
        rd_cycle_q <= rd_cycle + CYCLE_W'(1);
      end
      rd_word_q <= rd_word + WORD_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (take_tone) begin
      tone_q      <= queue_head.tone;
      slot_q      <= queue_head.slot;
      effective_q <= queue_head.effective;
      scale_q     <= queue_head.scale_p;
      tag_q       <= queue_head.tag;
    end
  end

  assign ff_store_rd_en       = issue;
  assign ff_store_rd_addr     = FF_ADDR_W'({rd_tone, FF_STRIDE_LOG2'(rd_word)});
  assign ff_store_flight_end  = last_read;
  assign ff_store_flight_slot = slot_q;

  // ==========================================================================
  // Control pipeline
  // ==========================================================================
  typedef struct packed {
    logic                  read;
    logic                  last;
    logic                  aborted;
    logic [SLOT_W-1:0]     slot;
    logic [BEAT_W-1:0]     beat;
    logic [CYCLE_W-1:0]    cycle;
    line_set_t             effective;
    logic [SCALE_W-1:0]    scale;
    logic [TAG_W-1:0]      tag;
    logic [BEAT_CNT_W-1:0] beats;
  } ctl_t;

  ctl_t ctl_d;
  logic ctl_valid_q[CTL_DEPTH];
  ctl_t ctl_q      [CTL_DEPTH];

  always_comb begin
    ctl_d.read    = issue;
    ctl_d.last    = last_read || take_abort;
    ctl_d.aborted = take_abort;
    ctl_d.beat    = rd_beat;
    ctl_d.cycle   = rd_cycle;
    ctl_d.beats   = take_abort ? queue_head.beats : BEAT_CNT_W'(NUM_BEATS);
    if (busy_q) begin
      ctl_d.slot      = slot_q;
      ctl_d.effective = effective_q;
      ctl_d.scale     = scale_q;
      ctl_d.tag       = tag_q;
    end else begin
      ctl_d.slot      = queue_head.slot;
      ctl_d.effective = queue_head.effective;
      ctl_d.scale     = queue_head.scale_p;
      ctl_d.tag       = queue_head.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < CTL_DEPTH; stage++) begin
        ctl_valid_q[stage] <= 1'b0;
      end
    end else begin
      ctl_valid_q[0] <= issue || take_abort;
      for (int stage = 1; stage < CTL_DEPTH; stage++) begin
        ctl_valid_q[stage] <= ctl_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue || take_abort) begin
      ctl_q[0] <= ctl_d;
    end
    for (int stage = 1; stage < CTL_DEPTH; stage++) begin
      if (ctl_valid_q[stage-1]) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
  end

  // v read, one cycle ahead of the coefficient word. Each stage tap reads
  // only the fields used there.
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t pre_ctl;
  ctl_t bus_ctl;
  ctl_t end_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bus_valid;

  assign pre_ctl             = ctl_q[BUS_STAGE-1];
  assign ff_fb_v_rd_en       = ctl_valid_q[BUS_STAGE-1] && pre_ctl.read;
  assign ff_fb_v_rd_slot     = pre_ctl.slot;
  assign ff_fb_v_rd_beat     = pre_ctl.beat;

  // The slot is free once its last v read has returned. An aborted tone
  // frees its slot at the same point of the pipeline, which keeps the
  // releases of consecutive tones in separate cycles.
  assign bus_ctl             = ctl_q[BUS_STAGE];
  assign bus_valid           = ctl_valid_q[BUS_STAGE] && bus_ctl.read;
  assign ff_ing_slot_release = ctl_valid_q[BUS_STAGE] && bus_ctl.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_reg_busy <= 1'b0;
    end else begin
      ff_reg_busy <= bus_valid;
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  coef_word_t                             coef_word;
  logic        [   BEAT_W-1:0]            round_beat;
  logic signed [NUM_LANES-1:0][SUM_W-1:0] lane_acc_re;
  logic signed [NUM_LANES-1:0][SUM_W-1:0] lane_acc_im;

  assign coef_word = coef_word_t'(store_ff_rd_data);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    cwk_pcd_feedforward_lane #(
        .LANE(lane)
    ) u_lane (
        .clk               (clk),
        .rst_n             (rst_n),
        .seq_lane_valid    (bus_valid),
        .seq_lane_beat     (bus_ctl.beat),
        .seq_lane_cycle    (bus_ctl.cycle),
        .seq_lane_effective(bus_ctl.effective),
        .seq_lane_scale    (bus_ctl.scale),
        .seq_lane_v        (fb_ff_v_rd_data),
        .ram_lane_coef     (coef_word[lane]),
        .out_lane_beat     (round_beat),
        .lane_out_acc_re   (lane_acc_re[lane]),
        .lane_out_acc_im   (lane_acc_im[lane])
    );
  end

  // ==========================================================================
  // Rounding
  // ==========================================================================
  // An output beat is final once the last group has applied its last input,
  // which is lane cycle 4m+3 for beat m and the last cycle for beat G-1.
  logic                  end_valid;
  logic                  round_en;
  logic                  round_last;
  logic  [  SHIFT_W-1:0] round_shift;
  beat_t                 round_x;
  logic  [NUM_LANES-1:0] round_sat;
  logic  [     LINE_W:0] round_sat_count;

  assign end_ctl = ctl_q[CTL_DEPTH-1];
  assign end_valid = ctl_valid_q[CTL_DEPTH-1];
  assign round_en    = end_valid && end_ctl.read && (end_ctl.beat == LAST_BEAT)
                       && ((end_ctl.cycle[1:0] == 2'd3) || (end_ctl.cycle == LAST_CYCLE));
  assign round_beat = BEAT_W'(32'(end_ctl.cycle) >> 2);
  assign round_last = round_en && end_ctl.last;
  assign round_shift = SHIFT_W'(ROUND_BASE) + SHIFT_W'(end_ctl.scale);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_round
    logic signed [SAMPLE_W-1:0] x_re;
    logic signed [SAMPLE_W-1:0] x_im;
    logic                       sat_re;
    logic                       sat_im;
    logic                       line_present;

    cwk_round_sat #(
        .IN_W   (SUM_W),
        .SHIFT_W(SHIFT_W),
        .ADD_W  (2),
        .OUT_W  (SAMPLE_W)
    ) u_round_re (
        .value    (lane_acc_re[lane]),
        .shift    (round_shift),
        .addend   (2'sd0),
        .result   (x_re),
        .saturated(sat_re)
    );

    cwk_round_sat #(
        .IN_W   (SUM_W),
        .SHIFT_W(SHIFT_W),
        .ADD_W  (2),
        .OUT_W  (SAMPLE_W)
    ) u_round_im (
        .value    (lane_acc_im[lane]),
        .shift    (round_shift),
        .addend   (2'sd0),
        .result   (x_im),
        .saturated(sat_im)
    );

    // samples of lines the build does not have leave as zero
    assign line_present     = (NUM_LANES * 32'(round_beat) + lane) < NUM_LINES;
    assign round_x[lane].re = line_present ? x_re : '0;
    assign round_x[lane].im = line_present ? x_im : '0;
    assign round_sat[lane]  = line_present && (sat_re || sat_im);
  end

  // The saturation flags are registered before they are counted, because
  // the count does not fit behind the rounding in one cycle. SAT_COUNT then
  // moves one cycle after the beat is rounded, well ahead of its egress.
  logic [NUM_LANES-1:0] round_sat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_sat_q <= '0;
    end else begin
      round_sat_q <= round_en ? round_sat : '0;
    end
  end

  always_comb begin
    round_sat_count = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      round_sat_count += (LINE_W + 1)'(round_sat_q[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_reg_sat_count <= '0;
    end else begin
      ff_reg_sat_count <= round_sat_count;
    end
  end

  // ==========================================================================
  // Tone records
  // ==========================================================================
  beat_t     [        NUM_BEATS-1:0] x_q;
  tone_out_t                         out_d;
  logic                              out_push;
  logic                              out_empty;
  logic                              out_full;
  logic      [$bits(tone_out_t)-1:0] out_head_bits;

  always_ff @(posedge clk) begin
    for (int beat = 0; beat < NUM_BEATS; beat++) begin
      if (round_en && (round_beat == BEAT_W'(beat))) begin
        x_q[beat] <= round_x;
      end
    end
  end

  always_comb begin
    out_d         = '0;
    out_d.aborted = end_ctl.aborted;
    out_d.beats   = end_ctl.beats;
    if (!end_ctl.aborted) begin
      out_d.tag = end_ctl.tag;
      for (int beat = 0; beat < NUM_BEATS; beat++) begin
        out_d.x[beat] = (beat == NUM_BEATS - 1) ? round_x : x_q[beat];
      end
    end
  end

  assign out_push = round_last || (end_valid && end_ctl.aborted);

  cwk_fifo_sync #(
      .WIDTH($bits(tone_out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(out_d),
      .pop      (ff_egr_valid && egr_ff_ready),
      .pop_data (out_head_bits),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign ff_egr_valid = !out_empty;
  assign ff_egr_tone  = tone_out_t'(out_head_bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pipe_q <= '0;
    end else if (take != out_push) begin
      in_pipe_q <= take ? in_pipe_q + PIPE_CNT_W'(1) : in_pipe_q - PIPE_CNT_W'(1);
    end
  end

  // levels and the read valid are read by the bound checker only
  logic unused_feedforward;

  assign unused_feedforward = ^{queue_full, out_full, store_ff_rd_valid};

endmodule
