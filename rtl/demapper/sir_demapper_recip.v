// ============================================================================
// sir_demapper_recip.v : noise variance reciprocal, seed and Newton step
// ============================================================================

module sir_demapper_recip (
    clk,
    nv,
    recip,
    expo
);

  `include "sir_defs.vh"

  localparam integer NV_MIN = 64;
  localparam integer EXPO_W = 4;
  localparam integer SEED_W = 12;
  localparam integer INDEX_W = 5;
  localparam integer PROD_W = SIR_NV_W + SEED_W;  // 28
  localparam integer STEP_W = 16;
  localparam integer FRAC_SH = 12;

  input wire clk;
  input wire [SIR_NV_W-1:0] nv;
  output wire [SIR_NV_W-1:0] recip;  // about 2^30 / m
  output wire [EXPO_W-1:0] expo;  // position of the leading one of the clamped variance

  // ==========================================================================
  // Stage 1: clamp and normalize
  // ==========================================================================
  wire    [SIR_NV_W-1:0] clamped = (nv < NV_MIN[SIR_NV_W-1:0]) ? NV_MIN[SIR_NV_W-1:0] : nv;
  reg     [  EXPO_W-1:0] lead;
  integer                b;

  always @* begin
    lead = {EXPO_W{1'b0}};
    for (b = 0; b < SIR_NV_W; b = b + 1) begin
      if (clamped[b]) begin
        lead = b[EXPO_W-1:0];
      end
    end
  end

  reg [SIR_NV_W-1:0] mant_s1;
  reg [  EXPO_W-1:0] expo_s1;

  always @(posedge clk) begin
    mant_s1 <= clamped << (4'd15 - lead);
    expo_s1 <= lead;
  end

  // ==========================================================================
  // Stage 2: seed
  // ==========================================================================
  wire [SEED_W-1:0] seed_c;

  sir_demapper_recip_table u_table (
      .index(mant_s1[SIR_NV_W-2-:INDEX_W]),
      .seed (seed_c)
  );

  reg [SIR_NV_W-1:0] mant_s2;
  reg [  EXPO_W-1:0] expo_s2;
  reg [  SEED_W-1:0] seed_s2;

  always @(posedge clk) begin
    mant_s2 <= mant_s1;
    expo_s2 <= expo_s1;
    seed_s2 <= seed_c;
  end

  // ==========================================================================
  // Stage 3: m * y0
  // ==========================================================================
  reg [PROD_W-1:0] prod_s3;
  reg [EXPO_W-1:0] expo_s3;
  reg [SEED_W-1:0] seed_s3;

  always @(posedge clk) begin
    prod_s3 <= mant_s2 * seed_s2;
    expo_s3 <= expo_s2;
    seed_s3 <= seed_s2;
  end

  // ==========================================================================
  // Stage 4: 2 - m * y0
  // ==========================================================================
  // m * y0 stays within 2% of 2^27, so 2^28 minus it is taken modulo 2^28
  // and t always fits 16 bits.
  wire [PROD_W-1:0] twice_c = {PROD_W{1'b0}} - prod_s3;  // low 12 bits dropped
  reg  [STEP_W-1:0] corr_s4;
  reg  [EXPO_W-1:0] expo_s4;
  reg  [SEED_W-1:0] seed_s4;

  always @(posedge clk) begin
    corr_s4 <= twice_c[FRAC_SH+:STEP_W];
    expo_s4 <= expo_s3;
    seed_s4 <= seed_s3;
  end

  // ==========================================================================
  // Stage 5: y0 * t
  // ==========================================================================
  reg [PROD_W-1:0] newton_s5;  // low 12 bits dropped
  reg [EXPO_W-1:0] expo_s5;

  always @(posedge clk) begin
    newton_s5 <= seed_s4 * corr_s4;
    expo_s5   <= expo_s4;
  end

  assign recip = newton_s5[FRAC_SH+:SIR_NV_W];
  assign expo  = expo_s5;

endmodule
