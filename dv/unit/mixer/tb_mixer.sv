// ============================================================================
// tb_mixer.sv : mixer bank testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_mixer;

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer LATENCY = 7;
  localparam integer SPUR_N = 65536;
  localparam real SPUR_LIMIT_DB = 66.0;
  localparam integer WATCHDOG = 300000;
  localparam integer RANDOM_CLOCKS = 60000;
  localparam real TWO_PI = 6.283185307179586;

  import "DPI-C" function void spur_clear(input int lane);
  import "DPI-C" function void spur_push(
    input int lane,
    input int re,
    input int im
  );
  import "DPI-C" function real spur_measure(input int lane);

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                    rst_n;
  logic                    smp_valid;
  logic [   SIR_ADC_W-1:0] smp_i;
  logic [   SIR_ADC_W-1:0] smp_q;
  logic                    smp_sat;
  logic [NC*SIR_CFG_W-1:0] rf_cfg;
  logic [NC*SIR_GEN_W-1:0] rf_gen;
  logic                    rf_restart_valid;
  logic [   SIR_CAR_W-1:0] rf_restart_car;
  logic                    rf_steer_en;
  logic                    fs_ret_valid;
  logic [   SIR_CAR_W-1:0] fs_ret_car;
  logic [   SIR_GEN_W-1:0] fs_ret_gen;
  logic [   SIR_NCO_W-1:0] fs_ret_delta;
  logic                    cr_off_valid;
  logic [   SIR_CAR_W-1:0] cr_off_car;
  logic [   SIR_GEN_W-1:0] cr_off_gen;
  logic [   SIR_NCO_W-1:0] cr_off_delta;
  logic                    mix_clr_valid;
  logic [   SIR_CAR_W-1:0] mix_clr_car;
  logic                    acq_clr_valid;
  logic [   SIR_CAR_W-1:0] acq_clr_car;
  logic [   SIR_GEN_W-1:0] acq_clr_gen;
  wire                     mix_valid;
  wire  [NC*SIR_MIX_W-1:0] mix_i;
  wire  [NC*SIR_MIX_W-1:0] mix_q;
  wire  [          NC-1:0] mix_sat;
  wire  [          NC-1:0] mix_retune;
  wire  [NC*SIR_GEN_W-1:0] mix_gen;

  sir_mixer_bank u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .smp_valid       (smp_valid),
      .smp_i           (smp_i),
      .smp_q           (smp_q),
      .smp_sat         (smp_sat),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .fs_ret_valid    (fs_ret_valid),
      .fs_ret_car      (fs_ret_car),
      .fs_ret_gen      (fs_ret_gen),
      .fs_ret_delta    (fs_ret_delta),
      .cr_off_valid    (cr_off_valid),
      .cr_off_car      (cr_off_car),
      .cr_off_gen      (cr_off_gen),
      .cr_off_delta    (cr_off_delta),
      .acq_clr_valid   (acq_clr_valid),
      .acq_clr_car     (acq_clr_car),
      .acq_clr_gen     (acq_clr_gen),
      .mix_valid       (mix_valid),
      .mix_i           (mix_i),
      .mix_q           (mix_q),
      .mix_sat         (mix_sat),
      .mix_retune      (mix_retune),
      .mix_gen         (mix_gen),
      .mix_clr_valid   (mix_clr_valid),
      .mix_clr_car     (mix_clr_car)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int            passed = 0;
  int            failed = 0;
  longint        cycle = 0;
  bit     [31:0] rng_state = 32'h1234_5678;

  function automatic bit [31:0] rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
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
    if (failed != 0) $fatal(1, "tb_mixer failed");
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
  // Sample n of carrier k is mixed with exp(-j 2 pi phase_n / 2^32). The NCO
  // value is a 64-entry quarter-wave point at the centre of the step given by
  // phase bits 29:24, corrected to first order with bits 23:16, as the front
  // end document specifies.
  typedef struct packed {
    longint                       cycle;
    logic [NC-1:0][SIR_MIX_W-1:0] y_i;
    logic [NC-1:0][SIR_MIX_W-1:0] y_q;
    logic [NC-1:0]                sat;
    logic [NC-1:0]                retune;
    logic [NC-1:0][SIR_GEN_W-1:0] gen;
  } expect_t;

  bit      [31:0] ref_phase  [NC];
  bit      [31:0] ref_offset [NC];
  bit             ref_pending[NC];
  expect_t        expect_q   [ $];

  function automatic int round_real(real value);
    return int'($floor(value + 0.5));
  endfunction

  function automatic longint quarter_point(int index);
    return longint'(round_real(32767.0 * $sin(TWO_PI / 4.0 * (real'(index) + 0.5) / 64.0)));
  endfunction

  // magnitude base + round(residual x slope / 2^19), clamped to 0..32767
  function automatic longint corrected(longint base, longint slope, longint resid);
    longint value = base + ((resid * slope + 262144) >>> 19);
    return (value < 0) ? 0 : (value > 32767) ? 32767 : value;
  endfunction

  // returns {cos, sin}
  function automatic void nco_value(bit [31:0] phase, output longint c, output longint s);
    int q = phase[31:30];
    int index = phase[29:24];
    longint fine = longint'(phase[23:16]) - 128;
    longint resid = (fine * 3217) >>> 6;
    longint sin_a = quarter_point(index);
    longint cos_a = quarter_point(63 - index);
    longint sin_x = corrected(sin_a, cos_a, resid);
    longint cos_x = corrected(cos_a, sin_a, -resid);
    case (q)
      0: begin
        s = sin_x;
        c = cos_x;
      end
      1: begin
        s = cos_x;
        c = -sin_x;
      end
      2: begin
        s = -sin_x;
        c = -cos_x;
      end
      default: begin
        s = -cos_x;
        c = sin_x;
      end
    endcase
  endfunction

  function automatic bit [31:0] freq_of(int k);
    return rf_cfg[k*SIR_CFG_W+SIR_CFG_FREQ_LSB+:SIR_NCO_W];
  endfunction

  function automatic int gen_of(int k);
    return int'(rf_gen[k*SIR_GEN_W+:SIR_GEN_W]);
  endfunction

  // Applies the inputs driven for the coming clock edge: restart, then the
  // sample, then the steering writes.
  task automatic ref_clock();
    // a reset empties the pipeline and clears every lane
    if (!rst_n) begin
      expect_q.delete();
      clr_exp_q.delete();
      for (int k = 0; k < NC; k++) begin
        ref_phase[k]   = 0;
        ref_offset[k]  = 0;
        ref_pending[k] = 0;
      end
      return;
    end

    if (rf_restart_valid) begin
      ref_phase[rf_restart_car]   = 0;
      ref_offset[rf_restart_car]  = 0;
      ref_pending[rf_restart_car] = 0;
    end

    if (smp_valid) begin
      expect_t e;
      longint  x_i = longint'($signed(smp_i));
      longint  x_q = longint'($signed(smp_q));
      e.cycle = cycle;
      for (int k = 0; k < NC; k++) begin
        longint c;
        longint s;
        longint a;
        longint b;
        bit over;
        nco_value(ref_phase[k], c, s);
        a = (x_i * c + x_q * s + 16384) >>> 15;
        b = (x_q * c - x_i * s + 16384) >>> 15;
        over = (a > 2047) || (a < -2048) || (b > 2047) || (b < -2048);
        e.y_i[k]    = 12'((a > 2047) ? 2047 : (a < -2048) ? -2048 : a);
        e.y_q[k]    = 12'((b > 2047) ? 2047 : (b < -2048) ? -2048 : b);
        e.sat[k]    = smp_sat | over;
        e.retune[k] = ref_pending[k];
        e.gen[k]    = 2'(gen_of(k));
        ref_pending[k] = 0;
        ref_phase[k] = ref_phase[k] + freq_of(k) + ref_offset[k];
      end
      expect_q.push_back(e);
    end

    for (int k = 0; k < NC; k++) begin
      bit restart = rf_restart_valid && (rf_restart_car == k);
      bit ret = rf_steer_en && fs_ret_valid && (fs_ret_car == k) && (fs_ret_gen == gen_of(
          k
      )) && !restart;
      bit off = rf_steer_en && cr_off_valid && (cr_off_car == k) && (cr_off_gen == gen_of(
          k
      )) && !restart;
      bit clr = rf_steer_en && acq_clr_valid && (acq_clr_car == k) && (acq_clr_gen == gen_of(
          k
      )) && !restart;
      if (clr) begin
        ref_offset[k] = 0;
        clr_exp_q.push_back(k);
      end else begin
        if (ret) ref_offset[k] = ref_offset[k] + fs_ret_delta;
        if (off) ref_offset[k] = ref_offset[k] + cr_off_delta;
      end
      if (ret || clr) ref_pending[k] = 1;
    end
  endtask

  // ==========================================================================
  // Clears taken, reported one clock after they are presented
  // ==========================================================================
  int clr_exp_q[$];
  int clr_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && mix_clr_valid) begin
      clr_pulses++;
      check(clr_exp_q.size() > 0 && clr_exp_q[0] == int'(mix_clr_car), $sformatf(
            "clear taken for carrier %0d (expected %0d)", mix_clr_car,
            clr_exp_q.size() > 0 ? clr_exp_q[0] : -1));
      if (clr_exp_q.size() > 0) void'(clr_exp_q.pop_front());
    end
  end

  // ==========================================================================
  // Output monitor
  // ==========================================================================
  bit retune_log[NC][$];

  // one check per output sample, covering all lanes
  always @(posedge clk) begin
    if (rst_n && mix_valid) begin
      if (expect_q.size() == 0) begin
        check(0, "mix_valid without a valid input sample");
      end else begin
        automatic expect_t e = expect_q.pop_front();
        automatic string   mismatch = "";
        check(cycle - e.cycle == LATENCY, $sformatf("latency %0d", cycle - e.cycle));
        for (int k = NC - 1; k >= 0; k--) begin
          automatic int got_i = $signed(mix_i[k*SIR_MIX_W+:SIR_MIX_W]);
          automatic int got_q = $signed(mix_q[k*SIR_MIX_W+:SIR_MIX_W]);
          automatic int exp_i = $signed(e.y_i[k]);
          automatic int exp_q = $signed(e.y_q[k]);
          if (got_i != exp_i || got_q != exp_q || mix_sat[k] != e.sat[k] ||
              mix_retune[k] != e.retune[k] || mix_gen[k*SIR_GEN_W+:SIR_GEN_W] != e.gen[k]) begin
            mismatch = $sformatf(
                "lane %0d got %0d,%0d sat %0b retune %0b gen %0d, expected %0d,%0d sat %0b retune %0b gen %0d",
                k,
                got_i,
                got_q,
                mix_sat[k],
                mix_retune[k],
                mix_gen[k*SIR_GEN_W+:SIR_GEN_W],
                exp_i,
                exp_q,
                e.sat[k],
                e.retune[k],
                e.gen[k]
            );
          end
        end
        for (int k = 0; k < NC; k++) retune_log[k].push_back(mix_retune[k]);
        check(mismatch == "", mismatch);
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic idle_inputs();
    smp_valid        = 0;
    smp_sat          = 0;
    rf_restart_valid = 0;
    fs_ret_valid     = 0;
    cr_off_valid     = 0;
    acq_clr_valid    = 0;
  endtask

  // Drives one clock of inputs, already set by the caller, and models it.
  task automatic tick();
    ref_clock();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic restart(int k, bit [31:0] freq);
    rf_gen[k*SIR_GEN_W+:SIR_GEN_W] = rf_gen[k*SIR_GEN_W+:SIR_GEN_W] + 1'b1;
    rf_cfg[k*SIR_CFG_W+SIR_CFG_FREQ_LSB+:SIR_NCO_W] = freq;
    rf_restart_valid = 1;
    rf_restart_car = k[SIR_CAR_W-1:0];
  endtask

  task automatic sample (int x_i, int x_q, bit sat);
    smp_valid = 1;
    smp_i     = x_i[SIR_ADC_W-1:0];
    smp_q     = x_q[SIR_ADC_W-1:0];
    smp_sat   = sat;
  endtask

  task automatic random_sample();
    int x_i = int'(rnd() % 4096) - 2048;
    int x_q = int'(rnd() % 4096) - 2048;
    if (chance(10)) x_i = chance(50) ? 2047 : -2048;
    if (chance(10)) x_q = chance(50) ? 2047 : -2048;
    sample (x_i, x_q, chance(3));
  endtask

  task automatic drain();
    repeat (LATENCY + 3) tick();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_spur();
    bit [31:0] words[NC];
    int patterns[NC] = '{8, 4, 0, 12, 2, 6, 1, 15, 8, 3, 10, 5, 7, 9, 14, 11};
    int captured = 0;
    real worst = 1000.0;
    rf_steer_en = 0;
    for (int k = 0; k < NC; k++) begin
      words[k] = {rnd() % 4096, 20'h0} | (patterns[k] << 16);
      if (words[k][31:20] == 0) words[k][20] = 1'b1;
      restart(k, words[k]);
      tick();
      spur_clear(k);
    end
    // every clock valid, NCO outputs probed at the table stage
    fork
      begin
        for (int n = 0; n < SPUR_N + 20; n++) begin
          sample (0, 0, 0);
          tick();
        end
      end
      begin
        @(posedge clk);
        while (captured < SPUR_N) begin
          @(posedge clk);
          if (u_dut.valid_pipe[2]) begin
            spur_push(0, u_dut.g_lane[0].cos_s3, -u_dut.g_lane[0].sin_s3);
            spur_push(1, u_dut.g_lane[1].cos_s3, -u_dut.g_lane[1].sin_s3);
            spur_push(2, u_dut.g_lane[2].cos_s3, -u_dut.g_lane[2].sin_s3);
            spur_push(3, u_dut.g_lane[3].cos_s3, -u_dut.g_lane[3].sin_s3);
            spur_push(4, u_dut.g_lane[4].cos_s3, -u_dut.g_lane[4].sin_s3);
            spur_push(5, u_dut.g_lane[5].cos_s3, -u_dut.g_lane[5].sin_s3);
            spur_push(6, u_dut.g_lane[6].cos_s3, -u_dut.g_lane[6].sin_s3);
            spur_push(7, u_dut.g_lane[7].cos_s3, -u_dut.g_lane[7].sin_s3);
            spur_push(8, u_dut.g_lane[8].cos_s3, -u_dut.g_lane[8].sin_s3);
            spur_push(9, u_dut.g_lane[9].cos_s3, -u_dut.g_lane[9].sin_s3);
            spur_push(10, u_dut.g_lane[10].cos_s3, -u_dut.g_lane[10].sin_s3);
            spur_push(11, u_dut.g_lane[11].cos_s3, -u_dut.g_lane[11].sin_s3);
            spur_push(12, u_dut.g_lane[12].cos_s3, -u_dut.g_lane[12].sin_s3);
            spur_push(13, u_dut.g_lane[13].cos_s3, -u_dut.g_lane[13].sin_s3);
            spur_push(14, u_dut.g_lane[14].cos_s3, -u_dut.g_lane[14].sin_s3);
            spur_push(15, u_dut.g_lane[15].cos_s3, -u_dut.g_lane[15].sin_s3);
            captured++;
          end
        end
      end
    join
    drain();
    for (int k = 0; k < NC; k++) begin
      real db = spur_measure(k);
      $display("spur lane %2d word %08h: carrier to worst spur %6.2f dB", k, words[k], db);
      check(db >= SPUR_LIMIT_DB, $sformatf("lane %0d spur %f dB", k, db));
      if (db < worst) worst = db;
    end
    $display("NCO worst spur over all lanes: %6.2f dBc (limit %4.1f)", -worst, -SPUR_LIMIT_DB);
  endtask

  task automatic test_saturation();
    // lane 4 at 45 degrees on its second sample; full scale needs 13 bits
    rf_steer_en = 0;
    restart(4, 32'h2000_0000);
    tick();
    sample (1000, 1000, 0);
    tick();
    sample (2047, 2047, 0);
    tick();
    fork
      begin
        drain();
      end
      begin
        int seen = 0;
        while (seen < 2) begin
          @(posedge clk);
          if (mix_valid) begin
            if (seen == 1) begin
              check(mix_sat[4] == 1'b1, "45 degree product flagged");
              check($signed(mix_i[4*SIR_MIX_W+:SIR_MIX_W]) == 2047, "45 degree product clipped");
            end else begin
              check(mix_sat[4] == 1'b0, "product within range not flagged");
            end
            seen++;
          end
        end
      end
    join
  endtask

  task automatic test_steering_directed();
    bit [31:0] offset_old;
    rf_steer_en = 1;
    for (int k = 0; k < NC; k++) retune_log[k].delete();

    // both ports in one clock, same carrier
    offset_old   = u_dut.g_lane[5].u_nco.offset_q;
    fs_ret_valid = 1;
    fs_ret_car   = 5;
    fs_ret_gen   = rf_gen[5*SIR_GEN_W+:SIR_GEN_W];
    fs_ret_delta = 32'h0001_2345;
    cr_off_valid = 1;
    cr_off_car   = 5;
    cr_off_gen   = rf_gen[5*SIR_GEN_W+:SIR_GEN_W];
    cr_off_delta = 32'hFFFF_F000;
    tick();
    tick();
    tick();
    check(u_dut.g_lane[5].u_nco.offset_q == offset_old + 32'h0001_2345 + 32'hFFFF_F000,
          "two adds in one clock both land");

    // both ports, different carriers
    fs_ret_valid = 1;
    fs_ret_car   = 6;
    fs_ret_gen   = rf_gen[6*SIR_GEN_W+:SIR_GEN_W];
    fs_ret_delta = 32'h0000_0100;
    cr_off_valid = 1;
    cr_off_car   = 7;
    cr_off_gen   = rf_gen[7*SIR_GEN_W+:SIR_GEN_W];
    cr_off_delta = 32'h0000_0200;
    tick();
    tick();
    tick();
    check(u_dut.g_lane[6].u_nco.offset_q == ref_offset[6], "retune on carrier 6");
    check(u_dut.g_lane[7].u_nco.offset_q == ref_offset[7], "offload on carrier 7");

    // a clear wins over both adds in the same clock and marks a retune
    fs_ret_valid  = 1;
    fs_ret_car    = 5;
    fs_ret_gen    = rf_gen[5*SIR_GEN_W+:SIR_GEN_W];
    fs_ret_delta  = 32'h0000_1111;
    cr_off_valid  = 1;
    cr_off_car    = 5;
    cr_off_gen    = rf_gen[5*SIR_GEN_W+:SIR_GEN_W];
    cr_off_delta  = 32'h0000_2222;
    acq_clr_valid = 1;
    acq_clr_car   = 5;
    acq_clr_gen   = rf_gen[5*SIR_GEN_W+:SIR_GEN_W];
    tick();
    tick();
    tick();
    check(u_dut.g_lane[5].u_nco.offset_q == 0, "clear wins over adds");
    check(u_dut.g_lane[5].u_nco.pending_q == 1'b1, "clear marks a retune");

    // stale generation and disabled steering are dropped
    fs_ret_valid = 1;
    fs_ret_car   = 8;
    fs_ret_gen   = rf_gen[8*SIR_GEN_W+:SIR_GEN_W] + 1'b1;
    fs_ret_delta = 32'h0000_0001;
    tick();
    rf_steer_en  = 0;
    cr_off_valid = 1;
    cr_off_car   = 8;
    cr_off_gen   = rf_gen[8*SIR_GEN_W+:SIR_GEN_W];
    cr_off_delta = 32'h0000_0001;
    tick();
    tick();
    tick();
    check(
        u_dut.g_lane[8].u_nco.offset_q == ref_offset[8] && ref_offset[8] == 0 &&
          !u_dut.g_lane[8].u_nco.pending_q,
        "stale and disabled writes dropped");
    rf_steer_en  = 1;

    // marker on the next sample only, offload sets none
    fs_ret_valid = 1;
    fs_ret_car   = 9;
    fs_ret_gen   = rf_gen[9*SIR_GEN_W+:SIR_GEN_W];
    fs_ret_delta = 32'h0000_0040;
    cr_off_valid = 1;
    cr_off_car   = 10;
    cr_off_gen   = rf_gen[10*SIR_GEN_W+:SIR_GEN_W];
    cr_off_delta = 32'h0000_0040;
    tick();
    repeat (4) tick();
    for (int n = 0; n < 3; n++) begin
      random_sample();
      tick();
    end
    drain();
    check(retune_log[9].size() == 3 && retune_log[9][0] && !retune_log[9][1] && !retune_log[9][2],
          "retune marker on the next sample only");
    check(
        retune_log[10].size() == 3 && !retune_log[10][0] && !retune_log[10][1] &&
          !retune_log[10][2],
        "offload sets no marker");
    check(retune_log[5].size() == 3 && retune_log[5][0] && !retune_log[5][1],
          "clear marker on the next sample");

    // restart clears phase, offset and marker
    fs_ret_valid = 1;
    fs_ret_car   = 11;
    fs_ret_gen   = rf_gen[11*SIR_GEN_W+:SIR_GEN_W];
    fs_ret_delta = 32'h0100_0000;
    tick();
    tick();
    restart(11, 32'h0123_0000);
    tick();
    tick();
    check(
        u_dut.g_lane[11].u_nco.offset_q == 0 && u_dut.g_lane[11].u_nco.phase_q == 0 &&
          !u_dut.g_lane[11].u_nco.pending_q,
        "restart clears the carrier");
  endtask

  // reset asserted between clock edges in the middle of traffic, then a
  // sample in the first clock after its release
  task automatic test_reset_in_traffic();
    int outputs_before;
    rf_steer_en = 1;
    for (int n = 0; n < 300; n++) begin
      random_sample();
      if (chance(20)) begin
        fs_ret_valid = 1;
        fs_ret_car   = rnd() % NC;
        fs_ret_gen   = rf_gen[fs_ret_car*SIR_GEN_W+:SIR_GEN_W];
        fs_ret_delta = rnd();
      end
      tick();
    end
    #0.5 rst_n = 0;
    random_sample();
    tick();
    random_sample();
    tick();
    check(!mix_valid, "reset empties the pipeline");
    rst_n = 1;
    outputs_before = retune_log[0].size();
    random_sample();
    tick();
    for (int n = 0; n < 300; n++) begin
      random_sample();
      tick();
    end
    drain();
    check(retune_log[0].size() - outputs_before == 301, "every sample after reset came out");
  endtask

  task automatic test_random();
    rf_steer_en = 1;
    for (int n = 0; n < RANDOM_CLOCKS; n++) begin
      if (chance(70)) random_sample();
      if (chance(1)) rf_steer_en = !rf_steer_en;
      if (chance(12)) begin
        fs_ret_valid = 1;
        fs_ret_car   = rnd() % 4;
        fs_ret_gen   = chance(85) ? rf_gen[fs_ret_car*SIR_GEN_W+:SIR_GEN_W] : rnd();
        fs_ret_delta = chance(50) ? rnd() : (rnd() % 65536) - 32768;
      end
      if (chance(12)) begin
        cr_off_valid = 1;
        cr_off_car   = rnd() % 4;
        cr_off_gen   = chance(85) ? rf_gen[cr_off_car*SIR_GEN_W+:SIR_GEN_W] : rnd();
        cr_off_delta = (rnd() % 4096) - 2048;
      end
      if (chance(3)) begin
        acq_clr_valid = 1;
        acq_clr_car   = rnd() % 4;
        acq_clr_gen   = chance(85) ? rf_gen[acq_clr_car*SIR_GEN_W+:SIR_GEN_W] : rnd();
      end
      if (chance(1)) restart(rnd() % NC, rnd());
      tick();
    end
    drain();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    rst_n          = 0;
    rf_cfg         = '0;
    rf_gen         = '0;
    rf_steer_en    = 0;
    rf_restart_car = 0;
    fs_ret_car     = 0;
    fs_ret_gen     = 0;
    fs_ret_delta   = 0;
    cr_off_car     = 0;
    cr_off_gen     = 0;
    cr_off_delta   = 0;
    acq_clr_car    = 0;
    acq_clr_gen    = 0;
    smp_i          = 0;
    smp_q          = 0;
    idle_inputs();
    for (int k = 0; k < NC; k++) begin
      ref_phase[k]   = 0;
      ref_offset[k]  = 0;
      ref_pending[k] = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    test_spur();
    test_saturation();
    test_steering_directed();
    test_random();
    test_reset_in_traffic();
    check(expect_q.size() == 0, "every sample came out");
    check(clr_exp_q.size() == 0 && clr_pulses > 0, $sformatf(
          "every taken clear reported (%0d pulses, %0d missing)", clr_pulses, clr_exp_q.size()));
    finish();
  end

endmodule
