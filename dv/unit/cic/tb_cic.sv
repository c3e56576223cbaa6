// ============================================================================
// tb_cic.sv : CIC bank testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_cic;

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer WATCHDOG = 400000;
  localparam integer FIFO_BOUND = 4;
  localparam integer PAIR_LATENCY = 15;
  localparam longint ACC_MASK = (64'd1 << SIR_CIC_ACC_W) - 1;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                          rst_n;
  logic [      NC*SIR_CFG_W-1:0] rf_cfg;
  logic [                NC-1:0] rf_enable;
  logic [NC*SIR_CFG_RATIO_W-1:0] rf_ratio;
  logic [NC*SIR_CFG_SHIFT_W-1:0] rf_shift;
  logic [      NC*SIR_GEN_W-1:0] rf_gen;
  logic                          rf_restart_valid;
  logic [         SIR_CAR_W-1:0] rf_restart_car;
  logic                          mix_valid;
  logic [      NC*SIR_MIX_W-1:0] mix_i;
  logic [      NC*SIR_MIX_W-1:0] mix_q;
  logic [                NC-1:0] mix_sat;
  logic [                NC-1:0] mix_retune;
  logic [      NC*SIR_GEN_W-1:0] mix_gen;
  wire                           cic_valid;
  wire  [         SIR_TAG_W-1:0] cic_tag;
  wire  [       4*SIR_CIC_W-1:0] cic_data;

  sir_cic_bank u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_enable       (rf_enable),
      .rf_ratio        (rf_ratio),
      .rf_shift        (rf_shift),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .mix_valid       (mix_valid),
      .mix_i           (mix_i),
      .mix_q           (mix_q),
      .mix_sat         (mix_sat),
      .mix_retune      (mix_retune),
      .mix_gen         (mix_gen),
      .cic_valid       (cic_valid),
      .cic_tag         (cic_tag),
      .cic_data        (cic_data)
  );

  // settings fields of every carrier
  always_comb begin
    for (int k = 0; k < NC; k++) begin
      rf_enable[k] = rf_cfg[k*SIR_CFG_W+SIR_CFG_ENABLE];
      rf_ratio[k*SIR_CFG_RATIO_W+:SIR_CFG_RATIO_W] = rf_cfg[k*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W];
      rf_shift[k*SIR_CFG_SHIFT_W+:SIR_CFG_SHIFT_W] = rf_cfg[k*SIR_CFG_W+SIR_CFG_SHIFT_LSB+:SIR_CFG_SHIFT_W];
    end
  end

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int            passed = 0;
  int            failed = 0;
  longint        cycle = 0;
  bit     [31:0] rng_state = 32'h2468_ace1;

  function automatic bit [31:0] rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(int per_mille);
    return (rnd() % 1000) < per_mille;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic finish();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cic failed");
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog expired");
      failed++;
      finish();
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Direct form: four running sums at the input rate, the sum of stage four
  // taken at the last sample of every window, four first differences, then
  // (v + 2^(s-1)) >> s with floor, and a 16-bit clamp.
  typedef struct packed {
    logic [4*SIR_CIC_W-1:0] data;
    logic                   sat;
    logic                   retune;
    logic [SIR_GEN_W-1:0]   gen;
  } pair_t;

  bit    [SIR_CIC_ACC_W-1:0] ref_sum      [NC] [4];
  bit    [SIR_CIC_ACC_W-1:0] ref_delay    [NC] [4];
  int                        ref_count    [NC];
  bit                        ref_wsat     [NC];
  bit                        ref_wret     [NC];
  bit                        ref_half     [NC];
  int                        ref_first_i  [NC];
  int                        ref_first_q  [NC];
  bit                        ref_first_sat[NC];
  bit                        ref_first_ret[NC];
  pair_t                     expect_q     [NC] [$];

  function automatic int ratio_of(int k);
    return int'(rf_cfg[k*SIR_CFG_W+SIR_CFG_RATIO_LSB+:8]);
  endfunction

  function automatic int shift_of(int k);
    return int'(rf_cfg[k*SIR_CFG_W+SIR_CFG_SHIFT_LSB+:5]);
  endfunction

  function automatic bit enable_of(int k);
    return rf_cfg[k*SIR_CFG_W+SIR_CFG_ENABLE];
  endfunction

  function automatic int scale(bit [SIR_CIC_ACC_W-1:0] value, int shift);
    longint v = longint'($signed(value));
    if (shift > 0) v = (v + (64'sd1 <<< (shift - 1))) >>> shift;
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return int'(v);
  endfunction

  task automatic ref_clear(int k);
    for (int j = 0; j < 4; j++) begin
      ref_sum[k][j]   = 0;
      ref_delay[k][j] = 0;
    end
    ref_count[k] = 0;
    ref_wsat[k]  = 0;
    ref_wret[k]  = 0;
    ref_half[k]  = 0;
    expect_q[k].delete();
  endtask

  function automatic bit [SIR_CIC_ACC_W-1:0] wrap(longint value);
    return SIR_CIC_ACC_W'(value & ACC_MASK);
  endfunction

  task automatic ref_sample(int k, int x_i, int x_q, bit sat, bit ret);
    bit [SIR_CIC_ACC_W-1:0] v_i;
    bit [SIR_CIC_ACC_W-1:0] v_q;
    bit [SIR_CIC_ACC_W-1:0] diff;
    int out_i;
    int out_q;
    // I in the low half of the state arrays' use, Q kept alongside
    ref_sum[k][0] = wrap(longint'(ref_sum[k][0]) + longint'(x_i));
    ref_sum[k][1] = wrap(longint'(ref_sum[k][1]) + longint'(ref_sum[k][0]));
    ref_sum[k][2] = wrap(longint'(ref_sum[k][2]) + longint'(ref_sum[k][1]));
    ref_sum[k][3] = wrap(longint'(ref_sum[k][3]) + longint'(ref_sum[k][2]));
    ref_sum_q[k][0] = wrap(longint'(ref_sum_q[k][0]) + longint'(x_q));
    ref_sum_q[k][1] = wrap(longint'(ref_sum_q[k][1]) + longint'(ref_sum_q[k][0]));
    ref_sum_q[k][2] = wrap(longint'(ref_sum_q[k][2]) + longint'(ref_sum_q[k][1]));
    ref_sum_q[k][3] = wrap(longint'(ref_sum_q[k][3]) + longint'(ref_sum_q[k][2]));
    ref_wsat[k] = ref_wsat[k] | sat;
    ref_wret[k] = ref_wret[k] | ret;
    ref_count[k]++;
    if (ref_count[k] == ratio_of(k)) begin
      v_i = ref_sum[k][3];
      v_q = ref_sum_q[k][3];
      for (int j = 0; j < 4; j++) begin
        diff = v_i - ref_delay[k][j];
        ref_delay[k][j] = v_i;
        v_i = diff;
        diff = v_q - ref_delay_q[k][j];
        ref_delay_q[k][j] = v_q;
        v_q = diff;
      end
      out_i = scale(v_i, shift_of(k));
      out_q = scale(v_q, shift_of(k));
      if (!ref_half[k]) begin
        ref_first_i[k]   = out_i;
        ref_first_q[k]   = out_q;
        ref_first_sat[k] = ref_wsat[k];
        ref_first_ret[k] = ref_wret[k];
      end else begin
        pair_t p;
        p.data   = {16'(out_q), 16'(out_i), 16'(ref_first_q[k]), 16'(ref_first_i[k])};
        p.sat    = ref_first_sat[k] | ref_wsat[k];
        p.retune = ref_first_ret[k] | ref_wret[k];
        p.gen    = rf_gen[k*SIR_GEN_W+:SIR_GEN_W];
        expect_q[k].push_back(p);
      end
      ref_half[k]  = !ref_half[k];
      ref_count[k] = 0;
      ref_wsat[k]  = 0;
      ref_wret[k]  = 0;
    end
  endtask

  bit [SIR_CIC_ACC_W-1:0] ref_sum_q  [NC][4];
  bit [SIR_CIC_ACC_W-1:0] ref_delay_q[NC][4];

  // next pair of the restarted carrier, the only one that may be on the bus
  // in the clock of its restart
  bit                     restart_head_valid = 0;
  pair_t                  restart_head;

  // Applies the inputs driven for the coming clock edge.
  task automatic ref_clock();
    // a reset empties every lane, FIFO and the order queue
    if (!rst_n) begin
      for (int k = 0; k < NC; k++) begin
        ref_clear(k);
        for (int j = 0; j < 4; j++) begin
          ref_sum_q[k][j]   = 0;
          ref_delay_q[k][j] = 0;
        end
      end
      return;
    end

    if (rf_restart_valid) begin
      restart_head_valid = expect_q[rf_restart_car].size() != 0;
      if (restart_head_valid) restart_head = expect_q[rf_restart_car][0];
      ref_clear(rf_restart_car);
      for (int j = 0; j < 4; j++) begin
        ref_sum_q[rf_restart_car][j]   = 0;
        ref_delay_q[rf_restart_car][j] = 0;
      end
    end
    if (mix_valid) begin
      for (int k = 0; k < NC; k++) begin
        bit restart = rf_restart_valid && (rf_restart_car == k);
        if (enable_of(
                k
            ) && !restart &&
                mix_gen[k*SIR_GEN_W+:SIR_GEN_W] == rf_gen[k*SIR_GEN_W+:SIR_GEN_W]) begin
          ref_sample(k, $signed(mix_i[k*SIR_MIX_W+:SIR_MIX_W]), $signed(
                     mix_q[k*SIR_MIX_W+:SIR_MIX_W]), mix_sat[k], mix_retune[k]);
        end
      end
    end
  endtask

  // ==========================================================================
  // Output monitor
  // ==========================================================================
  int received[NC];
  int stale_on_bus = 0;
  longint pair_cycle[NC];
  longint first_pair_cycle = 0;
  bit flag_log[NC][$];
  int fifo_max[NC];

  always @(posedge clk) begin
    if (rst_n && cic_valid) begin
      automatic int    car = int'(cic_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]);
      automatic pair_t got;
      got.data   = cic_data;
      got.sat    = cic_tag[SIR_TAG_SAT];
      got.retune = cic_tag[SIR_TAG_RETUNE];
      got.gen    = cic_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];
      received[car]++;
      pair_cycle[car] = cycle;
      if (flag_log[car].size() == 0) first_pair_cycle = cycle;
      flag_log[car].push_back(got.sat);
      flag_log[car].push_back(got.retune);
      check(cic_tag[SIR_TAG_W-1:SIR_TAG_RETUNE+1] == '0, "unused tag fields are zero");
      if (rf_restart_valid && int'(rf_restart_car) == car) begin
        // the pair stays on the bus with its old generation
        stale_on_bus++;
        check(restart_head_valid && got == restart_head, $sformatf(
              "carrier %0d pair %h/%0d on the bus in its restart clock is not its next pair",
              car, got.data, got.gen));
        check(got.gen != rf_gen[car*SIR_GEN_W+:SIR_GEN_W], $sformatf(
              "carrier %0d pair in its restart clock carries the new generation", car));
      end else if (expect_q[car].size() == 0) begin
        check(0, $sformatf("unexpected pair of carrier %0d", car));
      end else begin
        automatic pair_t want = expect_q[car].pop_front();
        check(got == want, $sformatf(
              "carrier %0d pair %h/%b%b%0d expected %h/%b%b%0d",
              car,
              got.data,
              got.sat,
              got.retune,
              got.gen,
              want.data,
              want.sat,
              want.retune,
              want.gen
              ));
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < NC; lane = lane + 1) begin : g_probe
      always @(posedge clk) begin
        if (rst_n && int'(u_dut.g_lane[lane].u_cic.pair_count) > fifo_max[lane]) begin
          fifo_max[lane] <= int'(u_dut.g_lane[lane].u_cic.pair_count);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic idle_inputs();
    mix_valid        = 0;
    mix_sat          = '0;
    mix_retune       = '0;
    rf_restart_valid = 0;
  endtask

  task automatic tick();
    ref_clock();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic configure(int k, bit enable, int ratio, int shift);
    rf_cfg[k*SIR_CFG_W+SIR_CFG_ENABLE]       = enable;
    rf_cfg[k*SIR_CFG_W+SIR_CFG_RATIO_LSB+:8] = 8'(ratio);
    rf_cfg[k*SIR_CFG_W+SIR_CFG_SHIFT_LSB+:5] = 5'(shift);
  endtask

  task automatic restart(int k);
    rf_gen[k*SIR_GEN_W+:SIR_GEN_W] = rf_gen[k*SIR_GEN_W+:SIR_GEN_W] + 1'b1;
    rf_restart_valid = 1;
    rf_restart_car = 4'(k);
  endtask

  // smallest shift for which a full-scale input never saturates
  function automatic int safe_shift(int ratio);
    longint gain = longint'(ratio) * ratio * ratio * ratio;
    int shift = 0;
    while ((64'd2048 * gain) > (64'd32768 << shift)) shift++;
    return shift;
  endfunction

  // Restarts every carrier with the sample bus idle, so all windows start on
  // the same sample (the worst alignment for the arbiter).
  task automatic load_plan(int ratios[NC], int shifts[NC], bit enables[NC]);
    for (int k = 0; k < NC; k++) begin
      configure(k, enables[k], ratios[k], shifts[k]);
      restart(k);
      tick();
    end
    repeat (4) tick();
  endtask

  int mode_dc[NC];

  task automatic drive_samples(int valid_per_mille, int flag_per_mille, int stale_per_mille);
    mix_valid = chance(valid_per_mille);
    for (int k = 0; k < NC; k++) begin
      int x_i;
      int x_q;
      if (chance(2)) mode_dc[k] = int'(rnd() % 4);
      case (mode_dc[k])
        1: begin
          x_i = 2047;
          x_q = -2048;
        end
        2: begin
          x_i = -2048;
          x_q = 2047;
        end
        default: begin
          x_i = int'(rnd() % 4096) - 2048;
          x_q = int'(rnd() % 4096) - 2048;
        end
      endcase
      mix_i[k*SIR_MIX_W+:SIR_MIX_W] = 12'(x_i);
      mix_q[k*SIR_MIX_W+:SIR_MIX_W] = 12'(x_q);
      mix_sat[k] = chance(flag_per_mille);
      mix_retune[k] = chance(flag_per_mille);
      mix_gen[k*SIR_GEN_W+:SIR_GEN_W] = rf_gen[k*SIR_GEN_W+:SIR_GEN_W] ^
          {1'b0, chance(stale_per_mille)};
    end
  endtask

  task automatic drain(int clocks);
    repeat (clocks) tick();
    for (int k = 0; k < NC; k++) begin
      check(expect_q[k].size() == 0, $sformatf(
            "carrier %0d has %0d pairs missing", k, expect_q[k].size()));
    end
  endtask

  task automatic report_fifo(string plan);
    int worst = 0;
    for (int k = 0; k < NC; k++) begin
      if (fifo_max[k] > worst) worst = fifo_max[k];
    end
    $display("%s: largest pair FIFO level %0d (depth 8, bound %0d)", plan, worst, FIFO_BOUND);
    check(worst <= FIFO_BOUND, $sformatf("%s FIFO level %0d", plan, worst));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_ratios();
    int ratios [NC] = '{2, 3, 7, 8, 100, 128, 5, 16, 32, 64, 12, 50, 127, 99, 33, 10};
    int shifts [NC];
    bit enables[NC];
    for (int k = 0; k < NC; k++) begin
      shifts[k]  = safe_shift(ratios[k]);
      enables[k] = (k != 15);
    end
    shifts[1] = 0;  // R = 3 unscaled, saturates
    shifts[3] = 4;  // R = 8 four bits short, saturates on large inputs
    shifts[5] = 31;  // R = 128 beyond the growth, rounds to small values
    shifts[6] = shifts[6] + 2;
    load_plan(ratios, shifts, enables);
    for (int n = 0; n < 40000; n++) begin
      drive_samples(800, 5, 3);
      // restart one carrier mid-stream now and then, sometimes with a new shift
      if (chance(1)) begin
        int k = int'(rnd() % 15);
        if (chance(500)) configure(k, 1'b1, ratios[k], int'(rnd() % 32));
        restart(k);
      end
      tick();
    end
    drain(400);
    check(received[15] == 0, "disabled carrier is silent");
    for (int k = 0; k < 15; k++) begin
      check(received[k] > 0, $sformatf("carrier %0d produced pairs", k));
    end
    report_fifo("ratios 2 to 128");
  endtask

  task automatic test_flags();
    // R = 4 on carrier 0 alone: a flag on one sample marks its pair only
    int ratios[NC];
    int shifts[NC];
    bit enables[NC];
    longint last_sample_cycle = 0;
    for (int k = 0; k < NC; k++) begin
      ratios[k]  = 4;
      shifts[k]  = 4;
      enables[k] = (k == 0);
    end
    load_plan(ratios, shifts, enables);
    flag_log[0].delete();
    // pair 0: sat on sample 0; pair 1: none; pair 2: retune on sample 15 of 16
    for (int n = 0; n < 24; n++) begin
      drive_samples(1000, 0, 0);
      mix_sat[0]    = (n == 0);
      mix_retune[0] = (n == 23);
      if (n == 7) last_sample_cycle = cycle;
      tick();
    end
    drain(60);
    check(received[0] >= 1, "pair out");
    $display("pair latency with an idle arbiter: %0d clocks", first_pair_cycle - last_sample_cycle);
    check(first_pair_cycle - last_sample_cycle == PAIR_LATENCY, "pair latency");
    check(flag_log[0].size() == 6, "three pairs from 24 samples");
    if (flag_log[0].size() == 6) begin
      check(flag_log[0][0] == 1 && flag_log[0][1] == 0, "sat on the first sample marks the pair");
      check(flag_log[0][2] == 0 && flag_log[0][3] == 0, "window after it is clean");
      check(flag_log[0][4] == 0 && flag_log[0][5] == 1, "retune on the last sample marks the pair");
    end
  endtask

  // reset in the middle of traffic at the plan limit, samples in the first
  // clock after release, then the arbiter must again meet its bound
  task automatic test_reset_in_traffic();
    int ratios [NC];
    int shifts [NC];
    bit enables[NC];
    for (int k = 0; k < NC; k++) begin
      ratios[k]   = (k < 3) ? 2 : 34;
      shifts[k]   = safe_shift(ratios[k]);
      enables[k]  = 1'b1;
      fifo_max[k] = 0;
    end
    load_plan(ratios, shifts, enables);
    for (int n = 0; n < 1000; n++) begin
      drive_samples(1000, 5, 0);
      tick();
    end
    #0.5 rst_n = 0;
    drive_samples(1000, 5, 0);
    tick();
    check(!cic_valid, "reset silences the bus");
    rst_n = 1;
    for (int n = 0; n < 3000; n++) begin
      drive_samples(1000, 5, 0);
      tick();
    end
    drain(200);
    report_fifo("reset in traffic");
  endtask

  task automatic test_restart_midstream();
    // restart carrier 2 in the middle of its second window, then compare the
    // next pairs against a fresh start
    int ratios [NC];
    int shifts [NC];
    bit enables[NC];
    for (int k = 0; k < NC; k++) begin
      ratios[k]  = 9;
      shifts[k]  = safe_shift(9);
      enables[k] = 1'b1;
    end
    load_plan(ratios, shifts, enables);
    for (int n = 0; n < 10; n++) begin
      drive_samples(1000, 10, 0);
      tick();
    end
    restart(2);
    drive_samples(1000, 10, 0);
    tick();
    for (int n = 0; n < 400; n++) begin
      drive_samples(1000, 10, 0);
      if (n == 3 || n == 4) restart(n + 5);
      tick();
    end
    drain(200);
  endtask

  // restart carriers in the clock in which one of their pairs is on the bus
  task automatic test_restart_on_bus();
    int ratios [NC];
    int shifts [NC];
    bit enables[NC];
    int hits = 0;
    int stale_start = stale_on_bus;
    for (int k = 0; k < NC; k++) begin
      ratios[k]  = (k < 3) ? 2 : 34;
      shifts[k]  = safe_shift(ratios[k]);
      enables[k] = 1'b1;
    end
    load_plan(ratios, shifts, enables);
    for (int n = 0; n < 6000; n++) begin
      drive_samples(1000, 10, 0);
      if (n > 200 && (n % 400) == 0) hits++;
      if (hits > 0 && cic_valid) begin
        restart(int'(cic_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]));
        hits--;
      end
      tick();
    end
    drain(200);
    $display("restart on the bus: %0d pairs left with their old generation",
             stale_on_bus - stale_start);
    check(stale_on_bus - stale_start == 14, "restart on the bus: every aimed restart meets its pair");
  endtask

  // Restart the first carrier of the oldest arbiter entry while another
  // carrier waits behind it. The waiting carrier keeps the clock, so a pair
  // is on the bus in the clock after the restart.
  task automatic test_restart_first_in_entry();
    int ratios [NC];
    int shifts [NC];
    bit enables[NC];
    int aimed = 0;
    int met = 0;
    bit check_next = 0;
    int restarted = 0;
    for (int k = 0; k < NC; k++) begin
      ratios[k]  = 9;
      shifts[k]  = safe_shift(9);
      enables[k] = 1'b1;
    end
    load_plan(ratios, shifts, enables);
    for (int n = 0; n < 3000; n++) begin
      drive_samples(1000, 10, 0);
      if (check_next) begin
        check_next = 0;
        if (cic_valid && int'(cic_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]) != restarted) met++;
      end
      if (n > 100 && (n % 97) == 0 && $countones(u_dut.pop_first_q) == 1 &&
          u_dut.pop_second_q != '0) begin
        restarted  = $clog2(u_dut.pop_first_q);
        restart(restarted);
        check_next = 1;
        aimed++;
      end
      tick();
    end
    drain(200);
    $display("restart of the first carrier in an entry: %0d aimed, %0d kept the bus busy", aimed,
             met);
    check(aimed >= 5 && met == aimed, "restart of the first carrier in an entry keeps the clock");
  endtask

  task automatic test_limit(string name, int ratios[NC], bit enables[NC], int clocks);
    int shifts[NC];
    for (int k = 0; k < NC; k++) begin
      shifts[k]   = safe_shift(ratios[k]);
      fifo_max[k] = 0;
    end
    load_plan(ratios, shifts, enables);
    for (int n = 0; n < clocks; n++) begin
      drive_samples(1000, 2, 0);
      tick();
    end
    drain(200);
    report_fifo(name);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int ratios [NC];
    bit enables[NC];
    rst_n          = 0;
    rf_cfg         = '0;
    rf_gen         = '0;
    rf_restart_car = 0;
    mix_i          = '0;
    mix_q          = '0;
    mix_gen        = '0;
    idle_inputs();
    for (int k = 0; k < NC; k++) begin
      ref_clear(k);
      for (int j = 0; j < 4; j++) begin
        ref_sum_q[k][j]   = 0;
        ref_delay_q[k][j] = 0;
      end
      received[k] = 0;
      fifo_max[k] = 0;
      mode_dc[k]  = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    test_ratios();
    test_flags();
    test_restart_midstream();
    test_restart_on_bus();
    test_restart_first_in_entry();
    test_reset_in_traffic();

    // 3 x R2 + 13 x R34 is exactly 400 MS/s
    for (int k = 0; k < NC; k++) begin
      ratios[k]  = (k < 3) ? 2 : 34;
      enables[k] = 1'b1;
    end
    test_limit("limit 3xR2 + 13xR34, R2 first", ratios, enables, 30000);
    for (int k = 0; k < NC; k++) ratios[k] = (k >= 13) ? 2 : 34;
    test_limit("limit 13xR34 + 3xR2, R2 last", ratios, enables, 30000);
    for (int k = 0; k < NC; k++) begin
      ratios[k]  = (k < 15) ? 8 : 2;
      enables[k] = (k < 15);
    end
    test_limit("15xR8", ratios, enables, 20000);
    for (int k = 0; k < NC; k++) begin
      ratios[k]  = (k < 3) ? 2 : (k == 3) ? 3 : 21;
      enables[k] = (k < 5);
    end
    test_limit("3xR2 + R3 + R21", ratios, enables, 20000);
    for (int k = 0; k < NC; k++) begin
      ratios[k]  = 9;
      enables[k] = 1'b1;
    end
    test_limit("16xR9", ratios, enables, 20000);
    finish();
  end

endmodule
