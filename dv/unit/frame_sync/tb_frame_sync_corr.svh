// ============================================================================
// tb_frame_sync_corr.svh : SOF correlator level-step tests
// ============================================================================

// Scales the symbols queued for a carrier from index first on and adds noise
// of the given deviation per rail, so that noise and signal step together.
task automatic scale_queued(input int car, input int first, input real amp, input real sigma);
  for (int i = first; i < txq[car].size(); i++) begin
    txq[car][i].re = amp * (txq[car][i].re + sigma * gauss());
    txq[car][i].im = amp * (txq[car][i].im + sigma * gauss());
  end
endtask

task automatic add_level_syms(input int car, input int count, input real amp, input real sigma);
  int first;
  first = txq[car].size();
  add_noise_syms(car, count, 0);
  scale_queued(car, first, amp, sigma);
endtask

// --------------------------------------------------------------------------
// Level steps
// --------------------------------------------------------------------------
// The timing unit raises or lowers a weak carrier by 6 dB at one symbol.
// Eight raises of noise and data from a tenth of the unit amplitude at
// Es/N0 = 4 dB must give no detection, and at 10 dB an SOF 40 symbols after
// a lower must be found. THRESH is 12.
task automatic test_level_steps();
  fexp_t x;
  int    first;
  real   amp;
  int    car;
  amp = 0.1;
  car = 5;
  do_reset(64'h5157_0C0E_1E7E_0001);
  set_acq(car, SIR_ACQ_SEARCH);
  set_cfg(car, 8'hC0, 3, 4000, 4000, 16384);
  hd_in_bits_chk = 0;
  add_level_syms(car, 500, amp, 0.446);
  for (int n = 0; n < 6; n++) begin
    add_level_syms(car, 300, 2.0 * amp, 0.446);
    add_level_syms(car, 300, amp, 0.446);
  end
  add_level_syms(car, 300, 2.0 * amp, 0.446);
  add_level_syms(car, 300, 4.0 * amp, 0.446);
  run_until_idle(300000);
  check(cnt_bar[car] == 0, $sformatf(
        "level steps: %0d detections over eight 6 dB raises of noise and data", cnt_bar[car]));

  do_reset(64'h5157_0C0E_1E7E_0002);
  set_acq(car, SIR_ACQ_SEARCH);
  set_cfg(car, 8'hC0, 3, 4000, 4000, 16384);
  hd_in_bits_chk = 0;
  add_level_syms(car, 500, 4.0 * amp, 0.224);
  add_level_syms(car, 40, 2.0 * amp, 0.224);
  x = fx(0, 0);
  x.chk = 0;
  first = txq[car].size();
  add_frame(car, 0, 0, x);
  scale_queued(car, first, 2.0 * amp, 0.224);
  run_until_idle(300000);
  check(cnt_bar[car] == 1, $sformatf(
        "level steps: %0d detections of an SOF 40 symbols after a 6 dB lower", cnt_bar[car]));
  $display("level steps: no detection over eight raises, SOF found after a lower");
endtask

task automatic run_corr_tests();
  string name;
  if (!$value$plusargs("test=%s", name)) name = "all";
  if (name == "all" || name == "level") test_level_steps();
endtask
