// ============================================================================
// sir_timing_farrow.v : cubic Lagrange Farrow interpolator, one rail
// ============================================================================
// Coefficients are kept as integers scaled by six, and the 1/6 is applied
// once after the last Horner product.

module sir_timing_farrow (
    input  wire               clk,
    input  wire signed [15:0] x0_s5,
    input  wire signed [15:0] x1_s5,
    input  wire signed [15:0] x2_s5,
    input  wire signed [15:0] x3_s5,
    input  wire        [15:0] mu_s5,
    output wire signed [15:0] y_s13
);

  localparam integer FRAC_W = 4;
  localparam signed [15:0] ONE_SIXTH = 16'sd10923;  // round(2^16 / 6)

  // --------------------------------------------------------------------------
  // Coefficients
  // --------------------------------------------------------------------------
  wire signed [20:0] x0_w = {{5{x0_s5[15]}}, x0_s5};
  wire signed [20:0] x1_w = {{5{x1_s5[15]}}, x1_s5};
  wire signed [20:0] x2_w = {{5{x2_s5[15]}}, x2_s5};
  wire signed [20:0] x3_w = {{5{x3_s5[15]}}, x3_s5};

  reg signed  [20:0] c3_s6;
  reg signed  [20:0] c2_s6;
  reg signed  [20:0] c1_s6;
  reg signed  [15:0] x1_s6;
  reg         [15:0] mu_s6;

  always @(posedge clk) begin
    c3_s6 <= x3_w - x0_w + 21'sd3 * (x1_w - x2_w);
    c2_s6 <= 21'sd3 * (x0_w + x2_w - (x1_w <<< 1));
    c1_s6 <= 21'sd6 * x2_w - (x0_w <<< 1) - 21'sd3 * x1_w - x3_w;
    x1_s6 <= x1_s5;
    mu_s6 <= mu_s5;
  end

  // --------------------------------------------------------------------------
  // Horner, cubic term
  // --------------------------------------------------------------------------
  wire signed [16:0] mu_signed_s6 = {1'b0, mu_s6};
  wire signed [37:0] p3_s6 = c3_s6 * mu_signed_s6;

  reg signed  [37:0] p3_s7;
  reg signed  [20:0] c2_s7;
  reg signed  [20:0] c1_s7;
  reg signed  [15:0] x1_s7;
  reg         [15:0] mu_s7;

  always @(posedge clk) begin
    p3_s7 <= p3_s6;
    c2_s7 <= c2_s6;
    c1_s7 <= c1_s6;
    x1_s7 <= x1_s6;
    mu_s7 <= mu_s6;
  end

  wire signed [25:0] p3_sh_s7 = p3_s7[37:12];
  wire signed [25:0] c2_sh_s7 = {c2_s7[20], c2_s7, {FRAC_W{1'b0}}};

  reg signed  [26:0] h2_s8;
  reg signed  [20:0] c1_s8;
  reg signed  [15:0] x1_s8;
  reg         [15:0] mu_s8;

  always @(posedge clk) begin
    h2_s8 <= p3_sh_s7 + c2_sh_s7;
    c1_s8 <= c1_s7;
    x1_s8 <= x1_s7;
    mu_s8 <= mu_s7;
  end

  // --------------------------------------------------------------------------
  // Horner, quadratic term
  // --------------------------------------------------------------------------
  wire signed [16:0] mu_signed_s8 = {1'b0, mu_s8};
  wire signed [43:0] p2_s8 = h2_s8 * mu_signed_s8;

  reg signed  [43:0] p2_s9;
  reg signed  [20:0] c1_s9;
  reg signed  [15:0] x1_s9;
  reg         [15:0] mu_s9;

  always @(posedge clk) begin
    p2_s9 <= p2_s8;
    c1_s9 <= c1_s8;
    x1_s9 <= x1_s8;
    mu_s9 <= mu_s8;
  end

  wire signed [27:0] p2_sh_s9 = p2_s9[43:16];
  wire signed [27:0] c1_sh_s9 = {{3{c1_s9[20]}}, c1_s9, {FRAC_W{1'b0}}};

  reg signed  [28:0] h1_s10;
  reg signed  [15:0] x1_s10;
  reg         [15:0] mu_s10;

  always @(posedge clk) begin
    h1_s10 <= p2_sh_s9 + c1_sh_s9;
    x1_s10 <= x1_s9;
    mu_s10 <= mu_s9;
  end

  // --------------------------------------------------------------------------
  // Horner, linear term and scale by 1/6
  // --------------------------------------------------------------------------
  wire signed [16:0] mu_signed_s10 = {1'b0, mu_s10};
  wire signed [45:0] p1_s10 = h1_s10 * mu_signed_s10;

  reg signed  [29:0] p1_s11;
  reg signed  [15:0] x1_s11;

  always @(posedge clk) begin
    p1_s11 <= p1_s10[45:16];
    x1_s11 <= x1_s10;
  end

  wire signed [45:0] sc_s11 = p1_s11 * ONE_SIXTH;

  reg signed  [29:0] sc_s12;
  reg signed  [15:0] x1_s12;

  always @(posedge clk) begin
    sc_s12 <= sc_s11[45:16];
    x1_s12 <= x1_s11;
  end

  // --------------------------------------------------------------------------
  // Sum, round and saturate
  // --------------------------------------------------------------------------
  wire signed [31:0] sum_s12 = {{12{x1_s12[15]}}, x1_s12, {FRAC_W{1'b0}}} +
                               {{2{sc_s12[29]}}, sc_s12} + 32'sd8;
  wire signed [27:0] rnd_s12 = sum_s12[31:4];
  wire pos_s12 = (rnd_s12 > 28'sd32767);
  wire neg_s12 = (rnd_s12 < -28'sd32768);

  reg signed [15:0] y_s13_q;

  always @(posedge clk) begin
    if (pos_s12) begin
      y_s13_q <= 16'sh7FFF;
    end else if (neg_s12) begin
      y_s13_q <= -16'sh8000;
    end else begin
      y_s13_q <= rnd_s12[15:0];
    end
  end

  wire unused_bits = ^{p3_s7[11:0], p2_s9[15:0], p1_s10[15:0], sc_s11[15:0], sum_s12[3:0]};

  assign y_s13 = y_s13_q;

endmodule
