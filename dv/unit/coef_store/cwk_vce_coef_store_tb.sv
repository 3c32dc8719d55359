// ============================================================================
// cwk_vce_coef_store_tb.sv : coefficient store unit testbench
// ============================================================================

module cwk_vce_coef_store_tb;
  import cwk_vce_pkg::*;

  // ==========================================================================
  // Sizes and data tags
  // ==========================================================================
  localparam int W = COEF_WORDS;
  localparam int G = NUM_BEATS;
  localparam int PB = PAIRS_PER_BEAT;
  localparam int S = COEF_STRIDE;
  localparam int TAP_REGION = MAX_TONES * 4;
  localparam int READ_AHEAD = CANC_LEAD - RAM_RD_LAT;

  localparam logic [7:0] KIND_COMMIT = 8'hC3;
  localparam logic [7:0] KIND_HOST = 8'hA5;
  localparam logic [7:0] KIND_ERROR = 8'hE7;
  localparam logic [7:0] KIND_TAP = 8'h7A;
  localparam logic [7:0] KIND_UNUSED = 8'h5D;

  localparam int OWNER_CANC = 0;
  localparam int OWNER_ING = 1;
  localparam int OWNER_UPD = 2;
  localparam int OWNER_HOST = 3;
  // a host read completes four cycles after its slot
  localparam int HOST_READ_DONE = RAM_RD_LAT + 1;

  // ==========================================================================
  // Run settings
  // ==========================================================================
  int unsigned                   seed;
  longint                        run_cycles;
  int                            reset_count_goal;
  int unsigned                   count_change_odds;
  int                            min_passes;

  // ==========================================================================
  // DUT signals
  // ==========================================================================
  logic                          clk;
  logic                          rst_n;
  logic        [ TONE_CNT_W-1:0] cfg_tone_count;
  logic        [ TONE_CNT_W-1:0] ing_store_sym_tone_count;
  logic                          ing_store_sym_start;
  logic                          coef_ram_rd_en;
  logic        [COEF_ADDR_W-1:0] coef_ram_rd_addr;
  logic        [     DATA_W-1:0] coef_ram_rd_data;
  logic                          coef_ram_wr_en;
  logic        [COEF_ADDR_W-1:0] coef_ram_wr_addr;
  logic        [     DATA_W-1:0] coef_ram_wr_data;
  logic                          tap_ram_rd_en;
  logic        [ TAP_ADDR_W-1:0] tap_ram_rd_addr;
  logic        [     DATA_W-1:0] tap_ram_rd_data;
  logic                          tap_ram_wr_en;
  logic        [ TAP_ADDR_W-1:0] tap_ram_wr_addr;
  logic        [     DATA_W-1:0] tap_ram_wr_data;
  logic                          canc_store_rd_en;
  logic        [COEF_ADDR_W-1:0] canc_store_rd_addr;
  logic                          ing_store_rd_en;
  logic        [ TAP_ADDR_W-1:0] ing_store_rd_addr;
  logic                          ing_store_flight_start;
  logic        [     TONE_W-1:0] ing_store_flight_tone;
  logic                          canc_store_flight_end;
  logic        [     TONE_W-1:0] canc_store_flight_tone;
  logic                          store_ing_commit_pending;
  logic        [     TONE_W-1:0] store_ing_commit_tone;
  logic        [    EPOCH_W-1:0] store_ing_epoch;
  logic                          store_ing_pass_active;
  logic        [ TONE_CNT_W-1:0] store_ing_committed_below;
  logic        [ TONE_CNT_W-1:0] store_ing_tone_count;
  logic                          upd_store_coef_rd_req;
  logic        [COEF_ADDR_W-1:0] upd_store_coef_rd_addr;
  logic                          store_upd_coef_rd_gnt;
  logic                          store_upd_coef_rd_valid;
  logic                          upd_store_tap_rd_req;
  logic        [ TAP_ADDR_W-1:0] upd_store_tap_rd_addr;
  logic                          store_upd_tap_rd_gnt;
  logic                          store_upd_tap_rd_valid;
  logic                          upd_store_commit_req;
  logic        [     TONE_W-1:0] upd_store_commit_tone;
  logic                          store_upd_commit_gnt;
  logic                          upd_store_coef_wr_en;
  logic        [COEF_ADDR_W-1:0] upd_store_coef_wr_addr;
  logic        [     DATA_W-1:0] upd_store_coef_wr_data;
  logic                          upd_store_tap_wr_en;
  logic        [ TAP_ADDR_W-1:0] upd_store_tap_wr_addr;
  logic        [     DATA_W-1:0] upd_store_tap_wr_data;
  logic                          upd_store_pass_active;
  logic        [ TONE_CNT_W-1:0] upd_store_read_below;
  logic        [ TONE_CNT_W-1:0] upd_store_commit_below;
  logic                          upd_store_pass_done;
  logic                          ef_store_wr_en;
  logic        [ TAP_ADDR_W-1:0] ef_store_wr_addr;
  logic        [     DATA_W-1:0] ef_store_wr_data;
  logic                          reg_store_host_req;
  logic                          reg_store_host_write;
  logic                          reg_store_host_ram;
  logic        [           16:0] reg_store_host_addr;
  logic        [     DATA_W-1:0] reg_store_host_wdata;
  logic                          store_reg_host_done;
  logic        [     DATA_W-1:0] store_reg_host_rdata;
  logic                          store_reg_epoch;
  logic                          store_reg_fill_busy;

  // ==========================================================================
  // DUT and RAM models
  // ==========================================================================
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
    .ing_store_commit_hold    (1'b0),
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

  cwk_tb_ram #(
    .ADDR_W(COEF_ADDR_W),
    .DATA_W(DATA_W)
  ) u_coef_ram (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (coef_ram_rd_en),
    .rd_addr(coef_ram_rd_addr),
    .rd_data(coef_ram_rd_data),
    .wr_en  (coef_ram_wr_en),
    .wr_addr(coef_ram_wr_addr),
    .wr_data(coef_ram_wr_data)
  );

  cwk_tb_ram #(
    .ADDR_W(TAP_ADDR_W),
    .DATA_W(DATA_W)
  ) u_tap_ram (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (tap_ram_rd_en),
    .rd_addr(tap_ram_rd_addr),
    .rd_data(tap_ram_rd_data),
    .wr_en  (tap_ram_wr_en),
    .wr_addr(tap_ram_wr_addr),
    .wr_data(tap_ram_wr_data)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================
  longint cycle;
  int     errors;
  int     life;

  function automatic logic [DATA_W-1:0] make_word(input logic [7:0] kind, input int tone,
                                                  input int word, input int epoch, input int serial,
                                                  input logic [63:0] payload);
    return {kind, 16'(tone), 8'(word), 8'(epoch), 8'(life), 16'(serial), payload};
  endfunction

  function automatic logic [63:0] random_payload();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  function automatic int coef_addr(input int tone, input int word);
    return tone * S + word;
  endfunction

  function automatic int tone_of(input int addr);
    return addr / S;
  endfunction

  function automatic int word_of(input int addr);
    return addr % S;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20 || $test$plusargs("all_errors")) $display("ERROR [%0d] %s", cycle, message);
  endtask

  // ==========================================================================
  // Statistics
  // ==========================================================================
  int                  stat_tones;
  int                  stat_passes;
  int                  stat_commits;
  int                  stat_races;
  int                  stat_commit_waits;
  int                  stat_host_reads;
  int                  stat_host_writes;
  int                  stat_host_waits;
  int                  stat_host_behind_pass;
  int                  stat_fills;
  int                  stat_lowers;
  int                  stat_raises_in_use;
  int                  stat_fills_held;
  int                  stat_boundary_raises;
  int                  stat_cuts;
  int                  stat_resets;
  int                  stat_flight_full;
  int                  stat_upd_reads;
  int                  stat_error_writes;

  // ==========================================================================
  // Model state
  // ==========================================================================
  // flights, by id
  int                  flight_tone       [int];
  longint              flight_start      [int];
  longint              flight_finish     [int];
  int                  flight_tag        [int];
  int                  flight_life       [int];
  int                  flight_expect     [int];
  bit                  flight_zero       [int];
  bit                  flight_commit     [int];
  bit                  zero_written      [int];
  int                  flight_ids        [$];
  int                  flight_next_id;

  // canceller jobs: one entry per beat
  int                  job_tone          [$];
  int                  job_beat          [$];
  longint              job_ready         [$];
  int                  job_flight        [$];
  int                  canc_word;
  bit                  canc_free_next;

  // ingress
  int                  sym_tones;
  int                  sym_count_applied;
  bit                  sym_count_due;
  int                  ing_tone;
  int                  ing_beat;
  int                  ing_flight;
  longint              ing_next_cycle;
  int                  ing_mode;

  // read checks on both ports
  int                  rq_owner          [$];
  int                  rq_addr           [$];
  longint              rq_issue          [$];
  int                  rq_flight         [$];
  logic   [DATA_W-1:0] rq_expect         [$];
  int                  tq_owner          [$];
  int                  tq_addr           [$];
  longint              tq_issue          [$];
  logic   [DATA_W-1:0] tq_expect         [$];

  // updater
  bit                  pass_on;
  bit                  pass_closing;
  int                  pass_tones;
  int                  rd_tone;
  int                  rd_word;
  int                  rd_tap;
  int                  held_tones        [$];
  int                  recv_coef         [int];
  int                  recv_tap          [int];
  logic   [DATA_W-1:0] read_val          [int];
  logic   [DATA_W-1:0] commit_val        [int];
  bit                  creq;
  int                  creq_tone;
  longint              creq_cycle;
  int                  race_budget;
  bit                  burst;
  int                  burst_tone;
  int                  burst_word;
  longint              gnt_cycle;
  int                  below_mode;
  int                  done_mode;
  int                  done_step;
  longint              read_below_due;
  longint              late_below_due;
  int                  late_below_next;
  int                  read_below_next;
  int                  tb_epoch;
  int                  tone_epoch        [int];
  bit                  tone_done         [int];
  int                  commit_check_tone [$];
  longint              commit_check_due  [$];

  // host
  bit                  host_open;
  longint              host_req_cycle;
  int                  host_addr;
  bit                  host_write;
  bit                  host_ram;
  logic   [DATA_W-1:0] host_wdata;
  logic   [DATA_W-1:0] host_seen         [$];
  bit                  host_check_write;
  bit                  check_ram;
  int                  check_addr;
  logic   [DATA_W-1:0] check_data;
  int                  host_serial;
  bit                  host_slotted;
  longint              host_slot_cycle;

  // read expected at each RAM port in the next cycle
  bit                  coef_port_due;
  int                  coef_port_addr;
  bit                  tap_port_due;
  int                  tap_port_addr;

  // error former
  int                  ef_left;

  // tone count
  logic   [TONE_CNT_W-1:0] offered_before;
  int                  count_burst;
  bit                  first_raise_due;
  bit                  fill_base_due;
  bit                  fill_busy_prev;
  bit                  fill_check;
  int                  fill_check_from;
  int                  fill_check_to;
  bit                  fill_host_touched [int];

  // reset
  int                  reset_hold;
  longint              next_reset;
  bit                  first_after_reset;

  // ==========================================================================
  // Initial RAM contents
  // ==========================================================================
  task automatic init_rams();
    for (int tone = 0; tone < MAX_TONES; tone++) begin
      for (int word = 0; word < S; word++) begin
        u_coef_ram.mem[coef_addr(tone, word)] =
            make_word((word < W) ? KIND_COMMIT : KIND_UNUSED, tone, word, 0, 0, random_payload());
      end
    end
    for (int addr = 0; addr < 2 * TAP_REGION; addr++) begin
      u_tap_ram.mem[addr] = make_word(KIND_TAP, addr, 0, 0, 0, random_payload());
    end
  endtask

  // ==========================================================================
  // Model reset
  // ==========================================================================
  task automatic reset_models();
    flight_tone.delete();
    flight_start.delete();
    flight_finish.delete();
    flight_tag.delete();
    flight_life.delete();
    flight_expect.delete();
    flight_zero.delete();
    flight_commit.delete();
    zero_written.delete();
    flight_ids.delete();
    job_tone.delete();
    job_beat.delete();
    job_ready.delete();
    job_flight.delete();
    canc_word      = 0;
    canc_free_next = 1'b0;
    sym_tones      = 0;
    sym_count_due  = 1'b0;
    ing_store_sym_tone_count = TONE_CNT_W'(MAX_TONES);
    ing_tone       = 0;
    ing_beat       = 0;
    ing_next_cycle = 0;
    rq_owner.delete();
    rq_addr.delete();
    rq_issue.delete();
    rq_flight.delete();
    rq_expect.delete();
    tq_owner.delete();
    tq_addr.delete();
    tq_issue.delete();
    tq_expect.delete();
    pass_on      = 1'b0;
    pass_closing = 1'b0;
    held_tones.delete();
    recv_coef.delete();
    recv_tap.delete();
    read_val.delete();
    commit_val.delete();
    creq           = 1'b0;
    burst          = 1'b0;
    done_step      = 0;
    read_below_due = -1;
    late_below_due = -1;
    tb_epoch       = 0;
    tone_epoch.delete();
    tone_done.delete();
    commit_check_tone.delete();
    commit_check_due.delete();
    host_open        = 1'b0;
    host_check_write = 1'b0;
    host_slotted     = 1'b0;
    host_seen.delete();
    ef_left    = 0;
    fill_check = 1'b0;
    fill_base_due = 1'b0;
    count_burst = 0;
    first_raise_due = 1'b0;
    fill_host_touched.delete();
    cfg_tone_count         = TONE_CNT_W'(MAX_TONES);
    upd_store_pass_active  = 1'b0;
    upd_store_read_below   = '0;
    upd_store_commit_below = '0;
    idle_inputs();
  endtask

  task automatic idle_inputs();
    canc_store_rd_en       = 1'b0;
    ing_store_rd_en        = 1'b0;
    ing_store_flight_start = 1'b0;
    ing_store_sym_start    = 1'b0;
    canc_store_flight_end  = 1'b0;
    upd_store_coef_rd_req  = 1'b0;
    upd_store_tap_rd_req   = 1'b0;
    upd_store_commit_req   = 1'b0;
    upd_store_coef_wr_en   = 1'b0;
    upd_store_tap_wr_en    = 1'b0;
    upd_store_pass_done    = 1'b0;
    ef_store_wr_en         = 1'b0;
    reg_store_host_req     = 1'b0;
  endtask

  // ==========================================================================
  // Flight queries
  // ==========================================================================
  // open flights at the drive point, counting ends issued in this cycle as gone
  function automatic int flights_open();
    int open;
    open = 0;
    foreach (flight_ids[i]) begin
      if (flight_finish[flight_ids[i]] < 0) open++;
    end
    return open;
  endfunction

  // tone in flight in cycle k: started at or before k and not ended before k
  function automatic bit tone_in_flight(input int tone, input longint k);
    foreach (flight_ids[i]) begin
      int id;
      id = flight_ids[i];
      if (flight_tone[id] == tone && flight_start[id] <= k
          && (flight_finish[id] < 0 || flight_finish[id] >= k)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // write landing at the end of cycle k on an open tone
  function automatic bit write_hits_flight(input int tone, input longint k);
    foreach (flight_ids[i]) begin
      int id;
      id = flight_ids[i];
      if (flight_tone[id] == tone && flight_start[id] < k
          && (flight_finish[id] < 0 || flight_finish[id] + 1 >= k)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Canceller model
  // ==========================================================================
  task automatic drive_canceller();
    if (canc_free_next) begin
      canc_free_next = 1'b0;
      return;
    end
    if (job_tone.size() == 0 || job_ready[0] > cycle) return;

    canc_store_rd_en   = 1'b1;
    canc_store_rd_addr = COEF_ADDR_W'(coef_addr(job_tone[0], job_beat[0] * PB + canc_word));
    rq_owner.push_back(OWNER_CANC);
    rq_addr.push_back(coef_addr(job_tone[0], job_beat[0] * PB + canc_word));
    rq_issue.push_back(cycle);
    rq_flight.push_back(job_flight[0]);
    rq_expect.push_back('x);
    canc_word++;
    if (canc_word == PB) begin
      canc_word = 0;
      if (job_beat[0] == G - 1) begin
        canc_store_flight_end = 1'b1;
        canc_store_flight_tone = TONE_W'(job_tone[0]);
        flight_finish[job_flight[0]] = cycle;
        canc_free_next = 1'b1;
        stat_tones++;
      end
      void'(job_tone.pop_front());
      void'(job_beat.pop_front());
      void'(job_ready.pop_front());
      void'(job_flight.pop_front());
    end
  endtask

  // ==========================================================================
  // Ingress model
  // ==========================================================================
  task automatic ingress_beat();
    ing_store_rd_en   = 1'b1;
    ing_store_rd_addr = TAP_ADDR_W'(ing_tone * 4 + ing_beat);
    tq_owner.push_back(OWNER_ING);
    tq_addr.push_back(ing_tone * 4 + ing_beat);
    tq_issue.push_back(cycle);
    tq_expect.push_back('x);
    job_tone.push_back(ing_tone);
    job_beat.push_back(ing_beat);
    job_ready.push_back(cycle + longint'(READ_AHEAD));
    job_flight.push_back(ing_flight);

    case (ing_mode)
      0:       ing_next_cycle = cycle + 1;
      1:       ing_next_cycle = cycle + longint'($urandom_range(20, 14));
      default: ing_next_cycle = cycle + longint'($urandom_range(60, 1));
    endcase

    ing_beat++;
    if (ing_beat == G) begin
      ing_beat = 0;
      ing_tone++;
      // a symbol cut short by the next one's first beat
      if (ing_tone < sym_tones && chance(1)) begin
        sym_tones = ing_tone;
        stat_cuts++;
      end
      if (ing_tone == sym_tones) begin
        ing_tone  = 0;
        sym_tones = 0;
        if (chance(50)) ing_next_cycle += longint'($urandom_range(200, 0));
      end
    end
  endtask

  task automatic drive_ingress();
    if (cycle < ing_next_cycle) return;

    if (ing_beat != 0) begin
      ingress_beat();
      return;
    end

    if (flights_open() >= 3) return;
    if (job_tone.size() > 3 * G) return;
    if (store_ing_commit_pending && int'(store_ing_commit_tone) == ing_tone) return;

    // symbol boundary, applying the count offered in the cycle before
    if (sym_tones == 0) begin
      sym_tones         = int'(offered_before);
      sym_count_applied = sym_tones;
      sym_count_due     = 1'b1;
      ing_store_sym_start = 1'b1;
      ing_mode          = $urandom_range(2, 0);
    end

    ing_flight = flight_next_id++;
    flight_ids.push_back(ing_flight);
    flight_tone[ing_flight] = ing_tone;
    flight_start[ing_flight] = cycle;
    flight_finish[ing_flight] = -1;
    flight_life[ing_flight] = life;
    flight_zero[ing_flight] = 1'b0;
    flight_commit[ing_flight] = 1'b0;
    flight_tag[ing_flight]    = (int'(store_ing_epoch)
                              + ((store_ing_pass_active && ing_tone < int'(store_ing_committed_below)) ? 1 : 0))
                              % 256;
    flight_expect[ing_flight] = (tone_epoch.exists(ing_tone) ? tone_epoch[ing_tone] : 0) % 256;
    if (flight_tag[ing_flight] != (tb_epoch + (tone_done.exists(ing_tone) ? 1 : 0)) % 256) begin
      fail($sformatf(
           "tone %0d tagged %0d, expected %0d",
           ing_tone,
           flight_tag[ing_flight],
           (tb_epoch + (tone_done.exists(
               ing_tone
           ) ? 1 : 0)) % 256
           ));
    end
    if (flights_open() == 3) stat_flight_full++;

    ing_store_flight_start = 1'b1;
    ing_store_flight_tone  = TONE_W'(ing_tone);
    ingress_beat();
  endtask

  // ==========================================================================
  // Updater model
  // ==========================================================================
  function automatic logic [DATA_W-1:0] commit_word(input int tone, input int word);
    logic [DATA_W-1:0] old;
    old = read_val[coef_addr(tone, word)];
    return make_word(KIND_COMMIT, tone, word, (tb_epoch + 1) % 256, 0, old[63:0] + 64'd1);
  endfunction

  task automatic start_pass();
    pass_on      = 1'b1;
    pass_closing = 1'b0;
    pass_tones   = int'(store_ing_tone_count);
    if ($test$plusargs("trace")) $display("[%0d] pass over %0d tones", cycle, pass_tones);
    rd_tone                = 0;
    rd_word                = 0;
    rd_tap                 = 0;
    below_mode             = $urandom_range(2, 0);
    done_mode              = $urandom_range(2, 0);
    upd_store_pass_active  = 1'b1;
    upd_store_read_below   = '0;
    upd_store_commit_below = '0;
    tone_done.delete();
  endtask

  task automatic drive_updater();
    int head;

    // the updater's own count may step a cycle after the last write
    if (late_below_due == cycle) upd_store_commit_below = TONE_CNT_W'(late_below_next);

    // pass end, three orderings of the done pulse and the pass flag
    if (done_step != 0) begin
      case (done_mode)
        0: begin
          upd_store_pass_done   = (done_step == 1);
          upd_store_pass_active = (done_step == 1);
        end
        1: begin
          upd_store_pass_done   = (done_step == 1);
          upd_store_pass_active = 1'b0;
        end
        default: begin
          upd_store_pass_done   = (done_step == 1);
          upd_store_pass_active = (done_step <= 2);
        end
      endcase
      done_step = (done_step == 3) ? 0 : done_step + 1;
      if (done_step == 0) pass_on = 1'b0;
      return;
    end

    if (!pass_on) begin
      if (ef_left == 0 && cycle > 200 && chance(1)) start_pass();
      if (first_after_reset) start_pass();
      if (!pass_on) return;
    end

    if (read_below_due == cycle) upd_store_read_below = TONE_CNT_W'(read_below_next);

    // reads, two tones held at most
    if (rd_tone < pass_tones && (rd_word > 0 || rd_tap > 0 || held_tones.size() < 2)) begin
      if (rd_word < W && (chance(70) || first_after_reset)) begin
        upd_store_coef_rd_req  = 1'b1;
        upd_store_coef_rd_addr = COEF_ADDR_W'(coef_addr(rd_tone, rd_word));
      end
      if (rd_word > 0 && rd_tap < G && chance(50)) begin
        upd_store_tap_rd_req  = 1'b1;
        upd_store_tap_rd_addr = TAP_ADDR_W'(TAP_REGION + rd_tone * 4 + rd_tap);
      end
    end

    // commit request, sometimes timed onto the first beat of its tone
    head = (held_tones.size() > 0) ? held_tones[0] : -1;
    if (!creq && head >= 0 && recv_coef.exists(
            head
        ) && recv_coef[head] == W && recv_tap[head] == G && !(burst && burst_tone == head)) begin
      bit go;
      go = 1'b1;
      if (race_budget > 0) begin
        race_budget--;
        go = ing_store_flight_start && int'(ing_store_flight_tone) == head;
      end else if (chance(30)) begin
        go = 1'b0;
      end
      if (go) begin
        creq        = 1'b1;
        creq_tone   = head;
        creq_cycle  = cycle;
        race_budget = chance(40) ? 400 : 0;
        if (ing_store_flight_start && int'(ing_store_flight_tone) == head
            && !store_ing_commit_pending) begin
          stat_races++;
        end
      end
    end
    upd_store_commit_req  = creq;
    upd_store_commit_tone = TONE_W'(creq ? creq_tone : $urandom_range(MAX_TONES - 1, 0));

    // burst writes
    if (burst && cycle > gnt_cycle) begin
      int addr;
      addr = coef_addr(burst_tone, burst_word);
      upd_store_coef_wr_en = 1'b1;
      upd_store_coef_wr_addr = COEF_ADDR_W'(addr);
      upd_store_coef_wr_data = commit_val[addr];
      if (burst_word < G) begin
        upd_store_tap_wr_en = 1'b1;
        upd_store_tap_wr_addr = TAP_ADDR_W'(burst_tone * 4 + burst_word);
        upd_store_tap_wr_data =
            make_word(KIND_TAP, burst_tone * 4 + burst_word, 0, 0, 0, random_payload());
      end
      if (below_mode == 0 && burst_word == 0) upd_store_commit_below = TONE_CNT_W'(burst_tone + 1);
      if (below_mode == 1 && burst_word == W - 1)
        upd_store_commit_below = TONE_CNT_W'(burst_tone + 1);
    end
  endtask

  // ==========================================================================
  // Host model
  // ==========================================================================
  task automatic drive_host();
    int tone;
    int pick;

    if (host_open || !(chance(3) || first_after_reset)) return;

    host_write = chance(60);
    host_ram   = chance(25);
    if (host_ram) begin
      host_addr = $urandom_range(2 * TAP_REGION - 1, 0);
    end else begin
      pick = $urandom_range(99, 0);
      tone = $urandom_range(MAX_TONES - 1, 0);
      if (pick < 25 && pass_on) begin
        tone = (rd_tone + int'($urandom_range(1, 0))) % MAX_TONES;
      end else if (pick < 45 && flight_ids.size() > 0) begin
        tone = flight_tone[flight_ids[$urandom_range(flight_ids.size()-1, 0)]];
      end else if (pick < 65 && pass_on) begin
        tone = (held_tones.size() > 0) ? held_tones[$urandom_range(held_tones.size()-1, 0)] :
            rd_tone % MAX_TONES;
      end else if (pick < 75 && store_ing_commit_pending) begin
        tone = int'(store_ing_commit_tone);
      end
      host_addr = coef_addr(tone, $urandom_range(W - 1, 0));
    end
    host_serial++;
    host_wdata = make_word(
        KIND_HOST,
        host_ram ? host_addr : tone_of(
            host_addr
        ),
        host_ram ? 0 : word_of(
            host_addr
        ),
        0,
        host_serial,
        random_payload()
    );

    host_open = 1'b1;
    host_req_cycle = cycle;
    host_seen.delete();
    reg_store_host_req   = 1'b1;
    reg_store_host_write = host_write;
    reg_store_host_ram   = host_ram;
    reg_store_host_addr  = 17'(host_addr);
    reg_store_host_wdata = host_wdata;
  endtask

  // ==========================================================================
  // Error former model
  // ==========================================================================
  task automatic drive_error_former();
    if (ef_left == 0 && !pass_on && chance(1)) ef_left = $urandom_range(4 * G * 4, 1);
    if (ef_left == 0 || !chance(60)) return;
    ef_left--;
    ef_store_wr_en   = 1'b1;
    ef_store_wr_addr = TAP_ADDR_W'(TAP_REGION + int'($urandom_range(TAP_REGION - 1, 0)));
    ef_store_wr_data = make_word(KIND_ERROR, int'(ef_store_wr_addr), 0, 0, 0, random_payload());
    stat_error_writes++;
  endtask

  // ==========================================================================
  // Tone count model
  // ==========================================================================
  // Requests come alone or in short bursts, so some follow each other
  // within one symbol.
  task automatic drive_tone_count();
    int next;
    // A lower count first, and a raise once a boundary has applied it, so
    // the first rise zero-fills under traffic. The raise waits for the
    // boundary because a symbol can last longer than any request burst.
    if (first_after_reset && life == 0) begin
      cfg_tone_count  = TONE_CNT_W'((MAX_TONES > 4) ? MAX_TONES / 2 : MAX_TONES - 1);
      first_raise_due = 1'b1;
      return;
    end
    if (store_reg_fill_busy) return;
    if (first_raise_due) begin
      if (ing_store_sym_tone_count != cfg_tone_count) return;
      first_raise_due = 1'b0;
      next = $urandom_range(MAX_TONES, int'(cfg_tone_count) + 1);
      cfg_tone_count = TONE_CNT_W'(next);
      if ($test$plusargs("trace")) $display("[%0d] tone count request %0d", cycle, next);
      return;
    end
    // a request between the count a boundary applies now and the count in use
    if (ing_store_sym_start && offered_before < ing_store_sym_tone_count && chance(30)) begin
      next = $urandom_range(int'(ing_store_sym_tone_count), int'(offered_before) + 1);
      cfg_tone_count = TONE_CNT_W'(next);
      if ($test$plusargs("trace")) $display("[%0d] tone count request %0d at a boundary", cycle, next);
      return;
    end
    if (count_burst > 0) begin
      count_burst--;
      if (count_burst != 0) return;
    end else if ($urandom_range(count_change_odds - 1, 0) != 0) begin
      return;
    end
    next = $urandom_range(MAX_TONES, 1);
    if (store_ing_tone_count < ing_store_sym_tone_count && chance(50)) begin
      next = $urandom_range(int'(ing_store_sym_tone_count), int'(store_ing_tone_count) + 1);
    end
    cfg_tone_count = TONE_CNT_W'(next);
    if (chance(40)) count_burst = $urandom_range(30, 2);
    if ($test$plusargs("trace")) $display("[%0d] tone count request %0d", cycle, next);
  endtask

  // ==========================================================================
  // Drivers, at the falling edge
  // ==========================================================================
  always @(negedge clk) begin
    if (reset_hold > 0) begin
      reset_hold--;
      if (reset_hold == 0) begin
        rst_n             = 1'b1;
        first_after_reset = 1'b1;
      end
    end else if (cycle == next_reset) begin
      rst_n      = 1'b0;
      reset_hold = $urandom_range(8, 2);
      life++;
      stat_resets++;
      reset_models();
      next_reset = cycle + longint'(run_cycles / (longint'(reset_count_goal) + 1));
    end

    idle_inputs();
    if (sym_count_due) begin
      sym_count_due = 1'b0;
      ing_store_sym_tone_count = TONE_CNT_W'(sym_count_applied);
      if ($test$plusargs("trace")) $display("[%0d] boundary applied %0d", cycle, sym_count_applied);
    end
    if (rst_n) begin
      drive_canceller();
      drive_ingress();
      drive_updater();
      drive_host();
      drive_error_former();
      drive_tone_count();
      first_after_reset = 1'b0;
    end
  end

  // ==========================================================================
  // Read return checks
  // ==========================================================================
  task automatic check_coef_reads();
    bit upd_due;
    upd_due = 1'b0;
    for (int i = 0; i < rq_owner.size(); i++) begin
      if (rq_issue[i] == cycle - 1) rq_expect[i] = u_coef_ram.mem[rq_addr[i]];
    end
    while (rq_owner.size() > 0 && rq_issue[0] <= cycle - longint'(RAM_RD_LAT)) begin
      logic [DATA_W-1:0] data;
      data = coef_ram_rd_data;
      if (rq_issue[0] != cycle - longint'(RAM_RD_LAT)) begin
        fail("coefficient read check lost its cycle");
      end else if (data !== rq_expect[0]) begin
        fail($sformatf(
             "coefficient read of %0d returned %h, expected %h", rq_addr[0], data, rq_expect[0]));
      end else if (rq_owner[0] == OWNER_CANC) begin
        int id;
        id = rq_flight[0];
        // Zero fill and commit words in one tone are two epochs. Zeros left
        // by a fill that a reset cut short are not counted.
        if (flight_life[id] == life) begin
          bit mixed;
          mixed = flight_zero[id] && flight_commit[id];
          if (data == '0 && zero_written.exists(rq_addr[0])) flight_zero[id] = 1'b1;
          if (data[127:120] == KIND_COMMIT) flight_commit[id] = 1'b1;
          if (!mixed && flight_zero[id] && flight_commit[id]) begin
            fail($sformatf("tone %0d read zero fill and committed words", flight_tone[id]));
          end
        end
        if (data[127:120] == KIND_COMMIT && int'(data[87:80]) == life && flight_life[id] == life
            && int'(data[95:88]) != flight_expect[id]) begin
          fail($sformatf(
               "tone %0d read a word of epoch %0d, expected epoch %0d",
               flight_tone[id],
               data[95:88],
               flight_expect[id]
               ));
        end
        if (data[127:120] inside {KIND_COMMIT, KIND_HOST} && (int'(data[119:104]) != tone_of(
                rq_addr[0]
            ) || int'(data[103:96]) != word_of(
                rq_addr[0]
            ))) begin
          fail($sformatf(
               "word at %0d carries tone %0d word %0d", rq_addr[0], data[119:104], data[103:96]));
        end
      end else if (rq_owner[0] == OWNER_UPD) begin
        upd_due = 1'b1;
        read_val[rq_addr[0]] = data;
        recv_coef[tone_of(rq_addr[0])]++;
      end
      void'(rq_owner.pop_front());
      void'(rq_addr.pop_front());
      void'(rq_issue.pop_front());
      void'(rq_flight.pop_front());
      void'(rq_expect.pop_front());
    end
    if (store_upd_coef_rd_valid !== upd_due) fail("updater coefficient valid out of step");
  endtask

  task automatic check_tap_reads();
    bit upd_due;
    upd_due = 1'b0;
    for (int i = 0; i < tq_owner.size(); i++) begin
      if (tq_issue[i] == cycle - 1) tq_expect[i] = u_tap_ram.mem[tq_addr[i]];
    end
    while (tq_owner.size() > 0 && tq_issue[0] <= cycle - longint'(RAM_RD_LAT)) begin
      if (tq_issue[0] != cycle - longint'(RAM_RD_LAT)) begin
        fail("tap read check lost its cycle");
      end else if (tap_ram_rd_data !== tq_expect[0]) begin
        fail($sformatf(
             "tap read of %0d returned %h, expected %h", tq_addr[0], tap_ram_rd_data, tq_expect[0]
             ));
      end
      if (tq_owner[0] == OWNER_UPD) begin
        upd_due = 1'b1;
        recv_tap[(tq_addr[0]-TAP_REGION)/4]++;
      end
      void'(tq_owner.pop_front());
      void'(tq_addr.pop_front());
      void'(tq_issue.pop_front());
      void'(tq_expect.pop_front());
    end
    if (store_upd_tap_rd_valid !== upd_due) fail("updater tap valid out of step");
  endtask

  // The read presented at each port is the one the reference order picks
  // in the cycle before.
  task automatic check_read_ports();
    if (coef_ram_rd_en !== coef_port_due
        || (coef_port_due && int'(coef_ram_rd_addr) != coef_port_addr)) begin
      fail($sformatf("coefficient read port %b at %0d, expected %b at %0d", coef_ram_rd_en,
                     coef_ram_rd_addr, coef_port_due, coef_port_addr));
    end
    if (tap_ram_rd_en !== tap_port_due
        || (tap_port_due && int'(tap_ram_rd_addr) != tap_port_addr)) begin
      fail($sformatf("tap read port %b at %0d, expected %b at %0d", tap_ram_rd_en,
                     tap_ram_rd_addr, tap_port_due, tap_port_addr));
    end
    coef_port_due = 1'b0;
    tap_port_due  = 1'b0;
    if (canc_store_rd_en) begin
      coef_port_due  = 1'b1;
      coef_port_addr = int'(canc_store_rd_addr);
    end else if (upd_store_coef_rd_req) begin
      coef_port_due  = 1'b1;
      coef_port_addr = int'(upd_store_coef_rd_addr);
    end else if (host_open && host_slotted && host_slot_cycle == cycle && !host_ram) begin
      coef_port_due  = 1'b1;
      coef_port_addr = host_addr;
    end
    if (ing_store_rd_en) begin
      tap_port_due  = 1'b1;
      tap_port_addr = int'(ing_store_rd_addr);
    end else if (upd_store_tap_rd_req) begin
      tap_port_due  = 1'b1;
      tap_port_addr = int'(upd_store_tap_rd_addr);
    end else if (host_open && host_slotted && host_slot_cycle == cycle && host_ram) begin
      tap_port_due  = 1'b1;
      tap_port_addr = host_addr;
    end
  endtask

  // ==========================================================================
  // RAM write checks
  // ==========================================================================
  // writes of the error former and of a commit take the next RAM cycle
  bit                tap_due;
  int                tap_due_addr;
  logic [DATA_W-1:0] tap_due_data;
  bit                coef_due;
  int                coef_due_addr;
  logic [DATA_W-1:0] coef_due_data;

  task automatic check_write_order();
    if (tap_due && !(tap_ram_wr_en && int'(tap_ram_wr_addr) == tap_due_addr
                     && tap_ram_wr_data === tap_due_data)) begin
      fail($sformatf("tap write to %0d did not reach the RAM", tap_due_addr));
    end
    if (coef_due && !(coef_ram_wr_en && int'(coef_ram_wr_addr) == coef_due_addr
                      && coef_ram_wr_data === coef_due_data)) begin
      fail($sformatf("commit write to %0d did not reach the RAM", coef_due_addr));
    end
    tap_due       = ef_store_wr_en || upd_store_tap_wr_en;
    tap_due_addr  = ef_store_wr_en ? int'(ef_store_wr_addr) : int'(upd_store_tap_wr_addr);
    tap_due_data  = ef_store_wr_en ? ef_store_wr_data : upd_store_tap_wr_data;
    coef_due      = upd_store_coef_wr_en;
    coef_due_addr = int'(upd_store_coef_wr_addr);
    coef_due_data = upd_store_coef_wr_data;
  endtask

  task automatic check_writes();
    if (coef_ram_wr_en) begin
      int addr;
      logic [DATA_W-1:0] data;
      addr = int'(coef_ram_wr_addr);
      data = coef_ram_wr_data;
      if (word_of(addr) >= W) fail($sformatf("write to unused coefficient word %0d", addr));
      if (write_hits_flight(tone_of(addr), cycle)) begin
        fail($sformatf("write to word %0d while tone %0d is in flight", addr, tone_of(addr)));
      end
      // a commit must overwrite exactly the word its pass read
      if (data[127:120] == KIND_COMMIT && int'(data[87:80]) == life) begin
        if (!read_val.exists(addr)) begin
          fail($sformatf("commit write to %0d that the pass never read", addr));
        end else if (u_coef_ram.mem[addr] !== read_val[addr]) begin
          fail($sformatf(
               "lost update at %0d: read %h, overwrote %h",
               addr,
               read_val[addr],
               u_coef_ram.mem[addr]
               ));
        end
        read_val.delete(addr);
      end
      if (data == '0) zero_written[addr] = 1'b1;
      else zero_written.delete(addr);
      if (host_open && !host_ram && addr == host_addr) host_seen.push_back(data);
      if (data[127:120] == KIND_HOST && store_reg_fill_busy) fill_host_touched[addr] = 1'b1;
    end
    if (tap_ram_wr_en) begin
      if (host_open && host_ram && int'(tap_ram_wr_addr) == host_addr) begin
        host_seen.push_back(tap_ram_wr_data);
      end
    end
  endtask

  // ==========================================================================
  // Updater bookkeeping
  // ==========================================================================
  task automatic track_updater();
    // Reference order on both read ports: canceller or ingress, then the
    // pass, then the host.
    if (store_upd_coef_rd_gnt !== (upd_store_coef_rd_req && !canc_store_rd_en)) begin
      fail($sformatf("coefficient grant %b for request %b beside canceller read %b",
                     store_upd_coef_rd_gnt, upd_store_coef_rd_req, canc_store_rd_en));
    end
    if (store_upd_tap_rd_gnt !== (upd_store_tap_rd_req && !ing_store_rd_en)) begin
      fail($sformatf("tap grant %b for request %b beside ingress read %b",
                     store_upd_tap_rd_gnt, upd_store_tap_rd_req, ing_store_rd_en));
    end
    if (store_upd_coef_rd_gnt) begin
      rq_owner.push_back(OWNER_UPD);
      rq_addr.push_back(int'(upd_store_coef_rd_addr));
      rq_issue.push_back(cycle);
      rq_flight.push_back(-1);
      rq_expect.push_back('x);
      stat_upd_reads++;
      if (rd_word == 0) begin
        held_tones.push_back(rd_tone);
        recv_coef[rd_tone] = 0;
        recv_tap[rd_tone]  = 0;
        read_below_next    = rd_tone + 1;
        read_below_due     = cycle + longint'($urandom_range(2, 1));
      end
      rd_word++;
    end
    if (store_upd_tap_rd_gnt) begin
      tq_owner.push_back(OWNER_UPD);
      tq_addr.push_back(int'(upd_store_tap_rd_addr));
      tq_issue.push_back(cycle);
      tq_expect.push_back('x);
      rd_tap++;
    end
    if (pass_on && rd_word == W && rd_tap == G) begin
      rd_tone++;
      rd_word = 0;
      rd_tap  = 0;
    end

    // commit grant
    if (store_upd_commit_gnt) begin
      if (!creq) fail("commit grant without request");
      if (int'(store_ing_commit_tone) != creq_tone) fail("commit grant for another tone");
      if (tone_in_flight(creq_tone, cycle))
        fail($sformatf("commit of tone %0d granted in flight", creq_tone));
      for (int word = 0; word < W; word++) begin
        commit_val[coef_addr(creq_tone, word)] = commit_word(creq_tone, word);
      end
      burst      = 1'b1;
      burst_tone = creq_tone;
      burst_word = 0;
      gnt_cycle  = cycle;
      creq       = 1'b0;
      stat_commits++;
    end else if (store_ing_commit_pending && !(burst && cycle > gnt_cycle) && !tone_in_flight(
            int'(store_ing_commit_tone), cycle
        )) begin
      fail($sformatf("commit of tone %0d not granted in a free cycle", store_ing_commit_tone));
    end
    if (store_ing_commit_pending && !burst && tone_in_flight(
            int'(store_ing_commit_tone), cycle
        )) begin
      stat_commit_waits++;
    end
    if (creq && cycle - creq_cycle > 20000) begin
      fail($sformatf("commit of tone %0d waits too long", creq_tone));
      creq_cycle = cycle;
    end

    // burst progress
    if (burst && cycle > gnt_cycle) begin
      if (!store_ing_commit_pending) fail("commit lock dropped inside the burst");
      burst_word++;
      if (burst_word == W) begin
        burst = 1'b0;
        void'(held_tones.pop_front());
        commit_check_tone.push_back(burst_tone);
        commit_check_due.push_back(cycle + 2);
        tone_epoch[burst_tone] = tb_epoch + 1;
        if (below_mode == 2) begin
          late_below_due  = cycle + 1;
          late_below_next = burst_tone + 1;
        end
        tone_done[burst_tone] = 1'b1;
        if (burst_tone == pass_tones - 1) pass_closing = 1'b1;
      end
    end
    if (pass_closing && !burst) begin
      pass_closing = 1'b0;
      done_step    = 1;
    end

    // committed words in RAM
    while (commit_check_due.size() > 0 && commit_check_due[0] == cycle) begin
      int tone;
      tone = commit_check_tone.pop_front();
      void'(commit_check_due.pop_front());
      if (store_ing_commit_pending && int'(store_ing_commit_tone) == tone) begin
        fail("commit lock held past its burst");
      end
      for (int word = 0; word < W; word++) begin
        int addr;
        addr = coef_addr(tone, word);
        if (u_coef_ram.mem[addr] !== commit_val[addr]) begin
          fail($sformatf("commit of word %0d missing", addr));
        end
        commit_val.delete(addr);
      end
    end
  endtask

  // ==========================================================================
  // Host bookkeeping
  // ==========================================================================
  task automatic track_host();
    if (host_check_write) begin
      host_check_write = 1'b0;
      if ((check_ram ? u_tap_ram.mem[check_addr] : u_coef_ram.mem[check_addr]) !== check_data) begin
        fail($sformatf("host write to %0d (RAM %0d) did not land", check_addr, check_ram));
      end
    end
    if (reg_store_host_req) begin
      host_seen.push_back(host_ram ? u_tap_ram.mem[host_addr] : u_coef_ram.mem[host_addr]);
    end
    // A host read takes the first cycle after its request in which neither
    // the canceller (the ingress) nor a pass read request takes the port.
    if (host_open && !host_write && !host_slotted && cycle > host_req_cycle) begin
      bit taken;
      bit pass_ahead;
      taken = host_ram ? (ing_store_rd_en || upd_store_tap_rd_req)
                       : (canc_store_rd_en || upd_store_coef_rd_req);
      pass_ahead = host_ram ? (upd_store_tap_rd_req && !ing_store_rd_en)
                            : (upd_store_coef_rd_req && !canc_store_rd_en);
      if (pass_ahead) stat_host_behind_pass++;
      if (!taken) begin
        host_slotted    = 1'b1;
        host_slot_cycle = cycle;
        if (host_ram) begin
          tq_owner.push_back(OWNER_HOST);
          tq_addr.push_back(host_addr);
          tq_issue.push_back(cycle);
          tq_expect.push_back('x);
        end else begin
          rq_owner.push_back(OWNER_HOST);
          rq_addr.push_back(host_addr);
          rq_issue.push_back(cycle);
          rq_flight.push_back(-1);
          rq_expect.push_back('x);
        end
      end
    end
    if (host_open && !host_write && host_slotted
        && (store_reg_host_done !== (cycle == host_slot_cycle + longint'(HOST_READ_DONE)))) begin
      fail($sformatf("host read slotted in cycle %0d, done %b in cycle %0d", host_slot_cycle,
                     store_reg_host_done, cycle));
    end
    if (store_reg_host_done) begin
      if (!host_open) begin
        fail("host done without a request");
      end else if (!host_write && !host_slotted) begin
        fail("host read done before its slot");
      end else if (host_write) begin
        host_check_write = 1'b1;
        check_ram        = host_ram;
        check_addr       = host_addr;
        check_data       = host_wdata;
        stat_host_writes++;
        if (!host_ram && cycle - host_req_cycle > 4) stat_host_waits++;
      end else begin
        bit found;
        found = 1'b0;
        foreach (host_seen[i]) found |= (host_seen[i] === store_reg_host_rdata);
        if (!found)
          fail($sformatf(
               "host read of %0d (RAM %0d) returned %h", host_addr, host_ram, store_reg_host_rdata
               ));
        stat_host_reads++;
      end
      host_open    = 1'b0;
      host_slotted = 1'b0;
    end
    if (host_open && cycle - host_req_cycle > longint'(MAX_TONES) * W + 20000) begin
      fail("host access never completed");
      host_open = 1'b0;
    end
  endtask

  // ==========================================================================
  // Epoch, tone count and fill checks
  // ==========================================================================
  longint                  epoch_seen_cycle;
  bit                      pass_view;
  bit                      pass_flag_prev;
  logic   [TONE_CNT_W-1:0] count_prev;
  bit                      count_prev_busy;
  bit                      raise_due;
  bit                      boundary_raise;
  logic   [TONE_CNT_W-1:0] offered_last;

  task automatic track_count();
    if (int'(store_ing_epoch) != tb_epoch % 256) fail("epoch counter differs from passes done");

    // The ingress sees a pass from the cycle after the pass flag rises to
    // the cycle after the done pulse.
    if (store_ing_pass_active !== pass_view) begin
      fail($sformatf("ingress pass view %b, expected %b", store_ing_pass_active, pass_view));
    end
    if (upd_store_pass_done) pass_view = 1'b0;
    else if (upd_store_pass_active && !pass_flag_prev) pass_view = 1'b1;
    pass_flag_prev = upd_store_pass_active;
    if (store_reg_epoch !== (epoch_seen_cycle == cycle - 1)) fail("epoch pulse out of step");
    if (upd_store_pass_done) begin
      if ($test$plusargs("trace")) $display("[%0d] pass done", cycle);
      epoch_seen_cycle = cycle;
      tb_epoch++;
      tone_done.delete();
      stat_passes++;
    end

    if (fill_check) begin
      fill_check = 1'b0;
      for (int tone = fill_check_from; tone < fill_check_to; tone++) begin
        for (int word = 0; word < W; word++) begin
          int addr;
          addr = coef_addr(tone, word);
          if (!fill_host_touched.exists(addr) && u_coef_ram.mem[addr] !== '0) begin
            fail($sformatf("word %0d not zeroed by the fill: %h", addr, u_coef_ram.mem[addr]));
          end
        end
        for (int word = W; word < S; word++) begin
          if (u_coef_ram.mem[coef_addr(tone, word)][127:120] != KIND_UNUSED) begin
            fail("fill touched an unused word");
          end
        end
      end
    end
    // A request above the count in use is a fill. Its first tone is the
    // count in use of the first cycle in which the count offered in the
    // cycle before is not above it.
    if (count_prev_busy && store_ing_tone_count == cfg_tone_count) offered_last = cfg_tone_count;
    raise_due = (int'(cfg_tone_count) > int'(ing_store_sym_tone_count))
                && (cfg_tone_count != offered_last);
    // A boundary that applies a count below a request not judged a raise
    // makes it one, with the applied count offered meanwhile.
    boundary_raise = !raise_due && ing_store_sym_start && (cfg_tone_count > offered_before)
                     && (cfg_tone_count <= ing_store_sym_tone_count);
    if (boundary_raise) stat_boundary_raises++;
    if (raise_due != store_reg_fill_busy) begin
      fail($sformatf("fill busy %0b for request %0d, count in use %0d", store_reg_fill_busy,
                     cfg_tone_count, ing_store_sym_tone_count));
    end
    if (store_reg_fill_busy && !fill_busy_prev) begin
      fill_host_touched.delete();
      fill_base_due = 1'b1;
      if (offered_before > ing_store_sym_tone_count) stat_fills_held++;
    end
    if (fill_base_due && offered_before <= ing_store_sym_tone_count) begin
      fill_base_due   = 1'b0;
      fill_check_from = ing_store_sym_start ? int'(offered_before) : int'(ing_store_sym_tone_count);
    end
    fill_busy_prev = store_reg_fill_busy;

    // Any other request is offered at once. A raise holds the offered count
    // at or below the count in use until its fill's last write.
    if (boundary_raise && store_ing_tone_count != offered_before) begin
      fail($sformatf("count %0d offered at a boundary applying %0d under request %0d",
                     store_ing_tone_count, offered_before, cfg_tone_count));
    end
    if (!store_reg_fill_busy && !boundary_raise && store_ing_tone_count != cfg_tone_count) begin
      fail($sformatf("tone count %0d not offered, %0d seen", cfg_tone_count,
                     store_ing_tone_count));
    end
    if (store_reg_fill_busy && store_ing_tone_count > ing_store_sym_tone_count) begin
      fail($sformatf("count %0d offered above the count in use during a fill",
                     store_ing_tone_count));
    end
    if (store_ing_tone_count > count_prev && count_prev_busy) begin
      fill_check    = 1'b1;
      fill_check_to = int'(store_ing_tone_count);
      stat_fills++;
      if ($test$plusargs("trace"))
        $display("[%0d] fill %0d to %0d", cycle, fill_check_from, store_ing_tone_count);
    end else if (store_ing_tone_count > count_prev) begin
      if (store_ing_tone_count > ing_store_sym_tone_count && store_ing_tone_count > offered_last)
        fail("count raised above the count in use without a fill");
      stat_raises_in_use++;
    end else if (store_ing_tone_count < count_prev) begin
      stat_lowers++;
    end
    count_prev      = store_ing_tone_count;
    count_prev_busy = store_reg_fill_busy;
    if (!store_reg_fill_busy) offered_last = store_ing_tone_count;
    offered_before = store_ing_tone_count;
  endtask

  // ==========================================================================
  // Monitor, at the rising edge
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      if (coef_ram_rd_en || coef_ram_wr_en || tap_ram_rd_en || tap_ram_wr_en) begin
        fail("RAM enable high in reset");
      end
      if (int'(store_ing_tone_count) != MAX_TONES || store_ing_epoch != '0) begin
        fail("reset values wrong");
      end
      count_prev       = TONE_CNT_W'(MAX_TONES);
      count_prev_busy  = 1'b0;
      offered_last     = TONE_CNT_W'(MAX_TONES);
      offered_before   = TONE_CNT_W'(MAX_TONES);
      tap_due          = 1'b0;
      coef_due         = 1'b0;
      coef_port_due    = 1'b0;
      tap_port_due     = 1'b0;
      epoch_seen_cycle = -10;
      pass_view        = 1'b0;
      pass_flag_prev   = 1'b0;
    end else begin
      check_coef_reads();
      check_tap_reads();
      check_writes();
      check_write_order();
      track_updater();
      track_host();
      check_read_ports();
      track_count();
      // drop finished flights
      while (flight_ids.size() > 0 && flight_finish[flight_ids[0]] >= 0
             && flight_finish[flight_ids[0]] + 4 < cycle) begin
        int id;
        id = flight_ids.pop_front();
        flight_tone.delete(id);
        flight_start.delete(id);
        flight_finish.delete(id);
        flight_tag.delete(id);
        flight_life.delete(id);
        flight_expect.delete(id);
        flight_zero.delete(id);
        flight_commit.delete(id);
      end
    end
    cycle++;
  end

  // ==========================================================================
  // Clock and run
  // ==========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 200000;
    if (!$value$plusargs("resets=%d", reset_count_goal)) reset_count_goal = 2;
    if (!$value$plusargs("count_odds=%d", count_change_odds)) count_change_odds = 3000;
    if (!$value$plusargs("min_passes=%d", min_passes)) min_passes = 2;
    void'($urandom(seed));
    $display("coef_store tb: lines %0d tones %0d words %0d seed %0d cycles %0d", NUM_LINES,
             MAX_TONES, W, seed, run_cycles);

    cycle          = 0;
    errors         = 0;
    life           = 0;
    flight_next_id = 0;
    host_serial    = 0;
    race_budget    = 0;
    next_reset     = run_cycles / (longint'(reset_count_goal) + 1);
    reset_hold     = 3;

    // A real falling reset edge, and a clock started only once the models
    // are set, so nothing depends on the random initial values.
    rst_n          = 1'b1;
    #0.2 rst_n = 1'b0;
    reset_models();
    init_rams();
    clk = 1'b0;
    fork
      forever #1 clk = ~clk;
    join_none

    wait (cycle >= run_cycles);
    @(negedge clk);

    $display("tones %0d passes %0d commits %0d races %0d commit-waits %0d flight-full %0d",
             stat_tones, stat_passes, stat_commits, stat_races, stat_commit_waits,
             stat_flight_full);
    $display("host reads %0d writes %0d waited %0d, fills %0d lowers %0d resets %0d",
             stat_host_reads, stat_host_writes, stat_host_waits, stat_fills, stat_lowers,
             stat_resets);
    $display("updater reads %0d, error writes %0d, host read cycles behind the pass %0d",
             stat_upd_reads, stat_error_writes, stat_host_behind_pass);
    $display("raises within the count in use %0d, fills held for the ingress %0d, cuts %0d",
             stat_raises_in_use, stat_fills_held, stat_cuts);
    $display("raises made by a lowering boundary %0d", stat_boundary_raises);

    // every scenario must have happened, or the run proves nothing
    if (stat_passes < min_passes) fail("too few passes finished");
    if (stat_races < 1) fail("no commit raced a flight start of its tone");
    if (stat_commit_waits < 1) fail("no commit waited for its tone");
    if (stat_host_waits < 1) fail("no host coefficient write waited");
    if (stat_host_reads < 10 || stat_host_writes < 10) fail("too few host accesses");
    if (stat_host_behind_pass < 1) fail("no host read waited for a pass read");
    if (stat_fills < 1) fail("no zero fill finished");
    if (stat_raises_in_use < 1) fail("no count was raised within the count in use");
    if (stat_boundary_raises < 1) fail("no boundary lowered the count under a request");
    if (stat_resets < reset_count_goal) fail("fewer resets than asked");
    if (stat_flight_full < 1) fail("the flight set never filled");

    if (errors != 0) $fatal(1, "coef_store tb FAILED with %0d errors", errors);
    $display("coef_store tb PASSED");
    $finish;
  end

endmodule
