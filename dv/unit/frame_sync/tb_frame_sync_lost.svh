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
// The SOFs of frames 2 to 4 are replaced by data and their headers fail. At
// MISS 3 all three are coasted and frame 5 is a hit in its window. At MISS 2
// the third miss is not counted while a legal end of frame 2 can still come,
// so frame 4 is not coasted and frame 5 is still a hit.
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
    if (f <= miss + 1) begin
      fail_frame[0].push_back(f);
      add_frame(0, len, pilot, x);
    end else begin
      add_unseen_frame(0, len, pilot, x);
    end
  end
  b = txq[0].size();
  add_frame(0, len, pilot, fx(0, 1));
  mark_hit(0, b + SIR_SOF_LEN - 1);
  add_frame(0, len, pilot, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(600000);
  expect_counts(0, 4, 4, miss, miss, 0, tag);
  check(cnt_bar[0] == 4 + miss, $sformatf("%s: %0d barriers, %0d expected", tag, cnt_bar[0],
                                          4 + miss));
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
// The windows of the last decoded length lie in its data and coast frames up
// to MISS, the misses after that are not counted, and frame 3 is taken at the
// legal end of frame 2, one symbol off by drift, with no LOCK_LOST whatever
// MISS is. The longest frame puts frame 3 on the last legal detection symbol.
task automatic lost_legal_case(input int len, input bit pilot, input int drift, input int miss,
                               input longint unsigned seed);
  string tag;
  int windows;
  int coasts;
  int b;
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
  b = txq[0].size();
  add_frame(0, len, pilot, fx(1, 0));
  windows = (frame_len(len, pilot) + drift - 2) / frame_len(0, 0);
  coasts = (windows < miss) ? windows : miss;
  for (int m = 1; m <= coasts; m++) mark_coast(0, b + m * frame_len(0, 0) + SIR_SOF_LEN);
  if (drift < 0) begin
    s = txq[0].pop_back();
  end else if (drift > 0) begin
    add_noise_syms(0, drift, 0);
  end
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(400000);
  expect_counts(0, 5, 4, 1 + coasts, coasts, 0, tag);
  check(cnt_bar[0] == 5 + coasts, $sformatf("%s: %0d barriers", tag, cnt_bar[0]));
  check(cnt_hd_in[0] == 5 + coasts, $sformatf("%s: %0d headers sent", tag, cnt_hd_in[0]));
  check(cnt_first[0] == 4, $sformatf("%s: %0d frames loaded, 4 expected", tag, cnt_first[0]));
endtask

task automatic test_lost_legal();
  lost_legal_case(3, 1, -1, 1, 64'h7474_0000_0000_0001);
  lost_legal_case(6, 0, 1, 0, 64'h7474_0000_0000_0002);
  lost_legal_case(31, 1, 1, 0, 64'h7474_0000_0000_0003);
  lost_legal_case(31, 0, -1, 15, 64'h7474_0000_0000_0004);
endtask

// --------------------------------------------------------------------------
// Successor of a lost frame longer than the last decoded one
// --------------------------------------------------------------------------
// In the first case frame 1 has L 1 and the lost frame 2 L 1 with pilots, so
// the window of frame 1's length ends 32 symbols before frame 3's SOF, and a
// frame coasted there would hold off its detection. That miss coasts no
// frame, and frame 3 is taken. In the second frame 2 has L 7 and its SOF is
// missed, so seven windows lie in its data, more than MISS 3 allows. Two
// frames are coasted there, the further misses are not counted, and frame 3
// is taken at the legal end with no LOCK_LOST.
task automatic lost_inside_case(input int kind, input longint unsigned seed);
  string tag;
  fexp_t x;
  int b;
  int base_len;
  int lost_len;
  tag = $sformatf("lost inside %0d", kind);
  base_len = (kind == 0) ? 1 : 0;
  lost_len = (kind == 0) ? 1 : 7;
  do_reset(seed);
  set_acq(0, SIR_ACQ_TRACK);
  ch_freq[0] = 0.009;
  ch_phase[0] = 0.3;
  set_crf(0, 0.009);
  add_noise_syms(0, 100, 1);
  add_frame(0, base_len, 0, fx(0, 1));
  add_frame(0, base_len, 0, fx(1, 1));
  x = fx(1, 0);
  if (kind == 1) begin
    x.bad_sof = 1;
    fail_frame[0].push_back(2);
  end else begin
    x.sat_pos  = SIR_SOF_LEN + 5;
    x.sat_last = SIR_SOF_LEN + 9;
  end
  b = txq[0].size();
  add_frame(0, lost_len, kind == 0, x);
  if (kind == 1) begin
    for (int m = 1; m <= 2; m++) mark_coast(0, b + m * frame_len(0, 0) + SIR_SOF_LEN);
  end
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(400000);
  if (kind == 0) begin
    expect_counts(0, 5, 4, 1, 1, 0, tag);
  end else begin
    expect_counts(0, 4, 4, 3, 3, 0, tag);
  end
  check(cnt_bar[0] == ((kind == 0) ? 5 : 7), $sformatf("%s: %0d barriers", tag, cnt_bar[0]));
  check(cnt_hd_in[0] == ((kind == 0) ? 4 : 7), $sformatf(
        "%s: %0d headers sent", tag, cnt_hd_in[0]));
  check(cnt_first[0] == 4, $sformatf("%s: %0d frames loaded, 4 expected", tag, cnt_first[0]));
endtask

task automatic test_lost_inside();
  lost_inside_case(0, 64'h7575_0000_0000_0001);
  lost_inside_case(1, 64'h7575_0000_0000_0002);
endtask

// --------------------------------------------------------------------------
// Header words in the data of a lost frame
// --------------------------------------------------------------------------
// The SOF word with four symbols inverted at queue index at. Its metric stays
// below the threshold, so a window there misses, while the estimate made on
// it still gives the phase that slices the header after it.
task automatic weaken_sof(input int car, input int at);
  sym_t s;
  for (int n = 0; n < SIR_SOF_LEN; n++) begin
    s = bpsk(SIR_SOF_WORD[31-n] ^ ((n % 7) == 6), n);
    txq[car][at+n].re = s.re;
    txq[car][at+n].im = s.im;
  end
endtask

// As in the second lost_inside case, frame 2 has L 7, its SOF is missed and
// its header fails, so the first window of the last decoded length lies in
// its data and coasts a frame there. The data at that coasted header is a
// header word that decodes: one naming L 31 with no correction, or one naming
// the last decoded length with three corrections, as a word sliced from data
// does, behind a weak SOF that the window misses. Neither is taken, so no
// frame is loaded from it, and frame 3 is found at the legal end of frame 2.
// In the last case frame 3 has the last decoded length and a weak SOF, so its
// window misses and its true header, coasted after the lost one, is taken.
task automatic coast_word_case(input int kind, input longint unsigned seed);
  string tag;
  fexp_t x;
  sym_t s;
  logic [SIR_HDR_LEN-1:0] code;
  int b;
  int at;
  tag = $sformatf("coast word %0d", kind);
  do_reset(seed);
  set_acq(0, SIR_ACQ_TRACK);
  ch_freq[0] = -0.011;
  ch_phase[0] = 0.7;
  set_crf(0, -0.011);
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  x = fx(1, 0);
  x.bad_sof = 1;
  fail_frame[0].push_back(2);
  b = txq[0].size();
  if (kind < 2) begin
    add_frame(0, 7, 0, x);
    hd_in_bits_chk = 0;
    chance_ncorr[0] = (kind == 0) ? 0 : 3;
    code = (kind == 0) ? make_code(31, 0) : make_code(0, 0);
    at = b + frame_len(0, 0) + SIR_SOF_LEN;
    weaken_sof(0, at - SIR_SOF_LEN);
    for (int n = 0; n < SIR_HDR_LEN; n++) begin
      s = bpsk(code[35-n], n);
      txq[0][at+n].re = s.re;
      txq[0][at+n].im = s.im;
      txq[0][at+n].part_pos = SIR_SOF_LEN + n;
      txq[0][at+n].frame = PLANTED_FRAME;
      txq[0][at+n].code = code;
    end
    for (int m = 1; m <= 2; m++) mark_coast(0, b + m * frame_len(0, 0) + SIR_SOF_LEN);
  end else begin
    add_frame(0, 0, 0, x);
    b = txq[0].size();
    add_frame(0, 0, 0, fx(0, 1));
    weaken_sof(0, b);
    mark_coast(0, b + SIR_SOF_LEN);
  end
  add_frame(0, 0, 0, fx(kind == 2, 1));
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(400000);
  if (kind < 2) begin
    expect_counts(0, 4, 4, 3, 3, 0, tag);
    check(cnt_bar[0] == 7 && cnt_hd_in[0] == 7, $sformatf(
          "%s: %0d barriers, %0d headers sent, 7 expected", tag, cnt_bar[0], cnt_hd_in[0]));
    check(cnt_first[0] == 4, $sformatf("%s: %0d frames loaded, 4 expected", tag, cnt_first[0]));
  end else begin
    expect_counts(0, 4, 5, 1, 2, 0, tag);
    check(cnt_bar[0] == 6 && cnt_hd_in[0] == 6, $sformatf(
          "%s: %0d barriers, %0d headers sent, 6 expected", tag, cnt_bar[0], cnt_hd_in[0]));
    check(cnt_first[0] == 5, $sformatf("%s: %0d frames loaded, 5 expected", tag, cnt_first[0]));
  end
endtask

task automatic test_coast_word();
  coast_word_case(0, 64'h7676_0000_0000_0001);
  coast_word_case(1, 64'h7676_0000_0000_0002);
  coast_word_case(2, 64'h7676_0000_0000_0003);
endtask

// --------------------------------------------------------------------------
// Header coasted where no SOF was found, after a decoded header
// --------------------------------------------------------------------------
// Frames 0 and 1 have L 0 and decode. The SOF of frame 2 is weak, so its
// window misses after a decoded header and a frame is coasted there. In the
// first three cases the word at that header decodes as a word sliced from
// noise does: naming L 20 with two corrections, or the last decoded length
// and pilot flag with two corrections. It is refused with HDR_FAIL, no frame
// is loaded from it, and the lost-header rules go on. Frame 3 is then a hit
// in the window of the last decoded length, or, when frame 2 is longer (L 1
// with pilots), is taken at its legal end after one more coast in its data.
// In the last case frame 2 has the last decoded length and its true header,
// which is taken and its frame loaded.
task automatic coast_miss_case(input int kind, input logic [2:0] st, input longint unsigned seed,
                               input string tag);
  fexp_t x;
  sym_t s;
  logic [SIR_HDR_LEN-1:0] code;
  bit longer;
  bit planted;
  int b;
  int at;
  longer  = (kind == 2);
  planted = (kind != 3);
  do_reset(seed);
  set_acq(0, st);
  ch_freq[0] = 0.004;
  ch_phase[0] = 0.35;
  set_crf(0, 0.004);
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, fx(0, 1));
  add_frame(0, 0, 0, fx(1, 1));
  b = txq[0].size();
  add_frame(0, longer ? 1 : 0, longer, fx(1, !planted));
  weaken_sof(0, b);
  if (planted) begin
    chance_ncorr[0] = 2;
    code = (kind == 1) ? make_code(0, 0) : make_code(20, 0);
    at = b + SIR_SOF_LEN;
    for (int n = 0; n < SIR_HDR_LEN; n++) begin
      s = bpsk(code[35-n], n);
      txq[0][at+n].re = s.re;
      txq[0][at+n].im = s.im;
      txq[0][at+n].frame = PLANTED_FRAME;
      txq[0][at+n].code = code;
    end
  end
  if (longer) begin
    hd_in_bits_chk = 0;
    mark_coast(0, b + frame_len(0, 0) + SIR_SOF_LEN);
  end
  b = txq[0].size();
  add_frame(0, 0, 0, fx(!planted, 1));
  if (planted && !longer) mark_hit(0, b + SIR_SOF_LEN - 1);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 20, 0);
  run_until_idle(400000);
  if (!planted) begin
    expect_counts(0, 4, 5, 0, 1, 0, tag);
  end else begin
    expect_counts(0, 4, 4, longer ? 2 : 1, longer ? 2 : 1, 0, tag);
  end
  check(cnt_bar[0] == (longer ? 6 : 5) && cnt_hd_in[0] == (longer ? 6 : 5), $sformatf(
        "%s: %0d barriers, %0d headers sent", tag, cnt_bar[0], cnt_hd_in[0]));
  check(cnt_first[0] == (planted ? 4 : 5), $sformatf(
        "%s: %0d frames loaded", tag, cnt_first[0]));
endtask

task automatic test_coast_miss();
  coast_miss_case(0, SIR_ACQ_TRACK, 64'h7777_0000_0000_0001, "coast miss length track");
  coast_miss_case(0, SIR_ACQ_FRAMELOCK, 64'h7777_0000_0000_0002, "coast miss length frame lock");
  coast_miss_case(0, SIR_ACQ_HOLD, 64'h7777_0000_0000_0003, "coast miss length hold");
  coast_miss_case(0, SIR_ACQ_REACQ, 64'h7777_0000_0000_0004, "coast miss length reacquire");
  coast_miss_case(1, SIR_ACQ_TRACK, 64'h7777_0000_0000_0005, "coast miss corrections");
  coast_miss_case(2, SIR_ACQ_TRACK, 64'h7777_0000_0000_0006, "coast miss longer");
  coast_miss_case(3, SIR_ACQ_TRACK, 64'h7777_0000_0000_0007, "coast miss true header");
endtask

task automatic run_lost_tests();
  string name;
  if (!$value$plusargs("test=%s", name)) name = "all";
  if (name == "all" || name == "sat_header") test_sat_header();
  if (name == "all" || name == "lost_window") test_lost_window();
  if (name == "all" || name == "faded") test_faded();
  if (name == "all" || name == "lost_legal") test_lost_legal();
  if (name == "all" || name == "lost_inside") test_lost_inside();
  if (name == "all" || name == "coast_word") test_coast_word();
  if (name == "all" || name == "coast_miss") test_coast_miss();
endtask
