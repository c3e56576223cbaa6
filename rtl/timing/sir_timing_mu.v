// ============================================================================
// sir_timing_mu.v : fractional interval from NCO residue and step
// ============================================================================
// mu = num / step. The reciprocal of the step comes from a 64-entry seed
// and one Newton step, so no divider is needed.

module sir_timing_mu (
    input  wire        clk,
    input  wire [25:0] step_s1,
    input  wire [24:0] num_s1,
    output wire [15:0] mu_s5
);

  // --------------------------------------------------------------------------
  // Normalize and seed
  // --------------------------------------------------------------------------
  wire        half_s1 = step_s1[24];
  wire [23:0] norm_s1 = half_s1 ? step_s1[24:1] : step_s1[23:0];
  wire [15:0] seed_s1;

  sir_timing_recip u_recip (
      .index(norm_s1[22:17]),
      .recip(seed_s1)
  );

  reg [17:0] norm_s2;
  reg [15:0] seed_s2;
  reg [17:0] num_s2;
  reg        half_s2;

  always @(posedge clk) begin
    norm_s2 <= norm_s1[23:6];
    seed_s2 <= seed_s1;
    num_s2  <= num_s1[24:7];
    half_s2 <= half_s1;
  end

  // --------------------------------------------------------------------------
  // Newton step, product
  // --------------------------------------------------------------------------
  wire [33:0] prod_s2 = norm_s2 * seed_s2;

  reg  [17:0] prod_s3;
  reg  [15:0] seed_s3;
  reg  [17:0] num_s3;
  reg         half_s3;

  always @(posedge clk) begin
    prod_s3 <= prod_s2[33:16];
    seed_s3 <= seed_s2;
    num_s3  <= num_s2;
    half_s3 <= half_s2;
  end

  // --------------------------------------------------------------------------
  // Newton step, correction
  // --------------------------------------------------------------------------
  wire [18:0] corr_s3 = 19'h40000 - {1'b0, prod_s3};
  wire [33:0] recip_s3 = seed_s3 * corr_s3[17:0];

  reg  [17:0] recip_s4;
  reg  [17:0] num_s4;
  reg         half_s4;

  always @(posedge clk) begin
    recip_s4 <= recip_s3[33:16];
    num_s4   <= num_s3;
    half_s4  <= half_s3;
  end

  // --------------------------------------------------------------------------
  // Interval
  // --------------------------------------------------------------------------
  wire [35:0] frac_s4 = num_s4 * recip_s4;
  wire        over_s4 = half_s4 ? (frac_s4[35:34] != 2'd0) : (frac_s4[35:33] != 3'd0);
  wire [15:0] pick_s4 = half_s4 ? frac_s4[33:18] : frac_s4[32:17];

  reg  [15:0] mu_s5_q;

  always @(posedge clk) begin
    mu_s5_q <= over_s4 ? 16'hFFFF : pick_s4;
  end

  wire unused_bits = ^{step_s1[25], num_s1[6:0], norm_s1[5:0], prod_s2[15:0], corr_s3[18],
                       recip_s3[15:0], frac_s4[16:0]};

  assign mu_s5 = mu_s5_q;

endmodule
