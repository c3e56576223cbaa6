// ============================================================================
// sir_eq_error.v : CMA and decision-directed error of a past output
// ============================================================================

module sir_eq_error (
    input  wire        clk,
    input  wire [31:0] y_old,
    input  wire [15:0] phase,
    input  wire [ 1:0] mode,
    input  wire        dd,
    output wire [31:0] err,
    output wire        err_dd
);

  `include "sir_defs.vh"
  `include "sir_functions.vh"

  localparam integer SMP_W = 16;
  localparam integer SQ_W = 2 * SMP_W;
  localparam integer RAD_W = 17;
  localparam integer CMA_W = SMP_W + RAD_W;
  localparam integer CS_W = 16;
  localparam integer SYM_FRAC = 12;
  localparam signed [RAD_W-1:0] MODULUS = 17'sd4096;
  localparam signed [RAD_W-1:0] RAD_MIN = -17'sd32768;
  localparam signed [SQ_W:0] RAD_LIMIT = 33'sd36864;  // 4096 + 32768

  // --------------------------------------------------------------------------
  // Delay line of the old output and the mode
  // --------------------------------------------------------------------------
  reg signed [SMP_W-1:0] y_i_d [2:7];
  reg signed [SMP_W-1:0] y_q_d [2:7];
  reg        [      1:0] mode_d[2:5];
  reg                    dd_d  [2:7];

  integer                k;

  always @(posedge clk) begin
    y_i_d[2]  <= y_old[SMP_W-1:0];
    y_q_d[2]  <= y_old[2*SMP_W-1:SMP_W];
    mode_d[2] <= mode;
    dd_d[2]   <= dd;
    for (k = 3; k <= 7; k = k + 1) begin
      y_i_d[k] <= y_i_d[k-1];
      y_q_d[k] <= y_q_d[k-1];
      dd_d[k]  <= dd_d[k-1];
    end
    for (k = 3; k <= 5; k = k + 1) begin
      mode_d[k] <= mode_d[k-1];
    end
  end

  // ==========================================================================
  // CMA, e = y * (1 - |y|^2)
  // ==========================================================================
  wire signed [SMP_W-1:0] y_i = y_old[SMP_W-1:0];
  wire signed [SMP_W-1:0] y_q = y_old[2*SMP_W-1:SMP_W];

  reg signed [SQ_W-1:0] sq_i_s2;
  reg signed [SQ_W-1:0] sq_q_s2;
  reg signed [SQ_W:0] power_s3;
  reg signed [RAD_W-1:0] radial_s4;
  reg signed [CMA_W-1:0] cma_i_s5;
  reg signed [CMA_W-1:0] cma_q_s5;
  reg signed [SMP_W-1:0] cma_i_s6;
  reg signed [SMP_W-1:0] cma_q_s6;
  reg signed [SMP_W-1:0] cma_i_s7;
  reg signed [SMP_W-1:0] cma_q_s7;

  // power is at 2^12 per unit after the shift
  wire signed [SQ_W:0] power_unit = power_s3 >>> SYM_FRAC;
  // the difference is used only below the clip limit, where it fits RAD_W bits
  wire signed [RAD_W-1:0] radial_low = MODULUS - power_unit[RAD_W-1:0];
  wire signed [CMA_W-1:0] cma_i_round = (cma_i_s5 + (1 <<< (SYM_FRAC - 1))) >>> SYM_FRAC;
  wire signed [CMA_W-1:0] cma_q_round = (cma_q_s5 + (1 <<< (SYM_FRAC - 1))) >>> SYM_FRAC;

  always @(posedge clk) begin
    sq_i_s2   <= y_i * y_i;
    sq_q_s2   <= y_q * y_q;
    power_s3  <= $signed({sq_i_s2[SQ_W-1], sq_i_s2}) + $signed({sq_q_s2[SQ_W-1], sq_q_s2});
    radial_s4 <= (power_unit > RAD_LIMIT) ? RAD_MIN : radial_low;
    cma_i_s5  <= y_i_d[4] * radial_s4;
    cma_q_s5  <= y_q_d[4] * radial_s4;
    cma_i_s6  <= sat16(cma_i_round);
    cma_q_s6  <= sat16(cma_q_round);
    cma_i_s7  <= cma_i_s6;
    cma_q_s7  <= cma_q_s6;
  end

  // ==========================================================================
  // Decision directed, e = d * exp(j*phi) - y
  // ==========================================================================
  // ten phase bits address the table
  wire [9:0] phase_round = phase[15:6] + {9'd0, phase[5]};
  wire [CS_W-1:0] cos_s3;
  wire [CS_W-1:0] sin_s3;
  wire [SMP_W-1:0] z_i_s5;
  wire [SMP_W-1:0] z_q_s5;

  // derotate, z = y * exp(-j*phi)
  sir_cr_derotate u_derotate (
      .clk  (clk),
      .phase(phase_round),
      .in_i (y_old[SMP_W-1:0]),
      .in_q (y_old[2*SMP_W-1:SMP_W]),
      .cos_q(cos_s3),
      .sin_q(sin_s3),
      .out_i(z_i_s5),
      .out_q(z_q_s5)
  );

  reg signed [CS_W-1:0] cos_d[4:6];
  reg signed [CS_W-1:0] sin_d[4:6];

  always @(posedge clk) begin
    cos_d[4] <= cos_s3;
    sin_d[4] <= sin_s3;
    cos_d[5] <= cos_d[4];
    sin_d[5] <= sin_d[4];
    cos_d[6] <= cos_d[5];
    sin_d[6] <= sin_d[5];
  end

  // slice, pi/2-BPSK parity is already in the phase
  wire [2:0] point_s5;

  sir_cr_slicer u_slicer (
      .z_i   (z_i_s5),
      .z_q   (z_q_s5),
      .mode  (mode_d[5]),
      .parity(1'b0),
      .point (point_s5)
  );

  reg [2:0] point_s6;

  always @(posedge clk) begin
    point_s6 <= 3'd0 - point_s5;
  end

  // reference point d * exp(j*phi)
  wire [CS_W+1:0] ref_i_s6;
  wire [CS_W+1:0] ref_q_s6;

  sir_cr_rotate #(
      .DATA_W(CS_W)
  ) u_rotate (
      .in_i (cos_d[6]),
      .in_q (sin_d[6]),
      .point(point_s6),
      .out_i(ref_i_s6),
      .out_q(ref_q_s6)
  );

  reg signed [CS_W+1:0] ref_i_s7;
  reg signed [CS_W+1:0] ref_q_s7;

  always @(posedge clk) begin
    ref_i_s7 <= ref_i_s6;
    ref_q_s7 <= ref_q_s6;
  end

  // Q1.14 to Q3.12, then subtract
  wire signed [CS_W+1:0] lms_i_wide = (ref_i_s7 >>> 2) - $signed(
      {{2{y_i_d[7][SMP_W-1]}}, y_i_d[7]}
  );
  wire signed [CS_W+1:0] lms_q_wide = (ref_q_s7 >>> 2) - $signed(
      {{2{y_q_d[7][SMP_W-1]}}, y_q_d[7]}
  );
  wire [SMP_W-1:0] lms_i = sat16($signed({{(CMA_W - CS_W - 2) {lms_i_wide[CS_W+1]}}, lms_i_wide}));
  wire [SMP_W-1:0] lms_q = sat16($signed({{(CMA_W - CS_W - 2) {lms_q_wide[CS_W+1]}}, lms_q_wide}));

  assign err = dd_d[7] ? {lms_q, lms_i} : {cma_q_s7, cma_i_s7};
  assign err_dd = dd_d[7];

endmodule
