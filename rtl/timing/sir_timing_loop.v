// ============================================================================
// sir_timing_loop.v : timing detector, gears and mode events
// ============================================================================

module sir_timing_loop (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    nominal,
    acq_mode_valid,
    acq_mode_car,
    acq_mode_gen,
    acq_mode_seq,
    acq_mode,
    out_valid_s13,
    out_car_s13,
    out_gen_s13,
    out_ontime_s13,
    out_sym_s13,
    out_sat_s13,
    out_i_s13,
    out_q_s13,
    upd_valid_s18,
    upd_car_s18,
    upd_gen_s18,
    upd_sym_s18,
    upd_integ_s18,
    upd_inc_s18,
    upd_prop_s18,
    lvl_valid_s16,
    lvl_car_s16,
    lvl_gen_s16,
    lvl_sym_s16,
    lvl_clip_s16,
    lvl_fast_s16,
    lvl_lost_s16,
    lvl_pwr_s16,
    bend_valid_s13,
    tim_mode_valid,
    tim_mode_car,
    tim_mode_gen,
    tim_mode_burst,
    tim_mode_wide,
    stat_car,
    stat_corr
);

  `include "sir_defs.vh"
  `include "sir_functions.vh"

  localparam integer TIM_SYM_W = 4;
  localparam integer TIM_CORR_W = 21;
  localparam integer TIM_STEP_W = SIR_TIM_STEP_W;
  localparam integer TIM_TRACK_BASE = 2;  // tracking-gear shifts count from 2^-2
  localparam integer TIM_MOD_W = 18;  // modulus operands after normalization
  localparam integer TIM_MOD_SHIFT = 12;
  localparam [1:0] TIM_ROLLOFF_0P35 = 2'd3;
  localparam integer TIM_PWR_W = 32;
  localparam integer TIM_PWR_SHIFT = 3;
  localparam integer TIM_NORM_BASE = 12;
  localparam integer TIM_MANT_W = 4;  // average bits below the leading one
  localparam integer TIM_SHIFT_W = 6;
  localparam [3:0] TIM_GAIN_OFF = 4'd15;
  localparam integer TIM_WARM_W = 8;
  localparam [TIM_WARM_W-1:0] TIM_WARM = 8'd64;  // on-time samples before the loop runs
  localparam [TIM_WARM_W-1:0] TIM_PULL_END = 8'd224;  // end of the pull-in gear
  localparam [3:0] TIM_PULL_KP = 4'd4;  // pull-in KP below the acquisition gear

  input wire clk;
  input wire rst_n;
  input wire [SIR_NCAR*SIR_CFG_W-1:0] rf_cfg;
  input wire [SIR_NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [SIR_NCAR*TIM_STEP_W-1:0] nominal;
  input wire acq_mode_valid;
  input wire [SIR_CAR_W-1:0] acq_mode_car;
  input wire [SIR_GEN_W-1:0] acq_mode_gen;
  input wire [SIR_SEQ_W-1:0] acq_mode_seq;
  input wire [SIR_MODE_W-1:0] acq_mode;
  input wire out_valid_s13;
  input wire [SIR_CAR_W-1:0] out_car_s13;
  input wire [SIR_GEN_W-1:0] out_gen_s13;
  input wire out_ontime_s13;
  input wire [TIM_SYM_W-1:0] out_sym_s13;
  input wire out_sat_s13;
  input wire [SIR_SMP_W-1:0] out_i_s13;
  input wire [SIR_SMP_W-1:0] out_q_s13;
  output wire upd_valid_s18;
  output wire [SIR_CAR_W-1:0] upd_car_s18;
  output wire [SIR_GEN_W-1:0] upd_gen_s18;
  output wire [TIM_SYM_W-1:0] upd_sym_s18;
  output wire [TIM_CORR_W-1:0] upd_integ_s18;
  output wire [TIM_CORR_W:0] upd_inc_s18;
  output wire [TIM_CORR_W:0] upd_prop_s18;
  output wire lvl_valid_s16;
  output wire [SIR_CAR_W-1:0] lvl_car_s16;
  output wire [SIR_GEN_W-1:0] lvl_gen_s16;
  output wire [TIM_SYM_W-1:0] lvl_sym_s16;
  output wire lvl_clip_s16;
  output wire lvl_fast_s16;
  output wire lvl_lost_s16;
  output wire [TIM_PWR_W-1:0] lvl_pwr_s16;
  input wire bend_valid_s13;
  output wire tim_mode_valid;
  output wire [SIR_CAR_W-1:0] tim_mode_car;
  output wire [SIR_GEN_W-1:0] tim_mode_gen;
  output wire [SIR_BURST_CNT_W-1:0] tim_mode_burst;
  output wire tim_mode_wide;
  input wire [SIR_CAR_W-1:0] stat_car;
  output wire [TIM_CORR_W-1:0] stat_corr;

  localparam integer NC = SIR_NCAR;
  localparam integer SW = SIR_SMP_W;
  localparam integer PW = TIM_PWR_W;

  // --------------------------------------------------------------------------
  // Generation checks
  // --------------------------------------------------------------------------
  function automatic live;
    input [SIR_CAR_W-1:0] car;
    input [SIR_GEN_W-1:0] gen;
    input [NC*SIR_GEN_W-1:0] gens;
    input restart_valid;
    input [SIR_CAR_W-1:0] restart_car;
    begin
      live = (gens[car*SIR_GEN_W+:SIR_GEN_W] == gen) && !restarted(restart_valid, restart_car, car);
    end
  endfunction

  // position of the leading one, 0 for a zero average
  function automatic [4:0] leading_one;
    input [TIM_PWR_W-1:0] value;
    integer b;
    begin
      leading_one = 5'd0;
      for (b = 0; b < TIM_PWR_W; b = b + 1) begin
        if (value[b]) begin
          leading_one = b[4:0];
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Scale tables
  // --------------------------------------------------------------------------
  // A scale is 2^high + 2^low, 2^high - 2^low or 2^high alone, coded as
  // {high, low, low used, low subtracted}.
  localparam integer CODE_W = 10;

  // Gardner, about 1661 / m for an average of m * 2^L
  function automatic [CODE_W-1:0] gardner_scale;
    input [TIM_MANT_W-1:0] mant;
    begin
      case (mant)
        4'd0:    gardner_scale = {4'd10, 4'd9, 2'b10};  // 1536
        4'd1:    gardner_scale = {4'd10, 4'd9, 2'b10};  // 1536
        4'd2:    gardner_scale = {4'd10, 4'd9, 2'b10};  // 1536
        4'd3:    gardner_scale = {4'd10, 4'd8, 2'b10};  // 1280
        4'd4:    gardner_scale = {4'd10, 4'd8, 2'b10};  // 1280
        4'd5:    gardner_scale = {4'd10, 4'd8, 2'b10};  // 1280
        4'd6:    gardner_scale = {4'd10, 4'd7, 2'b10};  // 1152
        4'd7:    gardner_scale = {4'd10, 4'd7, 2'b10};  // 1152
        4'd8:    gardner_scale = {4'd10, 4'd6, 2'b10};  // 1088
        4'd9:    gardner_scale = {4'd10, 4'd4, 2'b10};  // 1040
        4'd10:   gardner_scale = {4'd10, 4'd4, 2'b11};  // 1008
        4'd11:   gardner_scale = {4'd10, 4'd6, 2'b11};  // 960
        4'd12:   gardner_scale = {4'd10, 4'd6, 2'b11};  // 960
        4'd13:   gardner_scale = {4'd10, 4'd7, 2'b11};  // 896
        4'd14:   gardner_scale = {4'd10, 4'd7, 2'b11};  // 896
        default: gardner_scale = {4'd10, 4'd7, 2'b11};  // 896
      endcase
    end
  endfunction

  // modulus form, about C * 3.25 / m^2 with C of the roll-off
  function automatic [CODE_W-1:0] modulus_scale;
    input [1:0] rolloff;
    input [TIM_MANT_W-1:0] mant;
    begin
      case ({rolloff, mant})
        // 0.05, C = 128
        6'h00:   modulus_scale = {4'd8, 4'd7, 2'b10};  // 384
        6'h01:   modulus_scale = {4'd8, 4'd6, 2'b10};  // 320
        6'h02:   modulus_scale = {4'd8, 4'd6, 2'b10};  // 320
        6'h03:   modulus_scale = {4'd8, 4'd5, 2'b10};  // 288
        6'h04:   modulus_scale = {4'd8, 4'd1, 2'b11};  // 254
        6'h05:   modulus_scale = {4'd8, 4'd5, 2'b11};  // 224
        6'h06:   modulus_scale = {4'd8, 4'd5, 2'b11};  // 224
        6'h07:   modulus_scale = {4'd7, 4'd6, 2'b10};  // 192
        6'h08:   modulus_scale = {4'd7, 4'd6, 2'b10};  // 192
        6'h09:   modulus_scale = {4'd7, 4'd5, 2'b10};  // 160
        6'h0a:   modulus_scale = {4'd7, 4'd4, 2'b10};  // 144
        6'h0b:   modulus_scale = {4'd7, 4'd4, 2'b10};  // 144
        6'h0c:   modulus_scale = {4'd7, 4'd2, 2'b10};  // 132
        6'h0d:   modulus_scale = {4'd7, 4'd2, 2'b11};  // 124
        6'h0e:   modulus_scale = {4'd7, 4'd4, 2'b11};  // 112
        6'h0f:   modulus_scale = {4'd7, 4'd4, 2'b11};  // 112
        // 0.10, C = 136
        6'h10:   modulus_scale = {4'd9, 4'd6, 2'b11};  // 448
        6'h11:   modulus_scale = {4'd8, 4'd7, 2'b10};  // 384
        6'h12:   modulus_scale = {4'd8, 4'd6, 2'b10};  // 320
        6'h13:   modulus_scale = {4'd8, 4'd5, 2'b10};  // 288
        6'h14:   modulus_scale = {4'd8, 4'd4, 2'b10};  // 272
        6'h15:   modulus_scale = {4'd8, 4'd3, 2'b11};  // 248
        6'h16:   modulus_scale = {4'd8, 4'd5, 2'b11};  // 224
        6'h17:   modulus_scale = {4'd7, 4'd6, 2'b10};  // 192
        6'h18:   modulus_scale = {4'd7, 4'd6, 2'b10};  // 192
        6'h19:   modulus_scale = {4'd7, 4'd5, 2'b10};  // 160
        6'h1a:   modulus_scale = {4'd7, 4'd5, 2'b10};  // 160
        6'h1b:   modulus_scale = {4'd7, 4'd4, 2'b10};  // 144
        6'h1c:   modulus_scale = {4'd7, 4'd3, 2'b10};  // 136
        6'h1d:   modulus_scale = {4'd7, 4'd1, 2'b10};  // 130
        6'h1e:   modulus_scale = {4'd7, 4'd3, 2'b11};  // 120
        6'h1f:   modulus_scale = {4'd7, 4'd4, 2'b11};  // 112
        // 0.20, C = 160
        6'h20:   modulus_scale = {4'd9, 4'd4, 2'b11};  // 496
        6'h21:   modulus_scale = {4'd9, 4'd6, 2'b11};  // 448
        6'h22:   modulus_scale = {4'd8, 4'd7, 2'b10};  // 384
        6'h23:   modulus_scale = {4'd8, 4'd6, 2'b10};  // 320
        6'h24:   modulus_scale = {4'd8, 4'd6, 2'b10};  // 320
        6'h25:   modulus_scale = {4'd8, 4'd5, 2'b10};  // 288
        6'h26:   modulus_scale = {4'd8, 4'd3, 2'b10};  // 264
        6'h27:   modulus_scale = {4'd8, 4'd4, 2'b11};  // 240
        6'h28:   modulus_scale = {4'd8, 4'd5, 2'b11};  // 224
        6'h29:   modulus_scale = {4'd7, 4'd6, 2'b10};  // 192
        6'h2a:   modulus_scale = {4'd7, 4'd6, 2'b10};  // 192
        6'h2b:   modulus_scale = {4'd7, 4'd6, 2'b10};  // 192
        6'h2c:   modulus_scale = {4'd7, 4'd5, 2'b10};  // 160
        6'h2d:   modulus_scale = {4'd7, 4'd5, 2'b10};  // 160
        6'h2e:   modulus_scale = {4'd7, 4'd4, 2'b10};  // 144
        6'h2f:   modulus_scale = {4'd7, 4'd3, 2'b10};  // 136
        // 0.35 runs the Gardner path
        default: modulus_scale = {4'd7, 4'd0, 2'b00};  // 128
      endcase
    end
  endfunction

  // ==========================================================================
  // Stage s13: sample context
  // ==========================================================================
  reg [NC*SW-1:0] prev_i_q;
  reg [NC*SW-1:0] prev_q_q;
  reg [NC-1:0] prev_sat_q;
  reg [NC*TIM_WARM_W-1:0] warm_q;
  reg [NC*SW-1:0] mid_i_q;
  reg [NC*SW-1:0] mid_q_q;
  reg [NC-1:0] mid_sat_q;
  reg [NC*SW-1:0] older_i_q;
  reg [NC*SW-1:0] older_q_q;
  reg [NC-1:0] older_sat_q;

  wire live_s13 = out_valid_s13 && live(
      out_car_s13, out_gen_s13, rf_gen, rf_restart_valid, rf_restart_car
  );

  // loop gear and reacquire state of this sample
  wire track_s13;
  wire fresh_s13;
  wire lost_s13;

  sir_timing_mode u_mode (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .acq_mode_valid  (acq_mode_valid),
      .acq_mode_car    (acq_mode_car),
      .acq_mode_gen    (acq_mode_gen),
      .acq_mode_seq    (acq_mode_seq),
      .acq_mode        (acq_mode),
      .out_valid_s13   (live_s13),
      .out_car_s13     (out_car_s13),
      .out_ontime_s13  (out_ontime_s13),
      .bend_valid_s13  (bend_valid_s13),
      .bend_car_s13    (out_car_s13),
      .bend_gen_s13    (out_gen_s13),
      .track_s13       (track_s13),
      .fresh_s13       (fresh_s13),
      .lost_s13        (lost_s13),
      .tim_mode_valid  (tim_mode_valid),
      .tim_mode_car    (tim_mode_car),
      .tim_mode_gen    (tim_mode_gen),
      .tim_mode_burst  (tim_mode_burst),
      .tim_mode_wide   (tim_mode_wide)
  );

  wire signed [SW-1:0] prev_i_s13 = prev_i_q[out_car_s13*SW+:SW];
  wire signed [SW-1:0] prev_q_s13 = prev_q_q[out_car_s13*SW+:SW];
  wire signed [SW-1:0] mid_i_s13 = mid_i_q[out_car_s13*SW+:SW];
  wire signed [SW-1:0] mid_q_s13 = mid_q_q[out_car_s13*SW+:SW];
  wire signed [SW-1:0] older_i_s13 = older_i_q[out_car_s13*SW+:SW];
  wire signed [SW-1:0] older_q_s13 = older_q_q[out_car_s13*SW+:SW];
  wire signed [SW-1:0] y_i_s13 = out_i_s13;
  wire signed [SW-1:0] y_q_s13 = out_q_s13;
  wire [1:0] rolloff_s13 = rf_cfg[out_car_s13*SIR_CFG_W+SIR_CFG_ROLLOFF_LSB+:2];
  wire modulus_s13 = (rolloff_s13 != TIM_ROLLOFF_0P35);

  // Gardner: on-time difference times the midpoint. Modulus form: midpoint
  // difference times the previous on-time sample, weighed later by its power.
  wire signed [SW:0] diff_i_s13 = modulus_s13 ? mid_i_s13 - older_i_s13 : y_i_s13 - prev_i_s13;
  wire signed [SW:0] diff_q_s13 = modulus_s13 ? mid_q_s13 - older_q_s13 : y_q_s13 - prev_q_s13;
  wire signed [SW-1:0] other_i_s13 = modulus_s13 ? prev_i_s13 : mid_i_s13;
  wire signed [SW-1:0] other_q_s13 = modulus_s13 ? prev_q_s13 : mid_q_s13;
  // A return to search or an entry to reacquire runs the warm-up and the
  // pull-in gear again from this sample, because the carrier may come back
  // at another level and timing.
  wire [TIM_WARM_W-1:0] warm_s13 = fresh_s13 ? {TIM_WARM_W{1'b0}} :
                                                    warm_q[out_car_s13*TIM_WARM_W+:TIM_WARM_W];
  wire warmed_s13 = (warm_s13 >= TIM_WARM);
  wire pull_s13 = warmed_s13 && (warm_s13 != TIM_PULL_END) && modulus_s13;
  wire               frozen_s13 = out_sat_s13 || prev_sat_q[out_car_s13] ||
                                  mid_sat_q[out_car_s13] ||
                                  (modulus_s13 && older_sat_q[out_car_s13]) || !warmed_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_i_q    <= {NC * SW{1'b0}};
      prev_q_q    <= {NC * SW{1'b0}};
      prev_sat_q  <= {NC{1'b0}};
      warm_q      <= {NC * TIM_WARM_W{1'b0}};
      mid_i_q     <= {NC * SW{1'b0}};
      mid_q_q     <= {NC * SW{1'b0}};
      mid_sat_q   <= {NC{1'b0}};
      older_i_q   <= {NC * SW{1'b0}};
      older_q_q   <= {NC * SW{1'b0}};
      older_sat_q <= {NC{1'b0}};
    end else begin
      if (live_s13 && out_ontime_s13) begin
        prev_i_q[out_car_s13*SW+:SW] <= out_i_s13;
        prev_q_q[out_car_s13*SW+:SW] <= out_q_s13;
        prev_sat_q[out_car_s13]      <= out_sat_s13;
        if (warm_s13 != TIM_PULL_END) begin
          warm_q[out_car_s13*TIM_WARM_W+:TIM_WARM_W] <= warm_s13 + 1'b1;
        end
      end
      if (live_s13 && !out_ontime_s13) begin
        mid_i_q[out_car_s13*SW+:SW]   <= out_i_s13;
        mid_q_q[out_car_s13*SW+:SW]   <= out_q_s13;
        mid_sat_q[out_car_s13]        <= out_sat_s13;
        older_i_q[out_car_s13*SW+:SW] <= mid_i_s13;
        older_q_q[out_car_s13*SW+:SW] <= mid_q_s13;
        older_sat_q[out_car_s13]      <= mid_sat_q[out_car_s13];
      end
      if (rf_restart_valid) begin
        prev_i_q[rf_restart_car*SW+:SW]               <= {SW{1'b0}};
        prev_q_q[rf_restart_car*SW+:SW]               <= {SW{1'b0}};
        prev_sat_q[rf_restart_car]                    <= 1'b0;
        warm_q[rf_restart_car*TIM_WARM_W+:TIM_WARM_W] <= {TIM_WARM_W{1'b0}};
        mid_i_q[rf_restart_car*SW+:SW]                <= {SW{1'b0}};
        mid_q_q[rf_restart_car*SW+:SW]                <= {SW{1'b0}};
        mid_sat_q[rf_restart_car]                     <= 1'b0;
        older_i_q[rf_restart_car*SW+:SW]              <= {SW{1'b0}};
        older_q_q[rf_restart_car*SW+:SW]              <= {SW{1'b0}};
        older_sat_q[rf_restart_car]                   <= 1'b0;
      end
    end
  end

  reg                        valid_s14;
  reg        [SIR_CAR_W-1:0] car_s14;
  reg        [SIR_GEN_W-1:0] gen_s14;
  reg        [TIM_SYM_W-1:0] sym_s14;
  reg                        frozen_s14;
  reg                        modulus_s14;
  reg                        track_s14;
  reg                        pull_s14;
  reg                        fast_s14;
  reg                        lost_s14;
  reg                        clip_s14;
  reg signed [         SW:0] diff_i_s14;
  reg signed [         SW:0] diff_q_s14;
  reg signed [       SW-1:0] mid_i_s14;
  reg signed [       SW-1:0] mid_q_s14;
  reg signed [       SW-1:0] on_i_s14;
  reg signed [       SW-1:0] on_q_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s14 <= 1'b0;
    end else begin
      valid_s14 <= live_s13 && out_ontime_s13;
    end
  end

  always @(posedge clk) begin
    car_s14    <= out_car_s13;
    gen_s14    <= out_gen_s13;
    sym_s14    <= out_sym_s13;
    frozen_s14 <= frozen_s13;
    modulus_s14 <= modulus_s13;
    track_s14  <= track_s13;
    pull_s14   <= pull_s13;
    fast_s14   <= !warmed_s13;
    lost_s14   <= lost_s13;
    clip_s14   <= out_sat_s13;
    diff_i_s14 <= diff_i_s13;
    diff_q_s14 <= diff_q_s13;
    mid_i_s14  <= other_i_s13;
    mid_q_s14  <= other_q_s13;
    on_i_s14   <= out_i_s13;
    on_q_s14   <= out_q_s13;
  end

  // ==========================================================================
  // Stage s14: products
  // ==========================================================================
  reg                         valid_s15;
  reg         [SIR_CAR_W-1:0] car_s15;
  reg         [SIR_GEN_W-1:0] gen_s15;
  reg         [TIM_SYM_W-1:0] sym_s15;
  reg                         frozen_s15;
  reg                         modulus_s15;
  reg                         track_s15;
  reg                         pull_s15;
  reg                         fast_s15;
  reg                         lost_s15;
  reg                         clip_s15;
  reg signed  [       2*SW:0] ted_i_s15;
  reg signed  [       2*SW:0] ted_q_s15;
  reg         [     2*SW-1:0] pwr_i_s15;
  reg         [     2*SW-1:0] pwr_q_s15;

  wire signed [     2*SW-1:0] sq_i_s14 = on_i_s14 * on_i_s14;
  wire signed [     2*SW-1:0] sq_q_s14 = on_q_s14 * on_q_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s15 <= 1'b0;
    end else begin
      valid_s15 <= valid_s14;
    end
  end

  always @(posedge clk) begin
    car_s15    <= car_s14;
    gen_s15    <= gen_s14;
    sym_s15    <= sym_s14;
    frozen_s15 <= frozen_s14;
    modulus_s15 <= modulus_s14;
    track_s15  <= track_s14;
    pull_s15   <= pull_s14;
    fast_s15   <= fast_s14;
    lost_s15   <= lost_s14;
    clip_s15   <= clip_s14;
    ted_i_s15  <= diff_i_s14 * mid_i_s14;
    ted_q_s15  <= diff_q_s14 * mid_q_s14;
    pwr_i_s15  <= sq_i_s14;
    pwr_q_s15  <= sq_q_s14;
  end

  // ==========================================================================
  // Stage s15: sums
  // ==========================================================================
  reg valid_s16;
  reg [SIR_CAR_W-1:0] car_s16;
  reg [SIR_GEN_W-1:0] gen_s16;
  reg [TIM_SYM_W-1:0] sym_s16;
  reg frozen_s16;
  reg modulus_s16;
  reg track_s16;
  reg pull_s16;
  reg fast_s16;
  reg lost_s16;
  reg clip_s16;
  reg signed [2*SW+1:0] ted_s16;
  reg [PW-1:0] pwr_s16;
  reg [PW-1:0] avg_next_s16;
  reg [TIM_MANT_W-1:0] mant_before_s16;
  reg signed [TIM_MOD_W-1:0] slope_s16;
  reg signed [TIM_MOD_W-1:0] weight_s16;

  wire [2*SW:0] pwr_sum_s15 = {1'b0, pwr_i_s15} + {1'b0, pwr_q_s15};
  wire signed [2*SW+1:0] ted_sum_s15 = ted_i_s15 + ted_q_s15;

  // Modulus form, normalized by the average before this sample. The average
  // and the previous power are written at s16 by the carrier's previous
  // on-time sample, at least two clocks ahead, so both are settled here.
  reg [NC*PW-1:0] avg_q;
  reg [NC*PW-1:0] prev_pwr_q;

  wire [PW-1:0] avg_s15 = avg_q[car_s15*PW+:PW];
  wire signed [PW:0] weight_wide_s15 = $signed(
      {1'b0, prev_pwr_q[car_s15*PW+:PW]}
  ) - $signed(
      {1'b0, avg_s15}
  );

  wire [4:0] lead_s15 = leading_one(avg_s15);
  wire [PW-1:0] aligned_s15 = avg_s15 << (5'd31 - lead_s15);
  wire [TIM_MANT_W-1:0] mant_s15 = aligned_s15[PW-2-:TIM_MANT_W];

  // Average with this sample. The power and the blend form one adder tree,
  // because the power sum alone already fills the stage.
  wire [4:0] pwr_low_s15 = {1'b0, pwr_i_s15[3:0]} + {1'b0, pwr_q_s15[3:0]};
  wire [PW-1:0] blend_s15 = avg_s15 - (avg_s15 >> TIM_PWR_SHIFT) + (pwr_i_s15 >> 4) +
                            (pwr_q_s15 >> 4) + {{(PW - 1) {1'b0}}, pwr_low_s15[4]};
  // the first unclipped symbol after a restart loads the average directly
  wire [PW-1:0] avg_next_s15 = clip_s15 ? avg_s15 :
                               (avg_s15 == {PW{1'b0}}) ? pwr_sum_s15[2*SW:1] : blend_s15;

  wire [4:0] mod_sh_s15 = (lead_s15 > TIM_NORM_BASE[4:0]) ? (lead_s15 - TIM_NORM_BASE[4:0]) : 5'd0;
  wire signed [2*SW+1:0] slope_sh_s15 = ted_sum_s15 >>> mod_sh_s15;
  wire signed [PW:0] weight_sh_s15 = weight_wide_s15 >>> mod_sh_s15;

  localparam integer MW = 2 * SW + 2;
  localparam signed [MW-1:0] MOD_HI = {{(MW - TIM_MOD_W + 1) {1'b0}}, {(TIM_MOD_W - 1) {1'b1}}};
  localparam signed [MW-1:0] MOD_LO = {{(MW - TIM_MOD_W + 1) {1'b1}}, {(TIM_MOD_W - 1) {1'b0}}};

  function automatic signed [TIM_MOD_W-1:0] clamp_mod;
    input signed [MW-1:0] value;
    begin
      if (value > MOD_HI) begin
        clamp_mod = MOD_HI[TIM_MOD_W-1:0];
      end else if (value < MOD_LO) begin
        clamp_mod = MOD_LO[TIM_MOD_W-1:0];
      end else begin
        clamp_mod = value[TIM_MOD_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s16 <= 1'b0;
    end else begin
      valid_s16 <= valid_s15;
    end
  end

  always @(posedge clk) begin
    car_s16    <= car_s15;
    gen_s16    <= gen_s15;
    sym_s16    <= sym_s15;
    frozen_s16 <= frozen_s15;
    modulus_s16 <= modulus_s15;
    track_s16  <= track_s15;
    pull_s16   <= pull_s15;
    fast_s16   <= fast_s15;
    lost_s16   <= lost_s15;
    clip_s16   <= clip_s15;
    ted_s16    <= ted_sum_s15;
    pwr_s16    <= pwr_sum_s15[2*SW:1];
    avg_next_s16 <= avg_next_s15;
    mant_before_s16 <= mant_s15;
    slope_s16  <= clamp_mod(slope_sh_s15);
    weight_s16 <= clamp_mod({{(MW - PW - 1) {weight_sh_s15[PW]}}, weight_sh_s15});
  end

  // ==========================================================================
  // Stage s16: power average and normalization
  // ==========================================================================
  wire live_s16 = valid_s16 && live(car_s16, gen_s16, rf_gen, rf_restart_valid, rf_restart_car);
  wire [SIR_CFG_W-1:0] cfg_s16 = rf_cfg[car_s16*SIR_CFG_W+:SIR_CFG_W];
  wire [3:0] kp_field_s16 = track_s16 ? cfg_s16[SIR_CFG_TIM_KPT_LSB+:4] :
                                        cfg_s16[SIR_CFG_TIM_KPA_LSB+:4];
  wire [3:0] ki_field_s16 = track_s16 ? cfg_s16[SIR_CFG_TIM_KIT_LSB+:4] :
                                        cfg_s16[SIR_CFG_TIM_KIA_LSB+:4];
  wire [4:0] base_s16 = track_s16 ? TIM_TRACK_BASE[4:0] : 5'd0;

  // pull-in gear of the modulus form after the warm-up, a lower KP down to zero
  wire [3:0] kp_pull_s16 = (kp_field_s16 > TIM_PULL_KP) ? kp_field_s16 - TIM_PULL_KP : 4'd0;
  wire [4:0] kp_s16 = (pull_s16 && !track_s16) ? {1'b0, kp_pull_s16} :
                                                 {1'b0, kp_field_s16} + base_s16;
  wire [4:0] ki_s16 = {1'b0, ki_field_s16} + base_s16;

  // Gardner normalization by the average with this sample, the modulus form
  // by the one before it
  wire [4:0] lead_s16 = leading_one(avg_next_s16);
  wire [PW-1:0] aligned_s16 = avg_next_s16 << (5'd31 - lead_s16);
  wire [TIM_MANT_W-1:0] mant_s16 = aligned_s16[PW-2-:TIM_MANT_W];
  wire [4:0] norm_sh_s16 = (lead_s16 > TIM_NORM_BASE[4:0]) ? (lead_s16 - TIM_NORM_BASE[4:0]) : 5'd0;
  wire [1:0] rolloff_s16 = cfg_s16[SIR_CFG_ROLLOFF_LSB+:2];
  wire [CODE_W-1:0] code_s16 = modulus_s16 ? modulus_scale(rolloff_s16, mant_before_s16) :
                                             gardner_scale(mant_s16);
  wire [TIM_SHIFT_W-1:0] base_sh_s16 = modulus_s16 ? TIM_MOD_SHIFT[TIM_SHIFT_W-1:0] :
                                                     {1'b0, norm_sh_s16};

  localparam integer XW = 2 * TIM_MOD_W;
  wire signed [XW-1:0] modprod_s16 = slope_s16 * weight_s16;
  wire signed [XW-1:0] detect_s16 = modulus_s16 ? modprod_s16 :
                                    {{(XW - 2 * SW - 2) {ted_s16[2*SW+1]}}, ted_s16};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_q      <= {NC * PW{1'b0}};
      prev_pwr_q <= {NC * PW{1'b0}};
    end else begin
      if (live_s16 && !clip_s16) begin
        avg_q[car_s16*PW+:PW] <= avg_next_s16;
      end
      if (live_s16) begin
        prev_pwr_q[car_s16*PW+:PW] <= pwr_s16;
      end
      if (rf_restart_valid) begin
        avg_q[rf_restart_car*PW+:PW]      <= {PW{1'b0}};
        prev_pwr_q[rf_restart_car*PW+:PW] <= {PW{1'b0}};
      end
    end
  end

  // the level steps make the generation check themselves
  assign lvl_valid_s16 = valid_s16;
  assign lvl_car_s16   = car_s16;
  assign lvl_gen_s16   = gen_s16;
  assign lvl_sym_s16   = sym_s16;
  assign lvl_clip_s16  = clip_s16;
  assign lvl_fast_s16  = fast_s16;
  assign lvl_lost_s16  = lost_s16;
  assign lvl_pwr_s16   = pwr_s16;

  reg                          valid_s17;
  reg        [  SIR_CAR_W-1:0] car_s17;
  reg        [  SIR_GEN_W-1:0] gen_s17;
  reg        [  TIM_SYM_W-1:0] sym_s17;
  reg signed [         XW-1:0] detect_s17;
  reg        [     CODE_W-1:0] code_s17;
  reg        [TIM_SHIFT_W-1:0] prop_shift_s17;
  reg        [TIM_SHIFT_W-1:0] inc_shift_s17;
  reg                          off_p_s17;
  reg                          off_i_s17;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s17 <= 1'b0;
    end else begin
      valid_s17 <= valid_s16;
    end
  end

  always @(posedge clk) begin
    car_s17     <= car_s16;
    gen_s17     <= gen_s16;
    sym_s17     <= sym_s16;
    detect_s17  <= detect_s16;
    code_s17    <= code_s16;
    prop_shift_s17 <= base_sh_s16 + {1'b0, kp_s16};
    inc_shift_s17  <= base_sh_s16 + {1'b0, ki_s16};
    off_p_s17   <= frozen_s16 || (kp_field_s16 == TIM_GAIN_OFF);
    off_i_s17   <= frozen_s16 || lost_s16 || (ki_field_s16 == TIM_GAIN_OFF);
  end

  // ==========================================================================
  // Stages s17 and s18: PI terms and integrator
  // ==========================================================================
  sir_timing_pi #(
      .DETECT_W(XW),
      .CODE_W  (CODE_W),
      .SHIFT_W (TIM_SHIFT_W),
      .SYM_W   (TIM_SYM_W),
      .CORR_W  (TIM_CORR_W)
  ) u_pi (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .nominal         (nominal),
      .valid_s17       (valid_s17),
      .car_s17         (car_s17),
      .gen_s17         (gen_s17),
      .sym_s17         (sym_s17),
      .detect_s17      (detect_s17),
      .code_s17        (code_s17),
      .prop_shift_s17  (prop_shift_s17),
      .inc_shift_s17   (inc_shift_s17),
      .off_p_s17       (off_p_s17),
      .off_i_s17       (off_i_s17),
      .upd_valid_s18   (upd_valid_s18),
      .upd_car_s18     (upd_car_s18),
      .upd_gen_s18     (upd_gen_s18),
      .upd_sym_s18     (upd_sym_s18),
      .upd_integ_s18   (upd_integ_s18),
      .upd_inc_s18     (upd_inc_s18),
      .upd_prop_s18    (upd_prop_s18),
      .stat_car        (stat_car),
      .stat_corr       (stat_corr)
  );

  wire unused_bits = ^{
    pwr_sum_s15[0],
    pwr_low_s15[3:0],
    aligned_s15[PW-1],
    aligned_s15[PW-TIM_MANT_W-2:0],
    aligned_s16[PW-1],
    aligned_s16[PW-TIM_MANT_W-2:0],
    cfg_s16
  };

endmodule
