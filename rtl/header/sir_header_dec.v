// ============================================================================
// sir_header_dec.v : pipelined BCH (36,18) header decoder
// ============================================================================

module sir_header_dec (
    clk,
    rst_n,
    hd_in_valid,
    hd_in_car,
    hd_in_gen,
    hd_in_bits,
    hd_out_valid,
    hd_out_car,
    hd_out_gen,
    hd_out_ok,
    hd_out_bits,
    hd_out_ncorr,
    hd_out_code
);

  `include "sir_defs.vh"
  `include "sir_gf64.vh"

  input wire clk;
  input wire rst_n;
  input wire hd_in_valid;
  input wire [SIR_CAR_W-1:0] hd_in_car;
  input wire [SIR_GEN_W-1:0] hd_in_gen;
  input wire [SIR_HDR_LEN-1:0] hd_in_bits;
  output reg hd_out_valid;
  output reg [SIR_CAR_W-1:0] hd_out_car;
  output reg [SIR_GEN_W-1:0] hd_out_gen;
  output reg hd_out_ok;
  output reg [SIR_HDR_K-1:0] hd_out_bits;
  output reg [1:0] hd_out_ncorr;
  output reg [SIR_HDR_LEN-1:0] hd_out_code;

  localparam integer T_CORR = 3;
  localparam integer NCOEF = 5;
  localparam integer BM_STAGES = 5;
  localparam integer DELAY = BM_STAGES + 1;  // syndrome register to Chien register
  localparam integer SIDE_W = SIR_CAR_W + SIR_GEN_W + SIR_HDR_LEN;
  localparam integer CNT_W = 6;

  // ==========================================================================
  // Stage 1: syndromes S1, S3, S5
  // ==========================================================================
  reg     [GF64_W-1:0] syn1_c;
  reg     [GF64_W-1:0] syn3_c;
  reg     [GF64_W-1:0] syn5_c;
  reg     [GF64_W-1:0] pow1;
  reg     [GF64_W-1:0] pow3;
  reg     [GF64_W-1:0] pow5;
  integer              i;

  always @* begin
    syn1_c = 6'd0;
    syn3_c = 6'd0;
    syn5_c = 6'd0;
    pow1   = GF64_ONE;
    pow3   = GF64_ONE;
    pow5   = GF64_ONE;
    for (i = 0; i < SIR_HDR_LEN; i = i + 1) begin
      syn1_c = syn1_c ^ (pow1 & {GF64_W{hd_in_bits[i]}});
      syn3_c = syn3_c ^ (pow3 & {GF64_W{hd_in_bits[i]}});
      syn5_c = syn5_c ^ (pow5 & {GF64_W{hd_in_bits[i]}});
      pow1   = gf64_mul(pow1, gf64_alpha_pow(1));
      pow3   = gf64_mul(pow3, gf64_alpha_pow(3));
      pow5   = gf64_mul(pow5, gf64_alpha_pow(5));
    end
  end

  reg              valid_s1;
  reg [SIDE_W-1:0] side_s1;
  reg [GF64_W-1:0] syn1_s1;
  reg [GF64_W-1:0] syn3_s1;
  reg [GF64_W-1:0] syn5_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= hd_in_valid;
    end
  end

  always @(posedge clk) begin
    side_s1 <= {hd_in_car, hd_in_gen, hd_in_bits};
    syn1_s1 <= syn1_c;
    syn3_s1 <= syn3_c;
    syn5_s1 <= syn5_c;
  end

  // ==========================================================================
  // Stages 2 to 6: error locator
  // ==========================================================================
  wire [NCOEF*GF64_W-1:0] lam_s6;
  wire [             2:0] len_s6;

  sir_header_bm u_bm (
      .clk (clk),
      .syn1(syn1_s1),
      .syn3(syn3_s1),
      .syn5(syn5_s1),
      .lam (lam_s6),
      .len (len_s6)
  );

  // ==========================================================================
  // Stage 7: Chien search, locator degree
  // ==========================================================================
  wire [SIR_HDR_LEN-1:0] roots_s7;

  sir_header_chien u_chien (
      .clk  (clk),
      .lam  (lam_s6),
      .roots(roots_s7)
  );

  reg     [2:0] deg_c;
  integer       k;

  always @* begin
    deg_c = 3'd0;
    for (k = 1; k < NCOEF; k = k + 1) begin
      if (lam_s6[k*GF64_W+:GF64_W] != 6'd0) begin
        deg_c = k[2:0];
      end
    end
  end

  reg [2:0] deg_s7;
  reg [2:0] len_s7;

  always @(posedge clk) begin
    deg_s7 <= deg_c;
    len_s7 <= len_s6;
  end

  // ==========================================================================
  // Side band, stages 2 to 7
  // ==========================================================================
  reg     [ DELAY-1:0] valid_pipe;
  reg     [SIDE_W-1:0] side_pipe  [0:DELAY-1];
  integer              n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {DELAY{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[DELAY-2:0], valid_s1};
    end
  end

  always @(posedge clk) begin
    side_pipe[0] <= side_s1;
    for (n = 1; n < DELAY; n = n + 1) begin
      side_pipe[n] <= side_pipe[n-1];
    end
  end

  wire                      valid_s7 = valid_pipe[DELAY-1];
  wire    [  SIR_CAR_W-1:0] car_s7 = side_pipe[DELAY-1][SIR_GEN_W+SIR_HDR_LEN+:SIR_CAR_W];
  wire    [  SIR_GEN_W-1:0] gen_s7 = side_pipe[DELAY-1][SIR_HDR_LEN+:SIR_GEN_W];
  wire    [SIR_HDR_LEN-1:0] bits_s7 = side_pipe[DELAY-1][0+:SIR_HDR_LEN];

  // ==========================================================================
  // Stage 8: failure rules and correction
  // ==========================================================================
  reg     [      CNT_W-1:0] nroots_c;
  integer                   m;

  always @* begin
    nroots_c = {CNT_W{1'b0}};
    for (m = 0; m < SIR_HDR_LEN; m = m + 1) begin
      nroots_c = nroots_c + {{(CNT_W - 1) {1'b0}}, roots_s7[m]};
    end
  end

  // The reserved modulation is left to the consumers, which report it with
  // its decoded bits and count.
  wire [SIR_HDR_LEN-1:0] fixed_c = bits_s7 ^ roots_s7;
  wire ok_c = (len_s7 <= T_CORR[2:0]) && (deg_s7 == len_s7) && (nroots_c == {3'd0, deg_s7});
  wire [SIR_HDR_LEN-1:0] code_c = ok_c ? fixed_c : bits_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_out_valid <= 1'b0;
    end else begin
      hd_out_valid <= valid_s7;
    end
  end

  always @(posedge clk) begin
    hd_out_car   <= car_s7;
    hd_out_gen   <= gen_s7;
    hd_out_ok    <= ok_c;
    hd_out_bits  <= code_c[SIR_HDR_K+:SIR_HDR_K];
    hd_out_ncorr <= ok_c ? nroots_c[1:0] : 2'd0;
    hd_out_code  <= code_c;
  end

endmodule
