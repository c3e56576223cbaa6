// ============================================================================
// sir_eq_fir_tap.v : complex product of one FIR multiplier slot
// ============================================================================

module sir_eq_fir_tap (
    input  wire        clk,
    input  wire        in_first,
    input  wire [35:0] coef_first,
    input  wire [35:0] coef_second,
    input  wire [31:0] smp_first,
    input  wire [31:0] smp_second,
    output reg  [37:0] comb_re,
    output reg  [37:0] comb_im
);

  localparam integer COEF_W = 18;
  localparam integer SMP_W = 16;
  localparam integer PROD_W = COEF_W + SMP_W;
  localparam integer SUM_W = PROD_W + 4;

  // --------------------------------------------------------------------------
  // Operand select
  // --------------------------------------------------------------------------
  wire [35:0] coef = in_first ? coef_first : coef_second;
  wire [31:0] smp = in_first ? smp_first : smp_second;
  wire signed [COEF_W-1:0] coef_i = coef[COEF_W-1:0];
  wire signed [COEF_W-1:0] coef_q = coef[2*COEF_W-1:COEF_W];
  wire signed [SMP_W-1:0] smp_i = smp[SMP_W-1:0];
  wire signed [SMP_W-1:0] smp_q = smp[2*SMP_W-1:SMP_W];

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  reg signed [PROD_W-1:0] prod_ii;
  reg signed [PROD_W-1:0] prod_qq;
  reg signed [PROD_W-1:0] prod_iq;
  reg signed [PROD_W-1:0] prod_qi;

  always @(posedge clk) begin
    prod_ii <= coef_i * smp_i;
    prod_qq <= coef_q * smp_q;
    prod_iq <= coef_i * smp_q;
    prod_qi <= coef_q * smp_i;
  end

  // --------------------------------------------------------------------------
  // Complex combine
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    comb_re <= $signed(
        {{(SUM_W - PROD_W) {prod_ii[PROD_W-1]}}, prod_ii}
    ) - $signed(
        {{(SUM_W - PROD_W) {prod_qq[PROD_W-1]}}, prod_qq}
    );
    comb_im <= $signed(
        {{(SUM_W - PROD_W) {prod_iq[PROD_W-1]}}, prod_iq}
    ) + $signed(
        {{(SUM_W - PROD_W) {prod_qi[PROD_W-1]}}, prod_qi}
    );
  end

endmodule
