// ============================================================================
// sir_mixer_bank.v : sixteen NCO mixers with steering
// ============================================================================

module sir_mixer_bank (
    clk,
    rst_n,
    smp_valid,
    smp_i,
    smp_q,
    smp_sat,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    rf_steer_en,
    fs_ret_valid,
    fs_ret_car,
    fs_ret_gen,
    fs_ret_delta,
    cr_off_valid,
    cr_off_car,
    cr_off_gen,
    cr_off_delta,
    acq_clr_valid,
    acq_clr_car,
    acq_clr_gen,
    mix_valid,
    mix_i,
    mix_q,
    mix_sat,
    mix_retune,
    mix_gen,
    mix_clr_valid,
    mix_clr_car,
    rf_stat_car,
    mix_stat_offset
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer COS_W = 16;
  localparam integer GEN_ALL_W = NC * SIR_GEN_W;

  input wire clk;
  input wire rst_n;
  input wire smp_valid;
  input wire [SIR_ADC_W-1:0] smp_i;
  input wire [SIR_ADC_W-1:0] smp_q;
  input wire smp_sat;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [GEN_ALL_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire rf_steer_en;
  input wire fs_ret_valid;
  input wire [SIR_CAR_W-1:0] fs_ret_car;
  input wire [SIR_GEN_W-1:0] fs_ret_gen;
  input wire [SIR_NCO_W-1:0] fs_ret_delta;
  input wire cr_off_valid;
  input wire [SIR_CAR_W-1:0] cr_off_car;
  input wire [SIR_GEN_W-1:0] cr_off_gen;
  input wire [SIR_NCO_W-1:0] cr_off_delta;
  input wire acq_clr_valid;
  input wire [SIR_CAR_W-1:0] acq_clr_car;
  input wire [SIR_GEN_W-1:0] acq_clr_gen;
  output wire mix_valid;
  output wire [NC*SIR_MIX_W-1:0] mix_i;
  output wire [NC*SIR_MIX_W-1:0] mix_q;
  output wire [NC-1:0] mix_sat;
  output wire [NC-1:0] mix_retune;
  output wire [GEN_ALL_W-1:0] mix_gen;
  output wire mix_clr_valid;
  output wire [SIR_CAR_W-1:0] mix_clr_car;
  input wire [SIR_CAR_W-1:0] rf_stat_car;
  output wire [SIR_NCO_W-1:0] mix_stat_offset;

  // ==========================================================================
  // Input register
  // ==========================================================================
  // The generation is sampled with the sample, so the sample on the bus in a
  // restart clock is the first one of the new generation.
  reg                 valid_s0;
  reg [SIR_ADC_W-1:0] x_i_s0;
  reg [SIR_ADC_W-1:0] x_q_s0;
  reg                 sat_s0;
  reg [GEN_ALL_W-1:0] gen_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= smp_valid;
    end
  end

  always @(posedge clk) begin
    x_i_s0 <= smp_i;
    x_q_s0 <= smp_q;
    sat_s0 <= smp_valid & smp_sat;
    gen_s0 <= rf_gen;
  end

  // ==========================================================================
  // Steering decode
  // ==========================================================================
  reg     [       NC-1:0] restart_hit;
  reg     [       NC-1:0] ret_hit;
  reg     [       NC-1:0] off_hit;
  reg     [       NC-1:0] clr_hit;
  reg     [       NC-1:0] ret_hit_q;
  reg     [       NC-1:0] off_hit_q;
  reg     [       NC-1:0] clr_hit_q;
  reg     [SIR_CAR_W-1:0] clr_car_q;
  reg     [SIR_NCO_W-1:0] ret_delta_q;
  reg     [SIR_NCO_W-1:0] off_delta_q;

  integer                 k;

  always @(*) begin
    for (k = 0; k < NC; k = k + 1) begin
      restart_hit[k] = rf_restart_valid && (rf_restart_car == k[SIR_CAR_W-1:0]);
      ret_hit[k] = rf_steer_en && fs_ret_valid && (fs_ret_car == k[SIR_CAR_W-1:0]) &&
          (fs_ret_gen == rf_gen[k*SIR_GEN_W+:SIR_GEN_W]) && !restart_hit[k];
      off_hit[k] = rf_steer_en && cr_off_valid && (cr_off_car == k[SIR_CAR_W-1:0]) &&
          (cr_off_gen == rf_gen[k*SIR_GEN_W+:SIR_GEN_W]) && !restart_hit[k];
      clr_hit[k] = rf_steer_en && acq_clr_valid && (acq_clr_car == k[SIR_CAR_W-1:0]) &&
          (acq_clr_gen == rf_gen[k*SIR_GEN_W+:SIR_GEN_W]) && !restart_hit[k];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_hit_q <= {NC{1'b0}};
      off_hit_q <= {NC{1'b0}};
      clr_hit_q <= {NC{1'b0}};
    end else begin
      ret_hit_q <= ret_hit;
      off_hit_q <= off_hit;
      clr_hit_q <= clr_hit;
    end
  end

  // taken clears, for the frame synchronizer's settle wait
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_car_q <= {SIR_CAR_W{1'b0}};
    end else begin
      clr_car_q <= acq_clr_car;
    end
  end

  assign mix_clr_valid = (clr_hit_q != {NC{1'b0}});
  assign mix_clr_car   = clr_car_q;

  always @(posedge clk) begin
    ret_delta_q <= fs_ret_delta;
    off_delta_q <= cr_off_delta;
  end

  // ==========================================================================
  // Sideband delay
  // ==========================================================================
  reg     [            5:0] valid_pipe;
  reg     [            4:0] sat_pipe;
  reg     [  GEN_ALL_W-1:0] gen_pipe   [1:6];
  reg     [2*SIR_ADC_W-1:0] x_pipe     [1:3];

  integer                   stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 6'd0;
    end else begin
      valid_pipe <= {valid_pipe[4:0], valid_s0};
    end
  end

  always @(posedge clk) begin
    sat_pipe    <= {sat_pipe[3:0], sat_s0};
    gen_pipe[1] <= gen_s0;
    x_pipe[1]   <= {x_q_s0, x_i_s0};
    for (stage = 2; stage <= 6; stage = stage + 1) begin
      gen_pipe[stage] <= gen_pipe[stage-1];
    end
    for (stage = 2; stage <= 3; stage = stage + 1) begin
      x_pipe[stage] <= x_pipe[stage-1];
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  wire [NC-1:0] retune_s3;
  wire [NC-1:0] sat_s6;
  wire [NC*SIR_NCO_W-1:0] offset_all;
  reg  [NC-1:0] retune_s4;
  reg  [NC-1:0] retune_s5;
  reg  [NC-1:0] retune_s6;

  genvar lane;
  generate
    for (lane = 0; lane < NC; lane = lane + 1) begin : g_lane
      localparam [SIR_CAR_W-1:0] CAR = lane;
      wire signed [COS_W-1:0] cos_s3;
      wire signed [COS_W-1:0] sin_s3;

      // Each NCO decodes the restart ports itself, so that no restart path
      // leaves the bank in the clock it arrives.
      sir_nco u_nco (
          .clk          (clk),
          .rst_n        (rst_n),
          .car          (CAR),
          .restart_valid(rf_restart_valid),
          .restart_car  (rf_restart_car),
          .steer_ret    (ret_hit_q[lane]),
          .steer_off    (off_hit_q[lane]),
          .steer_clr    (clr_hit_q[lane]),
          .ret_delta    (ret_delta_q),
          .off_delta    (off_delta_q),
          .freq         (rf_cfg[lane*SIR_CFG_W+SIR_CFG_FREQ_LSB+:SIR_NCO_W]),
          .valid_s0     (valid_s0),
          .nco_retune_s3(retune_s3[lane]),
          .nco_cos_s3   (cos_s3),
          .nco_sin_s3   (sin_s3),
          .nco_offset   (offset_all[lane*SIR_NCO_W+:SIR_NCO_W])
      );

      sir_cmul u_cmul (
          .clk       (clk),
          .x_i_s3    (x_pipe[3][SIR_ADC_W-1:0]),
          .x_q_s3    (x_pipe[3][2*SIR_ADC_W-1:SIR_ADC_W]),
          .cos_s3    (cos_s3),
          .sin_s3    (sin_s3),
          .x_valid_s5(valid_pipe[4]),
          .x_sat_s5  (sat_pipe[4]),
          .y_i_s6    (mix_i[lane*SIR_MIX_W+:SIR_MIX_W]),
          .y_q_s6    (mix_q[lane*SIR_MIX_W+:SIR_MIX_W]),
          .y_sat_s6  (sat_s6[lane])
      );
    end
  endgenerate

  always @(posedge clk) begin
    retune_s4 <= retune_s3;
    retune_s5 <= retune_s4;
    retune_s6 <= retune_s5;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign mix_valid  = valid_pipe[5];
  assign mix_sat    = sat_s6;
  assign mix_retune = {NC{valid_pipe[5]}} & retune_s6;
  assign mix_gen    = gen_pipe[6];

  // ==========================================================================
  // Steering offset readout
  // ==========================================================================
  reg [SIR_CAR_W-1:0] stat_car_q;
  reg [SIR_NCO_W-1:0] stat_offset_q;

  always @(posedge clk) begin
    stat_car_q    <= rf_stat_car;
    stat_offset_q <= offset_all[stat_car_q*SIR_NCO_W+:SIR_NCO_W];
  end

  assign mix_stat_offset = stat_offset_q;

endmodule
