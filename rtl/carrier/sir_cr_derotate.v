// ============================================================================
// sir_cr_derotate.v : complex derotation by a table phase
// ============================================================================

module sir_cr_derotate (
    input  wire        clk,
    input  wire [ 9:0] phase,
    input  wire [15:0] in_i,
    input  wire [15:0] in_q,
    output wire [15:0] cos_q,
    output wire [15:0] sin_q,
    output reg  [15:0] out_i,
    output reg  [15:0] out_q
);

  `include "sir_defs.vh"
  `include "sir_functions.vh"

  // out = in * exp(-j*phase) four clocks after the input, cos_q and sin_q
  // two clocks after it
  localparam integer SMP_W = 16;
  localparam integer CS_W = 16;
  localparam integer CS_FRAC = 14;
  localparam integer PROD_W = SMP_W + CS_W;
  localparam integer Z_W = PROD_W + 1;

  sir_cr_sincos u_sincos (
      .clk  (clk),
      .phase(phase),
      .cos_q(cos_q),
      .sin_q(sin_q)
  );

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  reg signed [ SMP_W-1:0] in_i_d1;
  reg signed [ SMP_W-1:0] in_q_d1;
  reg signed [ SMP_W-1:0] in_i_d2;
  reg signed [ SMP_W-1:0] in_q_d2;
  reg signed [PROD_W-1:0] p_ic;
  reg signed [PROD_W-1:0] p_qs;
  reg signed [PROD_W-1:0] p_qc;
  reg signed [PROD_W-1:0] p_is;

  always @(posedge clk) begin
    in_i_d1 <= in_i;
    in_q_d1 <= in_q;
    in_i_d2 <= in_i_d1;
    in_q_d2 <= in_q_d1;
    p_ic    <= in_i_d2 * $signed(cos_q);
    p_qs    <= in_q_d2 * $signed(sin_q);
    p_qc    <= in_q_d2 * $signed(cos_q);
    p_is    <= in_i_d2 * $signed(sin_q);
  end

  // --------------------------------------------------------------------------
  // Sum, round and saturate
  // --------------------------------------------------------------------------
  wire signed [Z_W-1:0] z_i = ($signed(
      {p_ic[PROD_W-1], p_ic}
  ) + $signed(
      {p_qs[PROD_W-1], p_qs}
  ) + (1 <<< (CS_FRAC - 1))) >>> CS_FRAC;
  wire signed [Z_W-1:0] z_q = ($signed(
      {p_qc[PROD_W-1], p_qc}
  ) - $signed(
      {p_is[PROD_W-1], p_is}
  ) + (1 <<< (CS_FRAC - 1))) >>> CS_FRAC;

  always @(posedge clk) begin
    out_i <= sat16(z_i);
    out_q <= sat16(z_q);
  end

endmodule
