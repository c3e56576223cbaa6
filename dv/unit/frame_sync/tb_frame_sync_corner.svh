// ============================================================================
// tb_frame_sync_corner.svh : arbitration and estimator range tests
// ============================================================================

// ----------------------------------------------------------------------------
// Release and event log
// ----------------------------------------------------------------------------
int     rel_log_car[$];
longint rel_log_cycle[$];
int     evt_log_car[$];
longint evt_log_cycle[$];

always @(posedge clk) begin
  if (rst_n && fs_rel_valid) begin
    rel_log_car.push_back(int'(fs_rel_car));
    rel_log_cycle.push_back(cycle);
  end
  if (rst_n && fs_evt_valid) begin
    evt_log_car.push_back(int'(fs_evt_car));
    evt_log_cycle.push_back(cycle);
  end
end

// ----------------------------------------------------------------------------
// Header waits that end in the same clock
// ----------------------------------------------------------------------------
// The wait timer of a carrier is loaded from HDRTO when its header leaves, so
// HDRTO is lowered by one every clock after the first held header. Every held
// header then times out in the clock of the first one.
bit     held_on;
int     held_frame;
longint held_end;
bit     held_seen[NC];
longint held_hd_in[NC];
int     held_hdrto[NC];

always @(posedge clk) begin
  int k;
  if (rst_n && held_on && hd_in_valid) begin
    k = hd_in_car;
    if ((frame_now[k] == held_frame) && !held_seen[k]) begin
      held_seen[k]  = 1;
      held_hd_in[k] = cycle;
      held_hdrto[k] = int'(rf_cfg[k*SIR_CFG_W+SIR_CFG_HDRTO_LSB+:16]);
      if (held_end < 0) held_end = cycle + held_hdrto[k];
    end
  end
end

always @(negedge clk) begin
  if (held_on && (held_end >= 0)) begin
    for (int k = 0; k < NC; k++) begin
      if (!held_seen[k] && (held_end - cycle > 0) && (held_end - cycle < 65536)) begin
        rf_cfg[k*SIR_CFG_W+SIR_CFG_HDRTO_LSB+:16] = 16'(held_end - cycle);
      end
    end
  end
end

// expected round-robin order after the last grant before the common cause
task automatic check_rr(ref int cars[$], ref longint cycles[$], input longint cause,
                        input string what);
  int last;
  int want;
  int n;
  last = -1;
  n = 0;
  foreach (cars[i]) if (cycles[i] < cause) last = cars[i];
  want = last;
  foreach (cars[i]) begin
    if (cycles[i] >= cause) begin
      want = (want + 1) % NC;
      if (n < NC) begin
        check(cars[i] == want, $sformatf(
              "%s %0d of the burst from car %0d, expected car %0d after car %0d",
              what, n, cars[i], want, last));
        check(cycles[i] - cause <= 17, $sformatf(
              "%s of car %0d left %0d clocks after its cause", what, cars[i], cycles[i] - cause));
      end
      n++;
    end
  end
  check((last >= 0) && (n == NC), $sformatf(
        "%s burst of %0d after car %0d, expected %0d", what, n, last, NC));
endtask

task automatic test_release_order();
  bit aligned;
  do_reset(64'h9999_0000_1111_0001);
  rel_log_car.delete();
  rel_log_cycle.delete();
  evt_log_car.delete();
  evt_log_cycle.delete();
  held_on = 1;
  held_frame = 1;
  held_end = -1;
  for (int k = 0; k < NC; k++) begin
    held_seen[k] = 0;
    set_cfg(k, 8'hF0, 3, 20000, 4000, 16384);
    set_acq(k, SIR_ACQ_FRAMELOCK);
    ch_freq[k]  = real'(k - 8) * 0.003;
    ch_phase[k] = urand();
    set_crf(k, ch_freq[k]);
    add_noise_syms(k, 100 + 3 * k, 1);
    add_frame(k, 0, 0, fx(0, 1));
    // header held back, the wait times out
    drop_frame[k].push_back(1);
    add_frame(k, 0, 0, fx(1, 0));
    add_noise_syms(k, 10, 0);
  end
  run_until_idle(400000);
  held_on = 0;

  aligned = 1;
  for (int k = 0; k < NC; k++) begin
    expect_counts(k, 2, 1, 1, 0, 0, "release order");
    if (!held_seen[k] || (held_hd_in[k] + held_hdrto[k] != held_end)) aligned = 0;
  end
  check(aligned, "release order: all header waits end in the same clock");
  check_rr(rel_log_car, rel_log_cycle, held_end, "release");
  check_rr(evt_log_car, evt_log_cycle, held_end, "event");
  $display("release order: %0d header waits end in clock %0d", NC, held_end);
endtask

// ----------------------------------------------------------------------------
// Estimator at offsets and phases that give negative correlations
// ----------------------------------------------------------------------------
task automatic test_est_range();
  real offsets[4] = '{0.3, -0.3, 0.42, -0.42};
  for (int o = 0; o <= 4; o++) begin
    real gain;
    do_reset(64'h5252_0000_0000_0001 + o);
    set_acq(0, SIR_ACQ_REACQ);
    // lag-1 product in the second half plane
    if (o < 4) begin
      gain = 1.0;
      ch_freq[0]  = offsets[o];
      ch_phase[0] = urand();
    end else begin
      // near full scale with the SOF sum in the third quadrant, no drift so
      // that no rail clips
      gain = 10.5;
      ch_freq[0]  = 0.0;
      ch_phase[0] = 0.5;
    end
    add_noise_syms(0, 100, 1);
    add_frame(0, 0, 0, fx(0, 1));
    add_frame(0, 0, 1, fx(1, 1));
    add_frame(0, 0, 0, fx(1, 1));
    add_noise_syms(0, 10, 0);
    foreach (txq[0][i]) begin
      txq[0][i].re = txq[0][i].re * gain;
      txq[0][i].im = txq[0][i].im * gain;
    end
    run_until_idle(200000);
    expect_counts(0, 3, 3, 0, 0, 0, $sformatf("est range %g gain %g", ch_freq[0], gain));
    check(cnt_first[0] == 3, "est range first count");
    check(maxabs(meas_ferr) < 2.0e-5, $sformatf(
          "est range frequency %g gain %g error %g", ch_freq[0], gain, maxabs(meas_ferr)));
    check(maxabs(meas_perr) < 0.003, $sformatf(
          "est range frequency %g gain %g phase error %g", ch_freq[0], gain, maxabs(meas_perr)));
    $display("estimator range %6.3f gain %4.1f: freq err max %g, phase err max %g", ch_freq[0],
             gain, maxabs(meas_ferr), maxabs(meas_perr));
  end
endtask

// ----------------------------------------------------------------------------
// Normalisation of negative vectors, multiply-accumulate alone
// ----------------------------------------------------------------------------
// The sums of the estimator passes stay below 2^21 at every legal input, so
// the sum normalisation is exercised here on a separate instance.
localparam integer MAC_R_W = 18;
localparam integer MAC_SUM_W = 24;
localparam integer MAC_ACC_W = 44;
localparam integer MAC_FIT_W = 22;
localparam integer MAC_OUT_W = 24;

logic                 mac_clear;
logic                 mac_mul_valid;
logic [  MAC_R_W-1:0] mac_a_re;
logic [  MAC_R_W-1:0] mac_a_im;
logic [  MAC_R_W-1:0] mac_b_re;
logic [  MAC_R_W-1:0] mac_b_im;
logic [MAC_SUM_W-1:0] mac_sum_re;
logic [MAC_SUM_W-1:0] mac_sum_im;
wire  [MAC_ACC_W-1:0] mac_acc_re;
wire  [MAC_ACC_W-1:0] mac_acc_im;
wire  [MAC_ACC_W-1:0] mac_fin_re;
wire  [MAC_OUT_W-1:0] mac_norm_acc_re;
wire  [MAC_OUT_W-1:0] mac_norm_acc_im;
wire  [MAC_OUT_W-1:0] mac_norm_sum_re;
wire  [MAC_OUT_W-1:0] mac_norm_sum_im;

sir_fs_mac #(
    .NC   (1),
    .CW   (1),
    .R_W  (MAC_R_W),
    .ACC_W(MAC_ACC_W)
) u_mac_probe (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (mac_clear),
    .mul_valid(mac_mul_valid),
    .mul_slot (1'b0),
    .a_re     (mac_a_re),
    .a_im     (mac_a_im),
    .b_re     (mac_b_re),
    .b_im     (mac_b_im),
    .tail_slot(1'b0),
    .tail_re  (mac_acc_re),
    .tail_im  (mac_acc_im),
    .fin_slot (1'b0),
    .fin_re   (mac_fin_re)
);

sir_fs_norm #(
    .ACC_W(MAC_ACC_W),
    .SUM_W(MAC_SUM_W),
    .FIT_W(MAC_FIT_W),
    .OUT_W(MAC_OUT_W)
) u_norm_probe (
    .clk        (clk),
    .acc_re     (mac_acc_re),
    .acc_im     (mac_acc_im),
    .sum_re     (mac_sum_re),
    .sum_im     (mac_sum_im),
    .norm_acc_re(mac_norm_acc_re),
    .norm_acc_im(mac_norm_acc_im),
    .norm_sum_re(mac_norm_sum_re),
    .norm_sum_im(mac_norm_sum_im)
);

initial begin
  mac_clear = 1'b0;
  mac_mul_valid = 1'b0;
  mac_a_re = '0;
  mac_a_im = '0;
  mac_b_re = '0;
  mac_b_im = '0;
  mac_sum_re = '0;
  mac_sum_im = '0;
end

// scaled vector: same quadrant and angle, below 2^21, not scaled further than needed
task automatic check_norm(input real in_re, input real in_im, input logic [MAC_OUT_W-1:0] out_re,
                          input logic [MAC_OUT_W-1:0] out_im, input string what);
  real re;
  real im;
  real big;
  real err;
  re  = real'($signed(out_re));
  im  = real'($signed(out_im));
  big = (re < 0 ? -re : re) > (im < 0 ? -im : im) ? (re < 0 ? -re : re) : (im < 0 ? -im : im);
  err = $atan2(im, re) - $atan2(in_im, in_re);
  if (err > PI) err = err - 2.0 * PI;
  if (err < -PI) err = err + 2.0 * PI;
  check(((re < 0) == (in_re < 0)) && ((im < 0) == (in_im < 0)), $sformatf(
        "mac %s (%0.0f, %0.0f) scaled to (%0.0f, %0.0f), quadrant changed", what, in_re, in_im, re, im
        ));
  check((err < 1.0e-4) && (err > -1.0e-4), $sformatf(
        "mac %s angle error %g rad", what, err));
  check((big < 2097152.0) && (big >= 1048576.0), $sformatf(
        "mac %s scaled magnitude %0.0f", what, big));
endtask

task automatic mac_case(input int a_re, input int a_im, input int b_re, input int b_im,
                        input int count, input int sum_re, input int sum_im);
  real acc_re;
  real acc_im;
  acc_re = real'(count) * (real'(a_re) * real'(b_re) + real'(a_im) * real'(b_im));
  acc_im = real'(count) * (real'(a_im) * real'(b_re) - real'(a_re) * real'(b_im));
  @(negedge clk);
  mac_clear = 1'b1;
  @(negedge clk);
  mac_clear = 1'b0;
  mac_a_re = MAC_R_W'(a_re);
  mac_a_im = MAC_R_W'(a_im);
  mac_b_re = MAC_R_W'(b_re);
  mac_b_im = MAC_R_W'(b_im);
  mac_mul_valid = 1'b1;
  repeat (count) @(negedge clk);
  mac_mul_valid = 1'b0;
  repeat (4) @(negedge clk);
  mac_sum_re = MAC_SUM_W'(sum_re);
  mac_sum_im = MAC_SUM_W'(sum_im);
  repeat (2) @(negedge clk);
  check_norm(acc_re, acc_im, mac_norm_acc_re, mac_norm_acc_im, "accumulation");
  check_norm(real'(sum_re), real'(sum_im), mac_norm_sum_re, mac_norm_sum_im, "sum");
endtask

task automatic test_mac_norm();
  do_reset(64'h5353_0000_0000_0001);
  mac_case(-100000, 30000, 120000, -50000, 8, -5000000, 1234567);
  mac_case(-90000, -110000, 70000, 20000, 31, 3000000, -7000000);
  mac_case(-120000, 5000, 125000, 7000, 3, -8000000, -2500000);
  mac_case(100000, 40000, 90000, 10000, 12, 6000000, 2200000);
  $display("mac: normalisation of negative vectors checked");
endtask
