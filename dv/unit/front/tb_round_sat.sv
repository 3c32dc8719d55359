// ============================================================================
// tb_round_sat.sv : rounding and multiplier primitive checks
// ============================================================================

module tb_round_sat;

  // --------------------------------------------------------------------------
  // Devices
  // --------------------------------------------------------------------------
  localparam int IN_W = 40;
  localparam int SHIFT_W = 5;
  localparam int ADD_W = 17;
  localparam int OUT_W = 16;

  logic signed [   IN_W-1:0] value;
  logic        [SHIFT_W-1:0] shift;
  logic signed [  ADD_W-1:0] addend;
  logic signed [  OUT_W-1:0] result;
  logic                      saturated;

  cwk_round_sat #(
      .IN_W   (IN_W),
      .SHIFT_W(SHIFT_W),
      .ADD_W  (ADD_W),
      .OUT_W  (OUT_W)
  ) u_round_sat (
      .value    (value),
      .shift    (shift),
      .addend   (addend),
      .result   (result),
      .saturated(saturated)
  );

  logic               clk;
  logic signed [15:0] a_re;
  logic signed [15:0] a_im;
  logic signed [13:0] b_re;
  logic signed [13:0] b_im;
  logic signed [30:0] p_re;
  logic signed [30:0] p_im;

  cwk_cmul #(
      .A_W(16),
      .B_W(14)
  ) u_cmul (
      .clk (clk),
      .en  (1'b1),
      .a_re(a_re),
      .a_im(a_im),
      .b_re(b_re),
      .b_im(b_im),
      .p_re(p_re),
      .p_im(p_im)
  );

  // widths of the canceller lanes and the fold (odd product), and of the
  // precoder's lanes (even product)
  logic signed [16:0] b_re_17;
  logic signed [16:0] b_im_17;
  logic signed [33:0] p_re_17;
  logic signed [33:0] p_im_17;
  logic signed [17:0] b_re_18;
  logic signed [17:0] b_im_18;
  logic signed [34:0] p_re_18;
  logic signed [34:0] p_im_18;

  cwk_cmul #(
      .A_W(16),
      .B_W(17)
  ) u_cmul_17 (
      .clk (clk),
      .en  (1'b1),
      .a_re(a_re),
      .a_im(a_im),
      .b_re(b_re_17),
      .b_im(b_im_17),
      .p_re(p_re_17),
      .p_im(p_im_17)
  );

  // the fold's three-stage form
  logic signed [33:0] p_re_17_split;
  logic signed [33:0] p_im_17_split;

  cwk_cmul #(
      .A_W   (16),
      .B_W   (17),
      .STAGES(3)
  ) u_cmul_17_split (
      .clk (clk),
      .en  (1'b1),
      .a_re(a_re),
      .a_im(a_im),
      .b_re(b_re_17),
      .b_im(b_im_17),
      .p_re(p_re_17_split),
      .p_im(p_im_17_split)
  );

  cwk_cmul #(
      .A_W(16),
      .B_W(18)
  ) u_cmul_18 (
      .clk (clk),
      .en  (1'b1),
      .a_re(a_re),
      .a_im(a_im),
      .b_re(b_re_18),
      .b_im(b_im_18),
      .p_re(p_re_18),
      .p_im(p_im_18)
  );

  // --------------------------------------------------------------------------
  // Reference rounding by remainder comparison
  // --------------------------------------------------------------------------
  function automatic longint ref_round(input longint v, input int n);
    longint q;
    longint r;
    longint half;
    if (n == 0) return v;
    q    = v >>> n;
    r    = v - (q <<< n);
    half = longint'(1) <<< (n - 1);
    if (r > half || (r == half && q[0])) q = q + 1;
    return q;
  endfunction

  function automatic longint ref_sat(input longint v, input int w);
    longint top;
    top = (longint'(1) <<< (w - 1)) - 1;
    if (v > top) return top;
    if (v < -top - 1) return -top - 1;
    return v;
  endfunction

  int errors;
  longint expected;
  longint sum;
  logic signed [30:0] exp_re[$];
  logic signed [30:0] exp_im[$];
  logic signed [33:0] exp_re_17[$];
  logic signed [33:0] exp_im_17[$];
  logic signed [33:0] exp_re_17_split[$];
  logic signed [33:0] exp_im_17_split[$];
  logic signed [34:0] exp_re_18[$];
  logic signed [34:0] exp_im_18[$];

  initial begin
    errors = 0;
    void'($urandom(7));

    // rounding: random values, edge values and every shift
    for (int i = 0; i < 200000; i++) begin
      case (i % 8)
        0: value = IN_W'(int'($urandom_range(8)) - 4);
        1: value = {1'b0, {(IN_W - 1) {1'b1}}};
        2: value = {1'b1, {(IN_W - 1) {1'b0}}};
        3: value = IN_W'(signed'({$urandom(), $urandom()}) >>> ($urandom() % 40));
        default: value = IN_W'({$urandom(), $urandom()});
      endcase
      shift  = SHIFT_W'($urandom());
      addend = ADD_W'($urandom());
      #1;
      sum = ref_round(longint'(value), (int'(shift) > 40) ? 40 : int'(shift)) + longint'(addend);
      expected = ref_sat(sum, OUT_W);
      if (longint'(result) != expected || saturated != (expected != sum)) begin
        errors++;
        if (errors < 10)
          $error(
              "round_sat v=%0d n=%0d a=%0d: got %0d sat %0b, want %0d",
              value,
              shift,
              addend,
              result,
              saturated,
              expected
          );
      end
    end

    // ties to even
    value  = 40'sd6;
    shift  = 2;
    addend = '0;
    #1;
    if (result != 2) begin
      errors++;
      $error("tie 6/4 gave %0d", result);
    end
    value = 40'sd10;
    shift = 2;
    #1;
    if (result != 2) begin
      errors++;
      $error("tie 10/4 gave %0d", result);
    end
    value = -40'sd6;
    shift = 2;
    #1;
    if (result != -2) begin
      errors++;
      $error("tie -6/4 gave %0d", result);
    end

    // multiplier: latency two, exact parts
    clk = 0;
    for (int i = 0; i < 20000; i++) begin
      a_re = 16'($urandom());
      a_im = 16'($urandom());
      b_re = 14'($urandom());
      b_im = 14'($urandom());
      b_re_17 = 17'($urandom());
      b_im_17 = 17'($urandom());
      b_re_18 = 18'($urandom());
      b_im_18 = 18'($urandom());
      if (i % 97 == 0) begin
        a_re = -16'sd32768;
        a_im = -16'sd32768;
        b_re = -14'sd8192;
        b_im = -14'sd8192;
        b_re_17 = -17'sd65536;
        b_im_17 = -17'sd65536;
        b_re_18 = -18'sd131072;
        b_im_18 = -18'sd131072;
      end else if (i % 97 == 1) begin
        a_re = -16'sd32768;
        a_im = 16'sd32767;
        b_re = 14'sd8191;
        b_im = -14'sd8192;
        b_re_17 = 17'sd65535;
        b_im_17 = -17'sd65536;
        b_re_18 = 18'sd131071;
        b_im_18 = -18'sd131072;
      end
      exp_re.push_back(31'(longint'(a_re) * b_re - longint'(a_im) * b_im));
      exp_im.push_back(31'(longint'(a_re) * b_im + longint'(a_im) * b_re));
      exp_re_17.push_back(34'(longint'(a_re) * b_re_17 - longint'(a_im) * b_im_17));
      exp_im_17.push_back(34'(longint'(a_re) * b_im_17 + longint'(a_im) * b_re_17));
      exp_re_17_split.push_back(exp_re_17[$]);
      exp_im_17_split.push_back(exp_im_17[$]);
      exp_re_18.push_back(35'(longint'(a_re) * b_re_18 - longint'(a_im) * b_im_18));
      exp_im_18.push_back(35'(longint'(a_re) * b_im_18 + longint'(a_im) * b_re_18));
      #1 clk = 1;
      #1 clk = 0;
      if (i >= 1) begin
        if (p_re != exp_re[0] || p_im != exp_im[0]) begin
          errors++;
          if (errors < 10)
            $error("cmul got %0d %0d want %0d %0d", p_re, p_im, exp_re[0], exp_im[0]);
        end
        if (p_re_17 != exp_re_17[0] || p_im_17 != exp_im_17[0]) begin
          errors++;
          if (errors < 10)
            $error(
                "cmul 16x17 got %0d %0d want %0d %0d", p_re_17, p_im_17, exp_re_17[0], exp_im_17[0]
            );
        end
        if (p_re_18 != exp_re_18[0] || p_im_18 != exp_im_18[0]) begin
          errors++;
          if (errors < 10)
            $error(
                "cmul 16x18 got %0d %0d want %0d %0d", p_re_18, p_im_18, exp_re_18[0], exp_im_18[0]
            );
        end
        if (i >= 2) begin
          if (p_re_17_split != exp_re_17_split[0] || p_im_17_split != exp_im_17_split[0]) begin
            errors++;
            if (errors < 10)
              $error(
                  "cmul 16x17, three stages, got %0d %0d want %0d %0d",
                  p_re_17_split,
                  p_im_17_split,
                  exp_re_17_split[0],
                  exp_im_17_split[0]
              );
          end
          void'(exp_re_17_split.pop_front());
          void'(exp_im_17_split.pop_front());
        end
        void'(exp_re.pop_front());
        void'(exp_im.pop_front());
        void'(exp_re_17.pop_front());
        void'(exp_im_17.pop_front());
        void'(exp_re_18.pop_front());
        void'(exp_im_18.pop_front());
      end
    end

    if (errors == 0) $display("PASS tb_round_sat");
    else $fatal(1, "FAIL tb_round_sat: %0d errors", errors);
    $finish;
  end

endmodule
