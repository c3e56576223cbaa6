// ============================================================================
// tb_frame_sync_bar.svh : barrier replaced by a later detection
// ============================================================================

// second header of the case, tracked from its barrier to its first data symbol
logic [SIR_SEQ_W-1:0] repl_first_seq;
bit repl_on;
longint repl_det;
longint repl_hd_in;
longint repl_result;
int repl_queued;
int repl_early;

always @(posedge clk) begin
  if (rst_n && repl_on) begin
    if (fs_bar_valid && (fs_bar_car == 4'd0) &&
        (fs_bar_seq == repl_first_seq + 12'(SIR_EQ_LOOKAHEAD))) begin
      repl_det    = cycle;
      repl_hd_in  = -1;
      repl_result = -1;
      if (u_dut.u_hdr.nv_wait_r[0] || u_dut.u_hdr.rel_pend_r[0]) begin
        repl_queued++;
        if ($test$plusargs("verbose"))
          $display("%0d: second detection with the first release queued (noise %0d, release %0d)",
                   cycle, u_dut.u_hdr.nv_wait_r[0], u_dut.u_hdr.rel_pend_r[0]);
      end
    end
    if (hd_in_valid && (hd_in_car == 4'd0) && (repl_det >= 0)) repl_hd_in = cycle;
    if (hd_out_valid && (hd_out_car == 4'd0) && (repl_hd_in >= 0)) repl_result = cycle;
    if (eq_valid && (eq_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] == 4'd0) &&
        (eq_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W] == repl_first_seq) && (repl_result < 0)) begin
      repl_early++;
      $display("car 0 first data symbol %0d issued at clock %0d before the second header's result",
               repl_first_seq, cycle);
    end
  end
end

// --------------------------------------------------------------------------
// Barrier replaced while the first header's release is queued
// --------------------------------------------------------------------------
// Two lone headers follow each other in acquire. The issue passes the first
// barrier once, as when its wait budget runs out. The first header is then
// lost at its first data symbol and fails there, before it reaches the
// decoder, so its release leaves long before the second SOF and the result
// delays of 90 to 166 clocks no longer take effect. Free detections on the
// data after the lost header are legal in acquire, so only the second
// header's barrier is checked against the sent frames. The issue must stay
// held at the second barrier until the second header's result.
task automatic bar_replace_case(input int delay, input bit fail_first, input longint unsigned seed);
  string tag;
  tag = $sformatf("replace %s delay %0d", fail_first ? "failed" : "decoded", delay);
  if ($test$plusargs("verbose")) $display("%0d: %s", cycle, tag);
  do_reset(seed);
  hd_in_bits_chk = 1'b0;
  bar_seq_chk[0] = 0;
  set_acq(0, SIR_ACQ_ACQUIRE);
  ch_freq[0] = 0.01;
  bar_expire[0] = 40;
  late_frame[0] = 0;
  late_delay = delay;
  if (fail_first) fail_frame[0].push_back(0);
  repl_on = 1;
  repl_det = -1;
  repl_hd_in = -1;
  repl_result = -1;
  repl_first_seq = 12'(100 + 2 * (SIR_SOF_LEN + SIR_HDR_LEN) + 8);
  add_noise_syms(0, 100, 0);
  add_lone_header(0, 0);
  add_lone_header(0, 0);
  run_until_idle(100000);
  repl_on = 0;
  check(cnt_evt[0][SIR_FSE_HDR_FAIL] >= 1, $sformatf("%s: first header failed", tag));
  check(repl_det >= 0, $sformatf("%s: second barrier set", tag));
  check(repl_early == 0, $sformatf("%s: issue held until the second header's result", tag));
endtask

task automatic test_bar_replace();
  string queued_text;
  string outcome;
  bit    known;
  repl_queued = 0;
  repl_early  = 0;
  for (int d = 90; d <= 166; d += 2) begin
    bar_replace_case(d, 1'b0, 64'h4242_0000_0000_0000 + longint'(d));
    bar_replace_case(d, 1'b1, 64'h4242_1000_0000_0000 + longint'(d));
  end
  queued_text = $sformatf("replace: %0d detections found a release queued", repl_queued);
  known_issue("unit-frame_sync bar replace", known, outcome);
  if (known && (repl_queued == 0) && dl_has_text(queued_text, outcome)) begin
    n_known++;
    $display("KNOWN %s", queued_text);
  end else begin
    check(repl_queued > 0, queued_text);
  end
  $display("%s", queued_text);
endtask

task automatic run_bar_tests();
  string name;
  if (!$value$plusargs("test=%s", name)) name = "all";
  if (name == "all" || name == "bar") test_bar_replace();
endtask
