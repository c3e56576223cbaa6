// ============================================================================
// tb_frame_sync_tests.svh : directed and seeded frame synchronizer tests
// ============================================================================

int rel_wait[$];

always @(posedge clk) begin
  if (rst_n && fs_rel_valid) rel_wait.push_back(int'(cycle - hd_in_cycle[fs_rel_car]));
end

// A retune leaves two clocks after the decoded result of its carrier, and
// after the last header symbol of the frame has left on fs.
always @(posedge clk) begin
  ret_t r;
  int   k;
  if (rst_n) begin
    if (fs_valid && (fs_kind == SIR_KIND_HDR) && (fs_index == 6'(SIR_HDR_LEN - 1))) begin
      hdr_end_cycle[fs_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]] = cycle;
    end
    if (hd_out_valid && hd_out_ok && (hd_out_gen == rf_gen[hd_out_car*SIR_GEN_W+:SIR_GEN_W])) begin
      hd_ok_cycle[hd_out_car] = cycle;
    end
    if (fs_ret_valid) begin
      k       = fs_ret_car;
      r.cycle = cycle;
      r.car   = k;
      r.frame = frame_now[k];
      r.gen   = fs_ret_gen;
      r.delta = longint'($signed(fs_ret_delta));
      ret_log.push_back(r);
      check(rf_steer_en, $sformatf("car %0d retune while steering is disabled", k));
      check(fs_ret_gen == rf_gen[k*SIR_GEN_W+:SIR_GEN_W], $sformatf("car %0d retune gen", k));
      check((hd_ok_cycle[k] >= 0) && (cycle - hd_ok_cycle[k] == 2), $sformatf(
            "car %0d retune %0d clocks after the decoded header", k, cycle - hd_ok_cycle[k]));
      check((hdr_end_cycle[k] >= 0) && (hdr_end_cycle[k] < cycle), $sformatf(
            "car %0d retune before the last header symbol left", k));
    end
  end
end

function automatic int ret_count(input int k, input int frame);
  int n;
  n = 0;
  foreach (ret_log[i]) if ((ret_log[i].car == k) && (ret_log[i].frame == frame)) n++;
  return n;
endfunction

// the ideal-channel estimate is within 1.2e-6 cycle per symbol, plus rounding of the delta
function automatic bit delta_near(input longint delta, input real freq, input real scale);
  real expect_delta;
  real margin;
  expect_delta = freq * 1048576.0 * scale / 16384.0;
  margin = 1.2e-6 * 1048576.0 * scale / 16384.0 + 2.0;
  return (real'(delta) > expect_delta - margin) && (real'(delta) < expect_delta + margin);
endfunction

function automatic bit exempt(input int k, input int frame);
  foreach (fail_frame[k][i]) if (fail_frame[k][i] == frame) return 1;
  foreach (drop_frame[k][i]) if (drop_frame[k][i] == frame) return 1;
  return 0;
endfunction

task automatic expect_counts(input int k, input int sof, input int ok, input int fail,
                             input int miss, input int lost, input string tag);
  check(cnt_evt[k][SIR_FSE_SOF] == sof, $sformatf(
        "%s car %0d SOF events %0d expected %0d", tag, k, cnt_evt[k][SIR_FSE_SOF], sof));
  check(cnt_evt[k][SIR_FSE_HDR_OK] == ok, $sformatf(
        "%s car %0d HDR_OK events %0d expected %0d", tag, k, cnt_evt[k][SIR_FSE_HDR_OK], ok));
  check(cnt_evt[k][SIR_FSE_HDR_FAIL] == fail, $sformatf(
        "%s car %0d HDR_FAIL events %0d expected %0d", tag, k, cnt_evt[k][SIR_FSE_HDR_FAIL], fail));
  check(cnt_evt[k][SIR_FSE_SOF_MISS] == miss, $sformatf(
        "%s car %0d SOF_MISS events %0d expected %0d", tag, k, cnt_evt[k][SIR_FSE_SOF_MISS], miss));
  check(cnt_evt[k][SIR_FSE_LOCK_LOST] == lost, $sformatf(
        "%s car %0d LOCK_LOST events %0d expected %0d", tag, k, cnt_evt[k][SIR_FSE_LOCK_LOST], lost
        ));
endtask

// symbols of a whole frame
function automatic int frame_len(input int len, input bit pilot);
  return SIR_SOF_LEN + SIR_HDR_LEN + (len + 1) * SIR_BLOCK_LEN + (pilot ? len * SIR_PILOT_LEN : 0);
endfunction

// A header coasted from a missed window starts at queue index at. Its 36
// symbols leave as header symbols and its barrier counts from the first.
task automatic mark_coast(input int car, input int at);
  txq[car][at-1].hdr0_mark = 1;
  for (int n = 0; n < SIR_HDR_LEN; n++) begin
    txq[car][at+n].kind  = SIR_KIND_HDR;
    txq[car][at+n].index = n;
    txq[car][at+n].first = 0;
    txq[car][at+n].last  = 0;
    txq[car][at+n].disc  = 0;
  end
endtask

// after a lost header only the symbol of a window hit leaves as SOF
task automatic mark_hit(input int car, input int at);
  txq[car][at].kind  = SIR_KIND_SOF;
  txq[car][at].index = SIR_SOF_LEN - 1;
endtask

// --------------------------------------------------------------------------
// Frame lock, ideal symbols, flywheel over lengths and pilots
// --------------------------------------------------------------------------
task automatic test_lock();
  fexp_t x;
  do_reset(64'h1234_5678_9abc_def1);
  set_acq(0, SIR_ACQ_FRAMELOCK);
  ch_freq[0]  = 0.013;
  ch_phase[0] = 0.3;
  set_crf(0, 0.013);
  freq_ref_cr = 1;
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 1, 1, fx(1, 1));
  add_frame(0, 2, 0, fx(1, 1));
  add_frame(0, 0, 1, fx(1, 1));
  add_frame(0, 1, 0, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(400000);
  expect_counts(0, 5, 5, 0, 0, 0, "lock");
  check(cnt_bar[0] == 5 && cnt_rel[0] == 5 && cnt_hd_in[0] == 5, "lock barrier count");
  check(cnt_first[0] == 5, "lock first count");
  check(cnt_nv[0] == 5 && last_nv[0] < 16, $sformatf(
        "lock noise %0d count %0d", last_nv[0], cnt_nv[0]));
  check(maxabs(meas_ferr) < 1.0e-6, $sformatf("lock load frequency error %g", maxabs(meas_ferr)));
  check(maxabs(meas_perr) < 0.002, $sformatf("lock load phase error %g cycles", maxabs(meas_perr)));
  $display("lock: phase error max %g cycles", maxabs(meas_perr));

  // header noise against a known channel noise, Es/N0 = 13.5 dB
  do_reset(64'h1234_5678_9abc_def2);
  set_acq(0, SIR_ACQ_TRACK);
  ch_freq[0]  = -0.021;
  ch_phase[0] = 0.55;
  ch_sigma[0] = 0.15;
  set_crf(0, -0.021);
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  for (int f = 0; f < 7; f++) add_frame(0, 0, f % 2, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(600000);
  expect_counts(0, 8, 8, 0, 0, 0, "noise");
  begin
    real mean_nv;
    real expect_nv;
    mean_nv = 0.0;
    foreach (nv_vals[i]) mean_nv += nv_vals[i];
    mean_nv   = mean_nv / ((nv_vals.size() > 0) ? nv_vals.size() : 1);
    expect_nv = 2.0 * 0.15 * 0.15 * 65536.0;
    check((nv_vals.size() == 8) && (mean_nv > 0.8 * expect_nv) && (mean_nv < 1.2 * expect_nv),
          $sformatf(
          "header noise mean %g expected %g over %0d frames", mean_nv, expect_nv, nv_vals.size()));
    $display("noise: header noise mean %g, expected %g", mean_nv, expect_nv);
  end
endtask

// --------------------------------------------------------------------------
// Estimator accuracy in acquire, refined over the header
// --------------------------------------------------------------------------
task automatic test_estimator();
  real   offsets[5] = '{0.0, 0.05, -0.05, 0.1, -0.1};
  real   sigma;
  fexp_t x;
  for (int o = 0; o < 5; o++) begin
    // ideal
    do_reset(64'h5151_0000_0000_0001 + o);
    set_acq(0, SIR_ACQ_REACQ);
    ch_freq[0]  = offsets[o];
    ch_phase[0] = urand();
    add_noise_syms(0, 100, 1);
    add_frame(0, 0, 0, fx(0, 1));
    add_frame(0, 0, 1, fx(1, 1));
    add_frame(0, 0, 0, fx(1, 1));
    add_noise_syms(0, 10, 0);
    run_until_idle(200000);
    expect_counts(0, 3, 3, 0, 0, 0, $sformatf("est ideal %g", offsets[o]));
    check(cnt_first[0] == 3, "est ideal first count");
    check(maxabs(meas_ferr) < 2.0e-5, $sformatf(
          "est ideal offset %g frequency error %g", offsets[o], maxabs(meas_ferr)));
    check(maxabs(meas_perr) < 0.003, $sformatf(
          "est ideal offset %g phase error %g", offsets[o], maxabs(meas_perr)));
    $display("estimator ideal offset %6.3f: freq err max %g, phase err max %g", offsets[o], maxabs(
             meas_ferr), maxabs(meas_perr));

    // Es/N0 = 4 dB
    do_reset(64'h7777_0000_0000_0001 + o);
    set_acq(0, SIR_ACQ_REACQ);
    set_cfg(0, 8'hA0, 15, 4000, 4000, 16384);
    sigma = $sqrt(1.0 / (2.0 * (10.0 ** 0.4)));
    ch_sigma[0] = sigma;
    ch_freq[0] = offsets[o];
    ch_phase[0] = urand();
    hd_in_bits_chk = 0;
    add_noise_syms(0, 120, 0);
    x = fx(0, 1);
    x.chk = 0;
    for (int f = 0; f < 16; f++) add_frame(0, 0, 0, x);
    add_noise_syms(0, 10, 0);
    run_until_idle(900000);
    check(cnt_first[0] >= 12, $sformatf(
          "est 4 dB offset %g: %0d of 16 frames loaded", offsets[o], cnt_first[0]));
    check(maxabs(meas_ferr) < 4.0e-3, $sformatf(
          "est 4 dB offset %g frequency error max %g", offsets[o], maxabs(meas_ferr)));
    check(rms(meas_ferr) < 1.5e-3, $sformatf(
          "est 4 dB offset %g frequency error rms %g", offsets[o], rms(meas_ferr)));
    $display(
        "estimator 4 dB offset %6.3f: %0d loads, freq err rms %g max %g, phase rms %g, %0d of %0d headers with more than 3 bit errors, %0d bit errors",
        offsets[o], cnt_first[0], rms(meas_ferr), maxabs(meas_ferr), rms(meas_perr), hd_in_bad,
        cnt_hd_in[0], hd_in_bit_errors);
  end
endtask

// --------------------------------------------------------------------------
// Search: retune after the header, settle and the next frame
// --------------------------------------------------------------------------
task automatic test_search();
  fexp_t x;
  fexp_t conf;
  real   f0;
  // retune at the confirming frame and flywheel into the next frame
  do_reset(64'h3333_1111_2222_0001);
  set_acq(0, SIR_ACQ_SEARCH);
  fsm_emul = 1;
  f0 = 0.08;
  ch_freq[0] = f0;
  ch_phase[0] = 0.7;
  add_noise_syms(0, 100, 1);
  x = fx(0, 1);
  x.search = 1;
  conf = fx(1, 1);
  conf.search = 1;
  add_frame(0, 0, 0, x);
  add_frame(0, 1, 1, conf);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 10, 0);
  run_until_idle(300000);
  expect_counts(0, 3, 3, 0, 0, 0, "search");
  check(cnt_ret[0] == 1, $sformatf("search retune count %0d", cnt_ret[0]));
  check(
      (last_ret_delta[0] > longint'(f0 * 1048576.0) - 50) &&
          (last_ret_delta[0] < longint'(f0 * 1048576.0) + 50),
      $sformatf("search retune delta %0d expected %0d", last_ret_delta[0], longint'(f0 * 1048576.0)
      ));
  check(cnt_evt[0][SIR_FSE_SETTLE_TO] == 0, "search no settle timeout");
  check(maxabs(meas_ferr) < 2.0e-5, $sformatf(
        "search residual frequency error %g", maxabs(meas_ferr)));
  $display("search: retune delta %0d for %0d", last_ret_delta[0], longint'(f0 * 1048576.0));

  // the retune scale is honoured and negative offsets give negative deltas
  do_reset(64'h3333_1111_2222_0002);
  set_acq(0, SIR_ACQ_SEARCH);
  set_cfg(0, 8'hF0, 3, 4000, 4000, 3 * 16384);
  scale_real[0] = 3.0 * 16384.0;
  fsm_emul = 1;
  ch_freq[0] = -0.06;
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, x);
  add_frame(0, 0, 0, conf);
  run_until_idle(300000);
  check(cnt_ret[0] == 1, "search scaled retune count");
  check(
      (last_ret_delta[0] > longint'(-0.06 * 3.0 * 1048576.0) - 150) &&
          (last_ret_delta[0] < longint'(-0.06 * 3.0 * 1048576.0) + 150),
      $sformatf("search scaled delta %0d", last_ret_delta[0]));

  // steering disabled: no retune
  do_reset(64'h3333_1111_2222_0003);
  set_acq(0, SIR_ACQ_SEARCH);
  rf_steer_en = 1'b0;
  ch_freq[0]  = 0.05;
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, x);
  x.sof_known = 1;
  add_frame(0, 0, 0, x);
  x.sof_known = 0;
  run_until_idle(300000);
  check(cnt_ret[0] == 0, "no retune while steering is disabled");
  expect_counts(0, 2, 2, 0, 0, 0, "search steer off");

  // no retune marker: settle timeout, then search anywhere
  do_reset(64'h3333_1111_2222_0004);
  set_acq(0, SIR_ACQ_SEARCH);
  set_cfg(0, 8'hF0, 3, 4000, 300, 16384);
  fsm_emul = 1;
  retune_mark_en[0] = 0;
  ch_freq[0] = 0.03;
  add_noise_syms(0, 100, 1);
  x.chk = 0;
  conf.chk = 0;
  add_frame(0, 0, 0, x);
  add_frame(0, 0, 0, conf);
  add_frame(0, 0, 0, x);
  run_until_idle(300000);
  check(cnt_evt[0][SIR_FSE_SETTLE_TO] == 1, $sformatf(
        "settle timeout events %0d", cnt_evt[0][SIR_FSE_SETTLE_TO]));
  expect_counts(0, 3, 3, 0, 0, 0, "settle timeout");
  fsm_emul = 0;
endtask

// --------------------------------------------------------------------------
// Search retune waits for the decoded header
// --------------------------------------------------------------------------
task automatic test_retune();
  fexp_t x;
  fexp_t conf;
  fexp_t lost;
  real   f0;
  real   f1;
  real   scale;

  x = fx(0, 1);
  x.search = 1;
  conf = fx(1, 1);
  conf.search = 1;
  lost = fx(0, 0);

  // failed header, with a stale ok result ahead of it: no retune
  do_reset(64'h9999_2222_0000_0001);
  set_acq(0, SIR_ACQ_SEARCH);
  fsm_emul = 1;
  f0 = 0.045;
  ch_freq[0] = f0;
  ch_phase[0] = 0.2;
  add_noise_syms(0, 100, 1);
  fail_frame[0].push_back(0);
  stale_frame[0] = 0;
  add_frame(0, 0, 0, lost);
  add_frame(0, 0, 0, x);
  add_frame(0, 0, 0, conf);
  run_until_idle(300000);
  expect_counts(0, 3, 2, 1, 0, 0, "retune fail");
  check(ret_count(0, 0) == 0 && ret_count(0, 1) == 0, "retune after a failed or pending header");
  check(ret_count(0, 2) == 1 && ret_log.size() == 1, $sformatf(
        "retune fail: %0d retunes, %0d for the confirming frame", ret_log.size(), ret_count(0, 2)));
  if (ret_log.size() > 0) begin
    check(delta_near(ret_log[0].delta, f0, 16384.0), $sformatf(
          "retune fail: next frame delta %0d for %g", ret_log[0].delta, f0));
  end
  check(cnt_evt[0][SIR_FSE_SETTLE_TO] == 0, "retune fail settle timeout");

  // timed-out header whose ok result comes late: no retune
  do_reset(64'h9999_2222_0000_0002);
  set_cfg(0, 8'hF0, 3, 500, 4000, 16384);
  set_acq(0, SIR_ACQ_SEARCH);
  fsm_emul = 1;
  f0 = -0.032;
  ch_freq[0] = f0;
  add_noise_syms(0, 100, 1);
  late_frame[0] = 0;
  late_delay = 540;
  add_frame(0, 1, 0, lost);
  add_frame(0, 0, 0, x);
  add_frame(0, 0, 0, conf);
  run_until_idle(300000);
  expect_counts(0, 3, 2, 1, 0, 0, "retune timeout");
  check(ret_count(0, 0) == 0 && ret_count(0, 1) == 0, "retune after a timed-out or pending header");
  check(ret_count(0, 2) == 1 && ret_log.size() == 1, $sformatf(
        "retune timeout: %0d retunes, %0d for the confirming frame", ret_log.size(), ret_count(0, 2)));
  if (ret_log.size() > 0) begin
    check(delta_near(ret_log[0].delta, f0, 16384.0), $sformatf(
          "retune timeout: next frame delta %0d for %g", ret_log[0].delta, f0));
  end

  // decoded header: exactly one retune with the scaled estimate
  do_reset(64'h9999_2222_0000_0003);
  scale = 12288.0;
  set_cfg(0, 8'hF0, 3, 4000, 4000, int'(scale));
  scale_real[0] = scale;
  set_acq(0, SIR_ACQ_SEARCH);
  fsm_emul = 1;
  f0 = -0.095;
  ch_freq[0] = f0;
  ch_phase[0] = 0.6;
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, x);
  add_frame(0, 1, 1, conf);
  add_frame(0, 0, 0, fx(1, 1));
  run_until_idle(300000);
  expect_counts(0, 3, 3, 0, 0, 0, "retune ok");
  check(ret_count(0, 1) == 1 && ret_log.size() == 1, $sformatf(
        "retune ok: %0d retunes, %0d for the confirming frame", ret_log.size(), ret_count(0, 1)));
  if (ret_log.size() > 0) begin
    check(delta_near(ret_log[0].delta, f0, scale), $sformatf(
          "retune ok: delta %0d for %g at scale %g", ret_log[0].delta, f0, scale));
    $display("retune: delta %0d for %g at scale %g", ret_log[0].delta, f0, scale);
  end
  check(cnt_first[0] == 1, "retune ok first count");
  check(maxabs(meas_ferr) < 2.0e-5, $sformatf(
        "retune ok residual frequency error %g", maxabs(meas_ferr)));

  // restart between slicing and the result, next to a carrier that retunes
  do_reset(64'h9999_2222_0000_0004);
  fsm_emul = 1;
  f0 = 0.071;
  f1 = -0.052;
  for (int k = 0; k < 2; k++) begin
    set_acq(k, SIR_ACQ_SEARCH);
    ch_freq[k] = (k == 0) ? f0 : f1;
    add_noise_syms(k, 100 + 37 * k, 1);
  end
  lost.chk = 0;
  add_frame(0, 0, 0, lost);
  add_frame(0, 0, 0, x);
  add_frame(0, 0, 0, conf);
  add_frame(1, 0, 0, x);
  add_frame(1, 0, 0, conf);
  wait (cnt_hd_in[0] == 1);
  repeat (5) @(posedge clk);
  @(negedge clk);
  check(hd_ok_cycle[0] < 0, "restart test: result arrived before the restart");
  rf_restart_valid = 1'b1;
  rf_restart_car = 4'd0;
  rf_gen[0+:SIR_GEN_W] = rf_gen[0+:SIR_GEN_W] + 1'b1;
  bar_on[0] = 0;
  @(negedge clk);
  rf_restart_valid = 1'b0;
  run_until_idle(600000);
  check(ret_count(0, 0) == 0, "retune after a restart before the result");
  check(ret_count(0, 2) == 1, $sformatf("restart: car 0 confirming frame retunes %0d", ret_count(0, 2)));
  check(ret_count(1, 1) == 1, $sformatf("restart: car 1 retunes %0d", ret_count(1, 1)));
  check(ret_log.size() == 2, $sformatf("restart: %0d retunes", ret_log.size()));
  foreach (ret_log[i]) begin
    check(delta_near(ret_log[i].delta, (ret_log[i].car == 0) ? f0 : f1, 16384.0), $sformatf(
          "restart: car %0d delta %0d", ret_log[i].car, ret_log[i].delta));
  end
  check(cnt_evt[0][SIR_FSE_HDR_OK] == 2 && cnt_evt[0][SIR_FSE_HDR_FAIL] == 0, $sformatf(
        "restart: car 0 HDR_OK %0d HDR_FAIL %0d",
        cnt_evt[0][SIR_FSE_HDR_OK],
        cnt_evt[0][SIR_FSE_HDR_FAIL]
        ));
  expect_counts(1, 2, 2, 0, 0, 0, "restart other carrier");

  // restart in the clock the header leaves the engine, one clock ahead of
  // the hd_in register, so the header goes out with its old generation
  do_reset(64'h9999_2222_0000_0005);
  fsm_emul = 1;
  for (int k = 0; k < 2; k++) begin
    set_acq(k, SIR_ACQ_SEARCH);
    ch_freq[k] = (k == 0) ? f0 : f1;
    add_noise_syms(k, 100 + 37 * k, 1);
  end
  lost.chk = 0;
  add_frame(0, 0, 0, lost);
  add_frame(0, 0, 0, x);
  add_frame(0, 0, 0, conf);
  add_frame(1, 0, 0, x);
  add_frame(1, 0, 0, conf);
  @(negedge clk iff (u_dut.hd_send_valid && (u_dut.est_hd_car == 4'd0)));
  check(cnt_hd_in[0] == 0, "send restart: header at hd_in in the clock it was sent");
  rf_restart_valid = 1'b1;
  rf_restart_car = 4'd0;
  rf_gen[0+:SIR_GEN_W] = rf_gen[0+:SIR_GEN_W] + 1'b1;
  bar_on[0] = 0;
  @(negedge clk);
  rf_restart_valid = 1'b0;
  run_until_idle(600000);
  check(cnt_hd_stale[0] == 1, $sformatf(
        "send restart: %0d headers with the old generation", cnt_hd_stale[0]));
  check(ret_count(0, 0) == 0, "send restart: retune for the restarted header");
  check(ret_count(0, 2) == 1, $sformatf(
        "send restart: car 0 confirming frame retunes %0d", ret_count(0, 2)));
  check(ret_count(1, 1) == 1, $sformatf("send restart: car 1 retunes %0d", ret_count(1, 1)));
  check(ret_log.size() == 2, $sformatf("send restart: %0d retunes", ret_log.size()));
  check(cnt_evt[0][SIR_FSE_HDR_OK] == 2 && cnt_evt[0][SIR_FSE_HDR_FAIL] == 0, $sformatf(
        "send restart: car 0 HDR_OK %0d HDR_FAIL %0d",
        cnt_evt[0][SIR_FSE_HDR_OK],
        cnt_evt[0][SIR_FSE_HDR_FAIL]
        ));
  expect_counts(1, 2, 2, 0, 0, 0, "send restart other carrier");
endtask

// --------------------------------------------------------------------------
// Sixteen interleaved carriers
// --------------------------------------------------------------------------
task automatic test_multi();
  do_reset(64'h4444_aaaa_5555_0001);
  p_issue = 0.7;
  for (int k = 0; k < NC; k++) begin
    set_acq(k, SIR_ACQ_TRACK);
    ch_freq[k]  = real'(k - 8) * 0.011;
    ch_phase[k] = urand();
    ch_sigma[k] = 0.05;
    set_crf(k, ch_freq[k]);
    add_noise_syms(k, 100 + int'(rnd() % 200), 1);
    add_frame(k, int'(rnd() % 2), rnd() % 2, fx(0, 1));
    add_frame(k, int'(rnd() % 2), rnd() % 2, fx(1, 1));
    add_frame(k, int'(rnd() % 2), rnd() % 2, fx(1, 1));
    add_noise_syms(k, 10, 0);
  end
  run_until_idle(2000000);
  for (int k = 0; k < NC; k++) begin
    expect_counts(k, 3, 3, 0, 0, 0, "multi");
    check(cnt_bar[k] == 3 && cnt_rel[k] == 3 && cnt_first[k] == 3 && cnt_nv[k] == 3, $sformatf(
          "multi car %0d barrier %0d release %0d first %0d nv %0d",
          k,
          cnt_bar[k],
          cnt_rel[k],
          cnt_first[k],
          cnt_nv[k]
          ));
  end
  check(maxabs(meas_ferr) < 1.0e-6, "multi load frequency");
  check(maxabs(meas_perr) < 0.01, $sformatf("multi load phase %g", maxabs(meas_perr)));
endtask

// --------------------------------------------------------------------------
// Missed SOF: coast, lock loss and the longest-frame rule
// --------------------------------------------------------------------------
task automatic test_miss();
  fexp_t x;
  int b;
  // Coast over one miss, header lost. The lost frame is longer than the
  // last decoded one, and its window ends 32 symbols before a legal end, so
  // the miss is counted with no frame coasted, and the next SOF is taken at
  // that legal end.
  do_reset(64'h5555_0000_1111_0001);
  set_acq(0, SIR_ACQ_FRAMELOCK);
  ch_freq[0] = 0.01;
  set_crf(0, 0.01);
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 1, 0, fx(1, 1));
  x = fx(1, 0);
  x.bad_sof = 1;
  fail_frame[0].push_back(2);
  b = txq[0].size();
  add_frame(0, 2, 0, x);
  add_frame(0, 1, 1, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  run_until_idle(400000);
  expect_counts(0, 4, 4, 1, 2, 0, "miss coast");
  check(cnt_bar[0] == 5, "miss coast barrier count");
  check(cnt_hd_in[0] == 5, $sformatf("miss coast: %0d headers sent, 5 expected", cnt_hd_in[0]));

  // miss limit zero: lock lost, then search anywhere
  do_reset(64'h5555_0000_1111_0002);
  set_acq(0, SIR_ACQ_FRAMELOCK);
  set_cfg(0, 8'hF0, 0, 4000, 4000, 16384);
  ch_freq[0] = -0.02;
  set_crf(0, -0.02);
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 1, fx(1, 1));
  x = fx(1, 0);
  x.bad_sof = 1;
  x.chk = 0;
  add_frame(0, 0, 0, x);
  add_frame(0, 1, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  run_until_idle(400000);
  expect_counts(0, 4, 4, 0, 1, 1, "lock lost");
  check(cnt_bar[0] == 4, "lock lost barrier count");

  // Lost header and no SOF after it: frames of the last decoded length are
  // coasted up to MISS, the next misses are not counted while a legal end of
  // the lost frame can come, lock is lost at the first miss after that, and
  // the carrier then searches anywhere.
  do_reset(64'h5555_0000_1111_0003);
  set_acq(0, SIR_ACQ_FRAMELOCK);
  ch_freq[0] = 0.004;
  set_crf(0, 0.004);
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  fail_frame[0].push_back(1);
  b = txq[0].size();
  add_frame(0, 0, 0, fx(1, 0));
  add_noise_syms(0, 34000, 0);
  for (int m = 1; m <= 3; m++) mark_coast(0, b + m * frame_len(0, 0) + SIR_SOF_LEN);
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  run_until_idle(600000);
  expect_counts(0, 4, 3, 4, 4, 1, "coast limit");
  check(cnt_bar[0] == 7, $sformatf("coast limit barrier count %0d", cnt_bar[0]));
  check(cnt_hd_in[0] == 7, $sformatf("coast limit: %0d headers sent, 7 expected", cnt_hd_in[0]));
endtask

// --------------------------------------------------------------------------
// Header failure and header-wait timeout
// --------------------------------------------------------------------------
task automatic test_fail_timeout();
  int hdrto;
  bit seen;
  int b;
  do_reset(64'h6666_0000_1111_0001);
  hdrto = 500;
  set_cfg(0, 8'hF0, 3, hdrto, 4000, 16384);
  set_acq(0, SIR_ACQ_FRAMELOCK);
  ch_freq[0] = 0.02;
  set_crf(0, 0.02);
  rel_wait.delete();
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  // a failed header on a frame longer than the last decoded one, whose
  // window misses and is coasted
  fail_frame[0].push_back(1);
  b = txq[0].size();
  add_frame(0, 1, 1, fx(1, 0));
  mark_coast(0, b + frame_len(0, 0) + SIR_SOF_LEN);
  add_frame(0, 1, 1, fx(0, 1));
  drop_frame[0].push_back(3);
  add_frame(0, 0, 0, fx(1, 0));
  add_frame(0, 0, 1, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  rsvd_frame[0] = 6;
  add_frame(0, 0, 0, fx(1, 0));
  // the next SOF is found in the window of the last decoded length
  b = txq[0].size();
  add_frame(0, 0, 0, fx(0, 1));
  mark_hit(0, b + SIR_SOF_LEN - 1);
  stale_frame[0] = 8;
  add_frame(0, 0, 1, fx(1, 1));
  add_frame(0, 0, 0, fx(1, 1));
  run_until_idle(900000);
  expect_counts(0, 10, 7, 4, 1, 0, "fail and timeout");
  check(cnt_rel[0] == 11, "fail and timeout release count");
  seen = 0;
  foreach (rel_wait[i]) begin
    if (rel_wait[i] > 100) begin
      seen = 1;
      check((rel_wait[i] >= hdrto) && (rel_wait[i] <= hdrto + 20), $sformatf(
            "timeout release after %0d clocks", rel_wait[i]));
    end
  end
  check(seen, "timeout release seen");
endtask

// --------------------------------------------------------------------------
// Saturated symbols skip the data-aided updates
// --------------------------------------------------------------------------
task automatic test_sat();
  fexp_t x;
  int b;
  // In lock a saturated SOF symbol and a saturated header symbol each lose
  // the header, and the next SOF is found in the window of the last length.
  do_reset(64'h7777_0000_1111_0001);
  set_acq(0, SIR_ACQ_FRAMELOCK);
  ch_freq[0] = 0.015;
  set_crf(0, 0.015);
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  x = fx(1, 0);
  x.sat_pos = 5;
  add_frame(0, 0, 0, x);
  b = txq[0].size();
  add_frame(0, 0, 0, fx(0, 1));
  mark_hit(0, b + SIR_SOF_LEN - 1);
  x = fx(1, 0);
  x.sat_pos = 40;
  add_frame(0, 0, 0, x);
  b = txq[0].size();
  add_frame(0, 0, 0, fx(0, 1));
  mark_hit(0, b + SIR_SOF_LEN - 1);
  run_until_idle(400000);
  expect_counts(0, 5, 3, 2, 0, 0, "sat lock");
  check(cnt_skip[0] == 2, $sformatf("sat lock skips %0d", cnt_skip[0]));
  check(cnt_hd_in[0] == 3, $sformatf("sat lock header count %0d", cnt_hd_in[0]));
  check(cnt_nv[0] == 3, $sformatf("sat lock noise count %0d", cnt_nv[0]));

  // Reacquire: a saturated header symbol loses the header as in lock. No
  // frame grid is known, so the next SOF is a free detection.
  do_reset(64'h7777_0000_1111_0002);
  set_acq(0, SIR_ACQ_REACQ);
  ch_freq[0] = 0.002;
  add_noise_syms(0, 100, 1);
  x = fx(0, 0);
  x.sat_pos = 50;
  add_frame(0, 0, 0, x);
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  run_until_idle(300000);
  expect_counts(0, 3, 2, 1, 0, 0, "sat reacquire");
  check(cnt_skip[0] == 1, $sformatf("sat reacquire skips %0d", cnt_skip[0]));
  check(cnt_hd_in[0] == 2, $sformatf("sat reacquire header count %0d", cnt_hd_in[0]));
  check(cnt_nv[0] == 2, "sat reacquire noise count");
endtask

// --------------------------------------------------------------------------
// Restart of one carrier under traffic
// --------------------------------------------------------------------------
task automatic test_restart();
  fexp_t x;
  do_reset(64'h8888_0000_1111_0001);
  for (int k = 0; k < 2; k++) begin
    set_acq(k, SIR_ACQ_FRAMELOCK);
    ch_freq[k] = 0.01 * real'(k + 1);
    set_crf(k, ch_freq[k]);
    add_noise_syms(k, 100 + 17 * k, 1);
    add_frame(k, 0, 0, fx(0, 1));
    if (k == 1) begin
      x = fx(1, 1);
      x.chk = 0;
      add_frame(k, 1, 0, x);
    end else begin
      add_frame(k, 1, 0, fx(1, 1));
    end
    add_frame(k, 0, 1, fx(k == 0, 1));
    add_frame(k, 0, 0, fx(1, 1));
  end
  // restart carrier 1 in the data of its second frame
  wait (frame_now[1] == 1);
  repeat (3000) @(posedge clk);
  issue_gap[1] = 1000000;
  repeat (40) @(posedge clk);
  @(negedge clk);
  rf_restart_valid = 1'b1;
  rf_restart_car = 4'd1;
  rf_gen[1*SIR_GEN_W+:SIR_GEN_W] = rf_gen[1*SIR_GEN_W+:SIR_GEN_W] + 1'b1;
  @(negedge clk);
  rf_restart_valid = 1'b0;
  repeat (4) @(posedge clk);
  issue_gap[1] = 8;
  run_until_idle(600000);
  expect_counts(0, 4, 4, 0, 0, 0, "restart other carrier");
  check(cnt_evt[1][SIR_FSE_SOF] == 4 && cnt_evt[1][SIR_FSE_HDR_OK] == 4, $sformatf(
        "restart carrier SOF %0d HDR_OK %0d", cnt_evt[1][SIR_FSE_SOF], cnt_evt[1][SIR_FSE_HDR_OK]));
endtask

task automatic run_tests();
  string name;
  if (!$value$plusargs("test=%s", name)) name = "all";
  if (name == "all" || name == "lock") test_lock();
  if (name == "all" || name == "multi") test_multi();
  if (name == "all" || name == "search") test_search();
  if (name == "all" || name == "retune") test_retune();
  if (name == "all" || name == "miss") test_miss();
  if (name == "all" || name == "fail") test_fail_timeout();
  if (name == "all" || name == "sat") test_sat();
  if (name == "all" || name == "restart") test_restart();
  if (name == "all" || name == "estimator") test_estimator();
  if (name == "all" || name == "stages") test_est_stages();
  if (name == "all" || name == "order") test_release_order();
  if (name == "all" || name == "range") test_est_range();
  if (name == "all" || name == "mac") test_mac_norm();
  if (name == "all" || name == "deadline") test_deadline();
endtask
