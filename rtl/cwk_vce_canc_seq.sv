// ============================================================================
// cwk_vce_canc_seq.sv : canceller tone buffer and pair sequencer
// ============================================================================

module cwk_vce_canc_seq
  import cwk_vce_pkg::*;
#(
    parameter  int ZBUF_COUNT = 2,
    localparam int ZBUF_W     = (ZBUF_COUNT > 1) ? $clog2(ZBUF_COUNT) : 1,
    localparam int BEAT_W     = (NUM_BEATS > 1) ? $clog2(NUM_BEATS) : 1
) (
    input logic         clk,
    input logic         rst_n,
    input scale_table_t scales,

    // slots from the FEQ
    input logic       feq_canc_valid,
    input slot_meta_t feq_canc_meta,
    input zbeat_t     feq_canc_beat,

    // coefficient reads and flight
    output logic                   canc_store_rd_en,
    output logic [COEF_ADDR_W-1:0] canc_store_rd_addr,
    output logic                   canc_store_flight_end,
    output logic [     TONE_W-1:0] canc_store_flight_tone,
    input  logic                   ing_canc_tone_admit,
    output logic                   canc_ing_lanes_free,
    output logic                   canc_reg_busy,

    // lanes, in the cycle the coefficient word is on the RAM bus
    output logic                      seq_lane_valid,
    output logic   [      BEAT_W-1:0] seq_lane_beat,
    output logic   [LANE_CYCLE_W-1:0] seq_lane_cycle,
    output zbeat_t                    seq_lane_z,

    // events for the result stage
    output logic                  seq_out_push,
    output logic                  seq_out_tone_done,
    output logic                  seq_out_aborted,
    output logic                  seq_out_sym_end,
    output logic                  seq_out_malformed,
    output logic   [  TONE_W-1:0] seq_out_tone,
    output logic   [ GROUP_W-1:0] seq_out_group,
    output logic                  seq_out_sync,
    output logic   [SYMBOL_W-1:0] seq_out_symbol,
    output logic   [  ZBUF_W-1:0] seq_out_zbuf,
    output scale_t                seq_out_scale,

    // tone buffer read for the output add
    input  logic   [ZBUF_W-1:0] out_seq_zbuf,
    input  logic   [BEAT_W-1:0] out_seq_beat,
    output zbeat_t              seq_out_z
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int AVAIL_W = BEAT_W + 1;
  localparam int WORD_CNT_W = LANE_CYCLE_W + 1;

  // A new tone may be admitted once at most CANC_LEAD cycles of reads and
  // the free cycle remain, which is the case from this word on.
  localparam int FREE_WORD = COEF_WORDS + 1 - CANC_LEAD;

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(NUM_BEATS - 1);
  localparam logic [LANE_CYCLE_W-1:0] LAST_CYCLE = LANE_CYCLE_W'(PAIRS_PER_BEAT - 1);
  localparam logic [AVAIL_W-1:0] ALL_BEATS = AVAIL_W'(NUM_BEATS);

  // ==========================================================================
  // Slot decode
  // ==========================================================================
  // The FEQ enable and TLAST copy of the slot are not needed here, and small
  // builds use only the low bits of the group and tone.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_meta_t              meta;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                    slot_beat;
  logic                    slot_abort;
  logic                    slot_sym_end;
  logic                    tone_start;
  logic       [BEAT_W-1:0] slot_beat_index;
  scale_t                  slot_scale;

  assign meta         = feq_canc_meta;
  assign slot_beat    = feq_canc_valid && meta.has_beat;
  assign slot_abort   = feq_canc_valid && meta.abort;
  assign slot_sym_end = feq_canc_valid && meta.sym_end;
  assign tone_start   = slot_beat && (slot_beat_index == '0);

  if (NUM_BEATS > 1) begin : g_beat_index
    assign slot_beat_index = meta.group[BEAT_W-1:0];
  end else begin : g_beat_zero
    assign slot_beat_index = '0;
  end

  if (NUM_SCALE_GROUPS > 1) begin : g_scale_index
    assign slot_scale = scales[meta.tone[SCALE_TONES_LOG2+:SCALE_GROUP_W]];
  end else begin : g_scale_one
    assign slot_scale = scales[0];
  end

  // ==========================================================================
  // Open tone
  // ==========================================================================
  logic                  busy_q;
  logic   [ AVAIL_W-1:0] avail_q;
  logic   [  TONE_W-1:0] tone_q;
  logic                  sync_q;
  logic   [SYMBOL_W-1:0] symbol_q;
  scale_t                scale_q;
  logic   [  ZBUF_W-1:0] zbuf_q;

  logic                  tone_active;
  logic   [ AVAIL_W-1:0] avail_now;
  logic   [  TONE_W-1:0] tone_now;
  logic   [  ZBUF_W-1:0] zbuf_now;

  assign tone_active = busy_q || tone_start;
  assign avail_now   = tone_start ? AVAIL_W'(1) : avail_q + AVAIL_W'(slot_beat);
  assign tone_now    = tone_start ? meta.tone : tone_q;
  assign zbuf_now    = tone_start ? ZBUF_W'(zbuf_q + ZBUF_W'(1)) : zbuf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zbuf_q <= '0;
    end else if (tone_start) begin
      zbuf_q <= zbuf_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_q   <= '0;
      sync_q   <= 1'b0;
      symbol_q <= '0;
      scale_q  <= '0;
    end else if (tone_start) begin
      tone_q   <= meta.tone;
      sync_q   <= meta.sync;
      symbol_q <= meta.symbol;
      scale_q  <= slot_scale;
    end
  end

  // ==========================================================================
  // Read sequencer
  // ==========================================================================
  logic [      BEAT_W-1:0] rd_beat_q;
  logic [LANE_CYCLE_W-1:0] rd_cycle_q;
  logic [LANE_CYCLE_W-1:0] rd_word_q;

  logic [      BEAT_W-1:0] rd_beat;
  logic [LANE_CYCLE_W-1:0] rd_cycle;
  logic [LANE_CYCLE_W-1:0] rd_word;
  logic                    issue;
  logic                    beat_done;
  logic                    last_read;
  logic                    busy_next;
  logic [LANE_CYCLE_W-1:0] rd_word_next;

  assign rd_beat      = tone_start ? '0 : rd_beat_q;
  assign rd_cycle     = tone_start ? '0 : rd_cycle_q;
  assign rd_word      = tone_start ? '0 : rd_word_q;

  // An abort closes the open tone before any read of this cycle.
  assign issue        = tone_active && ({1'b0, rd_beat} < avail_now) && !slot_abort;
  assign beat_done    = issue && (rd_cycle == LAST_CYCLE);
  assign last_read    = beat_done && (rd_beat == LAST_BEAT);
  assign busy_next    = tone_active && !last_read && !slot_abort;
  assign rd_word_next = issue ? rd_word + LANE_CYCLE_W'(1) : rd_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= '0;
    end else if (slot_beat) begin
      avail_q <= avail_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q  <= '0;
      rd_cycle_q <= '0;
      rd_word_q  <= '0;
    end else if (issue) begin
      rd_beat_q  <= beat_done ? rd_beat + BEAT_W'(1) : rd_beat;
      rd_cycle_q <= beat_done ? '0 : rd_cycle + LANE_CYCLE_W'(1);
      rd_word_q  <= rd_word_next;
    end
  end

  assign canc_store_rd_en       = issue;
  assign canc_store_rd_addr     = {tone_now, rd_word};
  assign canc_store_flight_end  = last_read || (slot_abort && busy_q);
  assign canc_store_flight_tone = tone_q;

  // ==========================================================================
  // Lanes free
  // ==========================================================================
  // The flag is a level while the lanes are idle, so a first beat on an idle
  // block is admitted in the cycle after it is classified, whatever the
  // cycle. A tone admitted in cycle a reaches the sequencer in a + CANC_LEAD,
  // and the flag stays low until then.
  logic open_next;
  logic drain_ok;
  logic unresolved;
  logic lanes_free_d;
  logic lanes_free_q;

  assign open_next = busy_next && (avail_now != ALL_BEATS);

  if (FREE_WORD > 0) begin : g_drain_word
    assign drain_ok = !busy_next || ({1'b0, rd_word_next} >= WORD_CNT_W'(FREE_WORD));
  end else begin : g_drain_any
    assign drain_ok = 1'b1;
  end

  if (CANC_LEAD > 1) begin : g_lead_hist
    logic [CANC_LEAD-2:0] admit_hist_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        admit_hist_q <= '0;
      end else begin
        admit_hist_q <= (CANC_LEAD - 1)'({admit_hist_q, ing_canc_tone_admit});
      end
    end

    assign unresolved = ing_canc_tone_admit || (|admit_hist_q);
  end else begin : g_lead_one
    assign unresolved = ing_canc_tone_admit;
  end

  assign lanes_free_d = !unresolved && !open_next && drain_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_free_q <= 1'b0;
    end else begin
      lanes_free_q <= lanes_free_d;
    end
  end

  assign canc_ing_lanes_free = lanes_free_q;

  // ==========================================================================
  // Tone buffer
  // ==========================================================================
  zbeat_t zbuf_mem_q[ZBUF_COUNT][NUM_BEATS];

  // a one-beat build indexes its single entry with a constant
  function automatic int beat_slot(input logic [BEAT_W-1:0] beat);
    return (NUM_BEATS > 1) ? int'(beat) : 0;
  endfunction

  always_ff @(posedge clk) begin
    if (slot_beat) begin
      zbuf_mem_q[zbuf_now][beat_slot(slot_beat_index)] <= feq_canc_beat;
    end
  end

  assign seq_out_z = zbuf_mem_q[out_seq_zbuf][beat_slot(out_seq_beat)];

  // ==========================================================================
  // Pair control pipeline
  // ==========================================================================
  logic                    pipe_valid_q[RAM_RD_LAT];
  logic [      BEAT_W-1:0] pipe_beat_q [RAM_RD_LAT];
  logic [LANE_CYCLE_W-1:0] pipe_cycle_q[RAM_RD_LAT];
  logic [      ZBUF_W-1:0] pipe_zbuf_q [RAM_RD_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < RAM_RD_LAT; stage++) begin
        pipe_valid_q[stage] <= 1'b0;
      end
    end else begin
      pipe_valid_q[0] <= issue;
      for (int stage = 1; stage < RAM_RD_LAT; stage++) begin
        pipe_valid_q[stage] <= pipe_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pipe_beat_q[0]  <= rd_beat;
      pipe_cycle_q[0] <= rd_cycle;
      pipe_zbuf_q[0]  <= zbuf_now;
    end
    for (int stage = 1; stage < RAM_RD_LAT; stage++) begin
      if (pipe_valid_q[stage-1]) begin
        pipe_beat_q[stage]  <= pipe_beat_q[stage-1];
        pipe_cycle_q[stage] <= pipe_cycle_q[stage-1];
        pipe_zbuf_q[stage]  <= pipe_zbuf_q[stage-1];
      end
    end
  end

  assign seq_lane_valid = pipe_valid_q[RAM_RD_LAT-1];
  assign seq_lane_beat = pipe_beat_q[RAM_RD_LAT-1];
  assign seq_lane_cycle = pipe_cycle_q[RAM_RD_LAT-1];
  assign seq_lane_z = zbuf_mem_q[pipe_zbuf_q[RAM_RD_LAT-1]][beat_slot(pipe_beat_q[RAM_RD_LAT-1])];

  // lanes apply the pair in the cycle after the word is on the bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      canc_reg_busy <= 1'b0;
    end else begin
      canc_reg_busy <= seq_lane_valid;
    end
  end

  // ==========================================================================
  // Symbol end held behind the tone
  // ==========================================================================
  // A symbol-end marker that arrives while a tone still reads is sent in the
  // free cycle after the tone, so no two events share a cycle.
  logic                sym_hold_q;
  logic                sym_malformed_q;
  logic [  TONE_W-1:0] sym_tone_q;
  logic [ GROUP_W-1:0] sym_group_q;
  logic                sym_sync_q;
  logic [SYMBOL_W-1:0] sym_symbol_q;

  logic                sym_hold_set;
  logic                sym_hold_send;
  logic                sym_now;

  assign sym_hold_set  = slot_sym_end && tone_active && !slot_abort;
  assign sym_hold_send = sym_hold_q && !busy_q;
  assign sym_now       = slot_sym_end && !sym_hold_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_hold_q <= 1'b0;
    end else if (sym_hold_set || sym_hold_send) begin
      sym_hold_q <= sym_hold_set;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_hold_set) begin
      sym_malformed_q <= meta.malformed;
      sym_tone_q      <= meta.tone;
      sym_group_q     <= meta.group;
      sym_sync_q      <= meta.sync;
      sym_symbol_q    <= meta.symbol;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  assign seq_out_push      = last_read || slot_abort || sym_now || sym_hold_send;
  assign seq_out_tone_done = last_read;
  assign seq_out_aborted   = slot_abort;
  assign seq_out_sym_end   = sym_now || sym_hold_send;
  assign seq_out_zbuf      = zbuf_q;
  assign seq_out_scale     = scale_q;

  always_comb begin
    if (last_read) begin
      seq_out_malformed = 1'b0;
      seq_out_tone      = tone_q;
      seq_out_group     = '0;
      seq_out_sync      = sync_q;
      seq_out_symbol    = symbol_q;
    end else if (sym_hold_send) begin
      seq_out_malformed = sym_malformed_q;
      seq_out_tone      = sym_tone_q;
      seq_out_group     = sym_group_q;
      seq_out_sync      = sym_sync_q;
      seq_out_symbol    = sym_symbol_q;
    end else begin
      seq_out_malformed = meta.malformed;
      seq_out_tone      = meta.tone;
      seq_out_group     = meta.group;
      seq_out_sync      = meta.sync;
      seq_out_symbol    = meta.symbol;
    end
  end

endmodule
