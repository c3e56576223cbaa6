// ============================================================================
// tb_frame_sync_deadline.svh : header waits of aligned frames on every carrier
// ============================================================================

// A wait starts in the clock in which the driver would issue the first data
// symbol but the barrier holds it, and ends with the release.
longint dl_wait_t0[NC];
longint dl_wait_max[NC];

always @(posedge clk) begin
  if (rst_n) begin
    for (int k = 0; k < NC; k++) begin
      if ((dl_wait_t0[k] < 0) && bar_on[k] && blocked(k) && (txq[k].size() > 0) &&
          (last_issue[k] >= issue_gap[k])) begin
        dl_wait_t0[k] = cycle;
      end
      if (fs_rel_valid && (fs_rel_car == k) && (dl_wait_t0[k] >= 0)) begin
        if (cycle - dl_wait_t0[k] > dl_wait_max[k]) dl_wait_max[k] = cycle - dl_wait_t0[k];
        dl_wait_t0[k] = -1;
      end
    end
  end
end

// A plan listed in the known-issue list as "unit-frame_sync deadline <plan>",
// a tab, the outcome and the reason reports a wait past the bound without
// failing the run when the wait's message contains the outcome.
localparam string KNOWN_LIST = "../../tests/known_issues.txt";

int n_known;

function automatic bit dl_has_text(input string text, input string part);
  if (part.len() == 0) return 0;
  for (int k = 0; k + part.len() <= text.len(); k++) begin
    if (text.substr(k, k + part.len() - 1) == part) return 1;
  end
  return 0;
endfunction

