// ============================================================================
// canc_ref_pkg.sv : behavioural reference of the canceller arithmetic
// ============================================================================

package canc_ref_pkg;

  import cwk_vce_pkg::NUM_LINES;
  import cwk_vce_pkg::NUM_BEATS;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int LINES_MAX = 16;
  localparam int LANES = 4;
  localparam int G = NUM_BEATS;
  localparam int PER_BEAT = 4 * G - 1;
  localparam int WORDS = G * PER_BEAT;

  typedef longint cplx_t[2];

  // ==========================================================================
  // Arithmetic
  // ==========================================================================
  // value / 2^n, nearest, ties to even
  function automatic longint round_even(input longint value, input int n);
    longint quotient;
    longint remainder;
    longint half;
    if (n == 0) begin
      return value;
    end
    quotient  = value >>> n;
    remainder = value - (quotient <<< n);
    half      = 64'sd1 <<< (n - 1);
    if (remainder > half) begin
      return quotient + 1;
    end
    if (remainder < half) begin
      return quotient;
    end
    return (quotient % 2 == 0) ? quotient : quotient + 1;
  endfunction

  function automatic longint clamp(input longint value, input int width, output bit clamped);
    longint top;
    longint bottom;
    top     = (64'sd1 <<< (width - 1)) - 1;
    bottom  = -(64'sd1 <<< (width - 1));
    clamped = (value > top) || (value < bottom);
    if (value > top) begin
      return top;
    end
    if (value < bottom) begin
      return bottom;
    end
    return value;
  endfunction

  function automatic longint sext(input logic [63:0] bits, input int width);
    longint value;
    value = longint'(bits << (64 - width));
    return value >>> (64 - width);
  endfunction

  // ==========================================================================
  // Coefficient layout
  // ==========================================================================
  // Word w = b x (4G-1) + c, lane k: d = 4b + k, p skips d,
  // output line 4 floor(p/4) + k, input line 4b + (p mod 4).
  function automatic void word_pair(input int word, input int lane, output int out_line,
                                    output int in_line);
    int beat;
    int cycle;
    int diagonal;
    int pair;
    beat     = word / PER_BEAT;
    cycle    = word % PER_BEAT;
    diagonal = 4 * beat + lane;
    pair     = (cycle < diagonal) ? cycle : cycle + 1;
    out_line = 4 * (pair / 4) + lane;
    in_line  = 4 * beat + (pair % 4);
  endfunction

  // Every off-diagonal pair of the 4G lines must appear exactly once.
  function automatic bit layout_complete();
    int seen[LINES_MAX][LINES_MAX];
    int out_line;
    int in_line;
    foreach (seen[i, j]) seen[i][j] = 0;
    for (int word = 0; word < WORDS; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        word_pair(word, lane, out_line, in_line);
        if ((out_line >= 4 * G) || (in_line >= 4 * G) || (out_line == in_line)) begin
          return 1'b0;
        end
        seen[out_line][in_line]++;
      end
    end
    for (int i = 0; i < 4 * G; i++) begin
      for (int j = 0; j < 4 * G; j++) begin
        if ((i != j) && (seen[i][j] != 1)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // One tone
  // ==========================================================================
  // z: 17-bit parts of line i at [34i+16:34i] (real) and [34i+33:34i+17].
  // words: the tone's coefficient words. Returns y as 16-bit samples.
  function automatic void tone_outputs(
      input logic [16*34-1:0] z_bits, input logic [127:0] words[], input logic [15:0] effective,
      input int scale, output logic [16*32-1:0] y_bits, output bit [15:0] saturated);
    longint        z_re      [LINES_MAX];
    longint        z_im      [LINES_MAX];
    longint        c_re      [LINES_MAX] [LINES_MAX];
    longint        c_im      [LINES_MAX] [LINES_MAX];
    longint        acc_re;
    longint        acc_im;
    longint        y_re;
    longint        y_im;
    logic   [63:0] y_re_bits;
    logic   [63:0] y_im_bits;
    bit            sat_re;
    bit            sat_im;
    int            out_line;
    int            in_line;
    logic   [31:0] coef;

    for (int line = 0; line < LINES_MAX; line++) begin
      z_re[line] = sext(64'(z_bits[34*line+:17]), 17);
      z_im[line] = sext(64'(z_bits[34*line+17+:17]), 17);
    end
    foreach (c_re[i, j]) begin
      c_re[i][j] = 0;
      c_im[i][j] = 0;
    end
    for (int word = 0; word < WORDS; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        word_pair(word, lane, out_line, in_line);
        coef = words[word][32*lane+:32];
        c_re[out_line][in_line] = sext(64'(coef[15:0]), 16);
        c_im[out_line][in_line] = sext(64'(coef[31:16]), 16);
      end
    end

    y_bits    = '0;
    saturated = '0;
    for (int i = 0; i < NUM_LINES; i++) begin
      acc_re = 0;
      acc_im = 0;
      for (int j = 0; j < NUM_LINES; j++) begin
        if ((i != j) && effective[i] && effective[j]) begin
          acc_re += c_re[i][j] * z_re[j] - c_im[i][j] * z_im[j];
          acc_im += c_re[i][j] * z_im[j] + c_im[i][j] * z_re[j];
        end
      end
      y_re                = clamp(z_re[i] + round_even(acc_re, 15 + scale), 16, sat_re);
      y_im                = clamp(z_im[i] + round_even(acc_im, 15 + scale), 16, sat_im);
      y_re_bits           = 64'(y_re);
      y_im_bits           = 64'(y_im);
      y_bits[32*i+:16]    = y_re_bits[15:0];
      y_bits[32*i+16+:16] = y_im_bits[15:0];
      saturated[i]        = sat_re || sat_im;
    end
  endfunction

endpackage
