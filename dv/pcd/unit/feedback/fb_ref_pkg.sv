// ============================================================================
// fb_ref_pkg.sv : reference of the feedback arithmetic
// ============================================================================

package fb_ref_pkg;

  import cwk_pcd_pkg::*;

  typedef logic [DATA_W-1:0] word_t;
  typedef word_t set_words_t[FB_STRIDE];

  // wrap direction of each part (1 up, -1 down, 0 none) and saturation of
  // each row, for the cover points
  typedef struct {
    longint re[MAX_LINES];
    longint im[MAX_LINES];
    int     wrap_re[MAX_LINES];
    int     wrap_im[MAX_LINES];
    bit     saturated[MAX_LINES];
  } vset_t;

  // wrap and saturation events seen by the reference, per code
  typedef struct {
    int wrapped_re[16];
    int wrapped_im[16];
    int saturated;
    int rows;
  } ref_stats_t;

  // ==========================================================================
  // Integer helpers
  // ==========================================================================
  function automatic longint round_even(input longint value, input int shift);
    longint quotient;
    longint remainder;
    longint half;
    quotient  = value >>> shift;
    remainder = value - (quotient <<< shift);
    half      = longint'(1) <<< (shift - 1);
    if (remainder > half || (remainder == half && quotient[0])) begin
      quotient++;
    end
    return quotient;
  endfunction

  function automatic longint saturate(input longint value, input int width);
    longint top;
    top = (longint'(1) <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic longint wrap(input longint value, input int width);
    longint span;
    longint low;
    span = longint'(1) <<< width;
    low  = value & (span - 1);
    if (low >= (span >>> 1)) begin
      low -= span;
    end
    return low;
  endfunction

  function automatic longint part16(input logic [15:0] bits);
    return longint'(signed'(bits));
  endfunction

  // ==========================================================================
  // Coefficient set layout
  // ==========================================================================
  function automatic int row_base(input int row);
    return fb_row_base(row);
  endfunction

  function automatic int order_line(input word_t header, input int position);
    return int'(header[LINE_W*position+:LINE_W]);
  endfunction

  function automatic int header_scale_b(input word_t header);
    return int'(header[74:72]);
  endfunction

  function automatic int header_scale_p(input word_t header);
    return int'(header[78:76]);
  endfunction

  function automatic int header_tag(input word_t header);
    return int'(header[71:64]);
  endfunction

  // B of row k against order position m < k
  function automatic void b_coef(input set_words_t words, input int row, input int position,
                                 output longint coef_re, output longint coef_im);
    word_t word;
    int    lane;
    word    = words[row_base(row) + position / NUM_LANES];
    lane    = position % NUM_LANES;
    coef_re = part16(word[32*lane+:16]);
    coef_im = part16(word[32*lane+16+:16]);
  endfunction

  // ==========================================================================
  // One tone
  // ==========================================================================
  // u and v are in line coordinates; v is in quarter LSB.
  function automatic void tone_v(input set_words_t words, input int u_re[MAX_LINES],
                                 input int u_im[MAX_LINES], input int code[MAX_LINES],
                                 input logic [MAX_LINES-1:0] effective, input bit linear,
                                 output vset_t v, inout ref_stats_t stats);
    /*verilator no_inline_task*/
    int     rows;
    int     line;
    int     other;
    int     scale_b;
    int     width_re;
    int     width_im;
    longint coef_re;
    longint coef_im;
    longint sum_re;
    longint sum_im;
    longint w_re;
    longint w_im;
    scale_b = header_scale_b(words[0]);
    rows    = NUM_LINES;
    for (int i = 0; i < MAX_LINES; i++) begin
      v.re[i]        = 0;
      v.im[i]        = 0;
      v.wrap_re[i]   = 0;
      v.wrap_im[i]   = 0;
      v.saturated[i] = 1'b0;
    end

    for (int k = 0; k < rows; k++) begin
      line = order_line(words[0], k);
      if (!effective[line]) begin
        v.re[line] = 4 * longint'(u_re[line]);
        v.im[line] = 4 * longint'(u_im[line]);
        continue;
      end

      // row sum over earlier effective rows
      sum_re = 0;
      sum_im = 0;
      for (int m = 0; m < k; m++) begin
        other = order_line(words[0], m);
        if (!effective[other]) continue;
        b_coef(words, k, m, coef_re, coef_im);
        sum_re += coef_re * v.re[other] - coef_im * v.im[other];
        sum_im += coef_re * v.im[other] + coef_im * v.re[other];
      end
      w_re = 4 * longint'(u_re[line]) - round_even(sum_re, COEF_FRAC + scale_b);
      w_im = 4 * longint'(u_im[line]) - round_even(sum_im, COEF_FRAC + scale_b);
      stats.rows++;

      // modulo or saturation
      if (linear || code[line] < 2) begin
        v.re[line] = saturate(w_re, V_W);
        v.im[line] = saturate(w_im, V_W);
        v.saturated[line] = v.re[line] != w_re || v.im[line] != w_im;
        if (v.saturated[line]) stats.saturated++;
      end else begin
        width_re   = (code[line] + 1) / 2 + MOD_BASE + 1;
        width_im   = code[line] / 2 + MOD_BASE + 1;
        v.re[line] = wrap(w_re, width_re);
        v.im[line] = wrap(w_im, width_im);
        v.wrap_re[line] = (v.re[line] > w_re) ? 1 : (v.re[line] < w_re) ? -1 : 0;
        v.wrap_im[line] = (v.im[line] > w_im) ? 1 : (v.im[line] < w_im) ? -1 : 0;
        if (v.re[line] != w_re) stats.wrapped_re[code[line]]++;
        if (v.im[line] != w_im) stats.wrapped_im[code[line]]++;
      end
    end
  endfunction

endpackage
