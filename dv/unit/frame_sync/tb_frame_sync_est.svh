// ============================================================================
// tb_frame_sync_est.svh : coarse and fine estimates against a float model
// ============================================================================

// ----------------------------------------------------------------------------
// Received symbols, indexed by the symbol count of their carrier
// ----------------------------------------------------------------------------
real rx_re[NC][$];
real rx_im[NC][$];
real rx_freq[NC][$];

always @(posedge clk) begin
  if (rst_n && eq_valid) begin
    rx_re[eq_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]].push_back(real'($signed(eq_i)) / 4096.0);
    rx_im[eq_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]].push_back(real'($signed(eq_q)) / 4096.0);
    rx_freq[eq_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]].push_back(outq[eq_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]][$].freq);
  end
end

// ----------------------------------------------------------------------------
// Float model of the SOF passes
// ----------------------------------------------------------------------------
// The known SOF modulation is removed, then each pass derotates with the
// estimate so far and correlates block means at a lag of one block.
function automatic real wrap_cycle(input real x);
  return x - $floor(x + 0.5);
endfunction

function automatic real float_pass(input int car, input int base, input real freq, input int block);
  real mean_re[32];
  real mean_im[32];
  real acc_re, acc_im;
  real zr, zi, c, s, a, sign;
  int  nb;
  nb = 32 / block;
  for (int b = 0; b < nb; b++) begin
    mean_re[b] = 0.0;
    mean_im[b] = 0.0;
  end
  for (int n = 0; n < 32; n++) begin
    sign = SIR_SOF_WORD[31-n] ? -1.0 : 1.0;
    a    = -(PI / 4.0 + PI / 2.0 * real'(n % 2)) - 2.0 * PI * freq * real'(n);
    c    = $cos(a);
    s    = $sin(a);
    zr   = sign * (rx_re[car][base+n] * c - rx_im[car][base+n] * s);
    zi   = sign * (rx_re[car][base+n] * s + rx_im[car][base+n] * c);
    mean_re[n/block] += zr;
    mean_im[n/block] += zi;
  end
  acc_re = 0.0;
  acc_im = 0.0;
  for (int b = 1; b < nb; b++) begin
    acc_re += mean_re[b] * mean_re[b-1] + mean_im[b] * mean_im[b-1];
    acc_im += mean_im[b] * mean_re[b-1] - mean_re[b] * mean_im[b-1];
  end
  return freq + $atan2(acc_im, acc_re) / (2.0 * PI * real'(block));
endfunction

// ----------------------------------------------------------------------------
// Estimates of the engine, taken when each pass has been applied
// ----------------------------------------------------------------------------
localparam logic [1:0] EST_JOB_EST = 2'd0;

real est_coarse_err[$];
real est_fine_err[$];
real est_coarse_dev[$];
real est_fine_dev[$];
int  est_jobs;
bit  est_probe_on;
int  est_base[NC];

// the engine's estimate update of an EST job, after the coarse and last pass
function automatic void est_probe(input int car, input int step, input logic [SIR_FREQ_W-1:0] freq);
  int  base;
  real rtl;
  real model;
  real truth;
  base  = est_base[car];
  rtl   = real'($signed(freq)) / 1048576.0;
  truth = rx_freq[car][base];
  model = float_pass(car, base, 0.0, 1);
  if (step == 0) begin
    est_coarse_err.push_back(wrap_cycle(model - truth));
    est_coarse_dev.push_back(wrap_cycle(rtl - model));
  end else begin
    model = float_pass(car, base, model, 4);
    model = float_pass(car, base, model, 16);
    est_fine_err.push_back(wrap_cycle(model - truth));
    est_fine_dev.push_back(wrap_cycle(rtl - model));
    est_jobs++;
  end
endfunction

always @(posedge clk) begin
  if (rst_n && u_dut.u_est.det_valid) begin
    est_base[u_dut.u_est.det_car] = int'(u_dut.u_est.det_base);
  end
end

// lane l serves carriers 2 * slot + l
for (genvar l = 0; l < 2; l++) begin : g_est_probe
  always @(posedge clk) begin
    int slot;
    int step;
    slot = int'(u_dut.u_est.g_lane[l].u_lane.upd_slot);
    step = int'(u_dut.u_est.g_lane[l].u_lane.slot_step[slot*2+:2]);
    if (rst_n && est_probe_on && u_dut.u_est.g_lane[l].u_lane.upd_valid &&
        (u_dut.u_est.g_lane[l].u_lane.slot_job[slot*2+:2] == EST_JOB_EST) && (step != 1)) begin
      est_probe(2 * slot + l, step, u_dut.u_est.g_lane[l].u_lane.u_jobs.upd_freq);
    end
  end
end

// ----------------------------------------------------------------------------
// Coarse and fine SOF estimates at Es/N0 = 4 dB
// ----------------------------------------------------------------------------
task automatic test_est_stages();
  real   offsets[7] = '{0.0, 0.002, -0.002, 0.05, -0.05, 0.1, -0.1};
  fexp_t x;
  for (int o = 0; o < 7; o++) begin
    do_reset(64'h4d4d_0000_0000_0001 + o);
    for (int k = 0; k < NC; k++) begin
      rx_re[k].delete();
      rx_im[k].delete();
      rx_freq[k].delete();
    end
    est_coarse_err.delete();
    est_fine_err.delete();
    est_coarse_dev.delete();
    est_fine_dev.delete();
    est_jobs = 0;
    est_probe_on = 1;
    set_acq(0, SIR_ACQ_REACQ);
    set_cfg(0, 8'hA0, 15, 4000, 4000, 16384);
    ch_sigma[0] = $sqrt(1.0 / (2.0 * (10.0 ** 0.4)));
    ch_freq[0] = offsets[o];
    ch_phase[0] = urand();
    hd_in_bits_chk = 0;
    add_noise_syms(0, 120, 0);
    x = fx(0, 1);
    x.chk = 0;
    for (int f = 0; f < 24; f++) add_frame(0, 0, 0, x);
    add_noise_syms(0, 10, 0);
    run_until_idle(1400000);
    est_probe_on = 0;

    check(est_jobs >= 20, $sformatf("stages offset %g: %0d estimates of 24 frames", offsets[o], est_jobs));
    check(maxabs(est_coarse_dev) < 3.0e-5, $sformatf(
          "stages offset %g: coarse differs from the float model by %g", offsets[o], maxabs(
          est_coarse_dev)));
    check(maxabs(est_fine_dev) < 1.0e-5, $sformatf(
          "stages offset %g: fine differs from the float model by %g", offsets[o], maxabs(
          est_fine_dev)));
    check(rms(est_coarse_err) < 0.03, $sformatf(
          "stages offset %g: coarse error rms %g", offsets[o], rms(est_coarse_err)));
    check(maxabs(est_coarse_err) < 0.1, $sformatf(
          "stages offset %g: coarse error max %g", offsets[o], maxabs(est_coarse_err)));
    check(rms(est_fine_err) < 2.4e-3, $sformatf(
          "stages offset %g: fine error rms %g", offsets[o], rms(est_fine_err)));
    check(maxabs(est_fine_err) < 8.0e-3, $sformatf(
          "stages offset %g: fine error max %g", offsets[o], maxabs(est_fine_err)));
    $display(
        "stages 4 dB offset %6.3f: %0d estimates, coarse rms %g max %g (model dev %g), fine rms %g max %g (model dev %g)",
        offsets[o], est_jobs, rms(est_coarse_err), maxabs(est_coarse_err), maxabs(est_coarse_dev),
        rms(est_fine_err), maxabs(est_fine_err), maxabs(est_fine_dev));
  end
endtask
