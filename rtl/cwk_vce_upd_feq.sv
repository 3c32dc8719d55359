// ============================================================================
// cwk_vce_upd_feq.sv : FEQ tap tracking in the update pass
// ============================================================================

module cwk_vce_upd_feq
  import cwk_vce_pkg::*;
#(
  parameter int SHIFT_W = 5
) (
  input logic clk,
  input logic rst_n,

  // pass parameters
  input logic                    ctl_feq_start,
  input line_set_t               ctl_feq_line_en,
  input line_set_t               ctl_feq_walsh_neg,
  input logic      [SHIFT_W-1:0] ctl_feq_shift,

  // error and tap read data
  input  logic              store_upd_tap_rd_valid,
  input  logic [DATA_W-1:0] ram_upd_tap,
  output logic              feq_lms_error_valid,

  // tone start and errors from the datapath
  input logic                             lms_feq_start,
  input logic                             lms_feq_slot,
  input error_word_t [1:0][NUM_BEATS-1:0] lms_feq_error,

  // commit window
  input  logic                  upd_store_commit_req,
  input  logic [    TONE_W-1:0] upd_store_commit_tone,
  input  logic                  store_upd_commit_gnt,
  output logic                  upd_store_tap_wr_en,
  output logic [TAP_ADDR_W-1:0] upd_store_tap_wr_addr,
  output logic [    DATA_W-1:0] upd_store_tap_wr_data
);

  localparam int BEAT_W = (NUM_BEATS > 1) ? $clog2(NUM_BEATS) : 1;
  localparam int U_W = SAMPLE_W + 1;
  localparam int PROD_W = TAP_MANT_W + U_W + 1;
  localparam int SUM_W = PROD_W + 2;
  localparam int DEPTH = 4;

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(NUM_BEATS - 1);

  localparam logic signed [SUM_W-1:0] MANT_MAX = SUM_W'((1 << (TAP_MANT_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] MANT_MIN = -SUM_W'(1 << (TAP_MANT_W - 1));

  typedef struct packed {
    logic              slot;
    logic [BEAT_W-1:0] beat;
  } tap_meta_t;

  // ==========================================================================
  // Read returns
  // ==========================================================================
  // Returns follow the issue order: the error words of a tone, then its tap
  // words, which land in the raw slot of the tone's parity.
  tap_word_t [       1:0][NUM_BEATS-1:0] raw_q;
  logic                                  ret_phase_q;
  logic      [BEAT_W-1:0]                ret_beat_q;
  logic                                  ret_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_phase_q <= 1'b0;
      ret_beat_q  <= '0;
      ret_slot_q  <= 1'b0;
    end else if (ctl_feq_start) begin
      ret_phase_q <= 1'b0;
      ret_beat_q  <= '0;
      ret_slot_q  <= 1'b0;
    end else if (store_upd_tap_rd_valid) begin
      if (ret_beat_q == LAST_BEAT) begin
        ret_beat_q  <= '0;
        ret_phase_q <= !ret_phase_q;
        if (ret_phase_q) begin
          ret_slot_q <= !ret_slot_q;
        end
      end else begin
        ret_beat_q <= ret_beat_q + BEAT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_upd_tap_rd_valid && ret_phase_q) begin
      raw_q[ret_slot_q][ret_beat_q] <= ram_upd_tap;
    end
  end

  assign feq_lms_error_valid = store_upd_tap_rd_valid && !ret_phase_q;

  // ==========================================================================
  // Tone walk
  // ==========================================================================
  // One tap word a cycle from the tone's first coefficient word on. The next
  // tone starts at least COEF_WORDS cycles later, which is never less than G.
  logic              walk_q;
  logic [BEAT_W-1:0] walk_beat_q;
  logic              walk_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q      <= 1'b0;
      walk_beat_q <= '0;
      walk_slot_q <= 1'b0;
    end else if (ctl_feq_start) begin
      walk_q      <= 1'b0;
      walk_beat_q <= '0;
      walk_slot_q <= 1'b0;
    end else if (lms_feq_start) begin
      walk_q      <= 1'b1;
      walk_beat_q <= '0;
      walk_slot_q <= lms_feq_slot;
    end else if (walk_q) begin
      walk_q      <= walk_beat_q != LAST_BEAT;
      walk_beat_q <= (walk_beat_q == LAST_BEAT) ? '0 : walk_beat_q + BEAT_W'(1);
    end
  end

  // ==========================================================================
  // Stage valids and word names
  // ==========================================================================
  logic      [DEPTH:1] valid_s;
  tap_meta_t           meta_s    [DEPTH:1];
  tap_meta_t           meta_walk;

  assign meta_walk.slot = walk_slot_q;
  assign meta_walk.beat = walk_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else if (ctl_feq_start) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[DEPTH-1:1], walk_q};
    end
  end

  always_ff @(posedge clk) begin
    if (walk_q) begin
      meta_s[1] <= meta_walk;
    end
    for (int stage = 2; stage <= DEPTH; stage++) begin
      if (valid_s[stage-1]) begin
        meta_s[stage] <= meta_s[stage-1];
      end
    end
  end

  // ==========================================================================
  // Rounding masks of the pass
  // ==========================================================================
  logic [SHIFT_W-1:0] shift_q;
  logic [ PROD_W-1:0] half_mask_q;
  logic [ PROD_W-1:0] sticky_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q       <= '0;
      half_mask_q   <= '0;
      sticky_mask_q <= '0;
    end else if (ctl_feq_start) begin
      shift_q       <= ctl_feq_shift;
      half_mask_q   <= (PROD_W'(1) << ctl_feq_shift) >> 1;
      sticky_mask_q <= ((PROD_W'(1) << ctl_feq_shift) >> 1) - PROD_W'(1);
    end
  end

  // ==========================================================================
  // Tap datapath, one lane per line of the word
  // ==========================================================================
  tap_word_t [1:0][NUM_BEATS-1:0] result_q;
  tap_word_t                      result_word;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic    [3:0] line;
    sample_t       error_sel;
    tap_t          tap_sel;

    assign line      = {2'(walk_beat_q), 2'(lane)};
    assign error_sel = lms_feq_error[walk_slot_q][walk_beat_q][lane];
    assign tap_sel   = raw_q[walk_slot_q][walk_beat_q][lane];

    // ------------------------------------------------------------------------
    // Stage 1: negated step direction
    // ------------------------------------------------------------------------
    // The multiplier takes -u, so the tap moves by round(m x (-u)). Ties to
    // even make this the negated round(m u) exactly.
    logic                  change_s1;
    tap_t                  tap_s1;
    logic signed [U_W-1:0] step_re_s1;
    logic signed [U_W-1:0] step_im_s1;

    always_ff @(posedge clk) begin
      if (walk_q) begin
        change_s1 <= ctl_feq_line_en[line];
        tap_s1    <= tap_sel;
        if (ctl_feq_walsh_neg[line]) begin
          step_re_s1 <= U_W'(error_sel.re);
          step_im_s1 <= U_W'(error_sel.im);
        end else begin
          step_re_s1 <= -U_W'(error_sel.re);
          step_im_s1 <= -U_W'(error_sel.im);
        end
      end
    end

    // ------------------------------------------------------------------------
    // Stages 2 and 3: complex product
    // ------------------------------------------------------------------------
    logic signed [PROD_W-1:0] prod_re;
    logic signed [PROD_W-1:0] prod_im;
    logic                     change_s2;
    logic                     change_s3;
    tap_t                     tap_s2;
    tap_t                     tap_s3;

    cwk_cmul #(
      .A_W(TAP_MANT_W),
      .B_W(U_W)
    ) u_cmul (
      .clk (clk),
      .en  (valid_s[1] || valid_s[2]),
      .a_re(tap_s1.re),
      .a_im(tap_s1.im),
      .b_re(step_re_s1),
      .b_im(step_im_s1),
      .p_re(prod_re),
      .p_im(prod_im)
    );

    always_ff @(posedge clk) begin
      if (valid_s[1]) begin
        change_s2 <= change_s1;
        tap_s2    <= tap_s1;
      end
      if (valid_s[2]) begin
        change_s3 <= change_s2;
        tap_s3    <= tap_s2;
      end
    end

    // ------------------------------------------------------------------------
    // Stage 4: quotient and rounding decision
    // ------------------------------------------------------------------------
    logic signed [PROD_W-1:0] quotient_re_s4;
    logic signed [PROD_W-1:0] quotient_im_s4;
    logic                     round_re_s4;
    logic                     round_im_s4;
    logic                     change_s4;
    tap_t                     tap_s4;

    logic signed [PROD_W-1:0] quotient_re;
    logic signed [PROD_W-1:0] quotient_im;

    assign quotient_re = prod_re >>> shift_q;
    assign quotient_im = prod_im >>> shift_q;

    always_ff @(posedge clk) begin
      if (valid_s[3]) begin
        quotient_re_s4 <= quotient_re;
        quotient_im_s4 <= quotient_im;
        round_re_s4    <= (|(prod_re & half_mask_q))
                       && ((|(prod_re & sticky_mask_q)) || quotient_re[0]);
        round_im_s4    <= (|(prod_im & half_mask_q))
                       && ((|(prod_im & sticky_mask_q)) || quotient_im[0]);
        change_s4 <= change_s3;
        tap_s4 <= tap_s3;
      end
    end

    // ------------------------------------------------------------------------
    // Stage 5: add and saturate into the result slot
    // ------------------------------------------------------------------------
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    tap_t                    new_tap;

    assign result_word[lane] = new_tap;

    assign sum_re = SUM_W'(tap_s4.re) + SUM_W'(quotient_re_s4) + SUM_W'({1'b0, round_re_s4});
    assign sum_im = SUM_W'(tap_s4.im) + SUM_W'(quotient_im_s4) + SUM_W'({1'b0, round_im_s4});

    always_comb begin
      new_tap = tap_s4;
      if (change_s4) begin
        if (sum_re > MANT_MAX) begin
          new_tap.re = TAP_MANT_W'(MANT_MAX);
        end else if (sum_re < MANT_MIN) begin
          new_tap.re = TAP_MANT_W'(MANT_MIN);
        end else begin
          new_tap.re = TAP_MANT_W'(sum_re);
        end
        if (sum_im > MANT_MAX) begin
          new_tap.im = TAP_MANT_W'(MANT_MAX);
        end else if (sum_im < MANT_MIN) begin
          new_tap.im = TAP_MANT_W'(MANT_MIN);
        end else begin
          new_tap.im = TAP_MANT_W'(sum_im);
        end
      end
    end

  end

  always_ff @(posedge clk) begin
    if (valid_s[4]) begin
      result_q[meta_s[4].slot][meta_s[4].beat] <= result_word;
    end
  end

  // ==========================================================================
  // Tap writes in the commit window
  // ==========================================================================
  // The G tap words go out with the burst's first G coefficient writes. A
  // result slot is rewritten only by the tone two ahead, whose coefficient
  // reads wait for this tone's grant.
  logic              commit_fire;
  logic              write_q;
  logic [BEAT_W-1:0] write_beat_q;
  logic [TONE_W-1:0] write_tone_q;

  assign commit_fire = upd_store_commit_req && store_upd_commit_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= 1'b0;
      write_beat_q <= '0;
      write_tone_q <= '0;
    end else if (ctl_feq_start) begin
      write_q      <= 1'b0;
      write_beat_q <= '0;
      write_tone_q <= '0;
    end else if (commit_fire) begin
      write_q      <= 1'b1;
      write_beat_q <= '0;
      write_tone_q <= upd_store_commit_tone;
    end else if (write_q) begin
      write_q      <= write_beat_q != LAST_BEAT;
      write_beat_q <= (write_beat_q == LAST_BEAT) ? '0 : write_beat_q + BEAT_W'(1);
    end
  end

  assign upd_store_tap_wr_en   = write_q;
  assign upd_store_tap_wr_addr = {1'b0, write_tone_q, GROUP_W'(write_beat_q)};
  assign upd_store_tap_wr_data = result_q[write_tone_q[0]][write_beat_q];

endmodule
