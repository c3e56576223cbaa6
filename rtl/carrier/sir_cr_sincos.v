// ============================================================================
// sir_cr_sincos.v : two-stage cosine and sine lookup, Q1.14
// ============================================================================

module sir_cr_sincos (
    input  wire        clk,
    input  wire [ 9:0] phase,
    output reg  [15:0] cos_q,
    output reg  [15:0] sin_q
);

  localparam integer PH_W = 10;
  localparam integer ADDR_W = 9;
  localparam integer TBL_W = 15;
  localparam [PH_W-1:0] QUARTER = 10'd256;
  localparam [ADDR_W-1:0] HALF_ADDR = 9'd256;

  // --------------------------------------------------------------------------
  // Stage 1, quarter-wave fold
  // --------------------------------------------------------------------------
  wire [  PH_W-1:0] phase_cos = phase + QUARTER;

  reg  [ADDR_W-1:0] sin_addr_q;
  reg  [ADDR_W-1:0] cos_addr_q;
  reg               sin_neg_q;
  reg               cos_neg_q;

  always @(posedge clk) begin
    sin_addr_q <= phase[8] ? (HALF_ADDR - {1'b0, phase[7:0]}) : {1'b0, phase[7:0]};
    cos_addr_q <= phase_cos[8] ? (HALF_ADDR - {1'b0, phase_cos[7:0]}) : {1'b0, phase_cos[7:0]};
    sin_neg_q  <= phase[9];
    cos_neg_q  <= phase_cos[9];
  end

  // --------------------------------------------------------------------------
  // Stage 2, table and sign
  // --------------------------------------------------------------------------
  wire [TBL_W-1:0] sin_mag;
  wire [TBL_W-1:0] cos_mag;

  sir_cr_sincos_rom u_sin_rom (
      .addr(sin_addr_q),
      .data(sin_mag)
  );

  sir_cr_sincos_rom u_cos_rom (
      .addr(cos_addr_q),
      .data(cos_mag)
  );

  always @(posedge clk) begin
    sin_q <= sin_neg_q ? -{1'b0, sin_mag} : {1'b0, sin_mag};
    cos_q <= cos_neg_q ? -{1'b0, cos_mag} : {1'b0, cos_mag};
  end

endmodule
