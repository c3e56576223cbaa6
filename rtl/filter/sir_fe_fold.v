// ============================================================================
// sir_fe_fold.v : delay line and symmetric fold of one filter
// ============================================================================

module sir_fe_fold #(
    parameter integer N = 9
) (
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
    win_valid,
    win_info,
    pre_valid,
    pre_info,
    pre_data
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"

  localparam integer KEEP = N - 1;
  localparam integer U = (N + 1) / 2;
  localparam integer CTX_W = KEEP * SIR_FE_CPX_W;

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
  output wire win_valid;
  output wire [SIR_FE_INFO_W-1:0] win_info;
  output wire pre_valid;
  output wire [SIR_FE_INFO_W-1:0] pre_info;
  output wire [2*U*SIR_FE_PRE_W-1:0] pre_data;

  // ==========================================================================
  // Delay line and owner
  // ==========================================================================
  reg own_valid_q;
  reg [SIR_CAR_W-1:0] own_car_q;
  reg [SIR_GEN_W-1:0] own_gen_q;
  wire [N*SIR_FE_CPX_W-1:0] win;

  wire [SIR_CAR_W-1:0] in_car = in_info[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] in_gen = in_info[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W];
  wire adv = engine_ready || !engine_valid;
  wire step = adv && in_valid;

  // The context store and the window each find the swap from the incoming
  // sample and the owner, so that no swap leaves the fold.
  assign ctx_old_valid = own_valid_q;
  assign ctx_old_car   = own_car_q;
  assign ctx_old_gen   = own_gen_q;
  assign ctx_old       = win[CTX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid_q <= 1'b0;
      own_car_q   <= {SIR_CAR_W{1'b0}};
      own_gen_q   <= {SIR_GEN_W{1'b0}};
    end else if (step) begin
      own_valid_q <= 1'b1;
      own_car_q   <= in_car;
      own_gen_q   <= in_gen;
    end
  end

  sir_fe_fold_window #(
      .N(N)
  ) u_window (
      .clk         (clk),
      .engine_ready(engine_ready),
      .engine_valid(engine_valid),
      .in_valid    (in_valid),
      .in_car      (in_car),
      .in_gen      (in_gen),
      .own_valid   (own_valid_q),
      .own_car     (own_car_q),
      .own_gen     (own_gen_q),
      .in_data     (in_data),
      .ctx_shadow  (ctx_shadow),
      .win         (win)
  );

  // ==========================================================================
  // Fold
  // ==========================================================================
  reg                     win_valid_q;
  reg [SIR_FE_INFO_W-1:0] win_info_q;
  reg                     pre_valid_q;
  reg [SIR_FE_INFO_W-1:0] pre_info_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= 1'b0;
      pre_valid_q <= 1'b0;
    end else if (adv) begin
      win_valid_q <= in_valid;
      pre_valid_q <= win_valid_q;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      win_info_q <= in_info;
      pre_info_q <= win_info_q;
    end
  end

  // one pre-add per lane, I then Q
  wire [2*U*SIR_FE_PRE_W-1:0] pre_lanes;

  genvar lane, tap;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [N*SIR_SMP_W-1:0] smp;

      for (tap = 0; tap < N; tap = tap + 1) begin : g_tap
        assign smp[tap*SIR_SMP_W+:SIR_SMP_W] = win[tap*SIR_FE_CPX_W+lane*SIR_SMP_W+:SIR_SMP_W];
      end

      sir_fe_fold_pre #(
          .N(N)
      ) u_pre (
          .clk         (clk),
          .engine_ready(engine_ready),
          .engine_valid(engine_valid),
          .smp         (smp),
          .pre         (pre_lanes[lane*U*SIR_FE_PRE_W+:U*SIR_FE_PRE_W])
      );
    end
  endgenerate

  assign win_valid = win_valid_q;
  assign win_info  = win_info_q;
  assign pre_valid = pre_valid_q;
  assign pre_info  = pre_info_q;
  assign pre_data  = pre_lanes;

endmodule
