// ============================================================================
// cwk_vce_host_path.sv : register host window joined to its store client
// ============================================================================

// The host request fields reach only the store's host client, so a miter on
// this pair compares everything the rest of the block can see of them.
module cwk_vce_host_path
  import cwk_vce_pkg::*;
#(
    parameter int HOST_WORDS   = DATA_W / 32,
    parameter int HOST_ADDR_W  = 17,
    parameter int FLIGHT_SLOTS = 3
) (
    input logic clk,
    input logic rst_n,

    // register side
    input  logic                         wr_host_addr,
    input  logic [ HOST_WORDS-1:0]       wr_host_wdata,
    input  logic                         wr_host_cmd,
    input  logic [           31:0]       pwdata,
    input  logic [           31:0]       strobe_mask,
    output logic [           31:0]       host_addr_value,
    output logic [ HOST_WORDS-1:0][31:0] host_wdata,
    output logic [ HOST_WORDS-1:0][31:0] host_rdata,
    output logic                         host_busy,
    output logic                         host_done,
    output logic                         host_addr_outside,
    output logic                         host_finish,
    output logic                         reg_store_host_req,
    output logic                         reg_store_host_ram,
    output logic [HOST_ADDR_W-1:0]       reg_store_host_addr,
    output logic [     DATA_W-1:0]       reg_store_host_wdata,

    // store side
    input  logic [  TONE_CNT_W-1:0]             cfg_tone_count,
    input  logic [  TONE_CNT_W-1:0]             ing_store_sym_tone_count,
    input  logic                                ing_store_sym_start,
    output logic [  TONE_CNT_W-1:0]             store_ing_tone_count,
    output logic                                store_reg_fill_busy,
    input  logic                                coef_rd_taken,
    input  logic                                tap_rd_taken,
    input  logic                                coef_wr_taken,
    input  logic                                tap_wr_taken,
    input  logic [FLIGHT_SLOTS-1:0]             flight_host_valid,
    input  logic [FLIGHT_SLOTS-1:0][TONE_W-1:0] flight_host_tone,
    input  logic                                ing_store_flight_start,
    input  logic [      TONE_W-1:0]             ing_store_flight_tone,
    input  logic                                flight_host_commit_pending,
    input  logic [      TONE_W-1:0]             flight_host_commit_tone,
    input  logic                                upd_store_pass_active,
    input  logic [  TONE_CNT_W-1:0]             upd_store_commit_below,
    input  logic [  TONE_CNT_W-1:0]             upd_store_read_below,
    input  logic                                upd_store_coef_rd_req,
    input  logic [      TONE_W-1:0]             upd_store_coef_rd_tone,
    output logic                                store_reg_host_done,
    output logic [      DATA_W-1:0]             store_reg_host_rdata,
    output logic                                host_store_coef_rd_en,
    output logic [ COEF_ADDR_W-1:0]             host_store_coef_rd_addr,
    output logic                                host_store_tap_rd_en,
    output logic [  TAP_ADDR_W-1:0]             host_store_tap_rd_addr,
    output logic                                host_store_coef_wr_en,
    output logic [ COEF_ADDR_W-1:0]             host_store_coef_wr_addr,
    output logic [      DATA_W-1:0]             host_store_coef_wr_data,
    output logic                                host_store_tap_wr_en,
    output logic [  TAP_ADDR_W-1:0]             host_store_tap_wr_addr,
    input  logic [      DATA_W-1:0]             coef_ram_rd_data,
    input  logic [      DATA_W-1:0]             tap_ram_rd_data
);

  logic reg_store_host_write;

  cwk_vce_regs_host #(
      .HOST_WORDS (HOST_WORDS),
      .HOST_ADDR_W(HOST_ADDR_W)
  ) u_regs_host (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wr_host_addr        (wr_host_addr),
      .wr_host_wdata       (wr_host_wdata),
      .wr_host_cmd         (wr_host_cmd),
      .pwdata              (pwdata),
      .strobe_mask         (strobe_mask),
      .host_addr_value     (host_addr_value),
      .host_wdata          (host_wdata),
      .host_rdata          (host_rdata),
      .host_busy           (host_busy),
      .host_done           (host_done),
      .host_addr_outside   (host_addr_outside),
      .host_finish         (host_finish),
      .reg_store_host_req  (reg_store_host_req),
      .reg_store_host_write(reg_store_host_write),
      .reg_store_host_ram  (reg_store_host_ram),
      .reg_store_host_addr (reg_store_host_addr),
      .reg_store_host_wdata(reg_store_host_wdata),
      .store_reg_host_done (store_reg_host_done),
      .store_reg_host_rdata(store_reg_host_rdata)
  );

  cwk_vce_store_host #(
      .FLIGHT_SLOTS(FLIGHT_SLOTS)
  ) u_store_host (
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
      .coef_wr_taken             (coef_wr_taken),
      .tap_wr_taken              (tap_wr_taken),
      .flight_host_valid         (flight_host_valid),
      .flight_host_tone          (flight_host_tone),
      .ing_store_flight_start    (ing_store_flight_start),
      .ing_store_flight_tone     (ing_store_flight_tone),
      .flight_host_commit_pending(flight_host_commit_pending),
      .flight_host_commit_tone   (flight_host_commit_tone),
      .upd_store_pass_active     (upd_store_pass_active),
      .upd_store_commit_below    (upd_store_commit_below),
      .upd_store_read_below      (upd_store_read_below),
      .upd_store_coef_rd_req     (upd_store_coef_rd_req),
      .upd_store_coef_rd_tone    (upd_store_coef_rd_tone),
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

endmodule
