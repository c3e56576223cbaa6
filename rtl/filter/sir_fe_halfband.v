// ============================================================================
// sir_fe_halfband.v : half-band decimator by two
// ============================================================================

module sir_fe_halfband (
    clk,
    rst_n,
    engine_ready,
    engine_valid,
    in_valid,
    in_info,
    in_satth,
    in_pair,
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

  localparam integer N = SIR_FE_HB_TAPS;
  localparam integer KEEP = N - 2;
  localparam integer U = SIR_FE_HB_UNIQUE;
  localparam integer SMP_BITS = KEEP * SIR_FE_CPX_W;
  localparam integer HIST_LSB = SMP_BITS;
  localparam integer CNT_LSB = HIST_LSB + SIR_FE_SAT_HIST;
  localparam integer CTX_W = CNT_LSB + SIR_FE_SAT_CNT_W;
  localparam integer CENTRE = N / 2;

  input wire clk;
  input wire rst_n;
  input wire engine_ready;
  input wire engine_valid;
  input wire in_valid;
  input wire [SIR_FE_INFO_W-1:0] in_info;
  input wire [7:0] in_satth;
  input wire [SIR_FE_BUF_W-1:0] in_pair;
  output wire ctx_old_valid;
  output wire [SIR_CAR_W-1:0] ctx_old_car;
  output wire [SIR_GEN_W-1:0] ctx_old_gen;
  output wire [CTX_W-1:0] ctx_old;
  input wire [CTX_W-1:0] ctx_shadow;
  output wire out_valid;
  output wire [SIR_FE_INFO_W-1:0] out_info;
  output wire [2*SIR_SMP_W-1:0] out_data;

  // ==========================================================================
  // Delay line and owner
  // ==========================================================================
  reg own_valid_q;
  reg [SIR_CAR_W-1:0] own_car_q;
  reg [SIR_GEN_W-1:0] own_gen_q;
  reg [N*SIR_FE_CPX_W-1:0] win_q;
  reg [SIR_FE_SAT_HIST-1:0] hist_q;
  reg [SIR_FE_SAT_CNT_W-1:0] count_q;

  wire [SIR_CAR_W-1:0] in_car = in_info[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] in_gen = in_info[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W];
  wire in_sat = in_pair[SIR_FE_BUF_SAT];
  wire adv = engine_ready || !engine_valid;
  wire step = adv && in_valid;

  wire [CTX_W-1:0] cur_ctx = {count_q, hist_q, win_q[SMP_BITS-1:0]};
  // the context store finds the same swap from the sample and the owner
  wire swap_sel = in_valid && (!own_valid_q || (own_car_q != in_car) || (own_gen_q != in_gen));
  wire [CTX_W-1:0] base = swap_sel ? ctx_shadow : cur_ctx;
  wire [SIR_FE_SAT_HIST-1:0] base_hist = base[HIST_LSB+:SIR_FE_SAT_HIST];
  wire [SIR_FE_SAT_CNT_W-1:0] base_count = base[CNT_LSB+:SIR_FE_SAT_CNT_W];

  assign ctx_old_valid = own_valid_q;
  assign ctx_old_car   = own_car_q;
  assign ctx_old_gen   = own_gen_q;
  assign ctx_old       = cur_ctx;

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

  // The share counts the flags from SIR_FE_SAT_LAG to SIR_FE_SAT_HIST - 1
  // pairs back, the pairs under the half-band, the compensator and the central
  // 63 RRC taps of the same output. The newest flags only wait in the history.
  always @(posedge clk) begin
    if (step) begin
      win_q <= {base[SMP_BITS-1:0], in_pair[SIR_FE_CPX_W-1:0], in_pair[SIR_FE_CPX_W+:SIR_FE_CPX_W]};
      hist_q <= {base_hist[SIR_FE_SAT_HIST-2:0], in_sat};
      count_q <= base_count + {{(SIR_FE_SAT_CNT_W - 1) {1'b0}}, base_hist[SIR_FE_SAT_LAG-1]}
                 - {{(SIR_FE_SAT_CNT_W - 1) {1'b0}}, base_hist[SIR_FE_SAT_HIST-1]};
    end
  end

  // ==========================================================================
  // Window stage sideband
  // ==========================================================================
  reg                     win_valid_q;
  reg [SIR_FE_INFO_W-1:0] win_info_q;
  reg [              7:0] win_satth_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= 1'b0;
    end else if (adv) begin
      win_valid_q <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      win_info_q <= in_info;
      win_info_q[SIR_FE_INFO_RETUNE] <= in_pair[SIR_FE_BUF_RETUNE];
      win_satth_q <= in_satth;
    end
  end

  // ==========================================================================
  // Fold and saturation share
  // ==========================================================================
  reg                         pre_valid_q;
  reg  [   SIR_FE_INFO_W-1:0] pre_info_q;
  reg  [2*U*SIR_FE_PRE_W-1:0] pre_q;
  reg  [  2*SIR_FE_ACC_W-1:0] extra_q;

  wire [                14:0] share_count = {count_q, 8'd0};
  wire [                14:0] share_limit = {1'b0, win_satth_q, 6'd0} + {3'd0, win_satth_q, 4'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_q <= 1'b0;
    end else if (adv) begin
      pre_valid_q <= win_valid_q;
    end
  end

  integer u, lane;
  always @(posedge clk) begin
    if (adv) begin
      pre_info_q <= win_info_q;
      pre_info_q[SIR_FE_INFO_SAT] <= (share_count > share_limit);
      for (lane = 0; lane < 2; lane = lane + 1) begin
        for (u = 0; u < U; u = u + 1) begin
          pre_q[(lane*U+u)*SIR_FE_PRE_W+:SIR_FE_PRE_W] <=
              {win_q[(2*u)*SIR_FE_CPX_W+lane*SIR_SMP_W+SIR_SMP_W-1],
               win_q[(2*u)*SIR_FE_CPX_W+lane*SIR_SMP_W+:SIR_SMP_W]} +
              {win_q[(N-1-2*u)*SIR_FE_CPX_W+lane*SIR_SMP_W+SIR_SMP_W-1],
               win_q[(N-1-2*u)*SIR_FE_CPX_W+lane*SIR_SMP_W+:SIR_SMP_W]};
        end
        // centre tap is one half
        extra_q[lane*SIR_FE_ACC_W+:SIR_FE_ACC_W] <= {
          {(SIR_FE_ACC_W - SIR_SMP_W - SIR_FE_HB_FRAC + 1) {
                 win_q[CENTRE*SIR_FE_CPX_W+lane*SIR_SMP_W+SIR_SMP_W-1]}},
          win_q[CENTRE*SIR_FE_CPX_W+lane*SIR_SMP_W+:SIR_SMP_W],
          {(SIR_FE_HB_FRAC - 1) {1'b0}}
        };
      end
    end
  end

  // ==========================================================================
  // Multiply and sum
  // ==========================================================================
  sir_fe_mac #(
      .TERMS(U),
      .EXTRA(1),
      .SHIFT(SIR_FE_HB_FRAC),
      .LANES(2)
  ) u_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine_ready (engine_ready),
      .engine_valid (engine_valid),
      .in_valid     (pre_valid_q),
      .in_info      (pre_info_q),
      .in_pre       (pre_q),
      .in_coef      (SIR_FE_HB_COEF),
      .in_shadow    ({(U * SIR_FE_COEF_W) {1'b0}}),
      .in_shadow_sel(1'b0),
      .in_extra     (extra_q),
      .out_valid    (out_valid),
      .out_info     (out_info),
      .out_data     (out_data)
  );

endmodule
