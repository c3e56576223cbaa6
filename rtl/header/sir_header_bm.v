// ============================================================================
// sir_header_bm.v : unrolled inversionless Berlekamp-Massey, binary BCH t=3
// ============================================================================

module sir_header_bm (
    clk,
    syn1,
    syn3,
    syn5,
    lam,
    len
);

  `include "sir_gf64.vh"

  localparam integer NCOEF = 5;  // x^0 .. x^4
  localparam integer POLY_W = NCOEF * GF64_W;
  localparam integer LEN_W = 3;

  input wire clk;
  input wire [GF64_W-1:0] syn1;
  input wire [GF64_W-1:0] syn3;
  input wire [GF64_W-1:0] syn5;
  output wire [POLY_W-1:0] lam;
  output wire [LEN_W-1:0] len;

  // ==========================================================================
  // Stage 1: syndrome squares and iteration 0
  // ==========================================================================
  // With a locator of one and a step of one, iteration 0 reduces to
  // lam = 1 + S1 x, so no product is needed here.
  reg  [GF64_W-1:0] s1_s1;
  reg  [GF64_W-1:0] s2_s1;
  reg  [GF64_W-1:0] s3_s1;
  reg  [GF64_W-1:0] s4_s1;
  reg  [GF64_W-1:0] s5_s1;
  reg  [POLY_W-1:0] lam_s1;
  reg  [POLY_W-1:0] aux_s1;
  reg  [GF64_W-1:0] gamma_s1;
  reg  [       2:0] len_s1;

  wire              syn1_zero = (syn1 == 6'd0);

  always @(posedge clk) begin
    s1_s1 <= syn1;
    s2_s1 <= gf64_sq(syn1);
    s3_s1 <= syn3;
    s4_s1 <= gf64_sq(gf64_sq(syn1));
    s5_s1 <= syn5;
    lam_s1 <= {{(NCOEF - 2) * GF64_W{1'b0}}, syn1, GF64_ONE};
    aux_s1   <= syn1_zero ? {{(NCOEF - 3) * GF64_W{1'b0}}, GF64_ONE, 12'd0} :
                            {{(NCOEF - 2) * GF64_W{1'b0}}, GF64_ONE, 6'd0};
    gamma_s1 <= syn1_zero ? GF64_ONE : syn1;
    len_s1 <= syn1_zero ? 3'd0 : 3'd1;
  end

  // ==========================================================================
  // Stage 2: discrepancy of iteration 1
  // ==========================================================================
  reg [GF64_W-1:0] delta_s2;
  reg [GF64_W-1:0] s1_s2;
  reg [GF64_W-1:0] s2_s2;
  reg [GF64_W-1:0] s3_s2;
  reg [GF64_W-1:0] s4_s2;
  reg [GF64_W-1:0] s5_s2;
  reg [POLY_W-1:0] lam_s2;
  reg [POLY_W-1:0] aux_s2;
  reg [GF64_W-1:0] gamma_s2;
  reg [       2:0] len_s2;

  always @(posedge clk) begin
    delta_s2 <= gf64_mul(
        lam_s1[0+:6], s3_s1
    ) ^ gf64_mul(
        lam_s1[6+:6], s2_s1
    ) ^ gf64_mul(
        lam_s1[12+:6], s1_s1
    );
    s1_s2 <= s1_s1;
    s2_s2 <= s2_s1;
    s3_s2 <= s3_s1;
    s4_s2 <= s4_s1;
    s5_s2 <= s5_s1;
    lam_s2 <= lam_s1;
    aux_s2 <= aux_s1;
    gamma_s2 <= gamma_s1;
    len_s2 <= len_s1;
  end

  // ==========================================================================
  // Stage 3: locator update of iteration 1
  // ==========================================================================
  reg     [POLY_W-1:0] lam_next_1;
  reg     [POLY_W-1:0] aux_next_1;
  reg     [GF64_W-1:0] gamma_next_1;
  reg     [       2:0] len_next_1;
  integer              i1;

  always @* begin
    for (i1 = 0; i1 < NCOEF; i1 = i1 + 1) begin
      lam_next_1[i1*GF64_W+:GF64_W] = gf64_mul(gamma_s2, lam_s2[i1*GF64_W+:GF64_W]);
      if (i1 > 0) begin
        lam_next_1[i1*GF64_W+:GF64_W] = lam_next_1[i1*GF64_W+:GF64_W] ^
            gf64_mul(delta_s2, aux_s2[(i1-1)*GF64_W+:GF64_W]);
      end
    end
    if ((delta_s2 != 6'd0) && (len_s2 <= 3'd1)) begin
      aux_next_1   = {lam_s2[POLY_W-GF64_W-1:0], 6'd0};
      gamma_next_1 = delta_s2;
      len_next_1   = 3'd3 - len_s2;
    end else begin
      aux_next_1   = {aux_s2[POLY_W-2*GF64_W-1:0], 12'd0};
      gamma_next_1 = gamma_s2;
      len_next_1   = len_s2;
    end
  end

  reg [GF64_W-1:0] s1_s3;
  reg [GF64_W-1:0] s2_s3;
  reg [GF64_W-1:0] s3_s3;
  reg [GF64_W-1:0] s4_s3;
  reg [GF64_W-1:0] s5_s3;
  reg [POLY_W-1:0] lam_s3;
  reg [POLY_W-1:0] aux_s3;
  reg [GF64_W-1:0] gamma_s3;
  reg [       2:0] len_s3;

  always @(posedge clk) begin
    s1_s3    <= s1_s2;
    s2_s3    <= s2_s2;
    s3_s3    <= s3_s2;
    s4_s3    <= s4_s2;
    s5_s3    <= s5_s2;
    lam_s3   <= lam_next_1;
    aux_s3   <= aux_next_1;
    gamma_s3 <= gamma_next_1;
    len_s3   <= len_next_1;
  end

  // ==========================================================================
  // Stage 4: discrepancy of iteration 2
  // ==========================================================================
  reg [GF64_W-1:0] delta_s4;
  reg [POLY_W-1:0] lam_s4;
  reg [POLY_W-1:0] aux_s4;
  reg [GF64_W-1:0] gamma_s4;
  reg [       2:0] len_s4;

  always @(posedge clk) begin
    delta_s4 <= gf64_mul(
        lam_s3[0+:6], s5_s3
    ) ^ gf64_mul(
        lam_s3[6+:6], s4_s3
    ) ^ gf64_mul(
        lam_s3[12+:6], s3_s3
    ) ^ gf64_mul(
        lam_s3[18+:6], s2_s3
    ) ^ gf64_mul(
        lam_s3[24+:6], s1_s3
    );
    lam_s4 <= lam_s3;
    aux_s4 <= aux_s3;
    gamma_s4 <= gamma_s3;
    len_s4 <= len_s3;
  end

  // ==========================================================================
  // Stage 5: locator update of iteration 2
  // ==========================================================================
  // The x^5 term is dropped. It can only be nonzero with S1 = S3 = 0 and
  // S5 nonzero, and then the length is 5 and the header fails anyway.
  reg     [POLY_W-1:0] lam_next_2;
  reg     [       2:0] len_next_2;
  integer              i2;

  always @* begin
    for (i2 = 0; i2 < NCOEF; i2 = i2 + 1) begin
      lam_next_2[i2*GF64_W+:GF64_W] = gf64_mul(gamma_s4, lam_s4[i2*GF64_W+:GF64_W]);
      if (i2 > 0) begin
        lam_next_2[i2*GF64_W+:GF64_W] = lam_next_2[i2*GF64_W+:GF64_W] ^
            gf64_mul(delta_s4, aux_s4[(i2-1)*GF64_W+:GF64_W]);
      end
    end
    if ((delta_s4 != 6'd0) && (len_s4 <= 3'd2)) begin
      len_next_2 = 3'd5 - len_s4;
    end else begin
      len_next_2 = len_s4;
    end
  end

  reg [POLY_W-1:0] lam_s5;
  reg [       2:0] len_s5;

  always @(posedge clk) begin
    lam_s5 <= lam_next_2;
    len_s5 <= len_next_2;
  end

  assign lam = lam_s5;
  assign len = len_s5;

endmodule
