// ============================================================================
// cwk_vce_coef_store.sv : coefficient and tap RAM controller
// ============================================================================

module cwk_vce_coef_store
  import cwk_vce_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // configuration and the count in use
  input logic [TONE_CNT_W-1:0] cfg_tone_count,
  input logic [TONE_CNT_W-1:0] ing_store_sym_tone_count,
  input logic                  ing_store_sym_start,

  // coefficient RAM
  output logic                   coef_ram_rd_en,
  output logic [COEF_ADDR_W-1:0] coef_ram_rd_addr,
  input  logic [     DATA_W-1:0] coef_ram_rd_data,
  output logic                   coef_ram_wr_en,
  output logic [COEF_ADDR_W-1:0] coef_ram_wr_addr,
  output logic [     DATA_W-1:0] coef_ram_wr_data,

  // tap RAM
  output logic                  tap_ram_rd_en,
  output logic [TAP_ADDR_W-1:0] tap_ram_rd_addr,
  input  logic [    DATA_W-1:0] tap_ram_rd_data,
  output logic                  tap_ram_wr_en,
  output logic [TAP_ADDR_W-1:0] tap_ram_wr_addr,
  output logic [    DATA_W-1:0] tap_ram_wr_data,

  // streaming clients
  input logic                   canc_store_rd_en,
  input logic [COEF_ADDR_W-1:0] canc_store_rd_addr,
  input logic                   ing_store_rd_en,
  input logic [ TAP_ADDR_W-1:0] ing_store_rd_addr,
  input logic                   ing_store_flight_start,
  input logic [     TONE_W-1:0] ing_store_flight_tone,
  input logic                   canc_store_flight_end,
  input logic [     TONE_W-1:0] canc_store_flight_tone,

  // ingress view of the lock and the epoch
  output logic                  store_ing_commit_pending,
  output logic [    TONE_W-1:0] store_ing_commit_tone,
  output logic [   EPOCH_W-1:0] store_ing_epoch,
  output logic                  store_ing_pass_active,
  output logic [TONE_CNT_W-1:0] store_ing_committed_below,
  output logic [TONE_CNT_W-1:0] store_ing_tone_count,

  // updater reads
  input  logic                   upd_store_coef_rd_req,
  input  logic [COEF_ADDR_W-1:0] upd_store_coef_rd_addr,
  output logic                   store_upd_coef_rd_gnt,
  output logic                   store_upd_coef_rd_valid,
  input  logic                   upd_store_tap_rd_req,
  input  logic [ TAP_ADDR_W-1:0] upd_store_tap_rd_addr,
  output logic                   store_upd_tap_rd_gnt,
  output logic                   store_upd_tap_rd_valid,

  // updater commits
  input  logic                   upd_store_commit_req,
  input  logic [     TONE_W-1:0] upd_store_commit_tone,
  input  logic                   ing_store_commit_hold,
  output logic                   store_upd_commit_gnt,
  input  logic                   upd_store_coef_wr_en,
  input  logic [COEF_ADDR_W-1:0] upd_store_coef_wr_addr,
  input  logic [     DATA_W-1:0] upd_store_coef_wr_data,
  input  logic                   upd_store_tap_wr_en,
  input  logic [ TAP_ADDR_W-1:0] upd_store_tap_wr_addr,
  input  logic [     DATA_W-1:0] upd_store_tap_wr_data,

  // pass progress
  input logic                  upd_store_pass_active,
  input logic [TONE_CNT_W-1:0] upd_store_read_below,
  input logic [TONE_CNT_W-1:0] upd_store_commit_below,
  input logic                  upd_store_pass_done,

  // error buffer
  input logic                  ef_store_wr_en,
  input logic [TAP_ADDR_W-1:0] ef_store_wr_addr,
  input logic [    DATA_W-1:0] ef_store_wr_data,

  // register unit
  input  logic              reg_store_host_req,
  input  logic              reg_store_host_write,
  input  logic              reg_store_host_ram,
  input  logic [      16:0] reg_store_host_addr,
  input  logic [DATA_W-1:0] reg_store_host_wdata,
  output logic              store_reg_host_done,
  output logic [DATA_W-1:0] store_reg_host_rdata,
  output logic              store_reg_epoch,
  output logic              store_reg_fill_busy
);

  localparam int FLIGHT_SLOTS = 3;

  // ==========================================================================
  // Flight set and commit lock
  // ==========================================================================
  logic                                flight_all_commit_pending;
  logic [      TONE_W-1:0]             flight_all_commit_tone;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                flight_all_commit_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                flight_all_commit_last;
  logic [FLIGHT_SLOTS-1:0]             flight_all_valid;
  logic [FLIGHT_SLOTS-1:0][TONE_W-1:0] flight_all_tone;

  cwk_vce_store_flight #(
    .FLIGHT_SLOTS(FLIGHT_SLOTS)
  ) u_flight (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ing_store_flight_start   (ing_store_flight_start),
    .ing_store_flight_tone    (ing_store_flight_tone),
    .canc_store_flight_end    (canc_store_flight_end),
    .canc_store_flight_tone   (canc_store_flight_tone),
    .upd_store_commit_req     (upd_store_commit_req),
    .upd_store_commit_tone    (upd_store_commit_tone),
    .ing_store_commit_hold    (ing_store_commit_hold),
    .store_upd_commit_gnt     (store_upd_commit_gnt),
    .flight_all_commit_pending(flight_all_commit_pending),
    .flight_all_commit_tone   (flight_all_commit_tone),
    .flight_all_commit_burst  (flight_all_commit_burst),
    .flight_all_commit_last   (flight_all_commit_last),
    .flight_all_valid         (flight_all_valid),
    .flight_all_tone          (flight_all_tone)
  );

  assign store_ing_commit_pending = flight_all_commit_pending;
  assign store_ing_commit_tone    = flight_all_commit_tone;

  // ==========================================================================
  // Host access and zero fill
  // ==========================================================================
  logic                   host_store_coef_rd_en;
  logic [COEF_ADDR_W-1:0] host_store_coef_rd_addr;
  logic                   host_store_tap_rd_en;
  logic [ TAP_ADDR_W-1:0] host_store_tap_rd_addr;
  logic                   host_store_coef_wr_en;
  logic [COEF_ADDR_W-1:0] host_store_coef_wr_addr;
  logic [     DATA_W-1:0] host_store_coef_wr_data;
  logic                   host_store_tap_wr_en;
  logic [ TAP_ADDR_W-1:0] host_store_tap_wr_addr;
  logic                   coef_rd_taken;
  logic                   tap_rd_taken;
  logic                   tap_wr_taken;

  // A pass read request takes the slot whether or not it is granted, so a
  // host read never goes ahead of a waiting pass.
  assign coef_rd_taken = canc_store_rd_en || upd_store_coef_rd_req;
  assign tap_rd_taken  = ing_store_rd_en || upd_store_tap_rd_req;
  assign tap_wr_taken  = ef_store_wr_en || upd_store_tap_wr_en;

  cwk_vce_store_host #(
    .FLIGHT_SLOTS(FLIGHT_SLOTS)
  ) u_host (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .reg_store_host_req        (reg_store_host_req),
    .reg_store_host_write      (reg_store_host_write),
    .reg_store_host_ram        (reg_store_host_ram),
    .reg_store_host_addr       (reg_store_host_addr),
    .reg_store_host_wdata      (reg_store_host_wdata),
    .store_reg_host_done       (store_reg_host_done),
    .store_reg_host_rdata      (store_reg_host_rdata),
    .cfg_tone_count            (cfg_tone_count),
    .ing_store_sym_tone_count  (ing_store_sym_tone_count),
    .ing_store_sym_start       (ing_store_sym_start),
    .store_ing_tone_count      (store_ing_tone_count),
    .store_reg_fill_busy       (store_reg_fill_busy),
    .coef_rd_taken             (coef_rd_taken),
    .tap_rd_taken              (tap_rd_taken),
    .coef_wr_taken             (upd_store_coef_wr_en),
    .tap_wr_taken              (tap_wr_taken),
    .flight_host_valid         (flight_all_valid),
    .flight_host_tone          (flight_all_tone),
    .ing_store_flight_start    (ing_store_flight_start),
    .ing_store_flight_tone     (ing_store_flight_tone),
    .flight_host_commit_pending(flight_all_commit_pending),
    .flight_host_commit_tone   (flight_all_commit_tone),
    .upd_store_pass_active     (upd_store_pass_active),
    .upd_store_commit_below    (upd_store_commit_below),
    .upd_store_read_below      (upd_store_read_below),
    .upd_store_coef_rd_req     (upd_store_coef_rd_req),
    .upd_store_coef_rd_tone    (upd_store_coef_rd_addr[COEF_STRIDE_LOG2+:TONE_W]),
    .host_store_coef_rd_en     (host_store_coef_rd_en),
    .host_store_coef_rd_addr   (host_store_coef_rd_addr),
    .host_store_tap_rd_en      (host_store_tap_rd_en),
    .host_store_tap_rd_addr    (host_store_tap_rd_addr),
    .host_store_coef_wr_en     (host_store_coef_wr_en),
    .host_store_coef_wr_addr   (host_store_coef_wr_addr),
    .host_store_coef_wr_data   (host_store_coef_wr_data),
    .host_store_tap_wr_en      (host_store_tap_wr_en),
    .host_store_tap_wr_addr    (host_store_tap_wr_addr),
    .coef_ram_rd_data          (coef_ram_rd_data),
    .tap_ram_rd_data           (tap_ram_rd_data)
  );

  // ==========================================================================
  // Read arbitration
  // ==========================================================================
  logic                   coef_rd_en_c0;
  logic [COEF_ADDR_W-1:0] coef_rd_addr_c0;
  logic                   tap_rd_en_c0;
  logic [ TAP_ADDR_W-1:0] tap_rd_addr_c0;

  // canceller or ingress, then the pass, then the host
  assign store_upd_coef_rd_gnt = upd_store_coef_rd_req && !canc_store_rd_en;
  assign store_upd_tap_rd_gnt  = upd_store_tap_rd_req && !ing_store_rd_en;

  assign coef_rd_en_c0 = canc_store_rd_en || store_upd_coef_rd_gnt || host_store_coef_rd_en;
  assign coef_rd_addr_c0 = canc_store_rd_en      ? canc_store_rd_addr :
                           upd_store_coef_rd_req ? upd_store_coef_rd_addr :
                                                   host_store_coef_rd_addr;

  assign tap_rd_en_c0 = ing_store_rd_en || store_upd_tap_rd_gnt || host_store_tap_rd_en;
  assign tap_rd_addr_c0 = ing_store_rd_en      ? ing_store_rd_addr :
                          upd_store_tap_rd_req ? upd_store_tap_rd_addr :
                                                 host_store_tap_rd_addr;

  // ==========================================================================
  // Write arbitration
  // ==========================================================================
  logic                   coef_wr_en_c0;
  logic [COEF_ADDR_W-1:0] coef_wr_addr_c0;
  logic [     DATA_W-1:0] coef_wr_data_c0;
  logic                   tap_wr_en_c0;
  logic [ TAP_ADDR_W-1:0] tap_wr_addr_c0;
  logic [     DATA_W-1:0] tap_wr_data_c0;

  assign coef_wr_en_c0 = upd_store_coef_wr_en || host_store_coef_wr_en;
  assign coef_wr_addr_c0 = upd_store_coef_wr_en ? upd_store_coef_wr_addr : host_store_coef_wr_addr;
  assign coef_wr_data_c0 = upd_store_coef_wr_en ? upd_store_coef_wr_data : host_store_coef_wr_data;

  // The error former and a commit never write in one cycle, because errors
  // are stored only while no pass runs. The error write wins if they do.
  assign tap_wr_en_c0 = ef_store_wr_en || upd_store_tap_wr_en || host_store_tap_wr_en;
  assign tap_wr_addr_c0 = ef_store_wr_en      ? ef_store_wr_addr :
                          upd_store_tap_wr_en ? upd_store_tap_wr_addr :
                                                host_store_tap_wr_addr;
  assign tap_wr_data_c0 = ef_store_wr_en      ? ef_store_wr_data :
                          upd_store_tap_wr_en ? upd_store_tap_wr_data :
                                                reg_store_host_wdata;

  // ==========================================================================
  // RAM port registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_ram_rd_en <= 1'b0;
      tap_ram_rd_en  <= 1'b0;
      coef_ram_wr_en <= 1'b0;
      tap_ram_wr_en  <= 1'b0;
    end else begin
      coef_ram_rd_en <= coef_rd_en_c0;
      tap_ram_rd_en  <= tap_rd_en_c0;
      coef_ram_wr_en <= coef_wr_en_c0;
      tap_ram_wr_en  <= tap_wr_en_c0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_ram_rd_addr <= '0;
    end else if (coef_rd_en_c0) begin
      coef_ram_rd_addr <= coef_rd_addr_c0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_ram_rd_addr <= '0;
    end else if (tap_rd_en_c0) begin
      tap_ram_rd_addr <= tap_rd_addr_c0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_ram_wr_addr <= '0;
      tap_ram_wr_addr  <= '0;
    end else begin
      if (coef_wr_en_c0) coef_ram_wr_addr <= coef_wr_addr_c0;
      if (tap_wr_en_c0) tap_ram_wr_addr <= tap_wr_addr_c0;
    end
  end

  // write data carries no reset
  always_ff @(posedge clk) begin
    if (coef_wr_en_c0) coef_ram_wr_data <= coef_wr_data_c0;
    if (tap_wr_en_c0) tap_ram_wr_data <= tap_wr_data_c0;
  end

  // ==========================================================================
  // Updater read return
  // ==========================================================================
  logic [RAM_RD_LAT-1:0] coef_valid_q;
  logic [RAM_RD_LAT-1:0] tap_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_valid_q <= '0;
      tap_valid_q  <= '0;
    end else begin
      coef_valid_q <= {coef_valid_q[RAM_RD_LAT-2:0], store_upd_coef_rd_gnt};
      tap_valid_q  <= {tap_valid_q[RAM_RD_LAT-2:0], store_upd_tap_rd_gnt};
    end
  end

  assign store_upd_coef_rd_valid = coef_valid_q[RAM_RD_LAT-1];
  assign store_upd_tap_rd_valid  = tap_valid_q[RAM_RD_LAT-1];

  // ==========================================================================
  // Epoch and pass view
  // ==========================================================================
  // The ingress derives a tone's tag from these three registers together.
  // The pass is taken to end at the done pulse, whether the updater drops
  // its pass flag in that cycle or the next, so the tag never jumps by two.
  logic [   EPOCH_W-1:0] epoch_q;
  logic                  pass_q;
  logic                  pass_seen_q;
  logic [TONE_CNT_W-1:0] committed_below_q;
  logic [TONE_CNT_W-1:0] burst_below;
  logic [TONE_CNT_W-1:0] committed_below_d;
  logic                  epoch_step_q;
  logic                  pass_rise;

  assign pass_rise = upd_store_pass_active && !pass_seen_q;

  // The committed count takes the burst's tone in its last write cycle, so
  // a first beat let through as the lock drops is tagged with the new epoch
  // even where the updater counts the commit a cycle later.
  assign burst_below = {1'b0, flight_all_commit_tone} + 1'b1;
  assign committed_below_d = (flight_all_commit_last && (burst_below > upd_store_commit_below)) ?
      burst_below : upd_store_commit_below;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q           <= '0;
      pass_q            <= 1'b0;
      pass_seen_q       <= 1'b0;
      committed_below_q <= '0;
      epoch_step_q      <= 1'b0;
    end else begin
      if (upd_store_pass_done) epoch_q <= epoch_q + 1'b1;
      if (pass_rise || upd_store_pass_done) pass_q <= pass_rise;
      pass_seen_q       <= upd_store_pass_active;
      committed_below_q <= committed_below_d;
      epoch_step_q      <= upd_store_pass_done;
    end
  end

  assign store_ing_epoch           = epoch_q;
  assign store_ing_pass_active     = pass_q;
  assign store_ing_committed_below = committed_below_q;
  assign store_reg_epoch           = epoch_step_q;

endmodule
