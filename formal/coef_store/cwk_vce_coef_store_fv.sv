// ============================================================================
// cwk_vce_coef_store_fv.sv : proof harness for the coefficient store
// ============================================================================

module cwk_vce_coef_store_fv
  import cwk_vce_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic [ TONE_CNT_W-1:0] cfg_tone_count,
  input logic [ TONE_CNT_W-1:0] ing_store_sym_tone_count,
  input logic                   ing_store_sym_start,
  input logic [     DATA_W-1:0] coef_ram_rd_data,
  input logic [     DATA_W-1:0] tap_ram_rd_data,
  input logic                   canc_store_rd_en,
  input logic [COEF_ADDR_W-1:0] canc_store_rd_addr,
  input logic                   ing_store_rd_en,
  input logic [ TAP_ADDR_W-1:0] ing_store_rd_addr,
  input logic                   ing_store_flight_start,
  input logic [     TONE_W-1:0] ing_store_flight_tone,
  input logic                   canc_store_flight_end,
  input logic [     TONE_W-1:0] canc_store_flight_tone,
  input logic                   upd_store_coef_rd_req,
  input logic [COEF_ADDR_W-1:0] upd_store_coef_rd_addr,
  input logic                   upd_store_tap_rd_req,
  input logic [ TAP_ADDR_W-1:0] upd_store_tap_rd_addr,
  input logic                   upd_store_commit_req,
  input logic [     TONE_W-1:0] upd_store_commit_tone,
  input logic                   ing_store_commit_hold,
  input logic                   upd_store_coef_wr_en,
  input logic [COEF_ADDR_W-1:0] upd_store_coef_wr_addr,
  input logic [     DATA_W-1:0] upd_store_coef_wr_data,
  input logic                   upd_store_tap_wr_en,
  input logic [ TAP_ADDR_W-1:0] upd_store_tap_wr_addr,
  input logic [     DATA_W-1:0] upd_store_tap_wr_data,
  input logic                   upd_store_pass_active,
  input logic [ TONE_CNT_W-1:0] upd_store_read_below,
  input logic [ TONE_CNT_W-1:0] upd_store_commit_below,
  input logic                   upd_store_pass_done,
  input logic                   ef_store_wr_en,
  input logic [ TAP_ADDR_W-1:0] ef_store_wr_addr,
  input logic [     DATA_W-1:0] ef_store_wr_data,
  input logic                   reg_store_host_req,
  input logic                   reg_store_host_write,
  input logic                   reg_store_host_ram,
  input logic [           16:0] reg_store_host_addr,
  input logic [     DATA_W-1:0] reg_store_host_wdata
);

  // Cycles within which the canceller ends its oldest flight, and the
  // longest a first beat may then be held.
  localparam int FLIGHT_LIMIT = 4;
  localparam int HOLD_LIMIT = 3 * FLIGHT_LIMIT + COEF_WORDS + 1;
  localparam int AGE_W = 6;

  // ==========================================================================
  // Design
  // ==========================================================================
  // outputs the proofs do not look at stay open
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   coef_ram_rd_en;
  logic [COEF_ADDR_W-1:0] coef_ram_rd_addr;
  logic                   coef_ram_wr_en;
  logic [COEF_ADDR_W-1:0] coef_ram_wr_addr;
  logic [     DATA_W-1:0] coef_ram_wr_data;
  logic                   tap_ram_rd_en;
  logic [ TAP_ADDR_W-1:0] tap_ram_rd_addr;
  logic                   tap_ram_wr_en;
  logic [ TAP_ADDR_W-1:0] tap_ram_wr_addr;
  logic [     DATA_W-1:0] tap_ram_wr_data;
  logic                   store_ing_commit_pending;
  logic [     TONE_W-1:0] store_ing_commit_tone;
  logic [    EPOCH_W-1:0] store_ing_epoch;
  logic                   store_ing_pass_active;
  logic [ TONE_CNT_W-1:0] store_ing_committed_below;
  logic [ TONE_CNT_W-1:0] store_ing_tone_count;
  logic                   store_upd_coef_rd_gnt;
  logic                   store_upd_coef_rd_valid;
  logic                   store_upd_tap_rd_gnt;
  logic                   store_upd_tap_rd_valid;
  logic                   store_upd_commit_gnt;
  logic                   store_reg_host_done;
  logic [     DATA_W-1:0] store_reg_host_rdata;
  logic                   store_reg_epoch;
  logic                   store_reg_fill_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  cwk_vce_coef_store u_dut (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .cfg_tone_count           (cfg_tone_count),
    .ing_store_sym_tone_count (ing_store_sym_tone_count),
    .ing_store_sym_start      (ing_store_sym_start),
    .coef_ram_rd_en           (coef_ram_rd_en),
    .coef_ram_rd_addr         (coef_ram_rd_addr),
    .coef_ram_rd_data         (coef_ram_rd_data),
    .coef_ram_wr_en           (coef_ram_wr_en),
    .coef_ram_wr_addr         (coef_ram_wr_addr),
    .coef_ram_wr_data         (coef_ram_wr_data),
    .tap_ram_rd_en            (tap_ram_rd_en),
    .tap_ram_rd_addr          (tap_ram_rd_addr),
    .tap_ram_rd_data          (tap_ram_rd_data),
    .tap_ram_wr_en            (tap_ram_wr_en),
    .tap_ram_wr_addr          (tap_ram_wr_addr),
    .tap_ram_wr_data          (tap_ram_wr_data),
    .canc_store_rd_en         (canc_store_rd_en),
    .canc_store_rd_addr       (canc_store_rd_addr),
    .ing_store_rd_en          (ing_store_rd_en),
    .ing_store_rd_addr        (ing_store_rd_addr),
    .ing_store_flight_start   (ing_store_flight_start),
    .ing_store_flight_tone    (ing_store_flight_tone),
    .canc_store_flight_end    (canc_store_flight_end),
    .canc_store_flight_tone   (canc_store_flight_tone),
    .store_ing_commit_pending (store_ing_commit_pending),
    .store_ing_commit_tone    (store_ing_commit_tone),
    .store_ing_epoch          (store_ing_epoch),
    .store_ing_pass_active    (store_ing_pass_active),
    .store_ing_committed_below(store_ing_committed_below),
    .store_ing_tone_count     (store_ing_tone_count),
    .upd_store_coef_rd_req    (upd_store_coef_rd_req),
    .upd_store_coef_rd_addr   (upd_store_coef_rd_addr),
    .store_upd_coef_rd_gnt    (store_upd_coef_rd_gnt),
    .store_upd_coef_rd_valid  (store_upd_coef_rd_valid),
    .upd_store_tap_rd_req     (upd_store_tap_rd_req),
    .upd_store_tap_rd_addr    (upd_store_tap_rd_addr),
    .store_upd_tap_rd_gnt     (store_upd_tap_rd_gnt),
    .store_upd_tap_rd_valid   (store_upd_tap_rd_valid),
    .upd_store_commit_req     (upd_store_commit_req),
    .upd_store_commit_tone    (upd_store_commit_tone),
    .ing_store_commit_hold    (ing_store_commit_hold),
    .store_upd_commit_gnt     (store_upd_commit_gnt),
    .upd_store_coef_wr_en     (upd_store_coef_wr_en),
    .upd_store_coef_wr_addr   (upd_store_coef_wr_addr),
    .upd_store_coef_wr_data   (upd_store_coef_wr_data),
    .upd_store_tap_wr_en      (upd_store_tap_wr_en),
    .upd_store_tap_wr_addr    (upd_store_tap_wr_addr),
    .upd_store_tap_wr_data    (upd_store_tap_wr_data),
    .upd_store_pass_active    (upd_store_pass_active),
    .upd_store_read_below     (upd_store_read_below),
    .upd_store_commit_below   (upd_store_commit_below),
    .upd_store_pass_done      (upd_store_pass_done),
    .ef_store_wr_en           (ef_store_wr_en),
    .ef_store_wr_addr         (ef_store_wr_addr),
    .ef_store_wr_data         (ef_store_wr_data),
    .reg_store_host_req       (reg_store_host_req),
    .reg_store_host_write     (reg_store_host_write),
    .reg_store_host_ram       (reg_store_host_ram),
    .reg_store_host_addr      (reg_store_host_addr),
    .reg_store_host_wdata     (reg_store_host_wdata),
    .store_reg_host_done      (store_reg_host_done),
    .store_reg_host_rdata     (store_reg_host_rdata),
    .store_reg_epoch          (store_reg_epoch),
    .store_reg_fill_busy      (store_reg_fill_busy)
  );

  // ==========================================================================
  // Shadow flight order
  // ==========================================================================
  // The canceller ends flights in the order the ingress starts them.
  logic [      2:0][TONE_W-1:0] order_q;
  logic [      1:0]             order_count_q;
  logic [AGE_W-1:0]             end_wait_q;
  logic                         order_pop;
  logic [      1:0]             count_after_pop;
  logic [      2:0][TONE_W-1:0] order_after_pop;

  assign order_pop       = canc_store_flight_end;
  assign count_after_pop = order_count_q - 2'(order_pop);
  assign order_after_pop = order_pop ? {order_q[2], order_q[2], order_q[1]} : order_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      order_q <= order_after_pop;
      if (ing_store_flight_start) order_q[count_after_pop] <= ing_store_flight_tone;
      order_count_q <= count_after_pop + 2'(ing_store_flight_start);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_wait_q <= '0;
    end else if (order_pop || order_count_q == '0) begin
      end_wait_q <= '0;
    end else begin
      end_wait_q <= end_wait_q + 1'b1;
    end
  end

  function automatic int unsigned order_hits(input logic [TONE_W-1:0] tone);
    int unsigned hits;
    hits = 0;
    for (int slot = 0; slot < 3; slot++) begin
      if (slot < int'(order_count_q) && order_q[slot] == tone) hits++;
    end
    return hits;
  endfunction

  function automatic int unsigned table_hits(input logic [TONE_W-1:0] tone);
    int unsigned hits;
    hits = 0;
    for (int slot = 0; slot < 3; slot++) begin
      if (u_dut.flight_all_valid[slot] && u_dut.flight_all_tone[slot] == tone) hits++;
    end
    return hits;
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic              commit_req_q;
  logic              commit_gnt_q;
  logic [TONE_W-1:0] commit_tone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_req_q  <= 1'b0;
      commit_gnt_q  <= 1'b0;
      commit_tone_q <= '0;
    end else begin
      commit_req_q  <= upd_store_commit_req;
      commit_gnt_q  <= store_upd_commit_gnt;
      commit_tone_q <= upd_store_commit_tone;
    end
  end

  // the proof starts in reset, from the harness's own initial value
  /* verilator lint_off PROCASSINIT */
  logic first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_n);

  always_comb begin
    if (rst_n) begin
      // at most three flights, ended in order and in time
      assume (!(ing_store_flight_start && order_count_q == 2'd3 && !order_pop));
      assume (!order_pop || (order_count_q != '0 && canc_store_flight_tone == order_q[0]));
      assume (end_wait_q < AGE_W'(FLIGHT_LIMIT));

      // the ingress holds the first beat of a pending tone
      assume (!(store_ing_commit_pending && ing_store_flight_start
                && ing_store_flight_tone == store_ing_commit_tone));

      // the updater holds its request until the grant
      assume (!(commit_req_q && !commit_gnt_q)
              || (upd_store_commit_req && upd_store_commit_tone == commit_tone_q));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic [AGE_W-1:0] burst_age_q;
  logic             burst_open_q;
  logic [AGE_W-1:0] hold_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open_q <= 1'b0;
      burst_age_q  <= '0;
    end else if (store_upd_commit_gnt) begin
      burst_open_q <= 1'b1;
      burst_age_q  <= AGE_W'(1);
    end else if (burst_open_q) begin
      burst_open_q <= (burst_age_q <= AGE_W'(COEF_WORDS));
      burst_age_q  <= burst_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_age_q <= '0;
    end else if (!store_ing_commit_pending) begin
      hold_age_q <= '0;
    end else if (hold_age_q != '1) begin
      hold_age_q <= hold_age_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // a commit never starts while its tone is in flight
      assert (!store_upd_commit_gnt || (order_hits(
          store_ing_commit_tone
      ) == 0 && !(ing_store_flight_start && ing_store_flight_tone == store_ing_commit_tone) &&
          upd_store_commit_tone == store_ing_commit_tone));

      // the table holds exactly the flights in progress, three at most
      for (int tone = 0; tone < MAX_TONES; tone++) begin
        assert (table_hits(TONE_W'(tone)) == order_hits(TONE_W'(tone)));
      end

      // a granted commit holds its lock for its burst and ends after it
      assert (!burst_open_q || burst_age_q > AGE_W'(COEF_WORDS) || store_ing_commit_pending);
      assert (!burst_open_q || burst_age_q <= AGE_W'(COEF_WORDS) || !store_ing_commit_pending);

      // a held first beat is released in bounded time
      assert (hold_age_q <= AGE_W'(HOLD_LIMIT));

      // reachability of the cases above
      cover (store_upd_commit_gnt && order_count_q == 2'd3);
      cover (store_upd_commit_gnt && hold_age_q >= AGE_W'(2 * FLIGHT_LIMIT));
      cover (ing_store_flight_start && upd_store_commit_req && !store_ing_commit_pending
             && ing_store_flight_tone == upd_store_commit_tone);
      cover (burst_open_q && burst_age_q == AGE_W'(COEF_WORDS + 1));
    end
  end

endmodule
