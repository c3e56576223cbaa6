// ============================================================================
// sir_header_chien.v : parallel Chien search over the 36 kept positions
// ============================================================================

module sir_header_chien (
    clk,
    lam,
    roots
);

  `include "sir_defs.vh"
  `include "sir_gf64.vh"

  localparam integer NCOEF = 5;

  input wire clk;
  input wire [NCOEF*GF64_W-1:0] lam;
  output reg [SIR_HDR_LEN-1:0] roots;

  // ==========================================================================
  // Locator at alpha^-i for every kept position i
  // ==========================================================================
  // The powers of alpha^-i are constants, so every evaluation folds to an
  // XOR network over the 30 locator bits.
  reg     [SIR_HDR_LEN-1:0] hit;
  reg     [     GF64_W-1:0] point;
  reg     [     GF64_W-1:0] power;
  reg     [     GF64_W-1:0] value;
  integer                   i;
  integer                   j;

  always @* begin
    point = GF64_ONE;
    for (i = 0; i < SIR_HDR_LEN; i = i + 1) begin
      power = GF64_ONE;
      value = 6'd0;
      for (j = 0; j < NCOEF; j = j + 1) begin
        value = value ^ gf64_mul(lam[j*GF64_W+:GF64_W], power);
        power = gf64_mul(power, point);
      end
      hit[i] = (value == 6'd0);
      point  = gf64_mul(point, GF64_ALPHA_INV);
    end
  end

  always @(posedge clk) begin
    roots <= hit;
  end

endmodule
