// ============================================================================
// cwk_pcd_fb_cover.sv : modulo and saturation cover points of the feedback
// ============================================================================

module cwk_pcd_fb_cover (
  input logic        clk,
  input logic        rst_n,
  input logic [15:0] wrap_re_up,
  input logic [15:0] wrap_re_down,
  input logic [15:0] wrap_im_up,
  input logic [15:0] wrap_im_down,
  input logic        linear_sat
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Modulo wrap of every code 2 to 15
  // ==========================================================================
  // The feedback unit testbench sets a code's bit when a row of that code
  // wrapped in that direction and the unit's v matched the reference.
  c_fb_wrap_re_up :
  cover property (&wrap_re_up[15:2]);

  c_fb_wrap_re_down :
  cover property (&wrap_re_down[15:2]);

  c_fb_wrap_im_up :
  cover property (&wrap_im_up[15:2]);

  c_fb_wrap_im_down :
  cover property (&wrap_im_down[15:2]);

  // ==========================================================================
  // Saturation
  // ==========================================================================
  c_fb_linear_row_sat :
  cover property (linear_sat);

  // Codes still missing at the end, for the log
  final begin
    for (int code = 2; code < 16; code++) begin
      if (!wrap_re_up[code] || !wrap_re_down[code] || !wrap_im_up[code] || !wrap_im_down[code]) begin
        $display("cover: code %0d wrapped re up %0b down %0b, im up %0b down %0b", code,
                 wrap_re_up[code], wrap_re_down[code], wrap_im_up[code], wrap_im_down[code]);
      end
    end
  end

endmodule
