// ============================================================================
// sir_eq_fir.v : eight-tap complex FIR, multipliers shared over two clocks
// ============================================================================

module sir_eq_fir (
    input  wire            clk,
    input  wire            in_first,
    input  wire [8*36-1:0] coefs,
    input  wire [8*32-1:0] window,
    output reg  [    15:0] y_i,
    output reg  [    15:0] y_q
);

  // Inputs are at least two clocks apart. Taps 0 to 3 are multiplied in the
  // first clock after an input, while in_first is set, and taps 4 to 7 in
  // the second, so coefs and window must hold for both clocks.
  localparam integer NHALF = 4;
  localparam integer COEF_W = 18;  // top bits of a tap, unit 2^14
  localparam integer SMP_W = 16;
  localparam integer PROD_W = COEF_W + SMP_W;
  localparam integer SUM_W = PROD_W + 4;
  localparam integer COEF_FRAC = 14;
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 <<< (COEF_FRAC - 1);
  localparam signed [SUM_W-COEF_FRAC-1:0] SMP_MAX = 32767;
  localparam signed [SUM_W-COEF_FRAC-1:0] SMP_MIN = -32768;

  // --------------------------------------------------------------------------
  // Products, first half then second half
  // --------------------------------------------------------------------------
  // Each multiplier slot is a module of its own, so it is laid out once.
  wire signed [SUM_W-1:0] comb_re[0:NHALF-1];
  wire signed [SUM_W-1:0] comb_im[0:NHALF-1];

  genvar g;

  generate
    for (g = 0; g < NHALF; g = g + 1) begin : g_prod
      sir_eq_fir_tap u_tap (
          .clk        (clk),
          .in_first   (in_first),
          .coef_first (coefs[g*36+:36]),
          .coef_second(coefs[(g+NHALF)*36+:36]),
          .smp_first  (window[g*32+:32]),
          .smp_second (window[(g+NHALF)*32+:32]),
          .comb_re    (comb_re[g]),
          .comb_im    (comb_im[g])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Adder tree, the first half is summed one clock ahead of the second
  // --------------------------------------------------------------------------
  reg signed [SUM_W-1:0] pair_re  [0:1];
  reg signed [SUM_W-1:0] pair_im  [0:1];
  reg signed [SUM_W-1:0] first_re;
  reg signed [SUM_W-1:0] first_im;

  always @(posedge clk) begin
    pair_re[0] <= comb_re[0] + comb_re[1];
    pair_re[1] <= comb_re[2] + comb_re[3];
    pair_im[0] <= comb_im[0] + comb_im[1];
    pair_im[1] <= comb_im[2] + comb_im[3];
    first_re   <= pair_re[0] + pair_re[1];
    first_im   <= pair_im[0] + pair_im[1];
  end

  // --------------------------------------------------------------------------
  // Final sum, round and saturate
  // --------------------------------------------------------------------------
  // rounding drops the fraction bits
  wire signed [SUM_W-1:0] re_sum = first_re + pair_re[0] + pair_re[1] + ROUND_HALF;
  wire signed [SUM_W-1:0] im_sum = first_im + pair_im[0] + pair_im[1] + ROUND_HALF;
  wire signed [SUM_W-COEF_FRAC-1:0] re_round = re_sum[SUM_W-1:COEF_FRAC];
  wire signed [SUM_W-COEF_FRAC-1:0] im_round = im_sum[SUM_W-1:COEF_FRAC];

  always @(posedge clk) begin
    if (re_round > SMP_MAX) begin
      y_i <= SMP_MAX[SMP_W-1:0];
    end else if (re_round < SMP_MIN) begin
      y_i <= SMP_MIN[SMP_W-1:0];
    end else begin
      y_i <= re_round[SMP_W-1:0];
    end
    if (im_round > SMP_MAX) begin
      y_q <= SMP_MAX[SMP_W-1:0];
    end else if (im_round < SMP_MIN) begin
      y_q <= SMP_MIN[SMP_W-1:0];
    end else begin
      y_q <= im_round[SMP_W-1:0];
    end
  end

endmodule