task automatic known_issue(input string key, output bit hit, output string outcome);
  int    fd;
  int    second;
  string line;
  fd      = $fopen(KNOWN_LIST, "r");
  hit     = 0;
  outcome = "";
  check(fd != 0, $sformatf("known-issue list %s cannot be read", KNOWN_LIST));
  while ($fgets(line, fd) > 0) begin
    if ((line.len() > key.len()) && (line.substr(0, key.len() - 1) == key) &&
        (line[key.len()] == 8'h09)) begin
      second = -1;
      for (int k = key.len() + 1; k < line.len(); k++) begin
        if ((line[k] == 8'h09) && (second < 0)) second = k;
      end
      check((second > key.len() + 1) && (second + 2 < line.len()), $sformatf(
            "known-issue line without outcome and reason: %s", line));
      hit     = 1;
      outcome = line.substr(key.len() + 1, second - 1);
    end
  end
  $fclose(fd);
endtask

// The plan ends once every carrier has been released after each of its
// frames. Only the symbols still in flight are then delivered, and the data
// behind them, which would only pass through, is dropped.
task automatic deadline_run(input int frames[NC], input longint limit);
  longint t0;
  bit     done;
  bit     idle;
  t0 = cycle;
  do begin
    @(posedge clk);
    done = 1;
    idle = 1;
    for (int k = 0; k < NC; k++) begin
      if ((cnt_rel[k] < frames[k]) || bar_on[k]) done = 0;
      if ((txq[k].size() > 0) || (outq[k].size() > 0)) idle = 0;
    end
    if (cycle - t0 > limit) check(0, "deadline plan not released");
  end while (!done && !idle);
  for (int k = 0; k < NC; k++) txq[k].delete();
  run_until_idle(limit);
endtask

// noise, the frames and 10 symbols after them
localparam int DL_LEAD = 160;

task automatic deadline_queue(input int k, input int lead, input int frames);
  fexp_t x;
  add_noise_syms(k, lead, 0);
  x = fx(0, 1);
  x.chk = 0;
  add_frame(k, 0, 0, x);
  if (frames == 2) begin
    x = fx(1, 1);
    x.chk = 0;
    add_frame(k, 0, 0, x);
  end
  add_noise_syms(k, 10, 0);
endtask

// The job engine takes a carrier's symbol period from its settings, 2R sps
// = R (512 + SPSFRAC) / 128 clocks, so the plan sets them to match the gap:
// the largest R that keeps two or more samples per symbol.
function automatic void set_period(input int k, input int gap);
  int ratio;
  int frac;
  ratio = gap / 4;
  if (ratio < 2) ratio = 2;
  frac = (gap * 128 + ratio / 2) / ratio - 512;
  if (frac < 0) frac = 0;
  if (frac > 255) frac = 255;
  rf_cfg[k*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W] = SIR_CFG_RATIO_W'(ratio);
  rf_cfg[k*SIR_CFG_W+SIR_CFG_SPSFRAC_LSB+:8] = 8'(frac);
endfunction

// A carrier whose symbols start later is queued at its start clock, because
// issue collisions would let a long lead-in of noise drift against the others.
bit     dl_pending[NC];
longint dl_start  [NC];
int     dl_frames [NC];

always @(posedge clk) begin
  for (int k = 0; k < NC; k++) begin
    if (dl_pending[k] && (cycle >= dl_start[k])) begin
      dl_pending[k] = 0;
      deadline_queue(k, DL_LEAD, dl_frames[k]);
    end
  end
end

// Every carrier of the plan starts its first frame in the same clock, give or
// take one symbol period, or with end_aligned completes its first header in
// the same clock. Carriers at periods up to 60 clocks send two frames and the
// others one. gaps[k] is the symbol period in clocks, 0 for an unused carrier.
task automatic deadline_plan(input string name, input int gaps[NC], input logic [2:0] st,
                             input bit end_aligned = 0);
  int  span;
  int  lead;
  int  frames[NC];
  real   worst;
  bit    known;
  string outcome;
  string wait_text;
  do_reset(64'h6464_0000_0000_0001 + gaps[0] + 7 * gaps[NC-1] + st);
  span = 0;
  lead = 0;
  for (int k = 0; k < NC; k++) begin
    if (gaps[k] * DL_LEAD > lead) lead = gaps[k] * DL_LEAD;
    if (gaps[k] * (DL_LEAD + SIR_SOF_LEN + SIR_HDR_LEN) > span) begin
      span = gaps[k] * (DL_LEAD + SIR_SOF_LEN + SIR_HDR_LEN);
    end
  end
  for (int k = 0; k < NC; k++) begin
    dl_wait_t0[k]  = -1;
    dl_wait_max[k] = 0;
    frames[k]      = 0;
    if (gaps[k] == 0) continue;
    issue_gap[k] = gaps[k];
    set_acq(k, st);
    set_cfg(k, 8'hF0, 3, 20000, 4000, 16384);
    set_period(k, gaps[k]);
    ch_freq[k]  = real'(k - 8) * 0.005;
    ch_phase[k] = urand();
    ch_sigma[k] = 0.1;
    set_crf(k, ch_freq[k]);
    frames[k] = (gaps[k] <= 60) ? 2 : 1;
    if (end_aligned) begin
      dl_start[k]   = cycle + span - gaps[k] * (DL_LEAD + SIR_SOF_LEN + SIR_HDR_LEN);
      dl_frames[k]  = frames[k];
      dl_pending[k] = 1;
    end else begin
      deadline_queue(k, lead / gaps[k], frames[k]);
    end
  end
  if (end_aligned) @(posedge clk);
  deadline_run(frames, 400000);
  worst = 0.0;
  known_issue({"unit-frame_sync deadline ", name}, known, outcome);
  for (int k = 0; k < NC; k++) begin
    real pairs;
    if (gaps[k] == 0) continue;
    pairs = real'(dl_wait_max[k]) / real'(gaps[k]);
    if (pairs > worst) worst = pairs;
    check(cnt_rel[k] == cnt_bar[k] && cnt_bar[k] == frames[k], $sformatf(
          "deadline %s car %0d barrier %0d release %0d", name, k, cnt_bar[k], cnt_rel[k]));
    wait_text = $sformatf("deadline %s car %0d header wait %0d clocks, %0.1f symbol periods", name, k,
                          dl_wait_max[k], pairs);
    if (known && (pairs >= real'(SIR_SQ_HOLD_MAX)) && dl_has_text(wait_text, outcome)) begin
      n_known++;
      $display("KNOWN %s", wait_text);
    end else begin
      check(pairs < real'(SIR_SQ_HOLD_MAX), wait_text);
    end
    $display("deadline %s car %2d period %3d clocks: longest header wait %5d clocks, %4.1f periods",
             name, k, gaps[k], dl_wait_max[k], pairs);
  end
  $display("deadline %s: longest header wait %0.1f of %0d symbol periods%s", name, worst,
           SIR_SQ_HOLD_MAX, known ? ", listed as a known issue" : "");
endtask

// The worst accepted plan with every carrier but carrier 2 searching noise
// at the lowest threshold, so that each detects on nearly every local peak.
// Carrier 2 shares lane 0 with carrier 0 and must still see every header
// within the bound.
task automatic deadline_noise_plan(input string name);
  fexp_t x;
  int gaps[NC];
  int frames[NC];
  real pairs;
  do_reset(64'h6464_0000_0000_0101);
  // the noise carriers' headers are sliced from noise
  hd_in_bits_chk = 0;
  for (int k = 0; k < NC; k++) begin
    gaps[k] = (k == 0 || k == 2) ? 8 : 212;
    frames[k] = (k == 2) ? 2 : 0;
    dl_wait_t0[k]  = -1;
    dl_wait_max[k] = 0;
    issue_gap[k] = gaps[k];
    set_period(k, gaps[k]);
    ch_freq[k]  = real'(k - 8) * 0.005;
    ch_phase[k] = urand();
    ch_sigma[k] = 0.1;
    set_crf(k, ch_freq[k]);
    if (k == 2) begin
      set_acq(k, SIR_ACQ_REACQ);
      set_cfg(k, 8'hF0, 3, 20000, 4000, 16384);
      add_noise_syms(k, 4000, 0);
      x = fx(0, 1);
      x.chk = 0;
      add_frame(k, 0, 0, x);
      x = fx(1, 1);
      x.chk = 0;
      add_frame(k, 0, 0, x);
      add_noise_syms(k, 10, 0);
    end else begin
      set_acq(k, SIR_ACQ_SEARCH);
      set_cfg(k, 8'h01, 3, 20000, 4000, 16384);
      bar_seq_chk[k] = 0;
      add_noise_syms(k, (4000 + 2 * 1100) * 8 / gaps[k], 0);
    end
  end
  deadline_run(frames, 400000);
  pairs = real'(dl_wait_max[2]) / real'(gaps[2]);
  check(cnt_rel[2] >= 2 && cnt_evt[2][SIR_FSE_HDR_OK] == 2, $sformatf(
        "deadline %s car 2 releases %0d, HDR_OK %0d", name, cnt_rel[2], cnt_evt[2][SIR_FSE_HDR_OK]));
  check(cnt_bar[0] > 20, $sformatf("deadline %s car 0 detections %0d", name, cnt_bar[0]));
  check(pairs < real'(SIR_SQ_HOLD_MAX), $sformatf(
        "deadline %s car 2 header wait %0d clocks, %0.1f symbol periods", name, dl_wait_max[2], pairs));
  $display("deadline %s: car 0 %0d detections, car 2 longest header wait %0d clocks, %0.1f periods",
           name, cnt_bar[0], dl_wait_max[2], pairs);
endtask

// The acquire plans run in reacquire, which gives the same jobs (estimate and
// refined header) without the free detections that acquire accepts.
task automatic test_deadline();
  int gaps[NC];
  // two carriers at 53 Msym/s, fourteen at 1.6 Msym/s
  for (int k = 0; k < NC; k++) gaps[k] = (k < 2) ? 8 : 270;
  deadline_plan("2x53+14x1.6 acquire", gaps, SIR_ACQ_REACQ);
  // the same plan with both fast carriers on lane 0
  for (int k = 0; k < NC; k++) gaps[k] = (k == 0 || k == 2) ? 8 : 270;
  deadline_plan("2x53 lane 0+14x1.6 acquire", gaps, SIR_ACQ_REACQ);
  // sixteen carriers at 8 Msym/s
  for (int k = 0; k < NC; k++) gaps[k] = 53;
  deadline_plan("16x8 acquire", gaps, SIR_ACQ_REACQ);
  deadline_plan("16x8 track", gaps, SIR_ACQ_TRACK);
  // four carriers at 32 Msym/s
  for (int k = 0; k < NC; k++) gaps[k] = (k < 4) ? 13 : 0;
  deadline_plan("4x32 acquire", gaps, SIR_ACQ_REACQ);
  // one carrier at 53 Msym/s, fifteen at 5 Msym/s
  for (int k = 0; k < NC; k++) gaps[k] = (k < 1) ? 8 : 85;
  deadline_plan("1x53+15x5 acquire", gaps, SIR_ACQ_REACQ);
    // The worst plan that the plan check accepts: two carriers at 50 Msym/s on
  // lane 0 and fourteen at 2 Msym/s (128 Msym/s), every first header ending
  // in the same clock, all in acquire. The fast pair runs at the issue limit
  // of 8 clocks per symbol, above 50 Msym/s, so the bound is tighter than at
  // the plan's own rate.
  for (int k = 0; k < NC; k++) gaps[k] = (k == 0 || k == 2) ? 8 : 212;
  deadline_plan("worst 2x50 lane 0+14x2 acquire", gaps, SIR_ACQ_REACQ, 1);
  deadline_noise_plan("worst 2x50 lane 0+14x2, 15 searching noise at THRESH 1/16");
endtask
