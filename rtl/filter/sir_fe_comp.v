// ============================================================================
// sir_fe_comp.v : CIC droop compensator
// ============================================================================

module sir_fe_comp (
    clk,
    rst_n,
    engine_ready,
    engine_valid,
    in_valid,
    in_info,
    in_data,
    ctx_old_valid,
    ctx_old_car,
    ctx_old_gen,
    ctx_old,
    ctx_shadow,
    out_valid,
    out_info,
    out_data
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"
  `include "sir_fe_tables.vh"

  localparam integer N = SIR_FE_COMP_TAPS;
  localparam integer U = SIR_FE_COMP_UNIQUE;
  localparam integer CTX_W = (N - 1) * SIR_FE_CPX_W;
  localparam integer SET_W = U * SIR_FE_COEF_W;

  input wire clk;
  input wire rst_n;
  input wire engine_ready;
  input wire engine_valid;
  input wire in_valid;
  input wire [SIR_FE_INFO_W-1:0] in_info;
  input wire [SIR_FE_CPX_W-1:0] in_data;
  output wire ctx_old_valid;
  output wire [SIR_CAR_W-1:0] ctx_old_car;
  output wire [SIR_GEN_W-1:0] ctx_old_gen;
  output wire [CTX_W-1:0] ctx_old;
  input wire [CTX_W-1:0] ctx_shadow;
  output wire out_valid;
  output wire [SIR_FE_INFO_W-1:0] out_info;
  output wire [2*SIR_SMP_W-1:0] out_data;

  wire                        pre_valid;
  wire [   SIR_FE_INFO_W-1:0] pre_info;
  wire [2*U*SIR_FE_PRE_W-1:0] pre_data;
  reg  [           SET_W-1:0] coef;
  wire                        win_valid;
  wire [   SIR_FE_INFO_W-1:0] win_info;

  sir_fe_fold #(
      .N(N)
  ) u_fold (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine_ready (engine_ready),
      .engine_valid (engine_valid),
      .in_valid     (in_valid),
      .in_info      (in_info),
      .in_data      (in_data),
      .ctx_old_valid(ctx_old_valid),
      .ctx_old_car  (ctx_old_car),
      .ctx_old_gen  (ctx_old_gen),
      .ctx_old      (ctx_old),
      .ctx_shadow   (ctx_shadow),
      .win_valid    (win_valid),
      .win_info     (win_info),
      .pre_valid    (pre_valid),
      .pre_info     (pre_info),
      .pre_data     (pre_data)
  );

  // ratio class selects the set
  always @(*) begin
    case (pre_info[SIR_FE_INFO_CLS_LSB+:2])
      2'd0:    coef = SIR_FE_COMP_COEF[0*SET_W+:SET_W];
      2'd1:    coef = SIR_FE_COMP_COEF[1*SET_W+:SET_W];
      2'd2:    coef = SIR_FE_COMP_COEF[2*SET_W+:SET_W];
      default: coef = SIR_FE_COMP_COEF[3*SET_W+:SET_W];
    endcase
  end

  sir_fe_mac #(
      .TERMS(U),
      .EXTRA(0),
      .SHIFT(SIR_FE_COMP_FRAC),
      .LANES(2)
  ) u_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine_ready (engine_ready),
      .engine_valid (engine_valid),
      .in_valid     (pre_valid),
      .in_info      (pre_info),
      .in_pre       (pre_data),
      .in_coef      (coef),
      .in_shadow    ({SET_W{1'b0}}),
      .in_shadow_sel(1'b0),
      .in_extra     ({(2 * SIR_FE_ACC_W) {1'b0}}),
      .out_valid    (out_valid),
      .out_info     (out_info),
      .out_data     (out_data)
  );

  wire unused_win = ^{win_valid, win_info};

endmodule
