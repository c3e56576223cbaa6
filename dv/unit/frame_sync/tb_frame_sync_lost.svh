// ============================================================================
// tb_frame_sync_lost.svh : saturated headers and the lost-header rule
// ============================================================================

// --------------------------------------------------------------------------
// Saturated header in lock, track and hold
// --------------------------------------------------------------------------
// A burst starts at header symbol 24 of frame 2 and runs 400 symbols into
// its data. The header is lost like one with a saturated SOF, so no header
// reaches the decoder, and the next SOF is found in the window that the
// last decoded length gives.
task automatic sat_header_case(input logic [2:0] st, input longint unsigned seed, input string tag);
  fexp_t x;
  int b;
  do_reset(seed);
  set_acq(0, st);
  ch_freq[0] = -0.012;
  ch_phase[0] = 0.4;
  set_crf(0, -0.012);
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 1, 0, fx(1, 1));
  x = fx(1, 0);
  x.sat_pos  = SIR_SOF_LEN + 24;
  x.sat_last = SIR_SOF_LEN + 24 + 399;
  add_frame(0, 1, 0, x);
  b = txq[0].size();
  add_frame(0, 0, 1, fx(0, 1));
  mark_hit(0, b + SIR_SOF_LEN - 1);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(400000);
  expect_counts(0, 5, 4, 1, 0, 0, tag);
  check(cnt_hd_in[0] == 4, $sformatf("%s: %0d headers sent, 4 expected", tag, cnt_hd_in[0]));
  check(cnt_skip[0] == 1, $sformatf("%s: %0d skips, 1 expected", tag, cnt_skip[0]));
  check(cnt_bar[0] == 5 && cnt_rel[0] == 5, $sformatf(
        "%s: %0d barriers %0d releases, 5 expected", tag, cnt_bar[0], cnt_rel[0]));
  check(cnt_first[0] == 4 && cnt_nv[0] == 4, $sformatf(
        "%s: %0d frames loaded, %0d header noise values, 4 expected", tag, cnt_first[0],
        cnt_nv[0]));
endtask

