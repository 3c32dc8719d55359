// ============================================================================
// cwk_vce_tb_model_pkg.sv : reference model calls over DPI-C
// ============================================================================

package cwk_vce_tb_model_pkg;

  import cwk_vce_pkg::*;
  import cwk_vce_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Return codes
  // --------------------------------------------------------------------------
  localparam int MODEL_RAM_COEF = 0;
  localparam int MODEL_RAM_TAP = 1;
  localparam int MODEL_OK = 0;
  localparam int MODEL_SLVERR = 1;
  localparam int MODEL_UNCHECKED = 2;
  localparam int MODEL_POP_EMPTY = 0;
  localparam int MODEL_POP_BEAT = 1;
  localparam int MODEL_POP_BAD_TAG = -1;

  // --------------------------------------------------------------------------
  // Imports
  // --------------------------------------------------------------------------
  import "DPI-C" function void cwk_model_init(
    input int num_lines,
    input int max_tones,
    input int join_en,
    input int feq_track_en,
    input int seed
  );
  import "DPI-C" function void cwk_model_reset();
  import "DPI-C" function void cwk_model_set_join_built(input int built);
  import "DPI-C" function void cwk_model_ram_init_word(
    input  int              ram,
    input  int              addr,
    output bit [DATA_W-1:0] word
  );

  import "DPI-C" function int cwk_model_apb_write(
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function void cwk_model_apb_write_outcome(input int pslverr_seen);
  import "DPI-C" function int cwk_model_apb_read_mask(
    input  int addr,
    output int data,
    output int mask
  );
  import "DPI-C" function int cwk_model_irq();

  import "DPI-C" function void cwk_model_ram_write(
    input int              ram,
    input int              addr,
    input bit [DATA_W-1:0] word
  );
  import "DPI-C" function void cwk_model_ram_read(
    input  int              ram,
    input  int              addr,
    output bit [DATA_W-1:0] word
  );
  import "DPI-C" function int cwk_model_ram_read_next(
    input  int              ram,
    input  int              addr,
    output bit [DATA_W-1:0] word
  );

  import "DPI-C" function int cwk_model_push_beat(
    input bit [    DATA_W-1:0] data,
    input bit [TUSER_IN_W-1:0] tuser,
    input int                  tlast
  );
  import "DPI-C" function int cwk_model_pop_beat(
    input  int                   epoch_seen,
    output bit [     DATA_W-1:0] data,
    output bit [TUSER_OUT_W-1:0] tuser,
    output int                   tlast
  );
  import "DPI-C" function int cwk_model_pending_beats();

  import "DPI-C" function int cwk_model_pass_pending();
  import "DPI-C" function void cwk_model_ram_port_write(
    input int              ram,
    input int              addr,
    input bit [DATA_W-1:0] word
  );
  import "DPI-C" function void cwk_model_zero_fill_done();
  import "DPI-C" function void cwk_model_host_done();
  import "DPI-C" function void cwk_model_clock();

  import "DPI-C" function int cwk_model_epoch();
  import "DPI-C" function int cwk_model_effective();
  import "DPI-C" function int cwk_model_line_state(input int line);
  import "DPI-C" function int cwk_model_lane_cycles();
  import "DPI-C" function int cwk_model_error_count();
  import "DPI-C" function string cwk_model_last_error();

  // --------------------------------------------------------------------------
  // Channel generator, residual measure and double-precision run
  // --------------------------------------------------------------------------
  localparam int CHAN_DESIGN = 0;
  localparam int CHAN_DOUBLE = 1;
  localparam int CHAN_IDEAL = 2;

  import "DPI-C" function void cwk_chan_init(
    input int  seed,
    input int  num_lines,
    input int  tones,
    input real fext_db_min,
    input real fext_db_max,
    input real noise_db,
    input real signal_amplitude
  );
  import "DPI-C" function void cwk_chan_set_pilot(
    input int pilot_seed,
    input int pilot_shift,
    input int sync_log2
  );
  import "DPI-C" function void cwk_chan_set_silent(input int line_mask);
  import "DPI-C" function void cwk_chan_set_impulse(
    input int  line_mask,
    input real fraction,
    input real level_db
  );
  import "DPI-C" function int cwk_chan_impulse_hit(
    input int symbol,
    input int line
  );
  import "DPI-C" function int cwk_chan_tap(
    input int line,
    input int tone
  );
  import "DPI-C" function int cwk_chan_beat(
    input  int              symbol,
    input  int              tone,
    input  int              group,
    input  int              sync,
    input  int              k,
    output bit [DATA_W-1:0] data
  );
  import "DPI-C" function int cwk_chan_ideal_coef(
    input int i,
    input int j,
    input int tone,
    input int scale
  );
  import "DPI-C" function int cwk_chan_first_order_coef(
    input int  i,
    input int  j,
    input int  tone,
    input int  scale,
    input real fraction
  );
  import "DPI-C" function void cwk_chan_set_effective(input int line_mask);
  import "DPI-C" function void cwk_chan_load_tap_word(
    input int              tone,
    input int              group,
    input bit [DATA_W-1:0] data
  );
  import "DPI-C" function void cwk_chan_set_scale(
    input int group,
    input int scale
  );
  import "DPI-C" function void cwk_chan_load_coef_word(
    input int              tone,
    input int              word,
    input bit [DATA_W-1:0] data
  );
  import "DPI-C" function real cwk_chan_residual_db(
    input int source,
    input int line,
    input int tone
  );
  import "DPI-C" function real cwk_chan_fraction_below(
    input int  source,
    input real limit_db
  );
  import "DPI-C" function real cwk_chan_mean_residual_db(input int source);
  import "DPI-C" function real cwk_chan_line_residual_db(
    input int source,
    input int line
  );
  import "DPI-C" function void cwk_chan_dbl_config_from_model();
  import "DPI-C" function void cwk_chan_dbl_reset(input int start);
  import "DPI-C" function int cwk_chan_dbl_sync(
    input int symbol,
    input int effective,
    input int joining,
    input int overrun
  );
  import "DPI-C" function real cwk_chan_dbl_energy_db(input int line);
  import "DPI-C" function void cwk_chan_dbl_fold(
    input int line,
    input int active_mask
  );

  // --------------------------------------------------------------------------
  // Wrappers for the agents
  // --------------------------------------------------------------------------
  // A reset can reach the scoreboard before the test has sized the model.
  bit model_ready = 1'b0;

  function automatic void model_start(input int unsigned seed);
    cwk_model_init(NUM_LINES, MAX_TONES, int'(JOIN_EN), int'(FEQ_TRACK_EN), int'(seed));
    if ($test$plusargs("JOIN_BUILT")) cwk_model_set_join_built(1);
    model_ready = 1'b1;
  endfunction

  function automatic void model_reset();
    if (model_ready) cwk_model_reset();
  endfunction

  function automatic logic [DATA_W-1:0] model_ram_init_word(input int ram,
                                                            input int unsigned address);
    bit [DATA_W-1:0] word;
    cwk_model_ram_init_word(ram, int'(address), word);
    return word;
  endfunction

  function automatic void model_ingress(input in_beat_t beat);
    void'(cwk_model_push_beat(beat.data, beat.user, int'(beat.last)));
  endfunction

  // Returns the pop result and the expected beat
  function automatic int model_egress(input logic [EPOCH_W-1:0] epoch_seen,
                                      output out_beat_t expected);
    bit [     DATA_W-1:0] data;
    bit [TUSER_OUT_W-1:0] user;
    int                   last;
    int                   result;
    result        = cwk_model_pop_beat(int'(epoch_seen), data, user, last);
    expected.data = data;
    expected.user = user;
    expected.last = last != 0;
    return result;
  endfunction

endpackage
