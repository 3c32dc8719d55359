// ============================================================================
// cwk_vce_coef_store_chk.sv : coefficient store assertions
// ============================================================================

module cwk_vce_coef_store_chk
  import cwk_vce_pkg::*;
#(
  parameter int FLIGHT_SLOTS = 3
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic [TONE_CNT_W-1:0] cfg_tone_count,
  input logic [TONE_CNT_W-1:0] ing_store_sym_tone_count,
  input logic                  ing_store_sym_start,

  // RAM ports
  input logic                   coef_ram_rd_en,
  input logic [COEF_ADDR_W-1:0] coef_ram_rd_addr,
  input logic                   coef_ram_wr_en,
  input logic [COEF_ADDR_W-1:0] coef_ram_wr_addr,
  input logic [     DATA_W-1:0] coef_ram_wr_data,
  input logic                   tap_ram_rd_en,
  input logic [ TAP_ADDR_W-1:0] tap_ram_rd_addr,
  input logic                   tap_ram_wr_en,
  input logic [ TAP_ADDR_W-1:0] tap_ram_wr_addr,
  input logic [     DATA_W-1:0] tap_ram_wr_data,

  // streaming clients
  input logic                   canc_store_rd_en,
  input logic [COEF_ADDR_W-1:0] canc_store_rd_addr,
  input logic                   ing_store_rd_en,
  input logic [ TAP_ADDR_W-1:0] ing_store_rd_addr,
  input logic                   ing_store_flight_start,
  input logic [     TONE_W-1:0] ing_store_flight_tone,
  input logic                   canc_store_flight_end,
  input logic [     TONE_W-1:0] canc_store_flight_tone,
  input logic                   store_ing_commit_pending,
  input logic [     TONE_W-1:0] store_ing_commit_tone,
  input logic [    EPOCH_W-1:0] store_ing_epoch,
  input logic                   store_ing_pass_active,
  input logic [ TONE_CNT_W-1:0] store_ing_committed_below,
  input logic [ TONE_CNT_W-1:0] store_ing_tone_count,

  // updater
  input logic                   upd_store_coef_rd_req,
  input logic [COEF_ADDR_W-1:0] upd_store_coef_rd_addr,
  input logic                   store_upd_coef_rd_gnt,
  input logic                   store_upd_coef_rd_valid,
  input logic                   upd_store_tap_rd_req,
  input logic [ TAP_ADDR_W-1:0] upd_store_tap_rd_addr,
  input logic                   store_upd_tap_rd_gnt,
  input logic                   store_upd_tap_rd_valid,
  input logic                   upd_store_commit_req,
  input logic [     TONE_W-1:0] upd_store_commit_tone,
  input logic                   ing_store_commit_hold,
  input logic                   store_upd_commit_gnt,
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

  // error buffer and host
  input logic                  ef_store_wr_en,
  input logic [TAP_ADDR_W-1:0] ef_store_wr_addr,
  input logic [    DATA_W-1:0] ef_store_wr_data,
  input logic                  reg_store_host_req,
  input logic                  reg_store_host_write,
  input logic                  reg_store_host_ram,
  input logic [          16:0] reg_store_host_addr,
  input logic [    DATA_W-1:0] reg_store_host_wdata,
  input logic                  store_reg_host_done,
  input logic                  store_reg_epoch,
  input logic                  store_reg_fill_busy,

  // internal state
  input logic [FLIGHT_SLOTS-1:0]             flight_all_valid,
  input logic [FLIGHT_SLOTS-1:0][TONE_W-1:0] flight_all_tone,
  input logic                                flight_all_commit_burst,
  input logic                                flight_all_commit_last,
  input logic                                host_store_coef_rd_en,
  input logic [ COEF_ADDR_W-1:0]             host_store_coef_rd_addr,
  input logic                                host_store_tap_rd_en,
  input logic [  TAP_ADDR_W-1:0]             host_store_tap_rd_addr,
  input logic                                host_store_coef_wr_en,
  input logic [ COEF_ADDR_W-1:0]             host_store_coef_wr_addr,
  input logic                                host_fill_wr_en
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // address fields are taken apart, so each function leaves bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TONE_W-1:0] coef_tone(input logic [COEF_ADDR_W-1:0] addr);
    return addr[COEF_STRIDE_LOG2+:TONE_W];
  endfunction

  function automatic logic [LANE_CYCLE_W-1:0] coef_word(input logic [COEF_ADDR_W-1:0] addr);
    return addr[LANE_CYCLE_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


  // ==========================================================================
  // Derived state
  // ==========================================================================
  logic              commit_in_table;
  logic              host_in_table;
  logic              end_in_table;
  logic              commit_in_flight;
  logic              host_tone_locked;
  logic [TONE_W-1:0] host_write_tone;
  logic              host_open_q;

  assign host_write_tone = coef_tone(host_store_coef_wr_addr);

  always_comb begin
    commit_in_table = 1'b0;
    host_in_table   = 1'b0;
    end_in_table    = 1'b0;
    for (int slot = 0; slot < FLIGHT_SLOTS; slot++) begin
      commit_in_table |= flight_all_valid[slot] && (flight_all_tone[slot] == store_ing_commit_tone);
      host_in_table |= flight_all_valid[slot] && (flight_all_tone[slot] == host_write_tone);
      end_in_table |= flight_all_valid[slot] && (flight_all_tone[slot] == canc_store_flight_tone);
    end
  end

  assign commit_in_flight = commit_in_table
      || (ing_store_flight_start && (ing_store_flight_tone == store_ing_commit_tone));

  assign host_tone_locked = host_in_table
      || (ing_store_flight_start && (ing_store_flight_tone == host_write_tone))
      || (store_ing_commit_pending && (store_ing_commit_tone == host_write_tone))
      || (upd_store_pass_active && ({1'b0, host_write_tone} >= upd_store_commit_below)
          && ({1'b0, host_write_tone} < upd_store_read_below));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open_q <= 1'b0;
    end else if (reg_store_host_req || store_reg_host_done) begin
      host_open_q <= reg_store_host_req;
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Checked from the second edge in reset, because a reset that is low from
  // time zero has no falling edge and clears the flops at the first one.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
    !rst_n ##1 !rst_n
    |-> !coef_ram_rd_en && !coef_ram_wr_en && !tap_ram_rd_en && !tap_ram_wr_en
        && !store_ing_commit_pending && !store_reg_host_done);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Flight set
  // ==========================================================================
  a_flight_room :
  assert property (
    ing_store_flight_start && (&flight_all_valid)
    |-> canc_store_flight_end && end_in_table);

  a_flight_end_known :
  assert property (canc_store_flight_end |-> end_in_table);

  a_flight_start_not_pending :
  assert property (
    store_ing_commit_pending |-> !(ing_store_flight_start
                                   && (ing_store_flight_tone == store_ing_commit_tone)));

  // ==========================================================================
  // Commit lock
  // ==========================================================================
  a_commit_not_in_flight :
  assert property (
    store_upd_commit_gnt |-> store_ing_commit_pending && !flight_all_commit_burst
                             && !commit_in_flight
                             && (store_ing_commit_tone == upd_store_commit_tone));

  a_commit_first_free :
  assert property (
    store_ing_commit_pending && !flight_all_commit_burst && !commit_in_flight
    |-> store_upd_commit_gnt);

  a_commit_pending_seen :
  assert property (
    upd_store_commit_req && !store_ing_commit_pending && !ing_store_commit_hold
    |=> store_ing_commit_pending
                                                          && (store_ing_commit_tone == $past(
      upd_store_commit_tone
  )));

  a_commit_burst_held :
  assert property (flight_all_commit_burst |-> store_ing_commit_pending && $stable(
      store_ing_commit_tone
  ));

  a_commit_held_to_last :
  assert property (store_upd_commit_gnt |-> ##(COEF_WORDS) store_ing_commit_pending);

  a_commit_ends :
  assert property (store_upd_commit_gnt |-> ##(COEF_WORDS+1) !store_ing_commit_pending);

  a_commit_req_held :
  assert property (
    upd_store_commit_req && !store_upd_commit_gnt |=> upd_store_commit_req
                                                      && $stable(
      upd_store_commit_tone
  ));

  a_commit_writes_in_burst :
  assert property (upd_store_coef_wr_en |-> flight_all_commit_burst && (coef_tone(
      upd_store_coef_wr_addr
  ) == store_ing_commit_tone) && (coef_word(
      upd_store_coef_wr_addr
  ) < LANE_CYCLE_W'(COEF_WORDS)));

  a_commit_burst_full :
  assert property (flight_all_commit_burst |-> upd_store_coef_wr_en);

  a_commit_taps_in_burst :
  assert property (upd_store_tap_wr_en |-> flight_all_commit_burst);

  // the ingress must see tone t as uncommitted at the request and committed
  // when the lock drops
  a_committed_below_at_request :
  assert property ($rose(
      store_ing_commit_pending
  ) && store_ing_pass_active |-> $past(
      store_ing_committed_below
  ) <= {1'b0, store_ing_commit_tone});

  a_committed_below_at_release :
  assert property ($fell(
      store_ing_commit_pending
  ) && store_ing_pass_active |-> store_ing_committed_below > {1'b0, $past(
      store_ing_commit_tone
  )});

  a_read_below_steps :
  assert property (
    store_upd_coef_rd_gnt && upd_store_pass_active
    |-> ##2 !upd_store_pass_active
            || (upd_store_read_below > {1'b0, $past(
      coef_tone(upd_store_coef_rd_addr), 2
  )}));

  // ==========================================================================
  // Read ports
  // ==========================================================================
  a_canc_read_wins :
  assert property (canc_store_rd_en |=> coef_ram_rd_en && (coef_ram_rd_addr == $past(
      canc_store_rd_addr
  )));

  a_ing_read_wins :
  assert property (ing_store_rd_en |=> tap_ram_rd_en && (tap_ram_rd_addr == $past(
      ing_store_rd_addr
  )));

  a_upd_coef_gnt_free :
  assert property (store_upd_coef_rd_gnt |-> upd_store_coef_rd_req && !canc_store_rd_en);

  a_upd_tap_gnt_free :
  assert property (store_upd_tap_rd_gnt |-> upd_store_tap_rd_req && !ing_store_rd_en);

  // The pass is granted in every cycle the canceller or the ingress leaves,
  // and a host read goes only where neither reads.
  a_upd_coef_gnt_first :
  assert property (upd_store_coef_rd_req && !canc_store_rd_en |-> store_upd_coef_rd_gnt);

  a_upd_tap_gnt_first :
  assert property (upd_store_tap_rd_req && !ing_store_rd_en |-> store_upd_tap_rd_gnt);

  a_host_coef_read_last :
  assert property (host_store_coef_rd_en |-> !canc_store_rd_en && !upd_store_coef_rd_req);

  a_host_tap_read_last :
  assert property (host_store_tap_rd_en |-> !ing_store_rd_en && !upd_store_tap_rd_req);

  a_host_coef_read_issued :
  assert property (host_store_coef_rd_en |=> coef_ram_rd_en && (coef_ram_rd_addr == $past(
      host_store_coef_rd_addr
  )));

  a_host_tap_read_issued :
  assert property (host_store_tap_rd_en |=> tap_ram_rd_en && (tap_ram_rd_addr == $past(
      host_store_tap_rd_addr
  )));

  a_upd_coef_read_issued :
  assert property (store_upd_coef_rd_gnt |=> coef_ram_rd_en && (coef_ram_rd_addr == $past(
      upd_store_coef_rd_addr
  )));

  a_upd_tap_read_issued :
  assert property (store_upd_tap_rd_gnt |=> tap_ram_rd_en && (tap_ram_rd_addr == $past(
      upd_store_tap_rd_addr
  )));

  a_upd_coef_valid :
  assert property (store_upd_coef_rd_gnt |-> ##(RAM_RD_LAT) store_upd_coef_rd_valid);

  a_upd_tap_valid :
  assert property (store_upd_tap_rd_gnt |-> ##(RAM_RD_LAT) store_upd_tap_rd_valid);

  a_upd_coef_valid_only :
  assert property (store_upd_coef_rd_valid |-> $past(store_upd_coef_rd_gnt, RAM_RD_LAT));

  a_upd_tap_valid_only :
  assert property (store_upd_tap_rd_valid |-> $past(store_upd_tap_rd_gnt, RAM_RD_LAT));

  // ==========================================================================
  // Write ports
  // ==========================================================================
  a_commit_write_issued :
  assert property (upd_store_coef_wr_en |=> coef_ram_wr_en && (coef_ram_wr_addr == $past(
      upd_store_coef_wr_addr
  )) && (coef_ram_wr_data == $past(
      upd_store_coef_wr_data
  )));

  a_error_write_issued :
  assert property (ef_store_wr_en |=> tap_ram_wr_en && (tap_ram_wr_addr == $past(
      ef_store_wr_addr
  )) && (tap_ram_wr_data == $past(
      ef_store_wr_data
  )));

  a_commit_tap_write_issued :
  assert property (
    upd_store_tap_wr_en && !ef_store_wr_en
    |=> tap_ram_wr_en && (tap_ram_wr_addr == $past(
      upd_store_tap_wr_addr
  )) && (tap_ram_wr_data == $past(
      upd_store_tap_wr_data
  )));

  a_tap_writers_apart :
  assert property (!(ef_store_wr_en && upd_store_tap_wr_en));

  // A host write may reach the words at or above W of a tone, which no lane
  // or pass touches. The zero fill writes only the words below W.
  a_other_write_free_slot :
  assert property (
    host_store_coef_wr_en |-> !upd_store_coef_wr_en && !host_tone_locked
                              && (!host_fill_wr_en || (coef_word(
      host_store_coef_wr_addr
  ) < LANE_CYCLE_W'(COEF_WORDS))));

  // ==========================================================================
  // Host access
  // ==========================================================================
  a_host_req_idle :
  assert property (reg_store_host_req |-> !host_open_q);

  a_host_done_open :
  assert property (store_reg_host_done |-> host_open_q);

  a_host_fields_held :
  assert property (host_open_q |-> $stable(
      reg_store_host_write
  ) && $stable(
      reg_store_host_ram
  ) && $stable(
      reg_store_host_addr
  ) && $stable(
      reg_store_host_wdata
  ));

  // ==========================================================================
  // Epoch and tone count
  // ==========================================================================
  a_epoch_step :
  assert property (upd_store_pass_done |=> store_reg_epoch && (store_ing_epoch == $past(
      store_ing_epoch
  ) + 1'b1));

  a_epoch_hold :
  assert property (!upd_store_pass_done |=> !store_reg_epoch && $stable(store_ing_epoch));

  a_committed_below_follows :
  assert property (!flight_all_commit_last |=> store_ing_committed_below == $past(
      upd_store_commit_below
  ));

  a_committed_below_burst :
  assert property (flight_all_commit_last |=> store_ing_committed_below > {1'b0, $past(
      store_ing_commit_tone
  )} && store_ing_committed_below >= $past(
      upd_store_commit_below
  ));

  a_pass_ends_at_done :
  assert property (upd_store_pass_done |=> !store_ing_pass_active);

  // a pass flag high in the first cycle after reset starts a pass as well
  a_pass_starts_at_rise :
  assert property (
    upd_store_pass_active && !$past(upd_store_pass_active) && !upd_store_pass_done
    |=> store_ing_pass_active);

  // offered count of the cycle before, which a boundary now applies
  logic [TONE_CNT_W-1:0] offered_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_before_q <= TONE_CNT_W'(MAX_TONES);
    end else begin
      offered_before_q <= store_ing_tone_count;
    end
  end

  a_tone_count_range :
  assert property (
    store_ing_tone_count <= TONE_CNT_W'(MAX_TONES) && store_ing_tone_count != '0
    || cfg_tone_count == '0);

  // A count not above the count in use is offered in the cycle it is asked
  // for, unless a boundary in that cycle applies a lower count.
  a_tone_count_offered :
  assert property (
    !store_reg_fill_busy && (cfg_tone_count <= TONE_CNT_W'(MAX_TONES))
    && !(ing_store_sym_start && (cfg_tone_count > offered_before_q)
         && (cfg_tone_count <= ing_store_sym_tone_count))
    |-> store_ing_tone_count == cfg_tone_count);

  // a boundary that lowers the count under the request starts a fill
  a_tone_count_boundary_fill :
  assert property (
    ing_store_sym_start && (cfg_tone_count > offered_before_q)
    && (cfg_tone_count <= ing_store_sym_tone_count)
    |-> store_ing_tone_count == offered_before_q
    ##1 store_reg_fill_busy && ing_store_sym_tone_count == $past(offered_before_q));

  a_tone_count_fill_asked :
  assert property (
    store_reg_fill_busy |-> cfg_tone_count > ing_store_sym_tone_count
                            && store_ing_tone_count <= ing_store_sym_tone_count);

  a_tone_count_rise_filled :
  assert property (
    store_ing_tone_count > $past(store_ing_tone_count)
    && store_ing_tone_count > ing_store_sym_tone_count
    |-> $past(store_reg_fill_busy));

  // A fill write lands on no tone in flight, none below the count of the
  // symbol in progress, and none that a boundary in this cycle or a later one
  // can apply.
  logic [TONE_CNT_W-1:0] fill_write_tone;

  assign fill_write_tone = {1'b0, host_write_tone};

  a_fill_tone_idle :
  assert property (
    host_fill_wr_en |-> host_store_coef_wr_en && !host_in_table
                        && !(ing_store_flight_start && (ing_store_flight_tone == host_write_tone)));

  a_fill_tone_unused :
  assert property (
    host_fill_wr_en |-> fill_write_tone >= ing_store_sym_tone_count
                        && fill_write_tone >= offered_before_q
                        && fill_write_tone >= store_ing_tone_count);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_commit_race :
  cover property (
    upd_store_commit_req && !store_ing_commit_pending && ing_store_flight_start
    && (ing_store_flight_tone == upd_store_commit_tone));

  c_commit_waits :
  cover property (store_ing_commit_pending && !flight_all_commit_burst && commit_in_flight);

  c_flight_full :
  cover property (&flight_all_valid);

  c_host_write_waits :
  cover property (
    host_open_q && reg_store_host_write && !reg_store_host_ram && !store_reg_host_done
    && !host_store_coef_wr_en && !upd_store_coef_wr_en);

  c_host_read_behind_pass :
  cover property (
    host_open_q && !reg_store_host_write && !reg_store_host_ram && !store_reg_host_done
    && upd_store_coef_rd_req && !canc_store_rd_en);

  c_fill_busy :
  cover property ($rose(store_reg_fill_busy));

  c_fill_below_offered :
  cover property ($rose(store_reg_fill_busy) && $past(
      store_ing_tone_count
  ) > ing_store_sym_tone_count);

endmodule

bind cwk_vce_coef_store cwk_vce_coef_store_chk #(
  .FLIGHT_SLOTS(FLIGHT_SLOTS)
) u_coef_store_chk (
  .clk                      (clk),
  .rst_n                    (rst_n),
  .cfg_tone_count           (cfg_tone_count),
  .ing_store_sym_tone_count (ing_store_sym_tone_count),
  .ing_store_sym_start      (ing_store_sym_start),
  .coef_ram_rd_en           (coef_ram_rd_en),
  .coef_ram_rd_addr         (coef_ram_rd_addr),
  .coef_ram_wr_en           (coef_ram_wr_en),
  .coef_ram_wr_addr         (coef_ram_wr_addr),
  .coef_ram_wr_data         (coef_ram_wr_data),
  .tap_ram_rd_en            (tap_ram_rd_en),
  .tap_ram_rd_addr          (tap_ram_rd_addr),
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
  .store_reg_epoch          (store_reg_epoch),
  .store_reg_fill_busy      (store_reg_fill_busy),
  .flight_all_valid         (flight_all_valid),
  .flight_all_tone          (flight_all_tone),
  .flight_all_commit_burst  (flight_all_commit_burst),
  .flight_all_commit_last   (flight_all_commit_last),
  .host_store_coef_rd_en    (host_store_coef_rd_en),
  .host_store_coef_rd_addr  (host_store_coef_rd_addr),
  .host_store_tap_rd_en     (host_store_tap_rd_en),
  .host_store_tap_rd_addr   (host_store_tap_rd_addr),
  .host_store_coef_wr_en    (host_store_coef_wr_en),
  .host_store_coef_wr_addr  (host_store_coef_wr_addr),
  .host_fill_wr_en          (u_host.fill_go)
);
