// ============================================================================
// cwk_vce_cover.sv : test plan cover points of the block
// ============================================================================

module cwk_vce_cover
  import cwk_vce_pkg::*;
#(
  parameter int FLIGHT_SLOTS = 3
) (
  input logic clk,
  input logic rst_n,
  input logic rst_n_sync,

  // ports
  input logic              s_axis_tvalid,
  input logic              s_axis_tready,
  input logic [DATA_W-1:0] s_axis_tdata,
  input logic              m_axis_tvalid,
  input logic              m_axis_tready,
  input logic              psel,
  input logic              penable,
  input logic              pwrite,
  input logic              pslverr,
  input logic [      11:0] paddr,
  input logic              irq,

  // ingress framing
  input logic                         frame_load,
  input logic                         frame_starts,
  input logic                         frame_open,
  input logic                         frame_error,
  input logic                         frame_tone_open,
  input logic                         frame_zero_pos,
  input logic                         frame_new_index,
  input logic                         frame_sync_bad,
  input logic                         frame_last,
  input logic                         frame_at_last_open,
  input logic                         frame_at_last_start,
  input logic      [TUSER_TONE_W-1:0] frame_tone,
  input logic      [     GROUP_W-1:0] frame_group,
  input logic                         frame_sync,
  input line_set_t                    frame_line_valid,
  input logic      [TUSER_TONE_W-1:0] frame_exp_tone,
  input logic      [     GROUP_W-1:0] frame_exp_group,
  input logic                         frame_exp_sync,
  input line_set_t                    frame_exp_valid,

  // ingress admission
  input logic admit_valid,
  input logic admit,
  input logic admit_tone_first,
  input logic admit_commit_hit,
  input logic admit_tone_committed,

  // line controller
  input logic      cmd_valid,
  input line_cmd_e cmd_op,
  input line_set_t cmd_lines,
  input logic      cmd_refuse,
  input logic      cmd_accept,
  input logic      cfg_feq_en,
  input logic      sym_start,
  input line_set_t collapse,
  input line_set_t lines_active,
  input line_set_t lines_active_moved,
  input line_set_t lines_joining,
  input line_set_t lines_clear,
  input logic      batch_start,

  // register unit
  input logic    apb_complete,
  input logic    wr_line_cmd,
  input logic    sel_tone_scale,
  input logic    sel_tone_count,
  input logic    sel_host_cmd,
  input logic    host_busy,
  input logic    counter_clear,
  input events_t event_raise,
  input events_t event_clear,

  // event sources
  input logic       ing_reg_symbol,
  input logic       ing_reg_malformed,
  input logic       ef_reg_overrun,
  input logic       store_reg_epoch,
  input logic       canc_reg_busy,
  input logic [2:0] canc_reg_sat_count,

  // coefficient store
  input logic                                store_reg_fill_busy,
  input logic                                fill_active,
  input logic                                canc_store_rd_en,
  input logic                                ing_store_flight_start,
  input logic [      TONE_W-1:0]             ing_store_flight_tone,
  input logic [FLIGHT_SLOTS-1:0]             flight_valid,
  input logic [FLIGHT_SLOTS-1:0][TONE_W-1:0] flight_tone,
  input logic                                commit_pending,
  input logic                                commit_req,
  input logic [      TONE_W-1:0]             commit_req_tone,
  input logic                                host_waiting,
  input logic                                host_write,
  input logic                                host_ram,
  input logic [      TONE_W-1:0]             host_tone,
  input logic                                store_reg_host_done,
  input logic                                ef_store_wr_en,

  // update path
  input logic                         pass_active,
  input logic        [TONE_CNT_W-1:0] commit_below,
  input logic        [TONE_CNT_W-1:0] read_below,
  input logic                         feq_saturated,
  input logic                         tone_emit,
  input scale_t                       tone_scale,
  input line_stats_t [ MAX_LINES-1:0] line_stats
);

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Register offsets
  // ==========================================================================
  // verilog_format: off
  localparam logic [11:0] ADDR_ID          = 12'h000;
  localparam logic [11:0] ADDR_TONE_COUNT  = 12'h010;
  localparam logic [11:0] ADDR_SYNC_PERIOD = 12'h01C;
  localparam logic [11:0] ADDR_PILOT_SHIFT = 12'h020;
  localparam logic [11:0] ADDR_PILOT_SEED  = 12'h024;
  localparam logic [11:0] ADDR_LINE_CMD    = 12'h028;
  localparam logic [11:0] ADDR_HOST_CMD    = 12'h064;
  localparam logic [11:0] ADDR_GATE        = 12'h0DC;
  // verilog_format: on

  // ==========================================================================
  // Framing errors
  // ==========================================================================
  // Each cause is taken on the beat that makes the symbol malformed.
  logic first_error_open;
  logic first_error_start;

  assign first_error_open  = frame_load && !frame_starts && !frame_error;
  assign first_error_start = frame_load && frame_starts;

  c_frame_start_position :
  cover property (first_error_start && !frame_zero_pos);

  c_frame_start_last :
  cover property (first_error_start && frame_zero_pos && frame_last != frame_at_last_start);

  c_frame_start_false_sync :
  cover property (first_error_start && frame_sync_bad);

  c_frame_wrong_tone :
  cover property (first_error_open && frame_tone != frame_exp_tone);

  c_frame_wrong_group :
  cover property (first_error_open && frame_tone == frame_exp_tone
                  && frame_group != frame_exp_group);

  c_frame_early_last :
  cover property (first_error_open && frame_last && !frame_at_last_open);

  c_frame_missing_last :
  cover property (first_error_open && !frame_last && frame_at_last_open);

  c_frame_index_change :
  cover property (first_error_open && frame_new_index && !frame_zero_pos);

  c_frame_sync_change :
  cover property (first_error_open && frame_sync != frame_exp_sync);

  c_frame_mask_change :
  cover property (first_error_open && frame_line_valid != frame_exp_valid);

  c_frame_false_sync :
  cover property (first_error_open && frame_sync_bad);

  // A new index at tone 0 and group 0 closes the open symbol without TLAST.
  c_frame_cut :
  cover property (first_error_start && frame_open && !frame_error);

  c_frame_cut_open_tone :
  cover property (first_error_start && frame_open && frame_tone_open);

  c_frame_abort_open_tone :
  cover property (first_error_open && frame_tone_open);

  // ==========================================================================
  // Line commands
  // ==========================================================================
  // Shadow of the operations pending since the last boundary, taken from
  // the commands the controller accepted
  logic      cmd_state_op;
  logic      cmd_mask_op;
  line_set_t state_pending_q;
  line_set_t mask_pending_q;
  line_set_t cmd_built;

  assign cmd_state_op = cmd_op == CMD_JOIN || cmd_op == CMD_REJOIN || cmd_op == CMD_LEAVE;
  assign cmd_mask_op  = cmd_op == CMD_MASK || cmd_op == CMD_UNMASK;
  assign cmd_built    = cmd_lines & line_set_t'((32'd1 << NUM_LINES) - 32'd1);

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      state_pending_q <= '0;
      mask_pending_q  <= '0;
    end else begin
      state_pending_q <= (sym_start ? '0 : state_pending_q)
                         | ((cmd_accept && cmd_state_op) ? cmd_built : '0);
      mask_pending_q  <= (sym_start ? '0 : mask_pending_q)
                         | ((cmd_accept && cmd_mask_op) ? cmd_built : '0);
    end
  end

  c_cmd_join_accepted :
  cover property (cmd_accept && cmd_op == CMD_JOIN && cmd_built != '0);

  c_cmd_join_refused :
  cover property (cmd_refuse && cmd_op == CMD_JOIN);

  c_cmd_rejoin_accepted :
  cover property (cmd_accept && cmd_op == CMD_REJOIN && cmd_built != '0);

  c_cmd_rejoin_refused :
  cover property (cmd_refuse && cmd_op == CMD_REJOIN);

  c_cmd_leave_accepted :
  cover property (cmd_accept && cmd_op == CMD_LEAVE && cmd_built != '0);

  c_cmd_leave_refused :
  cover property (cmd_refuse && cmd_op == CMD_LEAVE);

  c_cmd_mask_accepted :
  cover property (cmd_accept && cmd_op == CMD_MASK && cmd_built != '0);

  c_cmd_mask_refused :
  cover property (cmd_refuse && cmd_op == CMD_MASK);

  c_cmd_unmask_accepted :
  cover property (cmd_accept && cmd_op == CMD_UNMASK && cmd_built != '0);

  c_cmd_unmask_refused :
  cover property (cmd_refuse && cmd_op == CMD_UNMASK);

  c_cmd_no_lines :
  cover property (cmd_accept && cmd_built == '0);

  // refusal causes
  c_cmd_refused_feq_off :
  cover property (cmd_refuse && cmd_op == CMD_JOIN && !cfg_feq_en);

  c_cmd_refused_state :
  cover property (cmd_refuse && cmd_state_op && (cmd_built & state_pending_q) == '0
                  && (cmd_op != CMD_JOIN || cfg_feq_en));

  c_cmd_refused_batch :
  cover property (cmd_refuse && (cmd_op == CMD_JOIN || cmd_op == CMD_REJOIN)
                  && lines_joining != '0);

  c_cmd_refused_clear :
  cover property (cmd_refuse && (cmd_op == CMD_JOIN || cmd_op == CMD_REJOIN)
                  && (cmd_built & lines_clear) != '0);

  c_cmd_refused_line_cmd_write :
  cover property (apb_complete && pwrite && pslverr && paddr == ADDR_LINE_CMD);

  // ==========================================================================
  // Events and interrupt
  // ==========================================================================
  c_event_malformed :
  cover property (event_raise.malformed);

  c_event_cmd_error :
  cover property (event_raise.cmd_error);

  c_event_sync_overrun :
  cover property (event_raise.sync_overrun);

  c_event_epoch :
  cover property (event_raise.epoch);

  c_event_leave_disorder :
  cover property (event_raise.leave_disorder);

  c_event_join_done :
  cover property (event_raise.join_done);

  c_event_host_done :
  cover property (event_raise.host_done);

  c_event_output_sat :
  cover property (event_raise.output_sat);

  c_irq_rise :
  cover property (disable iff (!rst_n_sync) $rose(irq));

  // ==========================================================================
  // Requests that meet
  // ==========================================================================
  logic host_tone_in_flight;

  always_comb begin
    host_tone_in_flight = 1'b0;
    for (int slot = 0; slot < FLIGHT_SLOTS; slot++) begin
      host_tone_in_flight |= flight_valid[slot] && flight_tone[slot] == host_tone;
    end
  end

  c_meet_event_clear :
  cover property ((event_raise & event_clear) != '0);

  c_meet_counter_clear :
  cover property (counter_clear && (ing_reg_symbol || ing_reg_malformed || ef_reg_overrun
                                    || store_reg_epoch || canc_reg_busy
                                    || canc_reg_sat_count != '0));

  c_meet_cmd_at_boundary :
  cover property (apb_complete && wr_line_cmd && sym_start);

  c_meet_cmd_before_boundary :
  cover property (cmd_valid && sym_start);

  c_meet_two_state_cmds :
  cover property (cmd_refuse && !sym_start && cmd_state_op && (cmd_built & state_pending_q) != '0);

  c_meet_two_mask_cmds :
  cover property (cmd_refuse && !sym_start && cmd_mask_op && (cmd_built & mask_pending_q) != '0);

  c_meet_mask_and_state_cmd :
  cover property (cmd_accept && !sym_start
                  && ((cmd_mask_op && (cmd_built & state_pending_q) != '0)
                      || (cmd_state_op && (cmd_built & mask_pending_q) != '0)));

  c_meet_collapse_after_cmd :
  cover property (cmd_valid && (collapse & cmd_built) != '0);

  c_meet_scale_at_activation :
  cover property (apb_complete && sel_tone_scale && sym_start
                  && (lines_active_moved & ~lines_active) != '0);

  c_meet_host_write_in_flight :
  cover property (host_waiting && host_write && !host_ram && host_tone_in_flight);

  c_meet_host_write_uncommitted :
  cover property (host_waiting && host_write && !host_ram && pass_active
                  && {1'b0, host_tone} >= commit_below && {1'b0, host_tone} < read_below);

  c_meet_commit_pending_first_beat :
  cover property (admit_valid && admit_tone_first && admit_commit_hit);

  // The request is taken as pending in the cycle the first beat passes, so
  // the beat passes and the grant waits for the tone to leave flight.
  c_meet_commit_race_first_beat :
  cover property (commit_req && !commit_pending && ing_store_flight_start
                  && ing_store_flight_tone == commit_req_tone);

  c_meet_error_write_host_tap :
  cover property (host_waiting && host_write && host_ram && ef_store_wr_en);

  c_meet_host_cmd_busy :
  cover property (apb_complete && sel_host_cmd && host_busy);

  c_meet_host_cmd_at_done :
  cover property (apb_complete && sel_host_cmd && store_reg_host_done);

  c_meet_tone_count_in_fill :
  cover property (apb_complete && sel_tone_count && store_reg_fill_busy);

  c_meet_sync_overrun :
  cover property (ef_reg_overrun);

  // ==========================================================================
  // Refused register writes
  // ==========================================================================
  logic write_refused;

  assign write_refused = apb_complete && pwrite && pslverr;

  c_refuse_tone_count :
  cover property (write_refused && paddr == ADDR_TONE_COUNT);

  c_refuse_sync_period :
  cover property (write_refused && paddr == ADDR_SYNC_PERIOD);

  c_refuse_pilot_shift :
  cover property (write_refused && paddr == ADDR_PILOT_SHIFT);

  c_refuse_pilot_seed :
  cover property (write_refused && paddr == ADDR_PILOT_SEED);

  c_refuse_host_cmd :
  cover property (write_refused && paddr == ADDR_HOST_CMD);

  c_refuse_gate :
  cover property (write_refused && paddr == ADDR_GATE);

  c_refuse_tone_scale_locked :
  cover property (write_refused && sel_tone_scale);

  c_refuse_read_only :
  cover property (write_refused && paddr == ADDR_ID);

  c_refuse_unmapped :
  cover property (apb_complete && pslverr && paddr[1:0] != 2'd0);

  // ==========================================================================
  // Traffic, passes and saturation
  // ==========================================================================
  logic input_full_scale;
  logic input_zero;

  always_comb begin
    input_full_scale = 1'b1;
    for (int part = 0; part < DATA_W / SAMPLE_W; part++) begin
      input_full_scale &= s_axis_tdata[SAMPLE_W*part+:SAMPLE_W] == 16'h7FFF
                       || s_axis_tdata[SAMPLE_W*part+:SAMPLE_W] == 16'h8000;
    end
  end

  assign input_zero = s_axis_tdata == '0;

  c_ingress_stall :
  cover property (s_axis_tvalid && !s_axis_tready && rst_n_sync);

  c_egress_stall :
  cover property (m_axis_tvalid && !m_axis_tready);

  c_pass_backpressure :
  cover property (pass_active && m_axis_tvalid && !m_axis_tready);

  c_pass_tone_new_epoch :
  cover property (admit && admit_tone_first && admit_tone_committed);

  c_zero_fill_traffic :
  cover property (fill_active && canc_store_rd_en);

  c_input_full_scale :
  cover property (s_axis_tvalid && s_axis_tready && input_full_scale);

  c_input_zero :
  cover property (s_axis_tvalid && s_axis_tready && input_zero);

  c_output_sat :
  cover property (canc_reg_sat_count != '0);

  c_output_sat_whole_beat :
  cover property (canc_reg_sat_count == 3'(NUM_LANES));

  c_feq_sat :
  cover property (feq_saturated);

  c_scale_0 :
  cover property (tone_emit && tone_scale == scale_t'(0));

  c_scale_7 :
  cover property (tone_emit && tone_scale == scale_t'(7));

  // The low bit of a gated count toggles with every refused row.
  line_set_t gated_count_lsb;

  always_comb begin
    for (int line = 0; line < MAX_LINES; line++) begin
      gated_count_lsb[line] = line_stats[line].gated_count[0];
    end
  end

  c_gate_refused :
  cover property (disable iff (!rst_n_sync) !$stable(gated_count_lsb));

  c_collapse_active :
  cover property ((collapse & lines_active) != '0);

  c_join_batch_start :
  cover property (batch_start);

  // ==========================================================================
  // Reset
  // ==========================================================================
  c_reset_mid_traffic :
  cover property (rst_n && (s_axis_tvalid || m_axis_tvalid) ##1 !rst_n);

  c_reset_mid_pass :
  cover property (rst_n && pass_active ##1 !rst_n);

  c_apb_first_cycle :
  cover property (!rst_n_sync ##1 rst_n_sync && psel);

  // An access phase that waited across the end of reset completes now.
  c_apb_access_across_reset :
  cover property (!rst_n_sync ##1 rst_n_sync && psel && penable);

  c_stream_first_cycle :
  cover property (!rst_n_sync ##1 rst_n_sync && s_axis_tvalid);

endmodule

bind cwk_vce cwk_vce_cover u_cover (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .rst_n_sync            (rst_n_sync),
  .s_axis_tvalid         (s_axis_tvalid),
  .s_axis_tready         (s_axis_tready),
  .s_axis_tdata          (s_axis_tdata),
  .m_axis_tvalid         (m_axis_tvalid),
  .m_axis_tready         (m_axis_tready),
  .psel                  (psel),
  .penable               (penable),
  .pwrite                (pwrite),
  .pslverr               (pslverr),
  .paddr                 (paddr),
  .irq                   (irq),
  .frame_load            (u_ingress.admit_load),
  .frame_starts          (u_ingress.starts),
  .frame_open            (u_ingress.frame_open_q),
  .frame_error           (u_ingress.frame_error_q),
  .frame_tone_open       (u_ingress.frame_tone_open_q),
  .frame_zero_pos        (u_ingress.zero_pos),
  .frame_new_index       (u_ingress.new_index),
  .frame_sync_bad        (u_ingress.sync_bad),
  .frame_last            (u_ingress.in_beat.last),
  .frame_at_last_open    (u_ingress.at_last_open),
  .frame_at_last_start   (u_ingress.at_last_start),
  .frame_tone            (u_ingress.in_user.tone),
  .frame_group           (u_ingress.in_user.group),
  .frame_sync            (u_ingress.in_user.sync),
  .frame_line_valid      (u_ingress.in_user.line_valid),
  .frame_exp_tone        (u_ingress.frame_exp_tone_q),
  .frame_exp_group       (u_ingress.frame_exp_group_q),
  .frame_exp_sync        (u_ingress.frame_sync_q),
  .frame_exp_valid       (u_ingress.frame_valid_q),
  .admit_valid           (u_ingress.admit_valid_q),
  .admit                 (u_ingress.admit),
  .admit_tone_first      (u_ingress.admit_beat_q.tone_first),
  .admit_commit_hit      (u_ingress.commit_hit),
  .admit_tone_committed  (u_ingress.tone_committed),
  .cmd_valid             (reg_lc_cmd_valid),
  .cmd_op                (reg_lc_cmd_op),
  .cmd_lines             (reg_lc_cmd_lines),
  .cmd_refuse            (u_line_ctrl.cmd_refuse),
  .cmd_accept            (u_line_ctrl.cmd_accept),
  .cfg_feq_en            (reg_all_cfg.feq_en),
  .sym_start             (ing_lc_sym_start),
  .collapse              (mon_lc_collapse),
  .lines_active          (u_line_ctrl.active_q),
  .lines_active_moved    (u_line_ctrl.active_moved),
  .lines_joining         (u_line_ctrl.joining_q),
  .lines_clear           (u_line_ctrl.clear_q),
  .batch_start           (u_line_ctrl.batch_start_q),
  .apb_complete          (u_regs.apb_complete),
  .wr_line_cmd           (u_regs.wr_line_cmd),
  .sel_tone_scale        (u_regs.sel_tone_scale_q),
  .sel_tone_count        (u_regs.sel_tone_count_q),
  .sel_host_cmd          (u_regs.sel_host_cmd_q),
  .host_busy             (u_regs.host_busy),
  .counter_clear         (u_regs.counter_clear),
  .event_raise           (u_regs.event_raise),
  .event_clear           (u_regs.event_clear),
  .ing_reg_symbol        (ing_reg_symbol),
  .ing_reg_malformed     (ing_reg_malformed),
  .ef_reg_overrun        (ef_reg_overrun),
  .store_reg_epoch       (store_reg_epoch),
  .canc_reg_busy         (canc_reg_busy),
  .canc_reg_sat_count    (canc_reg_sat_count),
  .store_reg_fill_busy   (store_reg_fill_busy),
  .fill_active           (u_coef_store.u_host.fill_q),
  .canc_store_rd_en      (canc_store_rd_en),
  .ing_store_flight_start(ing_store_flight_start),
  .ing_store_flight_tone (ing_store_flight_tone),
  .flight_valid          (u_coef_store.flight_all_valid),
  .flight_tone           (u_coef_store.flight_all_tone),
  .commit_pending        (u_coef_store.u_flight.pending_q),
  .commit_req            (upd_store_commit_req),
  .commit_req_tone       (upd_store_commit_tone),
  .host_waiting          (u_coef_store.u_host.host_waiting),
  .host_write            (reg_store_host_write),
  .host_ram              (reg_store_host_ram),
  .host_tone             (u_coef_store.u_host.host_tone),
  .store_reg_host_done   (store_reg_host_done),
  .ef_store_wr_en        (ef_store_wr_en),
  .pass_active           (upd_all_pass_active),
  .commit_below          (upd_store_commit_below),
  .read_below            (upd_store_read_below),
  .feq_saturated         (u_feq.g_lane[0].unused_sat_re || u_feq.g_lane[0].unused_sat_im),
  .tone_emit             (u_canceller.u_out.tone_emit),
  .tone_scale            (u_canceller.u_out.tone_event.scale),
  .line_stats            (mon_reg_stats)
);
