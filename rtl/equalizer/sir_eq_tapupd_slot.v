// ============================================================================
// sir_eq_tapupd_slot.v : update of one equalizer tap slot
// ============================================================================

module sir_eq_tapupd_slot (
    input  wire        clk,
    input  wire [31:0] err,
    input  wire [31:0] x,
    input  wire [47:0] w,
    input  wire [ 4:0] shift_s2,
    input  wire [ 4:0] shift_s3,
    input  wire [ 4:0] leak_s2,
    input  wire        enable_s4,
    output wire [47:0] w_new
);

  localparam integer TAP_W = 24;
  localparam integer SMP_W = 16;
  localparam integer PROD_W = 2 * SMP_W;
  localparam integer GRAD_W = PROD_W + 1;
  localparam integer UPD_W = TAP_W + 2;
  localparam signed [UPD_W-1:0] TAP_MAX = (1 <<< (TAP_W - 1)) - 1;
  localparam signed [UPD_W-1:0] TAP_MIN = -(1 <<< (TAP_W - 1));
  localparam signed [GRAD_W-1:0] STEP_MAX = (1 <<< (TAP_W - 1)) - 1;
  localparam signed [GRAD_W-1:0] STEP_MIN = -(1 <<< (TAP_W - 1));

  wire signed [ SMP_W-1:0] err_i = err[SMP_W-1:0];
  wire signed [ SMP_W-1:0] err_q = err[2*SMP_W-1:SMP_W];
  wire signed [ SMP_W-1:0] x_i = x[SMP_W-1:0];
  wire signed [ SMP_W-1:0] x_q = x[2*SMP_W-1:SMP_W];

  // --------------------------------------------------------------------------
  // e * conj(x)
  // --------------------------------------------------------------------------
  reg signed  [PROD_W-1:0] p_ii_s2;
  reg signed  [PROD_W-1:0] p_qq_s2;
  reg signed  [PROD_W-1:0] p_qi_s2;
  reg signed  [PROD_W-1:0] p_iq_s2;
  reg signed  [ TAP_W-1:0] w_i_s2;
  reg signed  [ TAP_W-1:0] w_q_s2;

  always @(posedge clk) begin
    p_ii_s2 <= err_i * x_i;
    p_qq_s2 <= err_q * x_q;
    p_qi_s2 <= err_q * x_i;
    p_iq_s2 <= err_i * x_q;
    w_i_s2  <= w[TAP_W-1:0];
    w_q_s2  <= w[2*TAP_W-1:TAP_W];
  end

  // --------------------------------------------------------------------------
  // Gradient plus the rounding half of the step
  // --------------------------------------------------------------------------
  wire signed [GRAD_W-1:0] half = $signed({{(GRAD_W - 1) {1'b0}}, 1'b1} << (shift_s2 - 5'd1));
  wire signed [GRAD_W-1:0] grad_i = $signed(
      {p_ii_s2[PROD_W-1], p_ii_s2}
  ) + $signed(
      {p_qq_s2[PROD_W-1], p_qq_s2}
  ) + half;
  wire signed [GRAD_W-1:0] grad_q = $signed(
      {p_qi_s2[PROD_W-1], p_qi_s2}
  ) - $signed(
      {p_iq_s2[PROD_W-1], p_iq_s2}
  ) + half;

  wire signed [UPD_W-1:0] w_i_wide = {{2{w_i_s2[TAP_W-1]}}, w_i_s2};
  wire signed [UPD_W-1:0] w_q_wide = {{2{w_q_s2[TAP_W-1]}}, w_q_s2};
  wire signed [UPD_W-1:0] leak_i = w_i_wide >>> leak_s2;
  wire signed [UPD_W-1:0] leak_q = w_q_wide >>> leak_s2;

  reg signed [GRAD_W-1:0] grad_i_s3;
  reg signed [GRAD_W-1:0] grad_q_s3;
  reg signed [UPD_W-1:0] leak_i_s3;
  reg signed [UPD_W-1:0] leak_q_s3;
  reg signed [TAP_W-1:0] w_i_s3;
  reg signed [TAP_W-1:0] w_q_s3;

  always @(posedge clk) begin
    grad_i_s3 <= grad_i;
    grad_q_s3 <= grad_q;
    leak_i_s3 <= (leak_s2 == 5'd0) ? {UPD_W{1'b0}} : leak_i;
    leak_q_s3 <= (leak_s2 == 5'd0) ? {UPD_W{1'b0}} : leak_q;
    w_i_s3    <= w_i_s2;
    w_q_s3    <= w_q_s2;
  end

  // --------------------------------------------------------------------------
  // Step shift and clip
  // --------------------------------------------------------------------------
  // the clipped values fit in UPD_W bits
  wire signed [GRAD_W-1:0] step_i = grad_i_s3 >>> shift_s3;
  wire signed [GRAD_W-1:0] step_q = grad_q_s3 >>> shift_s3;
  wire signed [UPD_W-1:0] clip_i = (step_i > STEP_MAX) ? STEP_MAX[UPD_W-1:0] :
      (step_i < STEP_MIN) ? STEP_MIN[UPD_W-1:0] : step_i[UPD_W-1:0];
  wire signed [UPD_W-1:0] clip_q = (step_q > STEP_MAX) ? STEP_MAX[UPD_W-1:0] :
      (step_q < STEP_MIN) ? STEP_MIN[UPD_W-1:0] : step_q[UPD_W-1:0];

  reg signed [UPD_W-1:0] step_i_s4;
  reg signed [UPD_W-1:0] step_q_s4;
  reg signed [UPD_W-1:0] leak_i_s4;
  reg signed [UPD_W-1:0] leak_q_s4;
  reg signed [TAP_W-1:0] w_i_s4;
  reg signed [TAP_W-1:0] w_q_s4;

  always @(posedge clk) begin
    step_i_s4 <= clip_i;
    step_q_s4 <= clip_q;
    leak_i_s4 <= leak_i_s3;
    leak_q_s4 <= leak_q_s3;
    w_i_s4    <= w_i_s3;
    w_q_s4    <= w_q_s3;
  end

  // --------------------------------------------------------------------------
  // Leak, add and saturate
  // --------------------------------------------------------------------------
  wire signed [UPD_W-1:0] sum_i = {{2{w_i_s4[TAP_W-1]}}, w_i_s4} - leak_i_s4 + step_i_s4;
  wire signed [UPD_W-1:0] sum_q = {{2{w_q_s4[TAP_W-1]}}, w_q_s4} - leak_q_s4 + step_q_s4;

  reg [TAP_W-1:0] w_i_s5;
  reg [TAP_W-1:0] w_q_s5;

  always @(posedge clk) begin
    if (!enable_s4) begin
      w_i_s5 <= w_i_s4;
      w_q_s5 <= w_q_s4;
    end else begin
      w_i_s5 <= (sum_i > TAP_MAX) ? TAP_MAX[TAP_W-1:0] :
          (sum_i < TAP_MIN) ? TAP_MIN[TAP_W-1:0] : sum_i[TAP_W-1:0];
      w_q_s5 <= (sum_q > TAP_MAX) ? TAP_MAX[TAP_W-1:0] :
          (sum_q < TAP_MIN) ? TAP_MIN[TAP_W-1:0] : sum_q[TAP_W-1:0];
    end
  end

  assign w_new = {w_q_s5, w_i_s5};

endmodule
