// ============================================================================
// sir_nco.v : one carrier NCO with steering offset
// ============================================================================

module sir_nco (
    clk,
    rst_n,
    car,
    restart_valid,
    restart_car,
    steer_ret,
    steer_off,
    steer_clr,
    ret_delta,
    off_delta,
    freq,
    valid_s0,
    nco_retune_s3,
    nco_cos_s3,
    nco_sin_s3,
    nco_offset
);

  `include "sir_defs.vh"

  localparam integer TABLE_ADDR_W = 6;
  localparam integer TABLE_MAG_W = 15;
  localparam integer FINE_W = 8;
  localparam integer COS_W = TABLE_MAG_W + 1;
  localparam integer PHASE_MSB = SIR_NCO_W - 1;
  localparam integer INDEX_LSB = SIR_NCO_W - 2 - TABLE_ADDR_W;
  localparam integer FINE_LSB = INDEX_LSB - FINE_W;

  // residual phase in radians: (fine offset) x round(pi * 2^10), floored by 2^6
  localparam integer PI_W = 12;
  localparam integer RESID_FULL_W = FINE_W + PI_W;
  localparam integer RESID_DROP = 6;
  localparam integer RESID_W = RESID_FULL_W - RESID_DROP;

  // correction: residual x table value, rounded half up at 2^19
  localparam integer CORR_DROP = 19;
  localparam integer PROD_W = RESID_W + COS_W;
  localparam integer CORR_W = PROD_W - CORR_DROP;
  localparam integer SUM_W = COS_W + 1;
  localparam signed [PROD_W-1:0] CORR_HALF = 1 <<< (CORR_DROP - 1);
  localparam signed [SUM_W-1:0] MAG_MAX = (1 <<< TABLE_MAG_W) - 1;

  input wire clk;
  input wire rst_n;
  input wire [SIR_CAR_W-1:0] car;
  input wire restart_valid;
  input wire [SIR_CAR_W-1:0] restart_car;
  input wire steer_ret;
  input wire steer_off;
  input wire steer_clr;
  input wire [SIR_NCO_W-1:0] ret_delta;
  input wire [SIR_NCO_W-1:0] off_delta;
  input wire [SIR_NCO_W-1:0] freq;
  input wire valid_s0;
  output reg nco_retune_s3;
  output reg signed [COS_W-1:0] nco_cos_s3;
  output reg signed [COS_W-1:0] nco_sin_s3;
  output wire [SIR_NCO_W-1:0] nco_offset;

  // ==========================================================================
  // Restart decode
  // ==========================================================================
  wire clear = restart_valid && (restart_car == car);

  // ==========================================================================
  // Steering offset
  // ==========================================================================
  reg [SIR_NCO_W-1:0] offset_q;
  reg pending_q;

  wire [SIR_NCO_W-1:0] ret_term = steer_ret ? ret_delta : {SIR_NCO_W{1'b0}};
  wire [SIR_NCO_W-1:0] off_term = steer_off ? off_delta : {SIR_NCO_W{1'b0}};

  // 3:2 compression ahead of the single carry-propagate adder
  wire [SIR_NCO_W-1:0] offset_sum = offset_q ^ ret_term ^ off_term;
  wire [SIR_NCO_W-2:0] offset_carry = (offset_q[SIR_NCO_W-2:0] & ret_term[SIR_NCO_W-2:0]) |
      (offset_q[SIR_NCO_W-2:0] & off_term[SIR_NCO_W-2:0]) |
      (ret_term[SIR_NCO_W-2:0] & off_term[SIR_NCO_W-2:0]);
  wire [SIR_NCO_W-1:0] offset_next = offset_sum + {offset_carry, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= {SIR_NCO_W{1'b0}};
    end else if (clear || steer_clr) begin
      offset_q <= {SIR_NCO_W{1'b0}};
    end else begin
      offset_q <= offset_next;
    end
  end

  // A marker set in the clock that a sample consumes the old one is kept for
  // the next sample, so back-to-back retunes are never lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (clear) begin
      pending_q <= 1'b0;
    end else if (steer_ret || steer_clr) begin
      pending_q <= 1'b1;
    end else if (valid_s0) begin
      pending_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Phase accumulator
  // ==========================================================================
  // The frequency word is registered here because it comes across the chip
  // from the register file. It changes only with a restart, which also clears
  // the phase, so the extra clock never reaches the output.
  reg [SIR_NCO_W-1:0] freq_q;
  reg [SIR_NCO_W-1:0] phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= {SIR_NCO_W{1'b0}};
    end else begin
      freq_q <= freq;
    end
  end

  wire [SIR_NCO_W-1:0] step_sum = phase_q ^ freq_q ^ offset_q;
  wire [SIR_NCO_W-2:0] step_carry = (phase_q[SIR_NCO_W-2:0] & freq_q[SIR_NCO_W-2:0]) |
      (phase_q[SIR_NCO_W-2:0] & offset_q[SIR_NCO_W-2:0]) |
      (freq_q[SIR_NCO_W-2:0] & offset_q[SIR_NCO_W-2:0]);
  wire [SIR_NCO_W-1:0] phase_next = step_sum + {step_carry, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {SIR_NCO_W{1'b0}};
    end else if (clear) begin
      phase_q <= {SIR_NCO_W{1'b0}};
    end else if (valid_s0) begin
      phase_q <= phase_next;
    end
  end

  // ==========================================================================
  // Coarse point and residual
  // ==========================================================================
  // The index selects the centre of a step, so the fine bits with their top
  // bit inverted are the signed offset from that centre.
  wire [1:0] quadrant = phase_q[PHASE_MSB-:2];
  wire [TABLE_ADDR_W-1:0] index = phase_q[INDEX_LSB+:TABLE_ADDR_W];
  wire signed [FINE_W-1:0] fine = {~phase_q[FINE_LSB+FINE_W-1], phase_q[FINE_LSB+:FINE_W-1]};
  wire [TABLE_MAG_W-1:0] sin_coarse;
  wire [TABLE_MAG_W-1:0] cos_coarse;

  sir_nco_table u_sin_table (
      .addr(index),
      .data(sin_coarse)
  );

  sir_nco_table u_cos_table (
      .addr(~index),
      .data(cos_coarse)
  );

  // fine x 3217 (pi x 2^10) as shifts and adds: 2^11 + 2^10 + 2^7 + 2^4 + 1
  wire signed [RESID_FULL_W-1:0] fine_ext = {{PI_W{fine[FINE_W-1]}}, fine};
  wire signed [RESID_FULL_W-1:0] resid_full = (fine_ext <<< 11) + (fine_ext <<< 10) +
      (fine_ext <<< 7) + (fine_ext <<< 4) + fine_ext;
  wire signed [RESID_W-1:0] resid = resid_full[RESID_FULL_W-1:RESID_DROP];

  // ==========================================================================
  // Quadrant fold
  // ==========================================================================
  // In odd quadrants sine and cosine swap roles. The correction sign and the
  // output sign are applied to the residual and after the clamp.
  reg [TABLE_MAG_W-1:0] sin_base_s1;
  reg [TABLE_MAG_W-1:0] sin_slope_s1;
  reg signed [RESID_W-1:0] sin_resid_s1;
  reg sin_neg_s1;
  reg [TABLE_MAG_W-1:0] cos_base_s1;
  reg [TABLE_MAG_W-1:0] cos_slope_s1;
  reg signed [RESID_W-1:0] cos_resid_s1;
  reg cos_neg_s1;
  reg retune_s1;

  always @(posedge clk) begin
    sin_base_s1  <= quadrant[0] ? cos_coarse : sin_coarse;
    sin_slope_s1 <= quadrant[0] ? sin_coarse : cos_coarse;
    sin_resid_s1  <= quadrant[0] ? -resid : resid;
    sin_neg_s1   <= quadrant[1];
    cos_base_s1  <= quadrant[0] ? sin_coarse : cos_coarse;
    cos_slope_s1 <= quadrant[0] ? cos_coarse : sin_coarse;
    cos_resid_s1  <= quadrant[0] ? resid : -resid;
    cos_neg_s1   <= quadrant[1] ^ quadrant[0];
    retune_s1    <= valid_s0 & pending_q;
  end

  // ==========================================================================
  // First-order correction products
  // ==========================================================================
  reg signed [PROD_W-1:0] sin_prod_s2;
  reg signed [PROD_W-1:0] cos_prod_s2;
  reg [TABLE_MAG_W-1:0] sin_base_s2;
  reg [TABLE_MAG_W-1:0] cos_base_s2;
  reg sin_neg_s2;
  reg cos_neg_s2;
  reg retune_s2;

  always @(posedge clk) begin
    sin_prod_s2 <= sin_resid_s1 * $signed({1'b0, sin_slope_s1}) + CORR_HALF;
    cos_prod_s2 <= cos_resid_s1 * $signed({1'b0, cos_slope_s1}) + CORR_HALF;
    sin_base_s2 <= sin_base_s1;
    cos_base_s2 <= cos_base_s1;
    sin_neg_s2  <= sin_neg_s1;
    cos_neg_s2  <= cos_neg_s1;
    retune_s2   <= retune_s1;
  end

  // ==========================================================================
  // Sum, clamp and sign
  // ==========================================================================
  wire signed [CORR_W-1:0] sin_corr_s2 = sin_prod_s2[PROD_W-1:CORR_DROP];
  wire signed [CORR_W-1:0] cos_corr_s2 = cos_prod_s2[PROD_W-1:CORR_DROP];
  wire signed [SUM_W-1:0] sin_sum_s2 = $signed(
      {2'b00, sin_base_s2}
  ) + $signed(
      {{(SUM_W - CORR_W) {sin_corr_s2[CORR_W-1]}}, sin_corr_s2}
  );
  wire signed [SUM_W-1:0] cos_sum_s2 = $signed(
      {2'b00, cos_base_s2}
  ) + $signed(
      {{(SUM_W - CORR_W) {cos_corr_s2[CORR_W-1]}}, cos_corr_s2}
  );
  wire signed [COS_W-1:0] sin_mag_s2 = (sin_sum_s2 < 0) ? {COS_W{1'b0}} :
      (sin_sum_s2 > MAG_MAX) ? MAG_MAX[COS_W-1:0] : sin_sum_s2[COS_W-1:0];
  wire signed [COS_W-1:0] cos_mag_s2 = (cos_sum_s2 < 0) ? {COS_W{1'b0}} :
      (cos_sum_s2 > MAG_MAX) ? MAG_MAX[COS_W-1:0] : cos_sum_s2[COS_W-1:0];

  always @(posedge clk) begin
    nco_sin_s3    <= sin_neg_s2 ? -sin_mag_s2 : sin_mag_s2;
    nco_cos_s3    <= cos_neg_s2 ? -cos_mag_s2 : cos_mag_s2;
    nco_retune_s3 <= retune_s2;
  end

  assign nco_offset = offset_q;

endmodule
