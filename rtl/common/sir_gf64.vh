// ============================================================================
// sir_gf64.vh : GF(2^6) arithmetic over x^6 + x + 1
// ============================================================================
// Included inside module bodies. Elements are 6-bit vectors in the polynomial
// basis, bit k the coefficient of alpha^k.

localparam integer GF64_W         = 6;
localparam integer GF64_N         = 63;
localparam [5:0]   GF64_ONE       = 6'b000001;
localparam [5:0]   GF64_ALPHA     = 6'b000010;
localparam [5:0]   GF64_ALPHA_INV = 6'b100001;  // alpha^62 = alpha^5 + 1
localparam [5:0]   GF64_REDUCE    = 6'b000011;  // alpha^6 = alpha + 1

// ----------------------------------------------------------------------------
// Product
// ----------------------------------------------------------------------------
function automatic [GF64_W-1:0] gf64_mul;
  input [GF64_W-1:0] a;
  input [GF64_W-1:0] b;
  integer k;
  reg [GF64_W-1:0] acc;
  reg [GF64_W-1:0] shifted;
  begin
    acc     = 6'd0;
    shifted = a;
    for (k = 0; k < GF64_W; k = k + 1) begin
      acc     = acc ^ (shifted & {GF64_W{b[k]}});
      shifted = {shifted[4:0], 1'b0} ^ (GF64_REDUCE & {GF64_W{shifted[5]}});
    end
    gf64_mul = acc;
  end
endfunction

// ----------------------------------------------------------------------------
// Square
// ----------------------------------------------------------------------------
// Squaring is linear over GF(2), so synthesis folds this to a few XORs.
function automatic [GF64_W-1:0] gf64_sq;
  input [GF64_W-1:0] a;
  begin
    gf64_sq = gf64_mul(a, a);
  end
endfunction

// ----------------------------------------------------------------------------
// Power of alpha, for constants only
// ----------------------------------------------------------------------------
function automatic [GF64_W-1:0] gf64_alpha_pow;
  input integer e;
  integer k;
  reg [GF64_W-1:0] acc;
  begin
    acc = GF64_ONE;
    for (k = 0; k < e; k = k + 1) begin
      acc = gf64_mul(acc, GF64_ALPHA);
    end
    gf64_alpha_pow = acc;
  end
endfunction
