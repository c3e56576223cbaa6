// ============================================================================
// tb_frame_sync_fix.svh : detection on the first data symbol of a frame
// ============================================================================

// frame flags and modulation seen on symbols that are not data
int flag_bad;
int peak_kind;
int peak_index;
logic [SIR_SEQ_W-1:0] peak_seq;

always @(posedge clk) begin
  if (rst_n && fs_valid) begin
    if ((fs_kind != SIR_KIND_DATA) && (fs_tag[SIR_TAG_FIRST] || fs_last || (fs_mod != 2'd0))) begin
      flag_bad++;
      $display("car %0d seq %0d kind %0d with first %0d last %0d mod %0d",
               fs_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W], fs_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W], fs_kind,
               fs_tag[SIR_TAG_FIRST], fs_last, fs_mod);
    end
  end
end

// The header carries the SOF word in its last 32 symbols, so the correlator
// peaks at the last header symbol and the free detection falls on the first
// data symbol. The stub decoder accepts any code, and the data block is cut
// after 64 symbols and followed by noise. The last header symbol is marked as
// the last SOF symbol of the second detection, for the barrier check.
task automatic add_sof_header_frame(input int car);
  sym_t s;
  logic [SIR_HDR_LEN-1:0] code;
  int pos;
  code = {2'b00, 2'b01, ~SIR_SOF_WORD};
  code[18+SIR_HDR_MOD_LSB+:2] = SIR_MOD_QPSK;
  pos = 0;
  for (int n = 0; n < SIR_SOF_LEN; n++) begin
    s = bpsk(SIR_SOF_WORD[31-n], n);
    s.part_pos = pos++;
    s.frame = frame_count[car];
    s.code = code;
    txq[car].push_back(s);
  end
  for (int n = 0; n < SIR_HDR_LEN; n++) begin
    s = bpsk(code[35-n], n);
    s.part_pos = (n == SIR_HDR_LEN - 1) ? SIR_SOF_LEN - 1 : pos;
    pos++;
    s.frame = frame_count[car];
    s.code = code;
    txq[car].push_back(s);
  end
  for (int n = 0; n < 64; n++) begin
    s = qpsk();
    s.part_pos = pos++;
    s.frame = frame_count[car];
    s.code = code;
    txq[car].push_back(s);
  end
  frame_count[car]++;
endtask

// kind and index of the first data symbol of the frame
always @(posedge clk) begin
  if (rst_n && fs_valid && (fs_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W] == peak_seq) &&
      (fs_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] == 4'd0) && (peak_kind < 0)) begin
    peak_kind  = fs_kind;
    peak_index = fs_index;
  end
end

// --------------------------------------------------------------------------
// Free detection on the first data symbol, in search and in acquire
// --------------------------------------------------------------------------
task automatic first_peak_case(input logic [2:0] st, input longint unsigned seed);
  string tag;
  tag = (st == SIR_ACQ_SEARCH) ? "first peak search" : "first peak acquire";
  do_reset(seed);
  hd_in_bits_chk = 1'b0;
  flag_bad = 0;
  peak_kind = -1;
  peak_index = -1;
  set_acq(0, st);
  ch_freq[0] = 0.01;
  peak_seq = 12'(200 + SIR_SOF_LEN + SIR_HDR_LEN);
  add_noise_syms(0, 200, 0);
  add_sof_header_frame(0);
  add_noise_syms(0, 200, 0);
  run_until_idle(300000);
  check(peak_kind == SIR_KIND_HDR && peak_index == 0, $sformatf(
        "%s: first data symbol leaves as kind %0d index %0d, header symbol 0 expected", tag,
        peak_kind, peak_index));
  check(cnt_bar[0] >= 2, $sformatf("%s: barriers %0d, at least 2 expected", tag, cnt_bar[0]));
  check(cnt_evt[0][SIR_FSE_HDR_OK] >= 1, $sformatf("%s: decoded headers %0d", tag,
        cnt_evt[0][SIR_FSE_HDR_OK]));
  check(flag_bad == 0, $sformatf("%s: %0d symbols with frame flags or modulation off data", tag,
        flag_bad));
  check(cnt_first[0] == 0, $sformatf("%s: %0d load values delivered", tag, cnt_first[0]));
endtask

task automatic run_fix_tests();
  string name;
  if (!$value$plusargs("test=%s", name)) name = "all";
  if (name == "all" || name == "first_peak") begin
    first_peak_case(SIR_ACQ_SEARCH, 64'h5151_0000_0000_0001);
    first_peak_case(SIR_ACQ_ACQUIRE, 64'h5151_0000_0000_0002);
  end
endtask
