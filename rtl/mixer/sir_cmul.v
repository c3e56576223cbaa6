// ============================================================================
// sir_cmul.v : complex multiply, round and saturate
// ============================================================================

module sir_cmul (
    clk,
    x_i_s3,
    x_q_s3,
    cos_s3,
    sin_s3,
    x_valid_s5,
    x_sat_s5,
    y_i_s6,
    y_q_s6,
    y_sat_s6
);

  `include "sir_defs.vh"

  localparam integer COS_W = 16;
  localparam integer FRAC_W = COS_W - 1;
  localparam integer PROD_W = SIR_ADC_W + COS_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer ROUND_W = SUM_W - FRAC_W;
  localparam signed [SUM_W-1:0] HALF = 1 <<< (FRAC_W - 1);
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (SIR_MIX_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (SIR_MIX_W - 1));

  input wire clk;
  input wire [SIR_ADC_W-1:0] x_i_s3;
  input wire [SIR_ADC_W-1:0] x_q_s3;
  input wire [COS_W-1:0] cos_s3;
  input wire [COS_W-1:0] sin_s3;
  input wire x_valid_s5;
  input wire x_sat_s5;
  output reg [SIR_MIX_W-1:0] y_i_s6;
  output reg [SIR_MIX_W-1:0] y_q_s6;
  output reg y_sat_s6;

  // ==========================================================================
  // Products
  // ==========================================================================
  reg signed [PROD_W-1:0] i_cos_s4;
  reg signed [PROD_W-1:0] q_sin_s4;
  reg signed [PROD_W-1:0] q_cos_s4;
  reg signed [PROD_W-1:0] i_sin_s4;

  always @(posedge clk) begin
    i_cos_s4 <= $signed(x_i_s3) * $signed(cos_s3);
    q_sin_s4 <= $signed(x_q_s3) * $signed(sin_s3);
    q_cos_s4 <= $signed(x_q_s3) * $signed(cos_s3);
    i_sin_s4 <= $signed(x_i_s3) * $signed(sin_s3);
  end

  // ==========================================================================
  // Sums with rounding constant
  // ==========================================================================
  // y = x * (cos - j sin), the downconversion by the NCO phase
  // Only the bits above the rounding point are kept.
  wire signed [  SUM_W-1:0] sum_i_s4 = i_cos_s4 + q_sin_s4 + HALF;
  wire signed [  SUM_W-1:0] sum_q_s4 = q_cos_s4 - i_sin_s4 + HALF;
  reg signed  [ROUND_W-1:0] round_i_s5;
  reg signed  [ROUND_W-1:0] round_q_s5;

  always @(posedge clk) begin
    round_i_s5 <= sum_i_s4[SUM_W-1:FRAC_W];
    round_q_s5 <= sum_q_s4[SUM_W-1:FRAC_W];
  end

  // ==========================================================================
  // Saturate
  // ==========================================================================
  // The flag carries the input sample's own saturation, so that it leaves
  // the lane ready for the bus.
  wire high_i_s5 = round_i_s5 > OUT_MAX;
  wire low_i_s5 = round_i_s5 < OUT_MIN;
  wire high_q_s5 = round_q_s5 > OUT_MAX;
  wire low_q_s5 = round_q_s5 < OUT_MIN;

  always @(posedge clk) begin
    y_i_s6   <= high_i_s5 ? OUT_MAX[SIR_MIX_W-1:0] :
                low_i_s5  ? OUT_MIN[SIR_MIX_W-1:0] :
                round_i_s5[SIR_MIX_W-1:0];
    y_q_s6   <= high_q_s5 ? OUT_MAX[SIR_MIX_W-1:0] :
                low_q_s5  ? OUT_MIN[SIR_MIX_W-1:0] :
                round_q_s5[SIR_MIX_W-1:0];
    y_sat_s6 <= x_valid_s5 & (x_sat_s5 | high_i_s5 | low_i_s5 | high_q_s5 | low_q_s5);
  end

endmodule
