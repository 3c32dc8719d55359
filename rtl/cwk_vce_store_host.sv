// ============================================================================
// cwk_vce_store_host.sv : host RAM access, tone count and zero fill
// ============================================================================

module cwk_vce_store_host
  import cwk_vce_pkg::*;
#(
  parameter int FLIGHT_SLOTS = 3
) (
  input logic clk,
  input logic rst_n,

  // host request from the register unit
  input  logic              reg_store_host_req,
  input  logic              reg_store_host_write,
  input  logic              reg_store_host_ram,
  // The register unit refuses addresses beyond the RAM, so the upper
  // address bits are unused in smaller builds.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [      16:0] reg_store_host_addr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [DATA_W-1:0] reg_store_host_wdata,
  output logic              store_reg_host_done,
  output logic [DATA_W-1:0] store_reg_host_rdata,

  // tone count
  input  logic [TONE_CNT_W-1:0] cfg_tone_count,
  input  logic [TONE_CNT_W-1:0] ing_store_sym_tone_count,
  input  logic                  ing_store_sym_start,
  output logic [TONE_CNT_W-1:0] store_ing_tone_count,
  output logic                  store_reg_fill_busy,

  // slots taken by clients of higher priority
  input logic coef_rd_taken,
  input logic tap_rd_taken,
  input logic coef_wr_taken,
  input logic tap_wr_taken,

  // tone locks
  input logic [FLIGHT_SLOTS-1:0]             flight_host_valid,
  input logic [FLIGHT_SLOTS-1:0][TONE_W-1:0] flight_host_tone,
  input logic                                ing_store_flight_start,
  input logic [      TONE_W-1:0]             ing_store_flight_tone,
  input logic                                flight_host_commit_pending,
  input logic [      TONE_W-1:0]             flight_host_commit_tone,
  input logic                                upd_store_pass_active,
  input logic [  TONE_CNT_W-1:0]             upd_store_commit_below,
  input logic [  TONE_CNT_W-1:0]             upd_store_read_below,
  input logic                                upd_store_coef_rd_req,
  input logic [      TONE_W-1:0]             upd_store_coef_rd_tone,

  // RAM requests
  output logic                   host_store_coef_rd_en,
  output logic [COEF_ADDR_W-1:0] host_store_coef_rd_addr,
  output logic                   host_store_tap_rd_en,
  output logic [ TAP_ADDR_W-1:0] host_store_tap_rd_addr,
  output logic                   host_store_coef_wr_en,
  output logic [COEF_ADDR_W-1:0] host_store_coef_wr_addr,
  output logic [     DATA_W-1:0] host_store_coef_wr_data,
  output logic                   host_store_tap_wr_en,
  output logic [ TAP_ADDR_W-1:0] host_store_tap_wr_addr,
  input  logic [     DATA_W-1:0] coef_ram_rd_data,
  input  logic [     DATA_W-1:0] tap_ram_rd_data
);

  localparam int READ_AGE_W = $clog2(RAM_RD_LAT + 1);

  // ==========================================================================
  // Coefficient tone lock
  // ==========================================================================
  // A coefficient write waits while its tone is in flight, starts flight in
  // this cycle, has a commit pending, or sits in the pass window. The window
  // check also covers the updater's read request of this cycle and of the
  // cycle before, because the read-below count steps after the read. A fill
  // write also waits for every tone the running pass has not committed, so
  // the zeros land after the pass's commit and stay.
  logic              upd_read_recent_q;
  logic [TONE_W-1:0] upd_read_recent_tone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_read_recent_q      <= 1'b0;
      upd_read_recent_tone_q <= '0;
    end else begin
      upd_read_recent_q      <= upd_store_coef_rd_req;
      upd_read_recent_tone_q <= upd_store_coef_rd_tone;
    end
  end

  localparam int QUERY_HOST = 0;
  localparam int QUERY_FILL = 1;

  logic [1:0][TONE_W-1:0] query_tone;
  logic [1:0]             query_busy;
  logic [1:0]             query_locked;

  // Tone in flight or with a commit pending
  always_comb begin
    for (int query = 0; query < 2; query++) begin
      query_busy[query] = ing_store_flight_start && (ing_store_flight_tone == query_tone[query]);
      for (int slot = 0; slot < FLIGHT_SLOTS; slot++) begin
        query_busy[query] |= flight_host_valid[slot]
                          && (flight_host_tone[slot] == query_tone[query]);
      end
      query_busy[query] |= flight_host_commit_pending
                        && (flight_host_commit_tone == query_tone[query]);
    end
  end

  always_comb begin
    for (int query = 0; query < 2; query++) begin
      query_locked[query] = query_busy[query];
      query_locked[query] |= upd_store_pass_active
                          && ({1'b0, query_tone[query]} >= upd_store_commit_below)
                          && (({1'b0, query_tone[query]} < upd_store_read_below)
                              || (query == QUERY_FILL));
      query_locked[query] |= upd_store_coef_rd_req && (upd_store_coef_rd_tone == query_tone[query]);
      query_locked[query] |= upd_read_recent_q && (upd_read_recent_tone_q == query_tone[query]);
    end
  end

  // ==========================================================================
  // Tone count and zero fill
  // ==========================================================================
  // A request above the count in use, which the last symbol boundary applied,
  // zero-fills the tones from that count up. Any other request is offered in
  // its own cycle. While a raise is pending the offered count is held at or
  // below the count in use, and the fill starts only once the ingress took
  // such a count, so no symbol that can still start a tone reaches a tone
  // the fill writes.
  logic [  TONE_CNT_W-1:0] offered_q;
  logic [  TONE_CNT_W-1:0] requested_count;
  logic [  TONE_CNT_W-1:0] held_count;
  logic [  TONE_CNT_W-1:0] lowered_count;
  logic [  TONE_CNT_W-1:0] offered_count;
  logic [      TONE_W-1:0] first_tone;
  logic                    cfg_above_max;
  logic                    above_in_use;
  logic                    above_offered;
  logic                    equal_offered;
  logic                    raise_pending;
  logic                    boundary_raise;
  logic                    fill_q;
  logic [      TONE_W-1:0] fill_tone_q;
  logic [      TONE_W-1:0] fill_last_tone_q;
  logic [LANE_CYCLE_W-1:0] fill_word_q;
  logic                    fill_rise;
  logic                    fill_go;
  logic                    fill_word_last;
  logic                    fill_done;

  // counts above the RAM are clamped so a fill always ends
  assign cfg_above_max   = cfg_tone_count > TONE_CNT_W'(MAX_TONES);
  assign requested_count = cfg_above_max ? TONE_CNT_W'(MAX_TONES) : cfg_tone_count;

  // Request against the registered counts
  // The compares take the raw request beside its clamp, so the clamp does not
  // stand in series with them on the path to the offered count. Both counts
  // are at most MAX_TONES.
  assign above_in_use  = (cfg_tone_count > ing_store_sym_tone_count)
                         && !(cfg_above_max && ing_store_sym_tone_count == TONE_CNT_W'(MAX_TONES));
  assign above_offered = (cfg_tone_count > offered_q)
                         && !(cfg_above_max && offered_q == TONE_CNT_W'(MAX_TONES));
  assign equal_offered = cfg_above_max ? (offered_q == TONE_CNT_W'(MAX_TONES))
                                       : (cfg_tone_count == offered_q);

  assign raise_pending = above_in_use && !equal_offered;
  assign held_count = (offered_q > ing_store_sym_tone_count) ? ing_store_sym_tone_count
                                                             : offered_q;

  // Boundary lowering under a request
  // A boundary in this cycle applies offered_q. When that is below a request
  // not yet judged a raise, the request becomes one and the offered count
  // stays at offered_q. Only the boundary strobe arrives late, as a mux
  // select, because both compares use registered counts. A pending raise
  // takes the outer select, so the two selects form side by side.
  assign boundary_raise = ing_store_sym_start && above_offered && !raise_pending;
  assign lowered_count  = (ing_store_sym_start && above_offered) ? offered_q : requested_count;
  assign offered_count  = raise_pending ? held_count : lowered_count;

  // first tone is the count in use after a boundary in this cycle
  assign first_tone = ing_store_sym_start ? offered_q[TONE_W-1:0]
                                          : ing_store_sym_tone_count[TONE_W-1:0];

  // offered_q lags the offered count by a cycle, so a fill starts only when
  // the count a boundary may apply in this cycle is no higher than its first
  // tone
  assign fill_rise = !fill_q && ((raise_pending && (offered_q <= ing_store_sym_tone_count))
                                 || boundary_raise);

  assign fill_go = fill_q && !coef_wr_taken && !query_locked[QUERY_FILL];
  assign fill_word_last = (fill_word_q == LANE_CYCLE_W'(COEF_WORDS - 1));
  assign fill_done = fill_go && fill_word_last && (fill_tone_q == fill_last_tone_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= TONE_CNT_W'(MAX_TONES);
    end else begin
      offered_q <= fill_done ? requested_count : offered_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
    end else if (fill_rise || fill_done) begin
      fill_q <= fill_rise;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_tone_q      <= '0;
      fill_last_tone_q <= '0;
    end else if (fill_rise) begin
      fill_tone_q      <= first_tone;
      fill_last_tone_q <= TONE_W'(requested_count - 1'b1);
    end else if (fill_go && fill_word_last) begin
      fill_tone_q <= fill_tone_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_word_q <= '0;
    end else if (fill_rise || fill_go) begin
      fill_word_q <= (fill_rise || fill_word_last) ? '0 : fill_word_q + 1'b1;
    end
  end

  assign store_ing_tone_count = offered_count;
  assign store_reg_fill_busy  = raise_pending;

  // ==========================================================================
  // Host access
  // ==========================================================================
  typedef enum logic [1:0] {
    HOST_IDLE = 2'd0,
    HOST_WAIT = 2'd1,
    HOST_READ = 2'd2
  } host_state_e;

  host_state_e                  state_q;
  logic        [READ_AGE_W-1:0] read_age_q;
  logic                         read_ram_q;
  logic                         done_q;
  logic        [    DATA_W-1:0] rdata_q;
  logic        [    TONE_W-1:0] host_tone;
  logic                         host_waiting;
  logic                         read_go;
  logic                         coef_write_go;
  logic                         tap_write_go;
  logic                         write_go;
  logic                         read_return;

  assign host_tone = reg_store_host_ram ? reg_store_host_addr[GROUP_W+:TONE_W]
                                        : reg_store_host_addr[COEF_STRIDE_LOG2+:TONE_W];
  assign query_tone[QUERY_HOST] = host_tone;
  assign query_tone[QUERY_FILL] = fill_tone_q;

  // Host tap lock
  // A tap word is read by every beat of its tone while the tone is in flight,
  // and with FEQ tracking the pass rewrites it at the tone's commit, so a host
  // write to region 0 waits for both.
  // The pass reads a tone's taps at most two tones ahead of its first
  // coefficient read, so the window reaches three tones past read_below.
  localparam int TAP_READ_AHEAD = 3;

  logic host_tap_taps;
  logic tap_locked;

  assign host_tap_taps = !reg_store_host_addr[TAP_ADDR_W-1];

  assign tap_locked = query_busy[QUERY_HOST]
                   || (FEQ_TRACK_EN && upd_store_pass_active
                       && ({1'b0, host_tone} >= upd_store_commit_below)
                       && ({1'b0, host_tone} < upd_store_read_below
                                              + TONE_CNT_W'(TAP_READ_AHEAD)));

  assign host_waiting = (state_q == HOST_WAIT);

  assign read_go       = host_waiting && !reg_store_host_write
                      && (reg_store_host_ram ? !tap_rd_taken : !coef_rd_taken);
  assign coef_write_go = host_waiting && reg_store_host_write && !reg_store_host_ram
                      && !coef_wr_taken && !fill_go && !query_locked[QUERY_HOST];
  assign tap_write_go = host_waiting && reg_store_host_write && reg_store_host_ram && !tap_wr_taken
                     && !(host_tap_taps && tap_locked);
  assign write_go = coef_write_go || tap_write_go;
  assign read_return = (state_q == HOST_READ) && (read_age_q == READ_AGE_W'(RAM_RD_LAT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HOST_IDLE;
    end else begin
      unique case (state_q)
        HOST_IDLE: if (reg_store_host_req) state_q <= HOST_WAIT;
        HOST_WAIT: begin
          if (read_go) begin
            state_q <= HOST_READ;
          end else if (write_go) begin
            state_q <= HOST_IDLE;
          end
        end
        HOST_READ: if (read_return) state_q <= HOST_IDLE;
        default:   state_q <= HOST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_age_q <= '0;
      read_ram_q <= 1'b0;
    end else if (read_go || (state_q == HOST_READ)) begin
      read_age_q <= read_go ? READ_AGE_W'(1) : read_age_q + 1'b1;
      read_ram_q <= read_go ? reg_store_host_ram : read_ram_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= read_return || write_go;
    end
  end

  // HOST_RDATA reads as zero after reset, so the data register is reset too
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (read_return) begin
      rdata_q <= read_ram_q ? tap_ram_rd_data : coef_ram_rd_data;
    end
  end

  assign store_reg_host_done = done_q;
  assign store_reg_host_rdata = rdata_q;

  // ==========================================================================
  // RAM requests
  // ==========================================================================
  assign host_store_coef_rd_en = read_go && !reg_store_host_ram;
  assign host_store_coef_rd_addr = reg_store_host_addr[COEF_ADDR_W-1:0];
  assign host_store_tap_rd_en = read_go && reg_store_host_ram;
  assign host_store_tap_rd_addr = reg_store_host_addr[TAP_ADDR_W-1:0];

  // zero fill goes ahead of a host write
  assign host_store_coef_wr_en = fill_go || coef_write_go;
  assign host_store_coef_wr_addr = fill_go ? {fill_tone_q, COEF_STRIDE_LOG2'(fill_word_q)} :
                                             reg_store_host_addr[COEF_ADDR_W-1:0];
  assign host_store_coef_wr_data = fill_go ? '0 : reg_store_host_wdata;
  assign host_store_tap_wr_en = tap_write_go;
  assign host_store_tap_wr_addr = reg_store_host_addr[TAP_ADDR_W-1:0];

endmodule
