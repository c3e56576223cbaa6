// ============================================================================
// sir_fe_rrc.v : RRC matched filter and search filter
// ============================================================================

module sir_fe_rrc (
    clk,
    rst_n,
    adv,
    in_valid,
    in_info,
    in_data,
    ctx_swap,
    ctx_old_valid,
    ctx_old_car,
    ctx_old_gen,
    ctx_old,
    ctx_shadow,
    coef_swap,
    coef_shadow,
    out_valid,
    out_info,
    out_data
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"
  `include "sir_fe_tables.vh"

  localparam integer N = SIR_FE_RRC_TAPS;
  localparam integer U = SIR_FE_RRC_UNIQUE;
  localparam integer CTX_W = (N - 1) * SIR_FE_CPX_W;
  localparam integer SET_W = U * SIR_FE_COEF_W;

  input wire clk;
  input wire rst_n;
  input wire adv;
  input wire in_valid;
  input wire [SIR_FE_INFO_W-1:0] in_info;
  input wire [SIR_FE_CPX_W-1:0] in_data;
  output wire ctx_swap;
  output wire ctx_old_valid;
  output wire [SIR_CAR_W-1:0] ctx_old_car;
  output wire [SIR_GEN_W-1:0] ctx_old_gen;
  output wire [CTX_W-1:0] ctx_old;
  input wire [CTX_W-1:0] ctx_shadow;
  output wire coef_swap;
  input wire [SET_W-1:0] coef_shadow;
  output wire out_valid;
  output wire [SIR_FE_INFO_W-1:0] out_info;
  output wire [2*SIR_SMP_W-1:0] out_data;

  wire                        pre_valid;
  wire [   SIR_FE_INFO_W-1:0] pre_info;
  wire [2*U*SIR_FE_PRE_W-1:0] pre_data;

  sir_fe_fold #(
      .N(N)
  ) u_fold (
      .clk          (clk),
      .rst_n        (rst_n),
      .adv          (adv),
      .in_valid     (in_valid),
      .in_info      (in_info),
      .in_data      (in_data),
      .ctx_swap     (ctx_swap),
      .ctx_old_valid(ctx_old_valid),
      .ctx_old_car  (ctx_old_car),
      .ctx_old_gen  (ctx_old_gen),
      .ctx_old      (ctx_old),
      .ctx_shadow   (ctx_shadow),
      .pre_valid    (pre_valid),
      .pre_info     (pre_info),
      .pre_data     (pre_data)
  );

  // ==========================================================================
  // Active coefficient set
  // ==========================================================================
  // The set is switched in the multiply stage, where the first sample of a
  // burst with a new carrier, generation or filter choice meets it.
  reg set_valid_q;
  reg [SIR_CAR_W-1:0] set_car_q;
  reg [SIR_GEN_W-1:0] set_gen_q;
  reg set_wide_q;
  reg [SET_W-1:0] set_q;

  wire [SIR_CAR_W-1:0] pre_car = pre_info[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] pre_gen = pre_info[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W];
  wire pre_wide = pre_info[SIR_FE_INFO_WIDE];

  wire coef_sel = pre_valid &&
      (!set_valid_q || (set_car_q != pre_car) || (set_gen_q != pre_gen) || (set_wide_q != pre_wide));

  assign coef_swap = adv && coef_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid_q <= 1'b0;
      set_car_q   <= {SIR_CAR_W{1'b0}};
      set_gen_q   <= {SIR_GEN_W{1'b0}};
      set_wide_q  <= 1'b0;
    end else if (coef_swap) begin
      set_valid_q <= 1'b1;
      set_car_q   <= pre_car;
      set_gen_q   <= pre_gen;
      set_wide_q  <= pre_wide;
    end
  end

  always @(posedge clk) begin
    if (coef_swap) begin
      set_q <= coef_shadow;
    end
  end

  sir_fe_mac #(
      .TERMS(U),
      .EXTRA(0),
      .SHIFT(SIR_FE_RRC_FRAC),
      .LANES(2)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .adv      (adv),
      .in_valid (pre_valid),
      .in_info  (pre_info),
      .in_pre   (pre_data),
      .in_coef  (coef_sel ? coef_shadow : set_q),
      .in_extra ({(2 * SIR_FE_ACC_W) {1'b0}}),
      .out_valid(out_valid),
      .out_info (out_info),
      .out_data (out_data)
  );

endmodule
