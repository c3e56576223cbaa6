// ============================================================================
// sir_eq_tapupd.v : tap update with step shift and leakage
// ============================================================================

module sir_eq_tapupd (
    input  wire            clk,
    input  wire            in_first,
    input  wire [8*48-1:0] taps,
    input  wire [8*32-1:0] regressor,
    input  wire [    31:0] err,
    input  wire [     3:0] step_shift,
    input  wire [     3:0] leak_shift,
    input  wire            enable,
    output wire [8*48-1:0] taps_new
);

  // Like the filter, taps 0 to 3 are handled in the first clock after an
  // input (in_first set) and taps 4 to 7 one clock later. The new taps are
  // complete five clocks after in_first.
  localparam integer NHALF = 4;
  localparam integer TAP_W = 24;
  localparam integer SMP_W = 16;
  localparam integer PROD_W = 2 * SMP_W;
  localparam integer GRAD_W = PROD_W + 1;
  localparam integer UPD_W = TAP_W + 2;
  localparam integer GRAD_SHIFT = 4;  // e*conj(x) at 2^24 per unit to taps at 2^20
  localparam signed [UPD_W-1:0] TAP_MAX = (1 <<< (TAP_W - 1)) - 1;
  localparam signed [UPD_W-1:0] TAP_MIN = -(1 <<< (TAP_W - 1));
  localparam signed [GRAD_W-1:0] STEP_MAX = (1 <<< (TAP_W - 1)) - 1;
  localparam signed [GRAD_W-1:0] STEP_MIN = -(1 <<< (TAP_W - 1));

  wire signed [SMP_W-1:0] err_i = err[SMP_W-1:0];
  wire signed [SMP_W-1:0] err_q = err[2*SMP_W-1:SMP_W];

  // --------------------------------------------------------------------------
  // Control, held for both halves
  // --------------------------------------------------------------------------
  reg         [      4:0] shift_s2;
  reg         [      4:0] shift_s3;
  reg         [      3:0] leak_s2;
  reg                     enable_s2;
  reg                     enable_s3;
  reg                     enable_s4;

  always @(posedge clk) begin
    if (in_first) begin
      shift_s2  <= {1'b0, step_shift} + GRAD_SHIFT[4:0];
      leak_s2   <= leak_shift;
      enable_s2 <= enable;
    end
    shift_s3  <= shift_s2;
    enable_s3 <= enable_s2;
    enable_s4 <= enable_s3;
  end

  wire [4*48-1:0] taps_half = in_first ? taps[4*48-1:0] : taps[8*48-1:4*48];
  wire [4*32-1:0] regressor_half = in_first ? regressor[4*32-1:0] : regressor[8*32-1:4*32];
  wire [4*48-1:0] half_new;

  genvar g;

  generate
    for (g = 0; g < NHALF; g = g + 1) begin : g_tap
      wire signed [ SMP_W-1:0] x_i = regressor_half[g*32+:SMP_W];
      wire signed [ SMP_W-1:0] x_q = regressor_half[g*32+SMP_W+:SMP_W];

      // e * conj(x)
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
        w_i_s2  <= taps_half[g*48+:TAP_W];
        w_q_s2  <= taps_half[g*48+TAP_W+:TAP_W];
      end

      // gradient plus the rounding half of the step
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
        leak_i_s3 <= (leak_s2 == 4'd0) ? {UPD_W{1'b0}} : leak_i;
        leak_q_s3 <= (leak_s2 == 4'd0) ? {UPD_W{1'b0}} : leak_q;
        w_i_s3    <= w_i_s2;
        w_q_s3    <= w_q_s2;
      end

      // step shift and clip, the clipped values fit in UPD_W bits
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

      // leak, add and saturate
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

      assign half_new[g*48+:48] = {w_q_s5, w_i_s5};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // First half held one clock to meet the second
  // --------------------------------------------------------------------------
  reg [4*48-1:0] first_new;

  always @(posedge clk) begin
    first_new <= half_new;
  end

  assign taps_new = {half_new, first_new};

endmodule
