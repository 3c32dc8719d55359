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
  localparam int MODEL_OVERRUN_MODEL = -1;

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
  import "DPI-C" function int cwk_model_pass_done();
  import "DPI-C" function void cwk_model_expect_overrun(input int mode);
  import "DPI-C" function void cwk_model_zero_fill_done();
  import "DPI-C" function void cwk_model_host_done();

  import "DPI-C" function int cwk_model_epoch();
  import "DPI-C" function int cwk_model_effective();
  import "DPI-C" function int cwk_model_line_state(input int line);
  import "DPI-C" function int cwk_model_lane_cycles();
  import "DPI-C" function int cwk_model_error_count();
  import "DPI-C" function string cwk_model_last_error();

  // --------------------------------------------------------------------------
  // Wrappers for the agents
  // --------------------------------------------------------------------------
  // A reset can reach the scoreboard before the test has sized the model.
  bit model_ready = 1'b0;

  function automatic void model_start(input int unsigned seed);
    cwk_model_init(NUM_LINES, MAX_TONES, int'(JOIN_EN), int'(FEQ_TRACK_EN), int'(seed));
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
