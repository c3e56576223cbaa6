// ============================================================================
// tb_frame_sync_pending.svh : pending header, confirmation window and stamps
// ============================================================================

// Acquisition state machine of the controller, reduced to the transitions
// that the frame synchronizer's events drive. Enabled per test.
bit fsm_emul;
int fsm_phase[NC];  // 0 header awaited, 1 pending, 2 confirming

localparam int PH_AWAIT = 0;
localparam int PH_PENDING = 1;
localparam int PH_CONFIRM = 2;

// every case starts without it
always @(negedge rst_n) fsm_emul = 1'b0;

always @(posedge clk) begin
  int k;
  logic [2:0] st;
  if (rst_n && fsm_emul && rf_restart_valid) begin
    set_acq(int'(rf_restart_car), SIR_ACQ_SEARCH);
  end
  if (rst_n && fsm_emul && fs_evt_valid && (fs_evt_gen == rf_gen[fs_evt_car*SIR_GEN_W+:SIR_GEN_W])) begin
    k  = fs_evt_car;
    st = acq_state[k*SIR_ACQ_W+:SIR_ACQ_W];
    case (st)
      SIR_ACQ_SEARCH: begin
        if (fs_evt[SIR_FSE_HDR_OK]) begin
          set_acq(k, SIR_ACQ_ACQUIRE);
          fsm_phase[k] = PH_PENDING;
        end else if (fs_evt[SIR_FSE_SOF]) begin
          set_acq(k, SIR_ACQ_ACQUIRE);
          fsm_phase[k] = PH_AWAIT;
        end
      end
      SIR_ACQ_ACQUIRE: begin
        if (fs_evt[SIR_FSE_SETTLE_TO]) begin
          set_acq(k, SIR_ACQ_SEARCH);
        end else if (fsm_phase[k] == PH_AWAIT) begin
          if (fs_evt[SIR_FSE_HDR_OK]) fsm_phase[k] = PH_PENDING;
          else if (fs_evt[SIR_FSE_HDR_FAIL]) set_acq(k, SIR_ACQ_SEARCH);
        end else if (fsm_phase[k] == PH_PENDING) begin
          if (fs_evt[SIR_FSE_LOCK_LOST]) set_acq(k, SIR_ACQ_SEARCH);
          else if (fs_evt[SIR_FSE_SOF]) fsm_phase[k] = PH_CONFIRM;
        end else begin
          if (fs_evt[SIR_FSE_HDR_OK]) set_acq(k, SIR_ACQ_FRAMELOCK);
          else if (fs_evt[SIR_FSE_HDR_FAIL] || fs_evt[SIR_FSE_LOCK_LOST]) set_acq(k, SIR_ACQ_SEARCH);
        end
      end
      default: begin
        if (fs_evt[SIR_FSE_SETTLE_TO]) set_acq(k, SIR_ACQ_SEARCH);
        else if (fs_evt[SIR_FSE_LOCK_LOST]) set_acq(k, SIR_ACQ_REACQ);
      end
    endcase
  end
end

// event stamps: the seq of the raising symbol, for a header result the seq of
// the frame's first data symbol
int stamp_bad;
int stamp_seen;
logic [SIR_SEQ_W-1:0] last_sof_seq[NC];

always @(posedge clk) begin
  int k;
  if (rst_n && fs_valid) begin
    k = fs_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
    if (fs_kind == SIR_KIND_SOF && fs_index == 6'd31) last_sof_seq[k] = fs_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W];
  end
  if (rst_n && fs_evt_valid) begin
    k = fs_evt_car;
    stamp_seen++;
    if (fs_evt[SIR_FSE_HDR_OK] || fs_evt[SIR_FSE_HDR_FAIL]) begin
      if (u_dut.fs_evt_seq != hdr0_seq[k] + 12'(SIR_HDR_LEN)) begin
        stamp_bad++;
        $display("car %0d header event seq %0d, first data symbol %0d", k, u_dut.fs_evt_seq,
                 hdr0_seq[k] + 12'(SIR_HDR_LEN));
      end
    end else if (fs_evt[SIR_FSE_SOF]) begin
      // a flywheel hit is raised by the last SOF symbol, a free detection by
      // the first header symbol
      if (u_dut.fs_evt_seq != hdr0_seq[k] - 12'd1 && u_dut.fs_evt_seq != hdr0_seq[k]) begin
        stamp_bad++;
        $display("car %0d SOF event seq %0d, first header symbol %0d", k, u_dut.fs_evt_seq, hdr0_seq[k]);
      end
    end
  end
end

// frame of a lone false detection: an SOF and a decodable header, then noise
task automatic add_lone_header(input int car, input int len);
  fexp_t x;
  x = fx(0, 1);
  x.search = 1;
  x.chk = 0;
  add_frame(car, len, 0, x);
  // keep the SOF, the header and a few data symbols, replace the rest by noise
  repeat ((len + 1) * SIR_BLOCK_LEN - 8) void'(txq[car].pop_back());
endtask

// --------------------------------------------------------------------------
// Pending header: confirmation, retune at confirmation, replacement, expiry
// --------------------------------------------------------------------------
task automatic test_pending();
  fexp_t x;
  fexp_t conf;
  real   f0;

  x = fx(0, 1);
  x.search = 1;
  conf = fx(1, 1);
  conf.search = 1;

  // a header found in search is confirmed by the next SOF, which is found at
  // half the threshold; the retune is made for the confirming frame, whose
  // data is discarded like the first frame's, and the next frame is delivered
  do_reset(64'h7777_0000_1111_0001);
  fsm_emul = 1;
  stamp_bad = 0;
  set_acq(0, SIR_ACQ_SEARCH);
  f0 = 0.06;
  ch_freq[0] = f0;
  ch_phase[0] = 0.4;
  add_noise_syms(0, 100, 1);
  add_frame(0, 0, 0, x);
  add_frame(0, 1, 1, conf);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 10, 0);
  run_until_idle(300000);
  expect_counts(0, 3, 3, 0, 0, 0, "pending");
  check(cnt_ret[0] == 1 && ret_count(0, 0) == 0 && ret_count(0, 1) == 1, $sformatf(
        "pending: one retune, for the confirming frame (%0d, first %0d, confirming %0d)",
        cnt_ret[0], ret_count(0, 0), ret_count(0, 1)));
  check(delta_near(last_ret_delta[0], f0, 16384.0), $sformatf(
        "pending: retune delta %0d for the confirming frame's offset", last_ret_delta[0]));
  check(acq_state[0+:SIR_ACQ_W] == SIR_ACQ_FRAMELOCK, "pending: frame lock after the confirmation");
  check(cnt_first[0] == 1, $sformatf("pending: one delivered first data symbol (%0d)", cnt_first[0]));
  check(stamp_bad == 0, "pending: event stamps");

  // a later detection whose header decodes replaces the pending header: the
  // lone header names the longest frame, the true frames confirm each other
  do_reset(64'h7777_0000_1111_0002);
  fsm_emul = 1;
  stamp_bad = 0;
  set_acq(0, SIR_ACQ_SEARCH);
  f0 = -0.04;
  ch_freq[0] = f0;
  add_noise_syms(0, 100, 1);
  add_lone_header(0, 31);
  add_noise_syms(0, 300, 0);
  x.chk = 0;
  add_frame(0, 0, 0, x);
  x.chk = 1;
  add_frame(0, 0, 0, conf);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 10, 0);
  run_until_idle(300000);
  check(cnt_evt[0][SIR_FSE_HDR_OK] == 4 && cnt_evt[0][SIR_FSE_LOCK_LOST] == 0, $sformatf(
        "replacement: 4 decoded headers (%0d), no lock lost (%0d)", cnt_evt[0][SIR_FSE_HDR_OK],
        cnt_evt[0][SIR_FSE_LOCK_LOST]));
  check(cnt_ret[0] == 1 && ret_count(0, 2) == 1, $sformatf(
        "replacement: one retune, for the confirming frame (%0d)", cnt_ret[0]));
  check(delta_near(last_ret_delta[0], f0, 16384.0), $sformatf(
        "replacement: retune delta %0d measured against the search steering", last_ret_delta[0]));
  check(acq_state[0+:SIR_ACQ_W] == SIR_ACQ_FRAMELOCK, "replacement: frame lock");
  check(stamp_bad == 0, "replacement: event stamps");

  // a pending header whose window passes returns the carrier to search, with
  // no retune
  do_reset(64'h7777_0000_1111_0003);
  fsm_emul = 1;
  set_acq(0, SIR_ACQ_SEARCH);
  ch_freq[0] = 0.02;
  add_noise_syms(0, 100, 1);
  add_lone_header(0, 0);
  add_noise_syms(0, 1200, 0);
  run_until_idle(300000);
  check(cnt_evt[0][SIR_FSE_HDR_OK] == 1 && cnt_evt[0][SIR_FSE_SOF_MISS] == 1 &&
        cnt_evt[0][SIR_FSE_LOCK_LOST] == 1, $sformatf(
        "expiry: decoded %0d, miss %0d, lost %0d", cnt_evt[0][SIR_FSE_HDR_OK],
        cnt_evt[0][SIR_FSE_SOF_MISS], cnt_evt[0][SIR_FSE_LOCK_LOST]));
  check(cnt_ret[0] == 0, "expiry: no retune");
  check(acq_state[0+:SIR_ACQ_W] == SIR_ACQ_SEARCH, "expiry: back in search");
  fsm_emul = 0;
endtask

// --------------------------------------------------------------------------
// Confirmation window: the next SOF one symbol early or late
// --------------------------------------------------------------------------
// shift < 0 drops symbols from the end of the first frame, shift > 0 inserts
// noise symbols after it
task automatic window_case(input int shift, input bit pending, input bit hit,
                           input longint unsigned seed);
  fexp_t a;
  fexp_t b;
  string tag;
  tag = $sformatf("window %s %0d", pending ? "confirm" : "lock", shift);
  do_reset(seed);
  hd_in_bits_chk = 1'b1;
  fsm_emul = pending;
  stamp_bad = 0;
  set_acq(0, pending ? SIR_ACQ_SEARCH : SIR_ACQ_TRACK);
  if (!pending) set_cfg(0, 8'hF0, 0, 4000, 4000, 16384);
  ch_freq[0] = 0.01;
  set_crf(0, 0.01);
  add_noise_syms(0, 100, 1);
  a = fx(0, 1);
  a.search = pending;
  add_frame(0, 0, 0, a);
  if (shift < 0) begin
    repeat (-shift) void'(txq[0].pop_back());
  end else if (shift > 0) begin
    add_noise_syms(0, shift, 0);
  end
  b = fx(1, 1);
  b.chk = 0;
  b.search = pending;
  add_frame(0, 0, 0, b);
  add_noise_syms(0, 10, 0);
  run_until_idle(300000);
  if (hit) begin
    check(cnt_evt[0][SIR_FSE_SOF] == 2 && cnt_evt[0][SIR_FSE_SOF_MISS] == 0 &&
          cnt_evt[0][SIR_FSE_HDR_OK] == 2, $sformatf(
          "%s: SOF %0d, miss %0d, decoded %0d", tag, cnt_evt[0][SIR_FSE_SOF],
          cnt_evt[0][SIR_FSE_SOF_MISS], cnt_evt[0][SIR_FSE_HDR_OK]));
    if (pending) begin
      check(cnt_ret[0] == 1 && ret_count(0, 1) == 1, $sformatf("%s: retune at confirmation", tag));
      check(acq_state[0+:SIR_ACQ_W] == SIR_ACQ_FRAMELOCK, $sformatf("%s: frame lock", tag));
    end
  end else begin
    check(cnt_evt[0][SIR_FSE_SOF_MISS] == 1 && cnt_evt[0][SIR_FSE_LOCK_LOST] == 1, $sformatf(
          "%s: outside the window, miss %0d, lost %0d", tag, cnt_evt[0][SIR_FSE_SOF_MISS],
          cnt_evt[0][SIR_FSE_LOCK_LOST]));
    check(cnt_ret[0] == 0, $sformatf("%s: no retune", tag));
  end
  check(stamp_bad == 0, $sformatf("%s: event stamps", tag));
  fsm_emul = 0;
endtask

task automatic test_window();
  window_case(-1, 1'b1, 1'b1, 64'h7777_1111_0000_0001);
  window_case(0, 1'b1, 1'b1, 64'h7777_1111_0000_0002);
  window_case(1, 1'b1, 1'b1, 64'h7777_1111_0000_0003);
  window_case(2, 1'b1, 1'b0, 64'h7777_1111_0000_0004);
  window_case(-1, 1'b0, 1'b1, 64'h7777_1111_0000_0005);
  window_case(1, 1'b0, 1'b1, 64'h7777_1111_0000_0006);
  window_case(2, 1'b0, 1'b0, 64'h7777_1111_0000_0007);
endtask

// --------------------------------------------------------------------------
// Replacement on the last header symbol of a detection in acquire
// --------------------------------------------------------------------------
// A free detection in acquire (a lone SOF) puts its last header symbol on the
// pending header's expected SOF, where the confirming SOF is found. That
// detection comes with the replaced one's header end, which the confirming
// header's job must not take as its own.
task automatic test_hend_replace();
  fexp_t a;
  fexp_t conf;
  sym_t  s;
  real   f0;
  do_reset(64'h7777_2222_0000_0001);
  fsm_emul = 1;
  stamp_bad = 0;
  set_acq(0, SIR_ACQ_SEARCH);
  f0 = 0.03;
  ch_freq[0] = f0;
  ch_phase[0] = 0.2;
  add_noise_syms(0, 100, 1);
  a = fx(0, 1);
  a.search = 1;
  add_frame(0, 0, 0, a);

  // lone SOF and 4 symbols in place of the last 36 data symbols, the SOF
  // positions kept for the barrier check
  repeat (SIR_SOF_LEN + 4) void'(txq[0].pop_back());
  for (int n = 0; n < SIR_SOF_LEN; n++) begin
    s = bpsk(SIR_SOF_WORD[31-n], n);
    s.part_pos = n;
    s.frame = frame_count[0];
    txq[0].push_back(s);
  end
  add_noise_syms(0, 4, 0);

  conf = fx(1, 1);
  conf.search = 1;
  conf.chk = 0;
  add_frame(0, 0, 0, conf);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 10, 0);
  run_until_idle(300000);
  expect_counts(0, 3, 3, 0, 0, 0, "hend replace");
  check(cnt_ret[0] == 1 && ret_count(0, 1) == 1, $sformatf(
        "hend replace: one retune, for the confirming frame (%0d)", cnt_ret[0]));
  check(delta_near(last_ret_delta[0], f0, 16384.0), $sformatf(
        "hend replace: retune delta %0d for the confirming frame's offset", last_ret_delta[0]));
  check(acq_state[0+:SIR_ACQ_W] == SIR_ACQ_FRAMELOCK, "hend replace: frame lock");
  check(cnt_first[0] == 1, $sformatf("hend replace: one delivered first data symbol (%0d)",
        cnt_first[0]));
  check(stamp_bad == 0, "hend replace: event stamps");
  fsm_emul = 0;
endtask

// --------------------------------------------------------------------------
// Replacing header whose first data symbol is the window's late edge
// --------------------------------------------------------------------------
// The replacing frame starts 36 symbols before the pending header's expected
// SOF, so its first data symbol is E + 1. Its decoded header sets the new
// expectation there, and the pending window must not be counted as missed.
task automatic test_late_replace();
  fexp_t a;
  fexp_t r;
  fexp_t conf;
  real   f0;
  do_reset(64'h7777_2222_0000_0002);
  fsm_emul = 1;
  stamp_bad = 0;
  set_acq(0, SIR_ACQ_SEARCH);
  f0 = -0.02;
  ch_freq[0] = f0;
  ch_phase[0] = 0.7;
  add_noise_syms(0, 100, 1);
  a = fx(0, 1);
  a.search = 1;
  add_frame(0, 0, 0, a);
  repeat (SIR_SOF_LEN + 4) void'(txq[0].pop_back());
  r = fx(0, 1);
  r.search = 1;
  r.chk = 0;
  add_frame(0, 0, 0, r);
  conf = fx(1, 1);
  conf.search = 1;
  add_frame(0, 0, 0, conf);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 10, 0);
  run_until_idle(300000);
  expect_counts(0, 3, 4, 0, 0, 0, "late replace");
  check(cnt_ret[0] == 1 && ret_count(0, 2) == 1, $sformatf(
        "late replace: one retune, for the confirming frame (%0d)", cnt_ret[0]));
  check(acq_state[0+:SIR_ACQ_W] == SIR_ACQ_FRAMELOCK, "late replace: frame lock");
  check(cnt_first[0] == 1, $sformatf("late replace: one delivered first data symbol (%0d)",
        cnt_first[0]));
  check(stamp_bad == 0, "late replace: event stamps");
  fsm_emul = 0;
endtask

// --------------------------------------------------------------------------
// Replacing detection inside the header of a free detection
// --------------------------------------------------------------------------
// The stream's SOF starts at the lone header's symbol 1, so its detection
// comes three symbols before the lone header ends, while that header is in
// flight. The stream's own header must decode and its next SOF confirm it.
task automatic test_hdr_window_replace();
  fexp_t a;
  fexp_t r;
  fexp_t conf;
  real   f0;
  do_reset(64'h7777_2222_0000_0003);
  fsm_emul = 1;
  stamp_bad = 0;
  set_acq(0, SIR_ACQ_SEARCH);
  f0 = 0.03;
  ch_freq[0] = f0;
  ch_phase[0] = 0.4;
  add_noise_syms(0, 100, 1);
  a = fx(0, 1);
  a.search = 1;
  add_frame(0, 0, 0, a);

  // lone SOF and the first header symbol
  repeat (SIR_HDR_LEN - 1 + SIR_BLOCK_LEN) void'(txq[0].pop_back());
  r = fx(0, 1);
  r.search = 1;
  r.chk = 0;
  add_frame(0, 0, 0, r);
  conf = fx(1, 1);
  conf.search = 1;
  add_frame(0, 0, 0, conf);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 10, 0);
  run_until_idle(300000);
  expect_counts(0, 3, 3, 0, 0, 0, "header window replace");
  check(cnt_ret[0] == 1 && ret_count(0, 2) == 1, $sformatf(
        "header window replace: one retune, for the confirming frame (%0d)", cnt_ret[0]));
  check(delta_near(last_ret_delta[0], f0, 16384.0), $sformatf(
        "header window replace: retune delta %0d for the confirming frame's offset",
        last_ret_delta[0]));
  check(acq_state[0+:SIR_ACQ_W] == SIR_ACQ_FRAMELOCK, "header window replace: frame lock");
  check(cnt_first[0] == 1, $sformatf(
        "header window replace: one delivered first data symbol (%0d)", cnt_first[0]));
  check(stamp_bad == 0, "header window replace: event stamps");
  fsm_emul = 0;
endtask

// --------------------------------------------------------------------------
// Decoy peak ahead of a true SOF, replaced by the larger normalized metric
// --------------------------------------------------------------------------
// The decoy is the first symbols of the SOF word, ending where the true SOF
// starts, so its correlation peaks "lead" symbols ahead of the true peak on
// a partial match. With a step the true stream is 6 dB below the decoy, so
// its raw metric is the smaller one and only the normalized metric is larger.
task automatic run_decoy(input int lead, input bit step, input longint unsigned seed);
  fexp_t x;
  fexp_t conf;
  sym_t s;
  int first;
  string tag;
  tag = $sformatf("decoy lead %0d%s", lead, step ? " after a 6 dB step" : "");
  do_reset(seed);
  fsm_emul = 1;
  set_acq(0, SIR_ACQ_SEARCH);
  set_cfg(0, 8'hC0, 3, 4000, 4000, 16384);
  ch_freq[0] = 0.02;
  ch_phase[0] = 0.3;
  add_noise_syms(0, 200, 1);
  for (int n = 0; n < lead; n++) begin
    s = bpsk(SIR_SOF_WORD[31-n], n);
    s.kind = SIR_KIND_NONE;
    s.frame = -1;
    txq[0].push_back(s);
  end
  first = txq[0].size();
  // the discarded frames are not checked, because a chance peak on their
  // data may start a detection in acquire
  x = fx(0, 1);
  x.search = 1;
  x.chk = 0;
  add_frame(0, 0, 0, x);
  conf = fx(1, 1);
  conf.search = 1;
  conf.chk = 0;
  add_frame(0, 0, 0, conf);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 10, 0);
  // the decoy is detected on the symbol after its peak
  s = txq[0][first+SIR_SOF_LEN-1-lead];
  s.hdr0_mark = 1;
  txq[0][first+SIR_SOF_LEN-1-lead] = s;
  if (step) begin
    for (int i = first; i < txq[0].size(); i++) begin
      s = txq[0][i];
      s.re = 0.5 * s.re;
      s.im = 0.5 * s.im;
      txq[0][i] = s;
    end
  end
  run_until_idle(300000);
  // the decoy raises SOF in search, its header ends without a result
  expect_counts(0, 3, 3, 0, 0, 0, tag);
  check(cnt_ret[0] == 1, $sformatf("%s: one retune (%0d)", tag, cnt_ret[0]));
  check(acq_state[0+:SIR_ACQ_W] == SIR_ACQ_FRAMELOCK, {tag, ": frame lock"});
  check(cnt_first[0] == 1, $sformatf("%s: one delivered first data symbol (%0d)", tag, cnt_first[0]));
  fsm_emul = 0;
endtask

task automatic test_decoy();
  int leads[3] = '{24, 26, 28};
  foreach (leads[i]) run_decoy(leads[i], 0, 64'h7777_3333_0000_0101 + longint'(i));
  foreach (leads[i]) run_decoy(leads[i], 1, 64'h7777_3333_0000_0111 + longint'(i));
endtask

// --------------------------------------------------------------------------
// False decoded headers while a true header is pending
// --------------------------------------------------------------------------
// Three false SOFs with decodable headers naming the longest frame are placed
// in the data of a true frame found in search. Two flipped SOF symbols keep
// their normalized metric near 17 against 31 of the true SOF. The latest of
// them no longer pushes out the true header, whose SOF one frame later
// confirms it with one retune, so the frame after it is delivered.
// correlation of the last 32 header symbols with the SOF word
function automatic int sof_tail(input logic [SIR_HDR_LEN-1:0] code);
  int acc;
  bit h1;
  bit h0;
  acc = 0;
  for (int m = 1; m < SIR_SOF_LEN; m++) begin
    h1 = code[35-(m+4)];
    h0 = code[35-(m+3)];
    acc += ((h1 ^ h0 ^ SIR_SOF_WORD[31-m] ^ SIR_SOF_WORD[32-m]) ? -1 : 1);
  end
  return (acc < 0) ? -acc : acc;
endfunction

task automatic test_false_headers();
  fexp_t x;
  fexp_t conf;
  sym_t  s;
  logic [SIR_HDR_LEN-1:0] code;
  int    first;
  int    at;
  int    offsets[3] = '{300, 1100, 1900};
  real   f0;
  do_reset(64'h7777_4444_0000_0001);
  fsm_emul = 1;
  stamp_bad = 0;
  set_acq(0, SIR_ACQ_SEARCH);
  set_cfg(0, 8'hC0, 3, 4000, 4000, 16384);
  f0 = 0.025;
  ch_freq[0] = f0;
  ch_phase[0] = 0.6;
  add_noise_syms(0, 200, 1);
  first = txq[0].size();
  x = fx(0, 1);
  x.search = 1;
  x.chk = 0;
  add_frame(0, 2, 0, x);

  // false SOFs and headers over the data of the true frame
  foreach (offsets[i]) begin
    // a header that ends like an SOF would add a detection on its first data
    // symbol, so such a draw is taken again
    do code = make_code(31, 0); while (sof_tail(code) > 9);
    at = first + SIR_SOF_LEN + SIR_HDR_LEN + offsets[i];
    for (int n = 0; n < SIR_SOF_LEN + SIR_HDR_LEN; n++) begin
      if (n < SIR_SOF_LEN) s = bpsk(SIR_SOF_WORD[31-n] ^ ((n == 8) || (n == 20)), n);
      else s = bpsk(code[35-(n-SIR_SOF_LEN)], n - SIR_SOF_LEN);
      s.kind = SIR_KIND_NONE;
      s.part_pos = n;
      s.frame = 100 + i;
      s.code = code;
      txq[0][at+n] = s;
    end
  end

  conf = fx(1, 1);
  conf.search = 1;
  conf.chk = 0;
  add_frame(0, 0, 0, conf);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 10, 0);
  run_until_idle(300000);
  expect_counts(0, 3, 6, 0, 0, 0, "false headers");
  check(cnt_ret[0] == 1 && ret_count(0, 1) == 1, $sformatf(
        "false headers: one retune, for the confirming frame (%0d, frame 1 %0d, frame 2 %0d)",
        cnt_ret[0], ret_count(0, 1), ret_count(0, 2)));
  check(delta_near(last_ret_delta[0], f0, 16384.0), $sformatf(
        "false headers: retune delta %0d for the confirming frame's offset", last_ret_delta[0]));
  check(acq_state[0+:SIR_ACQ_W] == SIR_ACQ_FRAMELOCK, "false headers: frame lock");
  check(cnt_first[0] == 1, $sformatf("false headers: one delivered first data symbol (%0d)",
        cnt_first[0]));
  check(stamp_bad == 0, "false headers: event stamps");
  fsm_emul = 0;
endtask

// --------------------------------------------------------------------------
// Weak peak on the last symbols of a true header
// --------------------------------------------------------------------------
// The true frame's header is drawn so that header symbols 0 to 31 correlate
// with the SOF word to 19 or 21 of 31, which passes THRESH = 10 but lies more
// than an octave below the true SOF. The peak is detected on header symbol
// 32, where its SOF window no longer overlaps the true one. It must not
// replace the true detection, whose header decodes, and the next SOF
// confirms it. The later windows of the header stay low, so this is the only
// peak in it.
// correlation of header symbols a to a + 31 with the SOF word
function automatic int hdr_corr(input logic [SIR_HDR_LEN-1:0] code, input int a);
  int acc;
  bit h1;
  bit h0;
  acc = 0;
  for (int m = 1; m < SIR_SOF_LEN; m++) begin
    h1 = code[35-(a+m)];
    h0 = code[35-(a+m-1)];
    acc += ((h1 ^ h0 ^ SIR_SOF_WORD[31-m] ^ SIR_SOF_WORD[32-m]) ? -1 : 1);
  end
  return (acc < 0) ? -acc : acc;
endfunction

task automatic test_header_tail();
  fexp_t x;
  fexp_t conf;
  sym_t  s;
  logic [SIR_HDR_LEN-1:0] code;
  int    first;
  int    peak;
  real   f0;
  do_reset(64'h7777_5555_0000_0001);
  fsm_emul = 1;
  stamp_bad = 0;
  set_acq(0, SIR_ACQ_SEARCH);
  set_cfg(0, 8'hA0, 3, 4000, 4000, 16384);
  f0 = -0.015;
  ch_freq[0] = f0;
  ch_phase[0] = 0.9;
  add_noise_syms(0, 200, 1);
  first = txq[0].size();
  x = fx(0, 1);
  x.search = 1;
  x.chk = 0;
  add_frame(0, 0, 0, x);

  // the peak is the window of header symbols 0 to 31 and falls on symbol 32
  do begin
    code = make_code(0, 0);
    peak = hdr_corr(code, 0);
  end while ((peak < 19) || (peak > 21) || (hdr_corr(code, 1) > 9) || (hdr_corr(code, 2) > 9) ||
             (hdr_corr(code, 3) > 9) || (hdr_corr(code, 4) > 9));
  for (int n = 0; n < SIR_HDR_LEN; n++) begin
    s = txq[0][first+SIR_SOF_LEN+n];
    s.re = bpsk(code[35-n], n).re;
    s.im = bpsk(code[35-n], n).im;
    s.code = code;
    txq[0][first+SIR_SOF_LEN+n] = s;
  end

  conf = fx(1, 1);
  conf.search = 1;
  add_frame(0, 0, 0, conf);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 10, 0);
  run_until_idle(300000);
  expect_counts(0, 3, 3, 0, 0, 0, "header tail");
  check(cnt_ret[0] == 1 && ret_count(0, 1) == 1, $sformatf(
        "header tail: one retune, for the confirming frame (%0d)", cnt_ret[0]));
  check(delta_near(last_ret_delta[0], f0, 16384.0), $sformatf(
        "header tail: retune delta %0d for the confirming frame's offset", last_ret_delta[0]));
  check(acq_state[0+:SIR_ACQ_W] == SIR_ACQ_FRAMELOCK, "header tail: frame lock");
  check(cnt_first[0] == 1, $sformatf("header tail: one delivered first data symbol (%0d)",
        cnt_first[0]));
  check(stamp_bad == 0, "header tail: event stamps");
  fsm_emul = 0;
endtask

// --------------------------------------------------------------------------
// Noise hit in a false window ahead of the held true window
// --------------------------------------------------------------------------
// A false SOF with a decodable header naming the shortest frame is placed in
// the data of a true frame found in search, so the true header is held and
// the false one is the latest. Four flipped symbols of a second SOF word end
// on the false expectation's E, a metric near 7 that passes half of
// THRESH = 12 but lies two octaves below the held detection. The hit must
// not be taken, the false window passes without an event, and the next SOF
// confirms the true header.
task automatic test_false_window();
  fexp_t x;
  fexp_t conf;
  sym_t  s;
  logic [SIR_HDR_LEN-1:0] code;
  int    first;
  int    at;
  int    hit;
  real   f0;
  do_reset(64'h7777_5555_0000_0002);
  fsm_emul = 1;
  stamp_bad = 0;
  set_acq(0, SIR_ACQ_SEARCH);
  set_cfg(0, 8'hC0, 3, 4000, 4000, 16384);
  f0 = 0.02;
  ch_freq[0] = f0;
  ch_phase[0] = 0.2;
  add_noise_syms(0, 200, 1);
  first = txq[0].size();
  x = fx(0, 1);
  x.search = 1;
  x.chk = 0;
  add_frame(0, 2, 0, x);

  // false SOF and header, then the weak SOF on its window
  do code = make_code(0, 0); while (sof_tail(code) > 9);
  at = first + SIR_SOF_LEN + SIR_HDR_LEN + 300;
  for (int n = 0; n < SIR_SOF_LEN + SIR_HDR_LEN; n++) begin
    if (n < SIR_SOF_LEN) s = bpsk(SIR_SOF_WORD[31-n] ^ ((n == 8) || (n == 20)), n);
    else s = bpsk(code[35-(n-SIR_SOF_LEN)], n - SIR_SOF_LEN);
    s.kind = SIR_KIND_NONE;
    s.part_pos = n;
    s.frame = 100;
    s.code = code;
    txq[0][at+n] = s;
  end
  hit = at + SIR_SOF_LEN + SIR_HDR_LEN + SIR_BLOCK_LEN;
  for (int n = 0; n < SIR_SOF_LEN; n++) begin
    s = bpsk(SIR_SOF_WORD[31-n] ^ ((n == 6) || (n == 13) || (n == 19) || (n == 26)), n);
    s.kind = SIR_KIND_NONE;
    s.frame = -1;
    txq[0][hit+n] = s;
  end

  conf = fx(1, 1);
  conf.search = 1;
  conf.chk = 0;
  add_frame(0, 0, 0, conf);
  add_frame(0, 0, 0, fx(1, 1));
  add_noise_syms(0, 10, 0);
  run_until_idle(300000);
  expect_counts(0, 3, 4, 0, 0, 0, "false window");
  check(cnt_ret[0] == 1 && ret_count(0, 1) == 1, $sformatf(
        "false window: one retune, for the confirming frame (%0d)", cnt_ret[0]));
  check(delta_near(last_ret_delta[0], f0, 16384.0), $sformatf(
        "false window: retune delta %0d for the confirming frame's offset", last_ret_delta[0]));
  check(acq_state[0+:SIR_ACQ_W] == SIR_ACQ_FRAMELOCK, "false window: frame lock");
  check(cnt_first[0] == 1, $sformatf("false window: one delivered first data symbol (%0d)",
        cnt_first[0]));
  check(stamp_bad == 0, "false window: event stamps");
  fsm_emul = 0;
endtask

task automatic run_pending_tests();
  string name;
  if (!$value$plusargs("test=%s", name)) name = "all";
  if (name == "all" || name == "pending") test_pending();
  if (name == "all" || name == "window") test_window();
  if (name == "all" || name == "hdr_end") test_hend_replace();
  if (name == "all" || name == "late_edge") test_late_replace();
  if (name == "all" || name == "hdr_window") test_hdr_window_replace();
  if (name == "all" || name == "decoy") test_decoy();
  if (name == "all" || name == "false_headers") test_false_headers();
  if (name == "all" || name == "header_tail") test_header_tail();
  if (name == "all" || name == "false_window") test_false_window();
endtask
