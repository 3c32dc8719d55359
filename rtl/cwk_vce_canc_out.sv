// ============================================================================
// cwk_vce_canc_out.sv : canceller rounding and result records
// ============================================================================

module cwk_vce_canc_out
  import cwk_vce_pkg::*;
#(
    parameter  int ZBUF_W = 1,
    localparam int BEAT_W = (NUM_BEATS > 1) ? $clog2(NUM_BEATS) : 1
) (
    input logic clk,
    input logic rst_n,

    // events from the sequencer
    input logic                  seq_out_push,
    input logic                  seq_out_tone_done,
    input logic                  seq_out_aborted,
    input logic                  seq_out_sym_end,
    input logic                  seq_out_malformed,
    input logic   [  TONE_W-1:0] seq_out_tone,
    input logic   [ GROUP_W-1:0] seq_out_group,
    input logic                  seq_out_sync,
    input logic   [SYMBOL_W-1:0] seq_out_symbol,
    input logic   [  ZBUF_W-1:0] seq_out_zbuf,
    input scale_t                seq_out_scale,

    // tone buffer and accumulators
    output logic        [   ZBUF_W-1:0]            out_seq_zbuf,
    output logic        [   BEAT_W-1:0]            out_seq_beat,
    input  zbeat_t                                 seq_out_z,
    input  logic signed [NUM_LANES-1:0][ACC_W-1:0] lane_out_acc_re,
    input  logic signed [NUM_LANES-1:0][ACC_W-1:0] lane_out_acc_im,

    // results
    output logic          canc_all_res_valid,
    output result_t       canc_all_res,
    output logic    [2:0] canc_reg_sat_count
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  // The last pair of a tone is in its accumulator ACC_VISIBLE cycles after
  // its read. Rounding starts early enough that group G-1 is read in that
  // cycle and the G records leave on consecutive cycles.
  localparam int ACC_VISIBLE = RAM_RD_LAT + 4;
  localparam int EMIT_DELAY = ACC_VISIBLE - (NUM_BEATS - 1);
  localparam int SHIFT_W = 5;
  localparam int ROUND_BASE = 15;
  localparam int MARK_DEPTH = 2;

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(NUM_BEATS - 1);

  // ==========================================================================
  // Event delay line
  // ==========================================================================
  typedef struct packed {
    logic                tone_done;
    logic                aborted;
    logic                sym_end;
    logic                malformed;
    logic [TONE_W-1:0]   tone;
    logic [GROUP_W-1:0]  group;
    logic                sync;
    logic [SYMBOL_W-1:0] symbol;
    logic [ZBUF_W-1:0]   zbuf;
    scale_t              scale;
  } event_t;

  event_t event_in;
  logic   line_valid_q[EMIT_DELAY];
  event_t line_event_q[EMIT_DELAY];
  logic   end_valid;
  event_t end_event;

  assign event_in = '{
          tone_done: seq_out_tone_done,
          aborted: seq_out_aborted,
          sym_end: seq_out_sym_end,
          malformed: seq_out_malformed,
          tone: seq_out_tone,
          group: seq_out_group,
          sync: seq_out_sync,
          symbol: seq_out_symbol,
          zbuf: seq_out_zbuf,
          scale: seq_out_scale
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < EMIT_DELAY; stage++) begin
        line_valid_q[stage] <= 1'b0;
      end
    end else begin
      line_valid_q[0] <= seq_out_push;
      for (int stage = 1; stage < EMIT_DELAY; stage++) begin
        line_valid_q[stage] <= line_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_out_push) begin
      line_event_q[0] <= event_in;
    end
    for (int stage = 1; stage < EMIT_DELAY; stage++) begin
      if (line_valid_q[stage-1]) begin
        line_event_q[stage] <= line_event_q[stage-1];
      end
    end
  end

  assign end_valid = line_valid_q[EMIT_DELAY-1];
  assign end_event = line_event_q[EMIT_DELAY-1];

  // ==========================================================================
  // Tone emission
  // ==========================================================================
  typedef struct packed {
    logic [TONE_W-1:0]   tone;
    logic                sync;
    logic [SYMBOL_W-1:0] symbol;
    logic [ZBUF_W-1:0]   zbuf;
    scale_t              scale;
  } tone_info_t;

  logic                    tone_start;
  logic                    tone_more_q;
  logic       [BEAT_W-1:0] tone_beat_q;
  tone_info_t              tone_info_q;
  tone_info_t              end_info;
  logic                    tone_emit;
  logic       [BEAT_W-1:0] tone_beat;
  tone_info_t              tone_event;
  logic                    tone_last;

  assign tone_start = end_valid && end_event.tone_done;
  assign tone_emit = tone_start || tone_more_q;
  assign tone_beat = tone_start ? '0 : tone_beat_q;
  assign end_info = '{
          tone: end_event.tone,
          sync: end_event.sync,
          symbol: end_event.symbol,
          zbuf: end_event.zbuf,
          scale: end_event.scale
      };
  assign tone_event = tone_start ? end_info : tone_info_q;
  assign tone_last = tone_beat == LAST_BEAT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_more_q <= 1'b0;
      tone_beat_q <= '0;
    end else if (tone_emit) begin
      tone_more_q <= !tone_last;
      tone_beat_q <= tone_beat + BEAT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (tone_start) begin
      tone_info_q <= end_info;
    end
  end

  assign out_seq_zbuf = tone_event.zbuf;
  assign out_seq_beat = tone_beat;

  // ==========================================================================
  // Rounding and saturation
  // ==========================================================================
  logic  [  SHIFT_W-1:0] round_shift;
  beat_t                 round_y;
  logic  [NUM_LANES-1:0] round_sat;
  logic  [          2:0] round_sat_count;

  assign round_shift = SHIFT_W'(ROUND_BASE) + SHIFT_W'(tone_event.scale);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_round
    localparam int unsigned LINE_BASE = lane;

    logic signed [SAMPLE_W-1:0] y_re;
    logic signed [SAMPLE_W-1:0] y_im;
    logic                       sat_re;
    logic                       sat_im;
    logic                       line_present;

    cwk_round_sat #(
        .IN_W   (ACC_W),
        .SHIFT_W(SHIFT_W),
        .ADD_W  (Z_W),
        .OUT_W  (SAMPLE_W)
    ) u_round_re (
        .value    (lane_out_acc_re[lane]),
        .shift    (round_shift),
        .addend   (seq_out_z[lane].re),
        .result   (y_re),
        .saturated(sat_re)
    );

    cwk_round_sat #(
        .IN_W   (ACC_W),
        .SHIFT_W(SHIFT_W),
        .ADD_W  (Z_W),
        .OUT_W  (SAMPLE_W)
    ) u_round_im (
        .value    (lane_out_acc_im[lane]),
        .shift    (round_shift),
        .addend   (seq_out_z[lane].im),
        .result   (y_im),
        .saturated(sat_im)
    );

    // sample positions of lines the build does not have leave as zero
    assign line_present     = (NUM_LANES * 32'(tone_beat) + LINE_BASE) < NUM_LINES;
    assign round_y[lane].re = line_present ? y_re : '0;
    assign round_y[lane].im = line_present ? y_im : '0;
    assign round_sat[lane]  = line_present && (sat_re || sat_im);
  end

  always_comb begin
    round_sat_count = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      round_sat_count += 3'(round_sat[lane]);
    end
  end

  // ==========================================================================
  // Marker queue
  // ==========================================================================
  // Abort and symbol-end records wait here while a tone's records leave.
  typedef struct packed {
    logic                aborted;
    logic                sym_end;
    logic                malformed;
    logic [TONE_W-1:0]   tone;
    logic [GROUP_W-1:0]  group;
    logic                sync;
    logic [SYMBOL_W-1:0] symbol;
  } mark_t;

  localparam int MARK_CNT_W = $clog2(MARK_DEPTH + 1);

  logic                   mark_push;
  mark_t                  mark_in;
  logic                   mark_pop;
  mark_t                  mark_head;
  logic                   mark_empty;
  // fill level is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   mark_full;
  logic  [MARK_CNT_W-1:0] mark_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   mark_emit;
  logic                   mark_abort_sent_q;
  logic                   mark_emit_abort;

  assign mark_push = end_valid && (end_event.aborted || end_event.sym_end);
  assign mark_in = '{
          aborted: end_event.aborted,
          sym_end: end_event.sym_end,
          malformed: end_event.malformed,
          tone: end_event.tone,
          group: end_event.group,
          sync: end_event.sync,
          symbol: end_event.symbol
      };

  cwk_fifo_sync #(
      .WIDTH($bits(mark_t)),
      .DEPTH(MARK_DEPTH)
  ) u_mark_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mark_push),
      .push_data(mark_in),
      .pop      (mark_pop),
      .pop_data (mark_head),
      .empty    (mark_empty),
      .full     (mark_full),
      .count    (mark_count)
  );

  // An entry with both flags leaves as the abort record, then the symbol end.
  assign mark_emit       = !tone_emit && !mark_empty;
  assign mark_emit_abort = mark_head.aborted && !mark_abort_sent_q;
  assign mark_pop        = mark_emit && !(mark_emit_abort && mark_head.sym_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_abort_sent_q <= 1'b0;
    end else if (mark_emit) begin
      mark_abort_sent_q <= !mark_pop;
    end
  end

  // ==========================================================================
  // Result register
  // ==========================================================================
  result_t res_d;

  always_comb begin
    res_d = '0;
    if (tone_emit) begin
      res_d.has_beat = 1'b1;
      res_d.tone     = tone_event.tone;
      res_d.group    = GROUP_W'(tone_beat);
      res_d.last     = tone_last;
      res_d.sync     = tone_event.sync;
      res_d.symbol   = tone_event.symbol;
      res_d.y        = round_y;
    end else begin
      res_d.aborted   = mark_emit_abort;
      res_d.sym_end   = !mark_emit_abort;
      res_d.malformed = !mark_emit_abort && mark_head.malformed;
      res_d.tone      = mark_head.tone;
      res_d.group     = mark_head.group;
      res_d.sync      = mark_head.sync;
      res_d.symbol    = mark_head.symbol;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      canc_all_res_valid <= 1'b0;
      canc_reg_sat_count <= '0;
    end else begin
      canc_all_res_valid <= tone_emit || mark_emit;
      canc_reg_sat_count <= tone_emit ? round_sat_count : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (tone_emit || mark_emit) begin
      canc_all_res <= res_d;
    end
  end

endmodule
