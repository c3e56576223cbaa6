// ============================================================================
// sir_timing_pi.v : timing-loop PI terms and integrator
// ============================================================================

module sir_timing_pi #(
    parameter integer DETECT_W = 36,
    parameter integer CODE_W   = 10,
    parameter integer SHIFT_W  = 6,
    parameter integer SYM_W    = 4,
    parameter integer CORR_W   = 21
) (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    nominal,
    valid_s17,
    car_s17,
    gen_s17,
    sym_s17,
    detect_s17,
    code_s17,
    prop_shift_s17,
    inc_shift_s17,
    off_p_s17,
    off_i_s17,
    upd_valid_s18,
    upd_car_s18,
    upd_gen_s18,
    upd_sym_s18,
    upd_integ_s18,
    upd_inc_s18,
    upd_prop_s18,
    stat_car,
    stat_corr
);

  `include "sir_defs.vh"
  `include "sir_functions.vh"

  localparam integer TIM_SYM_W = SYM_W;
  localparam integer TIM_CORR_W = CORR_W;
  localparam integer TIM_CORR_MAX = 524288;  // 2^-5 of the step, in 2^-24
  localparam integer TIM_STEP_W = SIR_TIM_STEP_W;
  localparam integer TIM_BOUND_SHIFT = 11;  // integrator bound, STEP / 2^11

  input wire clk;
  input wire rst_n;
  input wire [SIR_NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [SIR_NCAR*TIM_STEP_W-1:0] nominal;
  input wire valid_s17;
  input wire [SIR_CAR_W-1:0] car_s17;
  input wire [SIR_GEN_W-1:0] gen_s17;
  input wire [TIM_SYM_W-1:0] sym_s17;
  input wire signed [DETECT_W-1:0] detect_s17;
  input wire [CODE_W-1:0] code_s17;
  input wire [SHIFT_W-1:0] prop_shift_s17;
  input wire [SHIFT_W-1:0] inc_shift_s17;
  input wire off_p_s17;
  input wire off_i_s17;
  output wire upd_valid_s18;
  output wire [SIR_CAR_W-1:0] upd_car_s18;
  output wire [SIR_GEN_W-1:0] upd_gen_s18;
  output wire [TIM_SYM_W-1:0] upd_sym_s18;
  output wire [TIM_CORR_W-1:0] upd_integ_s18;
  output wire [TIM_CORR_W:0] upd_inc_s18;
  output wire [TIM_CORR_W:0] upd_prop_s18;
  input wire [SIR_CAR_W-1:0] stat_car;
  output wire [TIM_CORR_W-1:0] stat_corr;

  localparam integer NC = SIR_NCAR;
  localparam integer CW = TIM_CORR_W;
  localparam integer XW = DETECT_W;

  // ==========================================================================
  // Stage s17: proportional and integral terms
  // ==========================================================================
  localparam integer TW = CW + 1;
  localparam integer WW = XW + 12;
  localparam signed [31:0] TERM_MAX_INT = 2 * TIM_CORR_MAX;
  localparam signed [31:0] TERM_MIN_INT = -2 * TIM_CORR_MAX;
  localparam signed [WW-1:0] TERM_HI = {{(WW - 32) {1'b0}}, TERM_MAX_INT};
  localparam signed [WW-1:0] TERM_LO = {{(WW - 32) {1'b1}}, TERM_MIN_INT};

  function automatic signed [TW-1:0] clamp_term;
    input signed [WW-1:0] value;
    begin
      if (value > TERM_HI) begin
        clamp_term = TERM_HI[TW-1:0];
      end else if (value < TERM_LO) begin
        clamp_term = TERM_LO[TW-1:0];
      end else begin
        clamp_term = value[TW-1:0];
      end
    end
  endfunction

  // scale from the table, then one shift by the gain and the normalization
  wire [3:0] high_s17 = code_s17[CODE_W-1-:4];
  wire [3:0] low_s17 = code_s17[2+:4];
  wire low_used_s17 = code_s17[1];
  wire low_sub_s17 = code_s17[0];
  wire signed [WW-1:0] detect_w_s17 = {{(WW - XW) {detect_s17[XW-1]}}, detect_s17};
  wire signed [WW-1:0] term_high_s17 = detect_w_s17 <<< high_s17;
  wire signed [WW-1:0] term_low_s17 = low_used_s17 ? (detect_w_s17 <<< low_s17) : {WW{1'b0}};
  wire signed [WW-1:0] scaled_s17 = low_sub_s17 ? term_high_s17 - term_low_s17 :
                                                  term_high_s17 + term_low_s17;
  wire signed [WW-1:0] prop_term_s17 = scaled_s17 >>> prop_shift_s17;
  wire signed [WW-1:0] inc_term_s17 = scaled_s17 >>> inc_shift_s17;

  reg valid_s18;
  reg [SIR_CAR_W-1:0] car_s18;
  reg [SIR_GEN_W-1:0] gen_s18;
  reg [TIM_SYM_W-1:0] sym_s18;
  reg signed [TW-1:0] prop_s18;
  reg signed [TW-1:0] inc_s18;
  reg [TIM_STEP_W-TIM_BOUND_SHIFT-1:0] bound_s18;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s18 <= 1'b0;
    end else begin
      valid_s18 <= valid_s17;
    end
  end

  always @(posedge clk) begin
    car_s18   <= car_s17;
    gen_s18   <= gen_s17;
    sym_s18   <= sym_s17;
    prop_s18  <= off_p_s17 ? {TW{1'b0}} : clamp_term(prop_term_s17);
    inc_s18   <= off_i_s17 ? {TW{1'b0}} : clamp_term(inc_term_s17);
    bound_s18 <= nominal[car_s17*TIM_STEP_W+TIM_BOUND_SHIFT+:TIM_STEP_W-TIM_BOUND_SHIFT];
  end

  // ==========================================================================
  // Stage s18: integrator
  // ==========================================================================
  // The step correction, the old integrator plus both terms, is formed by the
  // ring writer in sir_timing, so the ports of this loop start at registers.
  localparam integer AW = CW + 3;

  reg [NC*CW-1:0] integ_q;
  reg signed [CW-1:0] integ_s18;

  wire live_s18 = valid_s18 && (rf_gen[car_s18*SIR_GEN_W+:SIR_GEN_W] == gen_s18) &&
                  !restarted(rf_restart_valid, rf_restart_car, car_s18);
  wire signed [AW-1:0] integ_sum_s18 = {{(AW - CW) {integ_s18[CW-1]}}, integ_s18} +
                                       {{(AW - TW) {inc_s18[TW-1]}}, inc_s18};

  // anti-windup bound, a fixed fraction of the carrier's nominal step
  wire signed [AW-1:0] bound_hi_s18 = {{(AW - TIM_STEP_W + TIM_BOUND_SHIFT) {1'b0}}, bound_s18};
  wire signed [AW-1:0] bound_lo_s18 = -bound_hi_s18;
  wire signed [AW-1:0] integ_next_s18 = (integ_sum_s18 > bound_hi_s18) ? bound_hi_s18 :
                                        (integ_sum_s18 < bound_lo_s18) ? bound_lo_s18 :
                                        integ_sum_s18;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_q <= {NC * CW{1'b0}};
    end else begin
      if (live_s18) begin
        integ_q[car_s18*CW+:CW] <= integ_next_s18[CW-1:0];
      end
      if (rf_restart_valid) begin
        integ_q[rf_restart_car*CW+:CW] <= {CW{1'b0}};
      end
    end
  end

  // The integrator of the next sample is read here with this clock's update
  // or restart of its carrier already applied, as integ_q will hold it.
  always @(posedge clk) begin
    if (restarted(rf_restart_valid, rf_restart_car, car_s17)) begin
      integ_s18 <= {CW{1'b0}};
    end else if (live_s18 && (car_s18 == car_s17)) begin
      integ_s18 <= integ_next_s18[CW-1:0];
    end else begin
      integ_s18 <= integ_q[car_s17*CW+:CW];
    end
  end


  wire unused_bits = ^{nominal, integ_next_s18[AW-1:CW]};

  assign upd_valid_s18 = valid_s18;
  assign upd_car_s18   = car_s18;
  assign upd_gen_s18   = gen_s18;
  assign upd_sym_s18   = sym_s18;
  assign upd_integ_s18 = integ_s18;
  assign upd_inc_s18   = inc_s18;
  assign upd_prop_s18  = prop_s18;

  // ==========================================================================
  // Integrator readout
  // ==========================================================================
  reg [SIR_CAR_W-1:0] stat_car_q;
  reg [CW-1:0] stat_corr_q;

  always @(posedge clk) begin
    stat_car_q  <= stat_car;
    stat_corr_q <= integ_q[stat_car_q*CW+:CW];
  end

  assign stat_corr = stat_corr_q;

endmodule
