// ============================================================================
// sir_filter_engine_sva.sv : filter engine handshake checker and probe
// ============================================================================

module sir_filter_engine_sva (
    input wire            clk,
    input wire            rst_n,
    input wire [  5119:0] rf_cfg,
    input wire [16*2-1:0] rf_gen,
    input wire            rf_restart_valid,
    input wire [     3:0] rf_restart_car,
    input wire            cic_valid,
    input wire            fe_valid,
    input wire            fe_ready,
    input wire [    21:0] fe_tag,
    input wire [    15:0] fe_i,
    input wire [    15:0] fe_q,
    input wire            fe_last,
    input wire            fe_start_valid,
    input wire [     3:0] fe_start_car,
    input wire [     1:0] fe_start_gen,
    input wire            fe_ovf_valid,
    input wire [     3:0] fe_ovf_car,
    input wire            run,
    input wire            prep,
    input wire [16*8-1:0] avail,
    input wire [    15:0] acq_room,
    input wire [    15:0] coef_ok,
    input wire            adv,
    input wire            mul_valid,
    input wire [    11:0] mul_info,
    input wire            coef_swap,
    input wire [     3:0] coef_car,
    input wire [     1:0] coef_gen,
    input wire            coef_wide
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // output held while the timing unit holds
  a_hold :
  assert property (fe_valid && !fe_ready |=> fe_valid && $stable(
      fe_tag
  ) && $stable(
      fe_i
  ) && $stable(
      fe_q
  ) && $stable(
      fe_last
  ));

  a_known :
  assert property (fe_valid |-> !$isunknown({fe_tag, fe_i, fe_q, fe_last}));

  a_last_valid :
  assert property (fe_last |-> fe_valid);

  a_tag_fields :
  assert property (fe_valid |-> fe_tag[SIR_TAG_W-1:SIR_TAG_RETUNE+1] == '0);

  // a new output of a stale generation only right after its restart
  a_gen_current :
  assert property (fe_valid && !$past(
      fe_valid && !fe_ready
  ) |-> fe_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] ==
      rf_gen[fe_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]*SIR_GEN_W+:SIR_GEN_W] ||
      (rf_restart_valid && rf_restart_car == fe_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]) || ($past(
      rf_restart_valid
  ) && $past(
      rf_restart_car
  ) == fe_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]));

  a_start_known :
  assert property (fe_start_valid |-> !$isunknown({fe_start_car, fe_start_gen}));

  a_start_gap :
  assert property (fe_start_valid |=> !fe_start_valid);

  a_ovf_needs_input :
  assert property (fe_ovf_valid |-> $past(cic_valid, 2));

  // ==========================================================================
  // Filter set of a burst
  // ==========================================================================
  // At the RRC multiply stage every sample of a burst carries the choice of
  // its first sample, and a set switched in there is the one the sample names.
  logic [3:0] mul_car;
  logic [1:0] mul_gen;
  logic       mul_wide;
  logic       prev_open;
  logic [3:0] prev_car;
  logic [1:0] prev_gen;
  logic       prev_wide;

  assign mul_car  = mul_info[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W];
  assign mul_gen  = mul_info[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W];
  assign mul_wide = mul_info[SIR_FE_INFO_WIDE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_open <= 1'b0;
      prev_car  <= '0;
      prev_gen  <= '0;
      prev_wide <= 1'b0;
    end else if (adv && mul_valid) begin
      prev_open <= !mul_info[SIR_FE_INFO_LAST];
      prev_car  <= mul_car;
      prev_gen  <= mul_gen;
      prev_wide <= mul_wide;
    end
  end

  a_burst_one_set :
  assert property (adv && mul_valid && prev_open && mul_car == prev_car && mul_gen == prev_gen
                   |-> mul_wide == prev_wide);

  a_set_owner :
  assert property (coef_swap |-> coef_car == mul_car && coef_gen == mul_gen &&
                   coef_wide == mul_wide);

  // ==========================================================================
  // Overflow
  // ==========================================================================
  // A carrier is within the plan while enabled with STEP <= 2^24 and
  // 17 x STEP <= RATIO x 2^27, at most 50 Msym/s. A carrier outside the plan
  // may overflow, and so may any carrier in its restart window.
  logic [SIR_NCAR-1:0] in_plan;

  always_comb begin
    for (int k = 0; k < SIR_NCAR; k++) begin
      in_plan[k] = rf_cfg[k*SIR_CFG_W+SIR_CFG_ENABLE] &&
                   (rf_cfg[k*SIR_CFG_W+SIR_CFG_STEP_LSB+:SIR_TIM_STEP_W] <= 26'(1 << 24)) &&
                   (40'(rf_cfg[k*SIR_CFG_W+SIR_CFG_STEP_LSB+:SIR_TIM_STEP_W]) * 40'd17 <=
                    40'(rf_cfg[k*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W]) << 27);
    end
  end

  // The pulse follows the dropped pair by one clock, so the window runs one
  // clock past the SIR_RESTART_GUARD clocks of the buffer.
  int window[SIR_NCAR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < SIR_NCAR; k++) window[k] <= 0;
    end else begin
      for (int k = 0; k < SIR_NCAR; k++) begin
        if (rf_restart_valid && rf_restart_car == k[3:0]) window[k] <= SIR_RESTART_GUARD + 1;
        else if (window[k] != 0) window[k] <= window[k] - 1;
      end
    end
  end

  a_no_overflow :
  assert property (fe_ovf_valid && window[fe_ovf_car] == 0 |-> !in_plan[fe_ovf_car])
  else $error("input buffer of carrier %0d overflowed within the plan and outside its restart window", fe_ovf_car);

  // ==========================================================================
  // Probe
  // ==========================================================================
  // A busy clock has a burst running or prepared, or a carrier that could be
  // decided, and no output held by fe_ready.
  bit     probe_on;
  longint busy_clocks;
  longint outputs;
  logic   eligible;

  initial begin
    probe_on    = $test$plusargs("sir_probe");
    busy_clocks = 0;
    outputs     = 0;
  end

  always_comb begin
    eligible = 1'b0;
    for (int k = 0; k < SIR_NCAR; k++) begin
      if (avail[k*8+:8] >= 8'(SIR_FE_BURST) && acq_room[k] && coef_ok[k]) eligible = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_on && rst_n) begin
      if ((run || prep || eligible) && !(fe_valid && !fe_ready)) busy_clocks <= busy_clocks + 1;
      if (fe_valid && fe_ready) outputs <= outputs + 1;
    end
  end

  final begin
    if (probe_on) begin
      $display("SIR_PROBE engine busy_clocks=%0d outputs=%0d outputs_per_busy_clock=%0.4f",
               busy_clocks, outputs,
               (busy_clocks == 0) ? 0.0 : real'(outputs) / real'(busy_clocks));
    end
  end

endmodule

bind sir_filter_engine sir_filter_engine_sva u_sir_filter_engine_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_cfg          (rf_cfg),
    .rf_gen          (rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .cic_valid       (cic_valid),
    .fe_valid        (fe_valid),
    .fe_ready        (fe_ready),
    .fe_tag          (fe_tag),
    .fe_i            (fe_i),
    .fe_q            (fe_q),
    .fe_last         (fe_last),
    .fe_start_valid  (fe_start_valid),
    .fe_start_car    (fe_start_car),
    .fe_start_gen    (fe_start_gen),
    .fe_ovf_valid    (fe_ovf_valid),
    .fe_ovf_car      (fe_ovf_car),
    .run             (u_sched.run_q),
    .prep            (u_sched.prep_valid_q),
    .avail           (avail),
    .acq_room        (acq_room),
    .coef_ok         (coef_ok),
    .adv             (adv),
    .mul_valid       (u_rrc.pre_valid),
    .mul_info        (u_rrc.pre_info),
    .coef_swap       (u_coef.swap),
    .coef_car        (u_coef.sh_car_q),
    .coef_gen        (u_coef.sh_gen_q),
    .coef_wide       (u_coef.sh_wide_q)
);
