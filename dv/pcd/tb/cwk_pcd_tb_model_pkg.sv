// ============================================================================
// cwk_pcd_tb_model_pkg.sv : precoder reference model calls over DPI-C
// ============================================================================

package cwk_pcd_tb_model_pkg;

  import cwk_pcd_pkg::*;
  import cwk_pcd_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Codes
  // --------------------------------------------------------------------------
  localparam int MODEL_RAM_FB = 0;
  localparam int MODEL_RAM_FF = 1;
  localparam int MODEL_OK = 0;
  localparam int MODEL_SLVERR = 1;
  localparam int MODEL_POP_EMPTY = 0;
  localparam int MODEL_POP_BEAT = 1;
  localparam int MODEL_POP_UNRESOLVED = -1;
  localparam int MODEL_BEAT_START = 1;
  localparam int MODEL_BEAT_ABORT = 2;
  localparam int MODEL_BEAT_SYMBOL = 4;
  localparam int MODEL_BEAT_MALFORMED = 8;
  localparam int MODEL_PKT_MORE = 0;
  localparam int MODEL_PKT_ACCEPTED = 1;
  localparam int MODEL_PKT_DROPPED = 2;

  // --------------------------------------------------------------------------
  // Imports
  // --------------------------------------------------------------------------
  import "DPI-C" function void pcd_model_init(
    input int num_lines,
    input int max_tones
  );
  import "DPI-C" function void pcd_model_reset();
  import "DPI-C" function void pcd_model_fill_done();
  import "DPI-C" function int pcd_model_size(input int what);
  import "DPI-C" function int pcd_model_image_word(
    input  int              ram,
    input  int              addr,
    output bit [DATA_W-1:0] word
  );

  import "DPI-C" function int pcd_model_data_beat(
    input bit [    DATA_W-1:0] data,
    input bit [TUSER_IN_W-1:0] tuser,
    input int                  tlast
  );
  import "DPI-C" function int pcd_model_started_tone();
  import "DPI-C" function int pcd_model_started_tag();
  import "DPI-C" function int pcd_model_header_read(input int tone);
  import "DPI-C" function int pcd_model_coef_beat(
    input bit [DATA_W-1:0] word,
    input int              tlast
  );
  import "DPI-C" function int pcd_model_pop_beat(
    output bit [     DATA_W-1:0] data,
    output bit [TUSER_OUT_W-1:0] tuser,
    output int                   tlast
  );
  import "DPI-C" function int pcd_model_pending_beats();
  import "DPI-C" function int pcd_model_outstanding_packets();
  import "DPI-C" function void pcd_model_commits_done();

  import "DPI-C" function int pcd_model_apb_write(
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function int pcd_model_apb_read(
    input  int addr,
    output int data,
    output int mask
  );
  import "DPI-C" function int pcd_model_irq();
  import "DPI-C" function void pcd_model_host_done();

  import "DPI-C" function int pcd_model_error_count();
  import "DPI-C" function string pcd_model_last_error();

  // --------------------------------------------------------------------------
  // Double-precision channel
  // --------------------------------------------------------------------------
  import "DPI-C" function int pcd_dpi_chan_new(
    input int  num_lines,
    input int  tones,
    input int  seed,
    input real fext_lo_db,
    input real fext_hi_db
  );
  import "DPI-C" function void pcd_dpi_chan_free();
  import "DPI-C" function int pcd_dpi_chan_packet(
    input  int              tone,
    input  int              tag,
    input  int              beat,
    output bit [DATA_W-1:0] word
  );
  import "DPI-C" function void pcd_dpi_chan_points(
    input  int        tone,
    output bit [511:0] data,
    output bit [ 63:0] codes
  );
  import "DPI-C" function void pcd_dpi_chan_receive(
    input int         tone,
    input bit [511:0] data
  );
  import "DPI-C" function void pcd_dpi_chan_result(
    output real pairs_at_45db,
    output real excess_db_mean,
    output real excess_db_p95,
    output real excess_db_worst
  );

  // --------------------------------------------------------------------------
  // Wrappers for the agents
  // --------------------------------------------------------------------------
  // A reset can reach the scoreboard before the test has sized the model.
  bit model_ready = 1'b0;

  function automatic void model_start();
    pcd_model_init(NUM_LINES, MAX_TONES);
    model_ready = 1'b1;
  endfunction

  function automatic void model_reset();
    if (model_ready) pcd_model_reset();
  endfunction

  function automatic logic [DATA_W-1:0] model_image(input int ram, input int unsigned address);
    bit [DATA_W-1:0] word;
    void'(pcd_model_image_word(ram, int'(address), word));
    return word;
  endfunction

endpackage
