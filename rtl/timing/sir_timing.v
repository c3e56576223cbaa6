// ============================================================================
// sir_timing.v : timing recovery, Farrow interpolator and Gardner loop
// ============================================================================

module sir_timing (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    acq_mode_valid,
    acq_mode_car,
    acq_mode_gen,
    acq_mode_seq,
    acq_mode,
    fe_valid,
    fe_ready,
    fe_tag,
    fe_i,
    fe_q,
    fe_last,
    tim_valid,
    tim_tag,
    tim_i,
    tim_q,
    tim_bend_valid,
    tim_bend_car,
    tim_bend_gen,
    tim_mode_valid,
    tim_mode_car,
    tim_mode_gen,
    tim_mode_burst,
    tim_mode_wide,
    rf_stat_car,
    tim_stat_corr
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer SW = SIR_SMP_W;
  localparam integer TW = SIR_TIM_STEP_W;
  localparam integer PW = 24;  // NCO residue, U0.24
  localparam integer TIM_SYM_W = 4;
  localparam integer TIM_CORR_W = 21;
  localparam integer CW = TIM_CORR_W;
  localparam integer TIM_CORR_MAX = 524288;  // as in sir_timing_pi

  // The loop correction of symbol n is loaded at the on-time strobe of
  // symbol n + TIM_LOOP_DELAY. It can be read 19 clocks after its strobe
  // was decided (20 after a second strobe), and the strobe of symbol n + 10
  // comes at least 19 clocks (20) later, so 10 is the smallest safe delay.
  localparam integer TIM_LOOP_DELAY = 10;

  // Step limits, U2.24
  localparam [TW-1:0] TIM_STEP_MIN = 26'h0800000;  // 0.5
  localparam [TW-1:0] TIM_STEP_MAX = 26'h1100000;  // 1.0625

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire acq_mode_valid;
  input wire [SIR_CAR_W-1:0] acq_mode_car;
  input wire [SIR_GEN_W-1:0] acq_mode_gen;
  input wire [SIR_SEQ_W-1:0] acq_mode_seq;
  input wire [SIR_MODE_W-1:0] acq_mode;
  input wire fe_valid;
  output wire fe_ready;
  input wire [SIR_TAG_W-1:0] fe_tag;
  input wire [SW-1:0] fe_i;
  input wire [SW-1:0] fe_q;
  input wire fe_last;
  output wire tim_valid;
  output wire [SIR_TAG_W-1:0] tim_tag;
  output wire [SW-1:0] tim_i;
  output wire [SW-1:0] tim_q;
  output wire tim_bend_valid;
  output wire [SIR_CAR_W-1:0] tim_bend_car;
  output wire [SIR_GEN_W-1:0] tim_bend_gen;
  output wire tim_mode_valid;
  output wire [SIR_CAR_W-1:0] tim_mode_car;
  output wire [SIR_GEN_W-1:0] tim_mode_gen;
  output wire [SIR_BURST_CNT_W-1:0] tim_mode_burst;
  output wire tim_mode_wide;
  input wire [SIR_CAR_W-1:0] rf_stat_car;
  output wire [TIM_CORR_W-1:0] tim_stat_corr;

  function automatic [TW-1:0] clamp_step;
    input signed [TW+1:0] value;
    begin
      if (value < $signed({2'b00, TIM_STEP_MIN})) begin
        clamp_step = TIM_STEP_MIN;
      end else if (value > $signed({2'b00, TIM_STEP_MAX})) begin
        clamp_step = TIM_STEP_MAX;
      end else begin
        clamp_step = value[TW-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Carrier context
  // ==========================================================================
  reg [NC*SW-1:0] hist1_i_q;
  reg [NC*SW-1:0] hist1_q_q;
  reg [NC*SW-1:0] hist2_i_q;
  reg [NC*SW-1:0] hist2_q_q;
  reg [NC*SW-1:0] hist3_i_q;
  reg [NC*SW-1:0] hist3_q_q;
  reg [NC*PW-1:0] resid_q;
  reg [NC*TW-1:0] step_q;
  reg [NC-1:0] step_ok_q;
  reg [NC-1:0] ontime_next_q;
  reg [NC*TIM_SYM_W-1:0] sym_q;
  reg [NC-1:0] pend_sat_q;
  reg [NC-1:0] pend_retune_q;
  localparam integer RING_W = TIM_LOOP_DELAY * CW;

  reg [NC*RING_W-1:0] ring_q;
  reg fe_ready_q;

  // ==========================================================================
  // Nominal steps
  // ==========================================================================
  // Clamped once per clock from the settings so the clamp stays off the
  // input-stage path. Settings change only at a restart, long before the
  // carrier's first sample arrives.
  reg [NC*TW-1:0] nominal_q;

  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_nominal
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          nominal_q[g*TW+:TW] <= {TW{1'b0}};
        end else begin
          nominal_q[g*TW+:TW] <= clamp_step({2'b00, rf_cfg[g*SIR_CFG_W+SIR_CFG_STEP_LSB+:TW]});
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Stage s0: input, NCO and context update
  // ==========================================================================
  wire [SIR_CAR_W-1:0] car_s0 = fe_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] gen_s0 = fe_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire take_s0 = fe_valid && fe_ready_q;
  wire                  live_s0 = take_s0 && (rf_gen[car_s0*SIR_GEN_W+:SIR_GEN_W] == gen_s0) &&
                                  !(rf_restart_valid && rf_restart_car == car_s0);
  wire [TW-1:0] nominal_s0 = nominal_q[car_s0*TW+:TW];
  wire [TW-1:0] step_s0 = step_ok_q[car_s0] ? step_q[car_s0*TW+:TW] : nominal_s0;
  wire [PW-1:0] resid_s0 = resid_q[car_s0*PW+:PW];
  wire [TIM_SYM_W-1:0] sym_s0 = sym_q[car_s0*TIM_SYM_W+:TIM_SYM_W];
  wire first_ontime_s0 = ontime_next_q[car_s0];

  // strobes in this input
  wire signed [TW+1:0] diff_s0 = $signed(
      {{(TW + 2 - PW) {1'b0}}, resid_s0}
  ) - $signed(
      {2'b00, step_s0}
  );
  wire signed [TW+1:0] minus_one = -(28'sd1 <<< PW);
  wire [1:0] strobes_s0 = !live_s0 ? 2'd0 : !diff_s0[TW+1] ? 2'd0 :
                          (diff_s0 >= minus_one) ? 2'd1 : 2'd2;
  wire has_ontime_s0 = (strobes_s0 == 2'd2) || ((strobes_s0 == 2'd1) && first_ontime_s0);

  // loop correction due at this symbol
  wire [7:0] ring_idx_s0 = car_s0 * TIM_LOOP_DELAY[3:0] + {4'd0, sym_s0};
  wire signed [CW-1:0] corr_s0 = ring_q[ring_idx_s0*CW+:CW];
  wire [TW-1:0] load_s0 = clamp_step(
      $signed({2'b00, nominal_s0}) + $signed({{(TW + 2 - CW) {corr_s0[CW-1]}}, corr_s0})
  );
  wire [TIM_SYM_W-1:0] sym_next_s0 = (sym_s0 == TIM_LOOP_DELAY[TIM_SYM_W-1:0] - 1'b1) ?
                                     {TIM_SYM_W{1'b0}} : sym_s0 + 1'b1;

  wire pend_sat_s0 = pend_sat_q[car_s0];
  wire pend_retune_s0 = pend_retune_q[car_s0];
  wire sat_s0 = fe_tag[SIR_TAG_SAT] || pend_sat_s0;
  wire retune_s0 = fe_tag[SIR_TAG_RETUNE] || pend_retune_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist1_i_q     <= {NC * SW{1'b0}};
      hist1_q_q     <= {NC * SW{1'b0}};
      hist2_i_q     <= {NC * SW{1'b0}};
      hist2_q_q     <= {NC * SW{1'b0}};
      hist3_i_q     <= {NC * SW{1'b0}};
      hist3_q_q     <= {NC * SW{1'b0}};
      resid_q       <= {NC * PW{1'b0}};
      step_q        <= {NC * TW{1'b0}};
      step_ok_q     <= {NC{1'b0}};
      ontime_next_q <= {NC{1'b0}};
      sym_q         <= {NC * TIM_SYM_W{1'b0}};
      pend_sat_q    <= {NC{1'b0}};
      pend_retune_q <= {NC{1'b0}};
    end else begin
      if (live_s0) begin
        hist1_i_q[car_s0*SW+:SW] <= fe_i;
        hist1_q_q[car_s0*SW+:SW] <= fe_q;
        hist2_i_q[car_s0*SW+:SW] <= hist1_i_q[car_s0*SW+:SW];
        hist2_q_q[car_s0*SW+:SW] <= hist1_q_q[car_s0*SW+:SW];
        hist3_i_q[car_s0*SW+:SW] <= hist2_i_q[car_s0*SW+:SW];
        hist3_q_q[car_s0*SW+:SW] <= hist2_q_q[car_s0*SW+:SW];
        resid_q[car_s0*PW+:PW]   <= diff_s0[PW-1:0];
        ontime_next_q[car_s0]    <= first_ontime_s0 ^ strobes_s0[0];
        pend_sat_q[car_s0]       <= (strobes_s0 == 2'd0) && sat_s0;
        pend_retune_q[car_s0]    <= (strobes_s0 == 2'd0) && retune_s0;
        if (has_ontime_s0) begin
          step_q[car_s0*TW+:TW]              <= load_s0;
          step_ok_q[car_s0]                  <= 1'b1;
          sym_q[car_s0*TIM_SYM_W+:TIM_SYM_W] <= sym_next_s0;
        end
      end
      if (rf_restart_valid) begin
        hist1_i_q[rf_restart_car*SW+:SW]           <= {SW{1'b0}};
        hist1_q_q[rf_restart_car*SW+:SW]           <= {SW{1'b0}};
        hist2_i_q[rf_restart_car*SW+:SW]           <= {SW{1'b0}};
        hist2_q_q[rf_restart_car*SW+:SW]           <= {SW{1'b0}};
        hist3_i_q[rf_restart_car*SW+:SW]           <= {SW{1'b0}};
        hist3_q_q[rf_restart_car*SW+:SW]           <= {SW{1'b0}};
        resid_q[rf_restart_car*PW+:PW]             <= {PW{1'b0}};
        step_ok_q[rf_restart_car]                  <= 1'b0;
        ontime_next_q[rf_restart_car]              <= 1'b0;
        sym_q[rf_restart_car*TIM_SYM_W+:TIM_SYM_W] <= {TIM_SYM_W{1'b0}};
        pend_sat_q[rf_restart_car]                 <= 1'b0;
        pend_retune_q[rf_restart_car]              <= 1'b0;
      end
    end
  end

  // doubled strobe holds the engine for one clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ready_q <= 1'b0;
    end else begin
      fe_ready_q <= (strobes_s0 != 2'd2);
    end
  end

  assign fe_ready = fe_ready_q;

  // ==========================================================================
  // Loop correction ring
  // ==========================================================================
  // The loop hands over its registered integrator and PI terms, and the step
  // correction is formed and checked against the generation here.
  localparam integer AW = CW + 3;
  localparam signed [31:0] CORR_HI_INT = TIM_CORR_MAX;
  localparam signed [31:0] CORR_LO_INT = -TIM_CORR_MAX;
  localparam signed [AW-1:0] CORR_HI = CORR_HI_INT[AW-1:0];
  localparam signed [AW-1:0] CORR_LO = CORR_LO_INT[AW-1:0];

  function automatic signed [CW-1:0] clamp_corr;
    input signed [AW-1:0] value;
    begin
      if (value > CORR_HI) begin
        clamp_corr = CORR_HI[CW-1:0];
      end else if (value < CORR_LO) begin
        clamp_corr = CORR_LO[CW-1:0];
      end else begin
        clamp_corr = value[CW-1:0];
      end
    end
  endfunction

  wire                        upd_sample_s18;
  wire        [SIR_CAR_W-1:0] upd_car_s18;
  wire        [SIR_GEN_W-1:0] upd_gen_s18;
  wire        [TIM_SYM_W-1:0] upd_sym_s18;
  wire signed [       CW-1:0] upd_integ_s18;
  wire signed [         CW:0] upd_inc_s18;
  wire signed [         CW:0] upd_prop_s18;

  wire upd_valid_s18 = upd_sample_s18 &&
                       (rf_gen[upd_car_s18*SIR_GEN_W+:SIR_GEN_W] == upd_gen_s18) &&
                       !(rf_restart_valid && rf_restart_car == upd_car_s18);
  wire signed [AW-1:0] upd_sum_s18 = $signed({{(AW - CW) {upd_integ_s18[CW-1]}}, upd_integ_s18}) +
                                     $signed({{(AW - CW - 1) {upd_inc_s18[CW]}}, upd_inc_s18}) +
                                     $signed({{(AW - CW - 1) {upd_prop_s18[CW]}}, upd_prop_s18});
  wire signed [CW-1:0] upd_step_s18 = clamp_corr(upd_sum_s18);
  wire [7:0] upd_idx_s18 = upd_car_s18 * TIM_LOOP_DELAY[3:0] + {4'd0, upd_sym_s18};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= {NC * RING_W{1'b0}};
    end else begin
      if (upd_valid_s18) begin
        ring_q[upd_idx_s18*CW+:CW] <= upd_step_s18;
      end
      if (rf_restart_valid) begin
        ring_q[rf_restart_car*RING_W+:RING_W] <= {RING_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Stage s1: strobe expansion
  // ==========================================================================
  reg                  valid_s1;
  reg  [          1:0] strobes_s1;
  reg                  second_s1;
  reg  [SIR_CAR_W-1:0] car_s1;
  reg  [SIR_GEN_W-1:0] gen_s1;
  reg                  first_ontime_s1;
  reg  [TIM_SYM_W-1:0] sym_s1;
  reg                  sat_s1;
  reg                  retune_s1;
  reg                  last_s1;
  reg  [       PW-1:0] resid_s1;
  reg  [       TW-1:0] step_s1;
  reg  [     4*SW-1:0] win_i_s1;
  reg  [     4*SW-1:0] win_q_s1;

  wire                 hold_s1 = valid_s1 && (strobes_s1 == 2'd2) && !second_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= 1'b0;
      strobes_s1 <= 2'd0;
      second_s1  <= 1'b0;
    end else if (hold_s1) begin
      second_s1 <= 1'b1;
    end else begin
      valid_s1   <= take_s0;
      strobes_s1 <= strobes_s0;
      second_s1  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!hold_s1) begin
      car_s1 <= car_s0;
      gen_s1 <= gen_s0;
      first_ontime_s1 <= first_ontime_s0;
      sym_s1 <= sym_s0;
      sat_s1 <= sat_s0;
      retune_s1 <= retune_s0;
      last_s1 <= fe_last;
      resid_s1 <= resid_s0;
      step_s1 <= step_s0;
      win_i_s1 <= {
        fe_i, hist1_i_q[car_s0*SW+:SW], hist2_i_q[car_s0*SW+:SW], hist3_i_q[car_s0*SW+:SW]
      };
      win_q_s1 <= {
        fe_q, hist1_q_q[car_s0*SW+:SW], hist2_q_q[car_s0*SW+:SW], hist3_q_q[car_s0*SW+:SW]
      };
    end
  end

  // one pipeline slot per input plus one for a second strobe
  wire        out_s1 = (strobes_s1 != 2'd0);
  wire        ontime_s1 = second_s1 ? !first_ontime_s1 : first_ontime_s1;
  wire        ev_retune_s1 = retune_s1 && !second_s1;
  wire        ev_last_s1 = last_s1 && !hold_s1;
  wire [24:0] num_s1 = {second_s1, resid_s1};

  // ==========================================================================
  // Side band, stages s2 to s13
  // ==========================================================================
  localparam integer SB_W = 1 + SIR_CAR_W + SIR_GEN_W + 1 + TIM_SYM_W + 1 + 1 + 1;
  localparam integer SB_DEPTH = 12;

  wire [SB_W-1:0] sb_s1 = {
    out_s1, car_s1, gen_s1, ontime_s1, sym_s1, sat_s1, ev_retune_s1, ev_last_s1
  };
  reg [SB_DEPTH-1:0] sb_valid_q;
  reg [SB_DEPTH*SB_W-1:0] sb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_valid_q <= {SB_DEPTH{1'b0}};
    end else begin
      sb_valid_q <= {sb_valid_q[SB_DEPTH-2:0], valid_s1};
    end
  end

  always @(posedge clk) begin
    sb_q <= {sb_q[(SB_DEPTH-1)*SB_W-1:0], sb_s1};
  end

  wire                 valid_s13 = sb_valid_q[SB_DEPTH-1];
  wire [     SB_W-1:0] sb_s13 = sb_q[(SB_DEPTH-1)*SB_W+:SB_W];
  wire                 out_s13 = sb_s13[SB_W-1];
  wire [SIR_CAR_W-1:0] car_s13 = sb_s13[SB_W-2-:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] gen_s13 = sb_s13[SB_W-2-SIR_CAR_W-:SIR_GEN_W];
  wire                 ontime_s13 = sb_s13[3+TIM_SYM_W];
  wire [TIM_SYM_W-1:0] sym_s13 = sb_s13[3+:TIM_SYM_W];
  wire                 sat_s13 = sb_s13[2];
  wire                 retune_s13 = sb_s13[1];
  wire                 last_s13 = sb_s13[0];

  // ==========================================================================
  // Interpolation, stages s1 to s13
  // ==========================================================================
  wire [         15:0] mu_s5;

  sir_timing_mu u_mu (
      .clk    (clk),
      .step_s1(step_s1),
      .num_s1 (num_s1),
      .mu_s5  (mu_s5)
  );

  reg [4*SW-1:0] win_i_s2;
  reg [4*SW-1:0] win_q_s2;
  reg [4*SW-1:0] win_i_s3;
  reg [4*SW-1:0] win_q_s3;
  reg [4*SW-1:0] win_i_s4;
  reg [4*SW-1:0] win_q_s4;
  reg [4*SW-1:0] win_i_s5;
  reg [4*SW-1:0] win_q_s5;

  always @(posedge clk) begin
    win_i_s2 <= win_i_s1;
    win_q_s2 <= win_q_s1;
    win_i_s3 <= win_i_s2;
    win_q_s3 <= win_q_s2;
    win_i_s4 <= win_i_s3;
    win_q_s4 <= win_q_s3;
    win_i_s5 <= win_i_s4;
    win_q_s5 <= win_q_s4;
  end

  wire signed [SW-1:0] y_i_s13;
  wire signed [SW-1:0] y_q_s13;

  sir_timing_farrow u_farrow_i (
      .clk  (clk),
      .x0_s5(win_i_s5[0*SW+:SW]),
      .x1_s5(win_i_s5[1*SW+:SW]),
      .x2_s5(win_i_s5[2*SW+:SW]),
      .x3_s5(win_i_s5[3*SW+:SW]),
      .mu_s5(mu_s5),
      .y_s13(y_i_s13)
  );

  sir_timing_farrow u_farrow_q (
      .clk  (clk),
      .x0_s5(win_q_s5[0*SW+:SW]),
      .x1_s5(win_q_s5[1*SW+:SW]),
      .x2_s5(win_q_s5[2*SW+:SW]),
      .x3_s5(win_q_s5[3*SW+:SW]),
      .mu_s5(mu_s5),
      .y_s13(y_q_s13)
  );

  // ==========================================================================
  // Output, stage s14
  // ==========================================================================
  // The loop and the level steps take the sample before its generation
  // check and make that check themselves, so no port of theirs waits on it.
  wire sample_s13 = valid_s13 && out_s13;
  wire live_s13 = sample_s13 && (rf_gen[car_s13*SIR_GEN_W+:SIR_GEN_W] == gen_s13) &&
                  !(rf_restart_valid && rf_restart_car == car_s13);
  wire bend_s13 = valid_s13 && last_s13;

  reg                  live_s14;
  reg                  bend_s14;
  reg  [SIR_CAR_W-1:0] car_s14;
  reg  [SIR_GEN_W-1:0] gen_s14;
  reg                  ontime_s14;
  reg                  retune_s14;
  reg                  sat_s14;
  wire [       SW-1:0] gain_i_s14;
  wire [       SW-1:0] gain_q_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s14 <= 1'b0;
      bend_s14 <= 1'b0;
    end else begin
      live_s14 <= live_s13;
      bend_s14 <= bend_s13;
    end
  end

  always @(posedge clk) begin
    car_s14    <= car_s13;
    gen_s14    <= gen_s13;
    ontime_s14 <= ontime_s13;
    retune_s14 <= retune_s13;
    sat_s14    <= sat_s13;
  end

  // Registered, so a sample of a carrier restarted in this clock still
  // leaves with its old generation. The acquisition queue drops it.
  assign tim_valid = live_s14;
  assign tim_i = gain_i_s14;
  assign tim_q = gain_q_s14;
  assign tim_tag = {2'b00, {SIR_SEQ_W{1'b0}}, 1'b0, ontime_s14, retune_s14, sat_s14, gen_s14, car_s14};
  assign tim_bend_valid = bend_s14;
  assign tim_bend_car = car_s14;
  assign tim_bend_gen = gen_s14;

  // ==========================================================================
  // Gardner loop and mode events, stages s13 to s18
  // ==========================================================================
  wire                 lvl_valid_s16;
  wire [SIR_CAR_W-1:0] lvl_car_s16;
  wire [SIR_GEN_W-1:0] lvl_gen_s16;
  wire [TIM_SYM_W-1:0] lvl_sym_s16;
  wire                 lvl_clip_s16;
  wire                 lvl_fast_s16;
  wire                 lvl_lost_s16;
  wire [         31:0] lvl_pwr_s16;

  sir_timing_loop u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .nominal         (nominal_q),
      .acq_mode_valid  (acq_mode_valid),
      .acq_mode_car    (acq_mode_car),
      .acq_mode_gen    (acq_mode_gen),
      .acq_mode_seq    (acq_mode_seq),
      .acq_mode        (acq_mode),
      .out_valid_s13   (sample_s13),
      .out_car_s13     (car_s13),
      .out_gen_s13     (gen_s13),
      .out_ontime_s13  (ontime_s13),
      .out_sym_s13     (sym_s13),
      .out_sat_s13     (sat_s13),
      .out_i_s13       (y_i_s13),
      .out_q_s13       (y_q_s13),
      .upd_valid_s18   (upd_sample_s18),
      .upd_car_s18     (upd_car_s18),
      .upd_gen_s18     (upd_gen_s18),
      .upd_sym_s18     (upd_sym_s18),
      .upd_integ_s18   (upd_integ_s18),
      .upd_inc_s18     (upd_inc_s18),
      .upd_prop_s18    (upd_prop_s18),
      .lvl_valid_s16   (lvl_valid_s16),
      .lvl_car_s16     (lvl_car_s16),
      .lvl_gen_s16     (lvl_gen_s16),
      .lvl_sym_s16     (lvl_sym_s16),
      .lvl_clip_s16    (lvl_clip_s16),
      .lvl_fast_s16    (lvl_fast_s16),
      .lvl_lost_s16    (lvl_lost_s16),
      .lvl_pwr_s16     (lvl_pwr_s16),
      .bend_valid_s13  (bend_s13),
      .tim_mode_valid  (tim_mode_valid),
      .tim_mode_car    (tim_mode_car),
      .tim_mode_gen    (tim_mode_gen),
      .tim_mode_burst  (tim_mode_burst),
      .tim_mode_wide   (tim_mode_wide),
      .stat_car        (rf_stat_car),
      .stat_corr       (tim_stat_corr)
  );

  // ==========================================================================
  // Output level steps
  // ==========================================================================
  sir_timing_gain u_gain (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .lvl_valid_s16   (lvl_valid_s16),
      .lvl_car_s16     (lvl_car_s16),
      .lvl_gen_s16     (lvl_gen_s16),
      .lvl_sym_s16     (lvl_sym_s16),
      .lvl_clip_s16    (lvl_clip_s16),
      .lvl_fast_s16    (lvl_fast_s16),
      .lvl_lost_s16    (lvl_lost_s16),
      .lvl_pwr_s16     (lvl_pwr_s16),
      .out_valid_s13   (sample_s13),
      .out_car_s13     (car_s13),
      .out_gen_s13     (gen_s13),
      .out_ontime_s13  (ontime_s13),
      .out_sym_s13     (sym_s13),
      .out_i_s13       (y_i_s13),
      .out_q_s13       (y_q_s13),
      .gain_i_s14      (gain_i_s14),
      .gain_q_s14      (gain_q_s14)
  );

endmodule
