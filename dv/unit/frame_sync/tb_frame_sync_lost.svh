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

// In search, acquire and reacquire the saturated header of a free detection
// is lost in the same way and never reaches the decoder. The next SOF is a
// free detection whose header decodes. In search and reacquire the SOF after
// it is a hit. In acquire that header is pending, its window passes with no
// SOF, and its data is discarded.
task automatic sat_header_unlocked(input logic [2:0] st, input longint unsigned seed,
                                   input string tag);
  fexp_t x;
  bit acquire;
  acquire = (st == SIR_ACQ_ACQUIRE);
  do_reset(seed);
  set_acq(0, st);
  ch_freq[0] = 0.002;
  add_noise_syms(0, 100, 1);
  x = fx(0, 0);
  x.sat_pos  = SIR_SOF_LEN + 10;
  x.sat_last = SIR_SOF_LEN + 20;
  add_frame(0, 0, 0, x);
  x = fx(0, 1);
  x.search = (st != SIR_ACQ_REACQ);
  add_frame(0, 0, 0, x);
  if (acquire) begin
    add_noise_syms(0, 1200, 0);
  end else begin
    x = fx(1, 1);
    x.search = (st != SIR_ACQ_REACQ);
    add_frame(0, 0, 0, x);
  end
  run_until_idle(300000);
  if (acquire) begin
    expect_counts(0, 0, 1, 1, 1, 1, tag);
  end else begin
    expect_counts(0, 3, 2, 1, 0, 0, tag);
  end
  check(cnt_hd_in[0] == (acquire ? 1 : 2) && cnt_skip[0] == 1 && cnt_nv[0] == (acquire ? 1 : 2),
        $sformatf("%s: %0d headers sent, %0d skips, %0d noise values", tag, cnt_hd_in[0],
                  cnt_skip[0], cnt_nv[0]));
  check(cnt_ret[0] == 0, $sformatf("%s: %0d retunes", tag, cnt_ret[0]));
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

  sat_header_unlocked(SIR_ACQ_SEARCH, 64'h7171_0000_0000_0005, "sat header search");
  sat_header_unlocked(SIR_ACQ_ACQUIRE, 64'h7171_0000_0000_0006, "sat header acquire");
  sat_header_unlocked(SIR_ACQ_REACQ, 64'h7171_0000_0000_0007, "sat header reacquire");
endtask

// --------------------------------------------------------------------------
// Next SOF after a lost header, one symbol off its place
// --------------------------------------------------------------------------
// Frame 2's header fails, and the carrier's symbol count moves by drift
// before frame 3. When frame 2 has the last decoded length, frame 3 is a hit
// in its window. When frame 2 is longer, that window misses with no frame
// coasted, and frame 3 is a detection at the legal end of frame 2.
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
  add_frame(0, longer ? 1 : 0, longer, fx(1, 0));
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
  expect_counts(0, 5, 4, 1, longer ? 1 : 0, 0, tag);
  check(cnt_bar[0] == 5, $sformatf("%s: %0d barriers", tag, cnt_bar[0]));
  check(cnt_first[0] == 4, $sformatf("%s: %0d frames loaded, 4 expected", tag, cnt_first[0]));
endtask

task automatic test_lost_window();
  lost_window_case(0, -1, 64'h7272_0000_0000_0001);
  lost_window_case(0, 1, 64'h7272_0000_0000_0002);
  lost_window_case(1, -1, 64'h7272_0000_0000_0003);
  lost_window_case(1, 0, 64'h7272_0000_0000_0004);
  lost_window_case(1, 1, 64'h7272_0000_0000_0005);
endtask

// a frame whose SOF and header the flywheel does not see, all kind NONE
task automatic add_unseen_frame(input int car, input int len, input bit pilot, input fexp_t x);
  int b;
  b = txq[car].size();
  add_frame(car, len, pilot, x);
  for (int n = 0; n < SIR_HDR_LEN; n++) begin
    txq[car][b+SIR_SOF_LEN+n].kind  = SIR_KIND_NONE;
    txq[car][b+SIR_SOF_LEN+n].index = 0;
  end
endtask

// --------------------------------------------------------------------------
// Faded SOFs after a lost header, counted up to MISS
// --------------------------------------------------------------------------
// The SOFs of frames 2 to 4 are replaced by data. Frame 2 follows a decoded
// header and is coasted, and its header fails. Frames 3 and 4 follow a lost
// header, so their windows count misses with no frame coasted, and frame 5 is
// a hit in its window. At MISS 3 three misses are counted. At MISS 2 the third
// is not counted while a legal end of frame 2 can still come.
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
  x = fx(1, 0);
  x.bad_sof = 1;
  fail_frame[0].push_back(2);
  add_frame(0, len, pilot, x);
  for (int f = 3; f <= 4; f++) begin
    x = fx(0, 0);
    x.bad_sof = 1;
    add_unseen_frame(0, len, pilot, x);
  end
  b = txq[0].size();
  add_frame(0, len, pilot, fx(0, 1));
  mark_hit(0, b + SIR_SOF_LEN - 1);
  add_frame(0, len, pilot, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(600000);
  expect_counts(0, 4, 4, 1, (miss >= 3) ? 3 : 2, 0, tag);
  check(cnt_bar[0] == 5, $sformatf("%s: %0d barriers, 5 expected", tag, cnt_bar[0]));
  check(cnt_hd_in[0] == 5, $sformatf("%s: %0d headers sent, 5 expected", tag, cnt_hd_in[0]));
  check(cnt_first[0] == 4, $sformatf("%s: %0d frames loaded, 4 expected", tag, cnt_first[0]));
endtask

task automatic test_faded();
  faded_case(3, 0, 0, 64'h7373_0000_0000_0001);
  faded_case(3, 1, 1, 64'h7373_0000_0000_0002);
  faded_case(2, 0, 0, 64'h7373_0000_0000_0003);
endtask

// --------------------------------------------------------------------------
// Successor of a lost frame at any legal end
// --------------------------------------------------------------------------
// After two frames of L 0 the header of frame 2 fails, and frame 2 is longer.
// The windows of the last decoded length lie in its data, count misses up to
// MISS and coast no frame, and frame 3 is taken at the legal end of frame 2,
// one symbol off by drift, with no LOCK_LOST whatever MISS is. The longest
// frame puts frame 3 on the last legal detection symbol.
task automatic lost_legal_case(input int len, input bit pilot, input int drift, input int miss,
                               input longint unsigned seed);
  string tag;
  int windows;
  sym_t s;
  tag = $sformatf("lost legal L %0d pilots %0d drift %0d MISS %0d", len, pilot, drift, miss);
  do_reset(seed);
  set_cfg(0, 8'hF0, miss, 4000, 4000, 16384);
  set_acq(0, SIR_ACQ_TRACK);
  ch_freq[0] = -0.006;
  ch_phase[0] = 0.55;
  set_crf(0, -0.006);
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  fail_frame[0].push_back(2);
  add_frame(0, len, pilot, fx(1, 0));
  if (drift < 0) begin
    s = txq[0].pop_back();
  end else if (drift > 0) begin
    add_noise_syms(0, drift, 0);
  end
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(400000);
  windows = (frame_len(len, pilot) + drift - 2) / frame_len(0, 0);
  expect_counts(0, 5, 4, 1, (windows < miss) ? windows : miss, 0, tag);
  check(cnt_bar[0] == 5, $sformatf("%s: %0d barriers, 5 expected", tag, cnt_bar[0]));
  check(cnt_hd_in[0] == 5, $sformatf("%s: %0d headers sent, 5 expected", tag, cnt_hd_in[0]));
  check(cnt_first[0] == 4, $sformatf("%s: %0d frames loaded, 4 expected", tag, cnt_first[0]));
endtask

task automatic test_lost_legal();
  lost_legal_case(3, 1, -1, 1, 64'h7474_0000_0000_0001);
  lost_legal_case(6, 0, 1, 0, 64'h7474_0000_0000_0002);
  lost_legal_case(31, 1, 1, 0, 64'h7474_0000_0000_0003);
  lost_legal_case(31, 0, -1, 15, 64'h7474_0000_0000_0004);
endtask

// --------------------------------------------------------------------------
// No frame coasted inside a lost frame
// --------------------------------------------------------------------------
// Frame 2 is lost and longer than the last decoded frame 1. In the first
// case frame 1 has L 1 and frame 2 L 1 with pilots, so the window of frame
// 1's length ends 32 symbols before frame 3's SOF, which must still be taken.
// In the second frame 2 has L 7 and its SOF is missed, so seven windows lie
// in its data, more than MISS 3 allows. In the third the data of frame 2 holds
// a copy of its own header where the window of the last decoded length would
// coast one, behind an SOF with four symbols inverted, below the threshold but
// good enough for an estimate. No header may be sliced there.
task automatic lost_inside_case(input int kind, input longint unsigned seed);
  string tag;
  fexp_t x;
  sym_t s;
  int b;
  int at;
  int base_len;
  bit base_pilot;
  int lost_len;
  bit lost_pilot;
  logic [SIR_HDR_LEN-1:0] code;
  tag = $sformatf("lost inside %0d", kind);
  base_len = (kind == 0) ? 1 : 0;
  base_pilot = 0;
  lost_len = (kind == 0) ? 1 : ((kind == 1) ? 7 : 2);
  lost_pilot = (kind == 0);
  do_reset(seed);
  set_acq(0, SIR_ACQ_TRACK);
  ch_freq[0] = 0.009;
  ch_phase[0] = 0.3;
  set_crf(0, 0.009);
  add_noise_syms(0, 100, 1);
  add_frame(0, base_len, base_pilot, fx(0, 1));
  add_frame(0, base_len, base_pilot, fx(1, 1));
  x = fx(1, 0);
  if (kind == 1) begin
    x.bad_sof = 1;
    fail_frame[0].push_back(2);
  end else begin
    x.sat_pos  = SIR_SOF_LEN + 5;
    x.sat_last = SIR_SOF_LEN + 9;
  end
  b = txq[0].size();
  add_frame(0, lost_len, lost_pilot, x);
  if (kind == 2) begin
    code = txq[0][b+SIR_SOF_LEN].code;
    at = b + frame_len(base_len, base_pilot);
    for (int n = 0; n < SIR_SOF_LEN; n++) begin
      s = bpsk(SIR_SOF_WORD[31-n] ^ (n % 8 == 3), n);
      txq[0][at+n].re = s.re;
      txq[0][at+n].im = s.im;
    end
    at = at + SIR_SOF_LEN;
    for (int n = 0; n < SIR_HDR_LEN; n++) begin
      s = bpsk(code[35-n], n);
      txq[0][at+n].re = s.re;
      txq[0][at+n].im = s.im;
    end
  end
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(400000);
  case (kind)
    0: expect_counts(0, 5, 4, 1, 1, 0, tag);
    1: expect_counts(0, 4, 4, 1, 3, 0, tag);
    default: expect_counts(0, 5, 4, 1, 2, 0, tag);
  endcase
  check(cnt_bar[0] == 5, $sformatf("%s: %0d barriers, 5 expected", tag, cnt_bar[0]));
  check(cnt_hd_in[0] == ((kind == 1) ? 5 : 4), $sformatf(
        "%s: %0d headers sent", tag, cnt_hd_in[0]));
  check(cnt_first[0] == 4, $sformatf("%s: %0d frames loaded, 4 expected", tag, cnt_first[0]));
endtask

task automatic test_lost_inside();
  lost_inside_case(0, 64'h7575_0000_0000_0001);
  lost_inside_case(1, 64'h7575_0000_0000_0002);
  lost_inside_case(2, 64'h7575_0000_0000_0003);
endtask

task automatic run_lost_tests();
  string name;
  if (!$value$plusargs("test=%s", name)) name = "all";
  if (name == "all" || name == "sat_header") test_sat_header();
  if (name == "all" || name == "lost_window") test_lost_window();
  if (name == "all" || name == "faded") test_faded();
  if (name == "all" || name == "lost_legal") test_lost_legal();
  if (name == "all" || name == "lost_inside") test_lost_inside();
endtask
