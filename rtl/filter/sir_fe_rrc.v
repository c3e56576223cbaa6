// ============================================================================
// sir_fe_rrc.v : RRC matched filter and search filter
// ============================================================================

module sir_fe_rrc (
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
    coef_swap_sel,
    coef_active,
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
  output wire coef_swap_sel;
  input wire [SET_W-1:0] coef_active;
  input wire [SET_W-1:0] coef_shadow;
  output wire out_valid;
  output wire [SIR_FE_INFO_W-1:0] out_info;
  output wire [2*SIR_SMP_W-1:0] out_data;

  wire                        win_valid;
  wire [   SIR_FE_INFO_W-1:0] win_info;
  wire                        pre_valid;
  wire [   SIR_FE_INFO_W-1:0] pre_info;
  wire [2*U*SIR_FE_PRE_W-1:0] pre_data;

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

  // ==========================================================================
  // Active coefficient set
  // ==========================================================================
  // The set is switched in the multiply stage, where the first sample of a
  // burst with a new carrier, generation or filter choice meets it. The
  // switch is found one clock ahead, from the window stage of the fold, so
  // that the store and the MAC take it from a register. The step of the
  // fold's multiply-stage registers is repeated here for that. The active
  // set itself is held in the coefficient store.
  wire adv = engine_ready || !engine_valid;

  reg set_valid_q;
  reg [SIR_CAR_W-1:0] set_car_q;
  reg [SIR_GEN_W-1:0] set_gen_q;
  reg set_wide_q;
  reg coef_sel_q;

  wire [SIR_CAR_W-1:0] pre_car = pre_info[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] pre_gen = pre_info[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W];
  wire pre_wide = pre_info[SIR_FE_INFO_WIDE];
  wire coef_swap = adv && coef_sel_q;

  // multiply stage and set of the next clock
  wire next_valid = adv ? win_valid : pre_valid;
  wire [SIR_FE_INFO_W-1:0] next_info = adv ? win_info : pre_info;
  wire [SIR_CAR_W-1:0] next_car = next_info[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] next_gen = next_info[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W];
  wire next_wide = next_info[SIR_FE_INFO_WIDE];
  wire next_set_valid = coef_swap || set_valid_q;
  wire [SIR_CAR_W-1:0] next_set_car = coef_swap ? pre_car : set_car_q;
  wire [SIR_GEN_W-1:0] next_set_gen = coef_swap ? pre_gen : set_gen_q;
  wire next_set_wide = coef_swap ? pre_wide : set_wide_q;

  wire coef_sel_next = next_valid &&
      (!next_set_valid || (next_set_car != next_car) || (next_set_gen != next_gen) ||
       (next_set_wide != next_wide));

  assign coef_swap_sel = coef_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid_q <= 1'b0;
      set_car_q   <= {SIR_CAR_W{1'b0}};
      set_gen_q   <= {SIR_GEN_W{1'b0}};
      set_wide_q  <= 1'b0;
      coef_sel_q  <= 1'b0;
    end else begin
      coef_sel_q <= coef_sel_next;
      if (coef_swap) begin
        set_valid_q <= 1'b1;
        set_car_q   <= pre_car;
        set_gen_q   <= pre_gen;
        set_wide_q  <= pre_wide;
      end
    end
  end

  sir_fe_mac #(
      .TERMS(U),
      .EXTRA(0),
      .SHIFT(SIR_FE_RRC_FRAC),
      .LANES(2)
  ) u_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine_ready (engine_ready),
      .engine_valid (engine_valid),
      .in_valid     (pre_valid),
      .in_info      (pre_info),
      .in_pre       (pre_data),
      .in_coef      (coef_active),
      .in_shadow    (coef_shadow),
      .in_shadow_sel(coef_sel_q),
      .in_extra     ({(2 * SIR_FE_ACC_W) {1'b0}}),
      .out_valid    (out_valid),
      .out_info     (out_info),
      .out_data     (out_data)
  );

endmodule