task automatic test_sat_header();
  fexp_t x;
  sat_header_case(SIR_ACQ_TRACK, 64'h7171_0000_0000_0001, "sat header track");
  sat_header_case(SIR_ACQ_HOLD, 64'h7171_0000_0000_0002, "sat header hold");
  sat_header_case(SIR_ACQ_FRAMELOCK, 64'h7171_0000_0000_0003, "sat header frame lock");

  // Frame lock before carrier recovery is loaded refines the header like
  // search, and the saturated header is still lost. No frame grid exists
  // yet, so the carrier searches anywhere.
  do_reset(64'h7171_0000_0000_0004);
  set_acq(0, SIR_ACQ_FRAMELOCK);
  ch_freq[0] = 0.021;
  set_crf(0, 0.021);
  add_noise_syms(0, 100, 1);
  x = fx(0, 0);
  x.sat_pos  = SIR_SOF_LEN + 3;
  x.sat_last = SIR_SOF_LEN + 30;
  add_frame(0, 0, 0, x);
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  run_until_idle(300000);
  expect_counts(0, 3, 2, 1, 0, 0, "sat header unloaded");
  check(cnt_hd_in[0] == 2 && cnt_skip[0] == 1, $sformatf(
        "sat header unloaded: %0d headers sent, %0d skips", cnt_hd_in[0], cnt_skip[0]));

  // In search the header is sliced with the SOF estimate and decoded,
  // without refinement or header noise.
  do_reset(64'h7171_0000_0000_0005);
  set_acq(0, SIR_ACQ_SEARCH);
  ch_freq[0] = 0.002;
  add_noise_syms(0, 100, 1);
  x = fx(0, 1);
  x.search   = 1;
  x.sat_pos  = SIR_SOF_LEN + 10;
  x.sat_last = SIR_SOF_LEN + 20;
  add_frame(0, 0, 0, x);
  x = fx(1, 1);
  x.search = 1;
  add_frame(0, 0, 0, x);
  run_until_idle(300000);
  expect_counts(0, 2, 2, 0, 0, 0, "sat header search");
  check(cnt_hd_in[0] == 2 && cnt_skip[0] == 2 && cnt_nv[0] == 1, $sformatf(
        "sat header search: %0d headers sent, %0d skips, %0d noise values", cnt_hd_in[0],
        cnt_skip[0], cnt_nv[0]));
endtask

// --------------------------------------------------------------------------
// Next SOF after a lost header, one symbol off its place
// --------------------------------------------------------------------------
// Frame 2's header fails, and the carrier's symbol count moves by drift
// before frame 3. When frame 2 has the last decoded length, frame 3 is a hit
// in its window. When frame 2 is longer, that window misses and a frame is
// coasted from it, and frame 3 is a detection at the legal end of frame 2.
task automatic lost_window_case(input bit longer, input int drift, input longint unsigned seed);
  string tag;
  int b;
  sym_t s;
  tag = $sformatf("lost window %s drift %0d", longer ? "longer" : "same", drift);
  do_reset(seed);
  set_acq(0, SIR_ACQ_TRACK);
  ch_freq[0] = 0.007;
  ch_phase[0] = 0.15;
  set_crf(0, 0.007);
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  fail_frame[0].push_back(2);
  b = txq[0].size();
  add_frame(0, longer ? 1 : 0, longer, fx(1, 0));
  if (longer) mark_coast(0, b + frame_len(0, 0) + SIR_SOF_LEN);
  if (drift < 0) begin
    s = txq[0].pop_back();
  end else if (drift > 0) begin
    add_noise_syms(0, drift, 0);
  end
  b = txq[0].size();
  add_frame(0, 0, 0, fx(0, 1));
  if (!longer) mark_hit(0, b + SIR_SOF_LEN - 1);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(400000);
  expect_counts(0, 5, 4, longer ? 2 : 1, longer ? 1 : 0, 0, tag);
  check(cnt_bar[0] == (longer ? 6 : 5), $sformatf("%s: %0d barriers", tag, cnt_bar[0]));
  check(cnt_first[0] == 4, $sformatf("%s: %0d frames loaded, 4 expected", tag, cnt_first[0]));
endtask

task automatic test_lost_window();
  lost_window_case(0, -1, 64'h7272_0000_0000_0001);
  lost_window_case(0, 1, 64'h7272_0000_0000_0002);
  lost_window_case(1, -1, 64'h7272_0000_0000_0003);
  lost_window_case(1, 0, 64'h7272_0000_0000_0004);
  lost_window_case(1, 1, 64'h7272_0000_0000_0005);
endtask

// --------------------------------------------------------------------------
// Faded SOFs after a lost header, coasted up to MISS
// --------------------------------------------------------------------------
// The SOFs of frames 2 to 4 are replaced by data and their headers fail. At
// MISS 3 all three are coasted and frame 5 is a hit in its window. At MISS 2
// the third miss loses lock, and frame 5 is a detection anywhere.
task automatic faded_case(input int miss, input int len, input bit pilot,
                          input longint unsigned seed);
  string tag;
  fexp_t x;
  int b;
  tag = $sformatf("faded MISS %0d L %0d pilots %0d", miss, len, pilot);
  do_reset(seed);
  set_cfg(0, 8'hF0, miss, 4000, 4000, 16384);
  set_acq(0, SIR_ACQ_TRACK);
  ch_freq[0] = -0.018;
  ch_phase[0] = 0.8;
  set_crf(0, -0.018);
  add_noise_syms(0, 100, 1);
  add_frame(0, len, pilot, fx(0, 1));
  add_frame(0, len, pilot, fx(1, 1));
  for (int f = 2; f <= 4; f++) begin
    // the first miss follows a decoded header, the others a lost one
    x = fx(f == 2, 0);
    x.bad_sof = 1;
    if ((f == 4) && (miss < 3)) x.chk = 0;
    fail_frame[0].push_back(f);
    add_frame(0, len, pilot, x);
  end
  b = txq[0].size();
  add_frame(0, len, pilot, fx(0, 1));
  if (miss >= 3) mark_hit(0, b + SIR_SOF_LEN - 1);
  add_frame(0, len, pilot, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(600000);
  if (miss >= 3) begin
    expect_counts(0, 4, 4, 3, 3, 0, tag);
    check(cnt_bar[0] == 7, $sformatf("%s: %0d barriers, 7 expected", tag, cnt_bar[0]));
  end else begin
    expect_counts(0, 4, 4, 2, 3, 1, tag);
    check(cnt_bar[0] == 6, $sformatf("%s: %0d barriers, 6 expected", tag, cnt_bar[0]));
  end
  check(cnt_first[0] == 4, $sformatf("%s: %0d frames loaded, 4 expected", tag, cnt_first[0]));
endtask

task automatic test_faded();
  faded_case(3, 0, 0, 64'h7373_0000_0000_0001);
  faded_case(3, 1, 1, 64'h7373_0000_0000_0002);
  faded_case(2, 0, 0, 64'h7373_0000_0000_0003);
endtask

task automatic run_lost_tests();
  string name;
  if (!$value$plusargs("test=%s", name)) name = "all";
  if (name == "all" || name == "sat_header") test_sat_header();
  if (name == "all" || name == "lost_window") test_lost_window();
  if (name == "all" || name == "faded") test_faded();
endtask
