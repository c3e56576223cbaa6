// ============================================================================
// tb_frame_sync.sv : frame synchronizer unit testbench
// ============================================================================

module tb_frame_sync;

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer HD_LATENCY = 10;
  localparam integer PLANTED_FRAME = 100;  // first frame number of header words planted in data
  localparam longint WATCHDOG = 64'd400_000;  // clocks per case, the longest takes 309,206
  localparam real PI = 3.14159265358979323846;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                     clk;
  logic                     rst_n;
  logic [ NC*SIR_CFG_W-1:0] rf_cfg;
  logic [ NC*SIR_GEN_W-1:0] rf_gen;
  logic                     rf_restart_valid;
  logic [    SIR_CAR_W-1:0] rf_restart_car;
  logic                     rf_steer_en;
  logic [ NC*SIR_ACQ_W-1:0] acq_state;
  logic                     acq_clr_valid;
  logic [    SIR_CAR_W-1:0] acq_clr_car;
  logic [    SIR_GEN_W-1:0] acq_clr_gen;
  logic                     eq_valid;
  logic [    SIR_TAG_W-1:0] eq_tag;
  logic [    SIR_SMP_W-1:0] eq_i;
  logic [    SIR_SMP_W-1:0] eq_q;
  logic [NC*SIR_FREQ_W-1:0] cr_freq;
  logic                     fs_valid;
  logic [    SIR_TAG_W-1:0] fs_tag;
  logic [    SIR_SMP_W-1:0] fs_i;
  logic [    SIR_SMP_W-1:0] fs_q;
  logic [   SIR_KIND_W-1:0] fs_kind;
  logic [  SIR_INDEX_W-1:0] fs_index;
  logic [              1:0] fs_mod;
  logic                     fs_last;
  logic                     fs_discard;
  logic [  SIR_PHASE_W-1:0] fs_load_phase;
  logic [   SIR_FREQ_W-1:0] fs_load_freq;
  logic                     hd_in_valid;
  logic [    SIR_CAR_W-1:0] hd_in_car;
  logic [    SIR_GEN_W-1:0] hd_in_gen;
  logic [  SIR_HDR_LEN-1:0] hd_in_bits;
  logic                     hd_out_valid;
  logic [    SIR_CAR_W-1:0] hd_out_car;
  logic [    SIR_GEN_W-1:0] hd_out_gen;
  logic                     hd_out_ok;
  logic [    SIR_HDR_K-1:0] hd_out_bits;
  logic [              1:0] hd_out_ncorr;
  logic [  SIR_HDR_LEN-1:0] hd_out_code;
  logic                     fs_bar_valid;
  logic [    SIR_CAR_W-1:0] fs_bar_car;
  logic [    SIR_GEN_W-1:0] fs_bar_gen;
  logic [    SIR_SEQ_W-1:0] fs_bar_seq;
  logic                     fs_rel_valid;
  logic [    SIR_CAR_W-1:0] fs_rel_car;
  logic [    SIR_GEN_W-1:0] fs_rel_gen;
  logic                     fs_evt_valid;
  logic [    SIR_CAR_W-1:0] fs_evt_car;
  logic [    SIR_GEN_W-1:0] fs_evt_gen;
  logic [    SIR_FSE_W-1:0] fs_evt;
  logic                     fs_ret_valid;
  logic [    SIR_CAR_W-1:0] fs_ret_car;
  logic [    SIR_GEN_W-1:0] fs_ret_gen;
  logic [    SIR_NCO_W-1:0] fs_ret_delta;
  logic                     fs_nv_valid;
  logic [    SIR_CAR_W-1:0] fs_nv_car;
  logic [    SIR_GEN_W-1:0] fs_nv_gen;
  logic [     SIR_NV_W-1:0] fs_nv;
  logic                     fs_skip_valid;
  logic [    SIR_CAR_W-1:0] fs_skip_car;

  sir_frame_sync u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .acq_state       (acq_state),
      .mix_clr_valid   (acq_clr_valid),
      .mix_clr_car     (acq_clr_car),
      .eq_valid        (eq_valid),
      .eq_tag          (eq_tag),
      .eq_i            (eq_i),
      .eq_q            (eq_q),
      .cr_freq         (cr_freq),
      .fs_valid        (fs_valid),
      .fs_tag          (fs_tag),
      .fs_i            (fs_i),
      .fs_q            (fs_q),
      .fs_kind         (fs_kind),
      .fs_index        (fs_index),
      .fs_mod          (fs_mod),
      .fs_last         (fs_last),
      .fs_discard      (fs_discard),
      .fs_load_phase   (fs_load_phase),
      .fs_load_freq    (fs_load_freq),
      .hd_in_valid     (hd_in_valid),
      .hd_in_car       (hd_in_car),
      .hd_in_gen       (hd_in_gen),
      .hd_in_bits      (hd_in_bits),
      .hd_out_valid    (hd_out_valid),
      .hd_out_car      (hd_out_car),
      .hd_out_gen      (hd_out_gen),
      .hd_out_ok       (hd_out_ok),
      .hd_out_bits     (hd_out_bits),
      .hd_out_ncorr    (hd_out_ncorr),
      .hd_out_code     (hd_out_code),
      .fs_bar_valid    (fs_bar_valid),
      .fs_bar_car      (fs_bar_car),
      .fs_bar_gen      (fs_bar_gen),
      .fs_bar_seq      (fs_bar_seq),
      .fs_bar_free     (),
      .fs_rel_valid    (fs_rel_valid),
      .fs_rel_car      (fs_rel_car),
      .fs_rel_gen      (fs_rel_gen),
      .acq_pass_valid  (1'b0),
      .acq_pass_car    ({SIR_CAR_W{1'b0}}),
      .acq_pass_gen    ({SIR_GEN_W{1'b0}}),
      .acq_pass_seq    ({SIR_SEQ_W{1'b0}}),
      .fs_evt_valid    (fs_evt_valid),
      .fs_evt_car      (fs_evt_car),
      .fs_evt_gen      (fs_evt_gen),
      .fs_evt          (fs_evt),
      .fs_evt_seq      (),
      .fs_ret_valid    (fs_ret_valid),
      .fs_ret_car      (fs_ret_car),
      .fs_ret_gen      (fs_ret_gen),
      .fs_ret_delta    (fs_ret_delta),
      .fs_nv_valid     (fs_nv_valid),
      .fs_nv_car       (fs_nv_car),
      .fs_nv_gen       (fs_nv_gen),
      .fs_nv           (fs_nv),
      .fs_skip_valid   (fs_skip_valid),
      .fs_skip_car     (fs_skip_car)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int n_pass;
  int n_fail;
  longint cycle;

  longint case_start;
  longint case_longest;

  // the first failed check ends the run
  task automatic check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("FAIL @%0d: %s", cycle, what);
      $display("%0d passed, %0d failed", n_pass, n_fail);
      $fatal(1, "frame_sync unit test failed");
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - case_start > WATCHDOG) begin
      $display("FAIL @%0d: watchdog, case started at clock %0d", cycle, case_start);
      $display("%0d passed, %0d failed", n_pass, n_fail + 1);
      $fatal(1, "watchdog");
    end
  end

  // xorshift generator, seeded per test
  longint unsigned rng;

  function automatic longint unsigned rnd();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic real urand();
    return real'(rnd() >> 11) / 9007199254740992.0;
  endfunction

  function automatic real gauss();
    real u1, u2;
    u1 = urand();
    if (u1 < 1e-300) u1 = 1e-300;
    u2 = urand();
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // ==========================================================================
  // Transmit model
  // ==========================================================================
  typedef struct {
    real                    re;
    real                    im;
    bit                     sat;
    bit                     chk;
    bit                     chk_disc;
    bit                     hdr0_mark;  // a decoy's detection follows this symbol
    logic [2:0]             kind;
    int                     index;
    bit                     first;
    bit                     last;
    bit                     disc;
    int                     frame;
    int                     part_pos;  // -1 outside frames, else position in frame
    logic [SIR_HDR_LEN-1:0] code;
    real                    phase;     // channel phase at issue, cycles
    real                    freq;      // channel frequency at issue, cycles per symbol
    logic [SIR_SEQ_W-1:0]   seq;
  } sym_t;

  sym_t txq[NC][$];
  sym_t outq[NC][$];

  real ch_freq[NC];
  real ch_phase[NC];
  real ch_sigma[NC];
  logic [SIR_SEQ_W-1:0] seq_next[NC];
  int last_issue[NC];
  bit bar_on[NC];
  logic [SIR_SEQ_W-1:0] bar_seq[NC];
  int bar_expire[NC];  // clocks after which the issue passes a barrier once, 0 never
  int bar_held[NC];
  bit bar_seq_chk[NC];  // barrier seq checked against the sent frames
  bit bar_passed[NC];
  logic [SIR_SEQ_W-1:0] hdr0_seq[NC];
  logic [SIR_HDR_LEN-1:0] code_now[NC];
  int frame_now[NC];
  bit retune_mark_en[NC];
  bit retune_pending[NC];
  int issue_gap[NC];
  int frame_count[NC];
  int global_gap;

  // expected barrier per frame and results
  int cnt_evt[NC][SIR_FSE_W];
  int cnt_bar[NC];
  int cnt_rel[NC];
  int cnt_ret[NC];
  int cnt_nv[NC];
  int cnt_skip[NC];
  int cnt_hd_in[NC];
  int cnt_hd_stale[NC];
  int cnt_first[NC];
  longint last_ret_delta[NC];
  int last_nv[NC];
  longint hd_in_cycle[NC];
  longint rel_cycle[NC];
  int fail_frame[NC][$];
  int drop_frame[NC][$];
  int rsvd_frame[NC];
  int stale_frame[NC];
  int late_frame[NC];
  int late_delay;
  int chance_ncorr[NC];  // corrections that the stub reports for a planted header word
  bit hd_in_bits_chk;
  int hd_in_bit_errors;
  int hd_in_bad;

  // retune log
  typedef struct {
    longint               cycle;
    int                   car;
    int                   frame;
    logic [SIR_GEN_W-1:0] gen;
    longint               delta;
  } ret_t;

  ret_t ret_log[$];
  longint hd_ok_cycle[NC];
  longint hdr_end_cycle[NC];

  // first-data measurements
  real meas_ferr[$];
  real meas_perr[$];
  real nv_vals[$];
  bit freq_ref_cr;

  function automatic void reset_model();
    for (int k = 0; k < NC; k++) begin
      txq[k].delete();
      outq[k].delete();
      ch_freq[k] = 0.0;
      ch_phase[k] = 0.0;
      ch_sigma[k] = 0.0;
      seq_next[k] = '0;
      last_issue[k] = -100;
      bar_on[k] = 0;
      bar_seq[k] = '0;
      bar_expire[k] = 0;
      bar_held[k] = 0;
      bar_seq_chk[k] = 1;
      bar_passed[k] = 0;
      hdr0_seq[k] = '0;
      code_now[k] = '0;
      frame_now[k] = -1;
      retune_mark_en[k] = 1;
      retune_pending[k] = 0;
      issue_gap[k] = 8;
      frame_count[k] = 0;
      for (int e = 0; e < SIR_FSE_W; e++) cnt_evt[k][e] = 0;
      cnt_bar[k] = 0;
      cnt_rel[k] = 0;
      cnt_ret[k] = 0;
      cnt_nv[k] = 0;
      cnt_skip[k] = 0;
      cnt_hd_in[k] = 0;
      cnt_hd_stale[k] = 0;
      cnt_first[k] = 0;
      last_ret_delta[k] = 0;
      last_nv[k] = 0;
      hd_in_cycle[k] = 0;
      rel_cycle[k] = 0;
      fail_frame[k].delete();
      drop_frame[k].delete();
      rsvd_frame[k]  = -1;
      stale_frame[k] = -1;
      late_frame[k] = -1;
      chance_ncorr[k] = 0;
      hd_ok_cycle[k] = -1;
      hdr_end_cycle[k] = -1;
    end
    ret_log.delete();
    late_delay = 0;
    meas_ferr.delete();
    meas_perr.delete();
    nv_vals.delete();
    hd_in_bits_chk = 1;
    hd_in_bit_errors = 0;
    hd_in_bad = 0;
    global_gap = 2;
    freq_ref_cr = 0;
  endfunction

  // The pure helpers are kept out of line (no_inline_task), because Verilator
  // would otherwise copy them into every caller and multiply the testbench's
  // C++ about four times over.

  // pi/2-BPSK symbol with bit b at part position n
  function automatic sym_t bpsk(input bit b, input int n);
    /*verilator no_inline_task*/
    sym_t s;
    real  a;
    a = PI / 4.0 + PI / 2.0 * real'(n % 2);
    s = '{default: 0};
    s.re = (b ? -1.0 : 1.0) * $cos(a);
    s.im = (b ? -1.0 : 1.0) * $sin(a);
    s.part_pos = -1;
    return s;
  endfunction

  function automatic sym_t qpsk();
    sym_t s;
    real  a;
    a = PI / 4.0 + PI / 2.0 * real'(rnd() % 4);
    s = '{default: 0};
    s.re = $cos(a);
    s.im = $sin(a);
    s.part_pos = -1;
    return s;
  endfunction

  task automatic add_noise_syms(input int car, input int count, input bit chk);
    sym_t s;
    for (int n = 0; n < count; n++) begin
      s = qpsk();
      s.chk = chk;
      s.kind = SIR_KIND_NONE;
      s.frame = -1;
      txq[car].push_back(s);
    end
  endtask

  // expectation flags of one frame
  typedef struct {
    bit sof_known;  // flywheel annotates the SOF
    bit detect;     // header annotated
    bit ok;         // data annotated
    bit search;     // data discarded
    bit chk;        // annotation checked at all
    bit chk_sof;
    bit bad_sof;    // SOF replaced by data
    int sat_pos;    // frame position carrying sat, -1 none
    int sat_last;   // last position of a saturated run from sat_pos
  } fexp_t;

  function automatic logic [SIR_HDR_LEN-1:0] make_code(input int len, input bit pilot);
    logic [SIR_HDR_LEN-1:0] code;
    longint unsigned bits;
    bits = rnd();
    code = bits[SIR_HDR_LEN-1:0];
    code[18+SIR_HDR_MOD_LSB+:2] = SIR_MOD_QPSK;
    code[18+SIR_HDR_PILOT] = pilot;
    code[18+SIR_HDR_LENGTH_LSB+:SIR_LEN_FIELD_W] = len[4:0];
    return code;
  endfunction

  function automatic bit sat_at(input fexp_t x, input int pos);
    /*verilator no_inline_task*/
    return (pos == x.sat_pos) || ((x.sat_pos >= 0) && (pos > x.sat_pos) && (pos <= x.sat_last));
  endfunction

  task automatic add_frame(input int car, input int len, input bit pilot, input fexp_t x);
    sym_t s;
    logic [SIR_HDR_LEN-1:0] code;
    int pos;
    int ndata;
    int d;
    int fid;
    code = make_code(len, pilot);
    fid  = frame_count[car]++;
    if (fid == rsvd_frame[car]) code[18+SIR_HDR_MOD_LSB+:2] = SIR_MOD_RSVD;
    pos = 0;
    // SOF
    for (int n = 0; n < SIR_SOF_LEN; n++) begin
      if (x.bad_sof) begin
        s = qpsk();
      end else begin
        s = bpsk(SIR_SOF_WORD[31-n], n);
      end
      s.chk = x.chk && x.chk_sof;
      s.kind = x.sof_known ? SIR_KIND_SOF : SIR_KIND_NONE;
      s.index = x.sof_known ? n : 0;
      s.part_pos = pos;
      s.frame = fid;
      s.code = code;
      s.sat = sat_at(x, pos);
      txq[car].push_back(s);
      pos++;
    end
    // header, symbol n carries c_(35-n)
    for (int n = 0; n < SIR_HDR_LEN; n++) begin
      s = bpsk(code[35-n], n);
      s.chk = x.chk && x.detect;
      s.kind = SIR_KIND_HDR;
      s.index = n;
      s.part_pos = pos;
      s.frame = fid;
      s.code = code;
      s.sat = sat_at(x, pos);
      txq[car].push_back(s);
      pos++;
    end
    // data and pilots
    ndata = (len + 1) * SIR_BLOCK_LEN;
    d = 0;
    for (int b = 0; b <= len; b++) begin
      for (int n = 0; n < SIR_BLOCK_LEN; n++) begin
        s = qpsk();
        s.chk = x.chk;
        s.chk_disc = x.chk;
        s.kind = x.ok ? SIR_KIND_DATA : SIR_KIND_NONE;
        s.index = x.ok ? (d % 64) : 0;
        s.first = x.ok && (d == 0);
        s.last = x.ok && (d == ndata - 1);
        s.disc = x.ok ? x.search : 1'b1;
        s.part_pos = pos;
        s.frame = fid;
        s.code = code;
        s.sat = sat_at(x, pos);
        txq[car].push_back(s);
        pos++;
        d++;
      end
      if (pilot && (b != len)) begin
        for (int n = 0; n < SIR_PILOT_LEN; n++) begin
          s = bpsk(SIR_PILOT_WORD[31-n], n);
          s.chk = x.chk;
          s.chk_disc = x.chk;
          s.kind = x.ok ? SIR_KIND_PILOT : SIR_KIND_NONE;
          s.index = x.ok ? n : 0;
          s.disc = x.ok ? x.search : 1'b1;
          s.part_pos = pos;
          s.frame = fid;
          s.code = code;
          txq[car].push_back(s);
          pos++;
        end
      end
    end
  endtask

  function automatic fexp_t fx(input bit sof_known, input bit ok);
    /*verilator no_inline_task*/
    fexp_t x;
    x.sof_known = sof_known;
    x.detect = 1;
    x.ok = ok;
    x.search = 0;
    x.chk = 1;
    x.chk_sof = 1;
    x.bad_sof = 0;
    x.sat_pos = -1;
    x.sat_last = -1;
    return x;
  endfunction

  // ==========================================================================
  // Settings
  // ==========================================================================
  function automatic void set_cfg(input int car, input int thresh, input int miss, input int hdrto,
                                  input int settle, input int scale);
    rf_cfg[car*SIR_CFG_W+SIR_CFG_THRESH_LSB+:8] = thresh[7:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_MISS_LSB+:4] = miss[3:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_HDRTO_LSB+:16] = hdrto[15:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_SETTLE_LSB+:16] = settle[15:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_SCALE_LSB+:24] = scale[23:0];
  endfunction

  function automatic void set_acq(input int car, input logic [2:0] st);
    acq_state[car*SIR_ACQ_W+:SIR_ACQ_W] = st;
  endfunction

  function automatic void set_crf(input int car, input real f);
    cr_freq[car*SIR_FREQ_W+:SIR_FREQ_W] = SIR_FREQ_W'($rtoi(f * 1048576.0 + (f >= 0 ? 0.5 : -0.5)));
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  int  since_issue;
  int  rr;
  real p_issue;

  function automatic bit blocked(input int k);
    logic [SIR_SEQ_W-1:0] lim;
    logic [SIR_SEQ_W-1:0] ahead;
    if (!bar_on[k] || bar_passed[k]) return 0;
    lim   = bar_seq[k] - SIR_EQ_LOOKAHEAD;
    ahead = seq_next[k] - lim;
    return ahead < 12'd2048;
  endfunction

  task automatic issue(input int k);
    sym_t s;
    real c, sn, yr, yi;
    int vi, vq;
    s = txq[k].pop_front();
    s.phase = ch_phase[k];
    s.freq = ch_freq[k];
    s.seq = seq_next[k];
    c = $cos(2.0 * PI * ch_phase[k]);
    sn = $sin(2.0 * PI * ch_phase[k]);
    yr = s.re * c - s.im * sn + ch_sigma[k] * gauss();
    yi = s.re * sn + s.im * c + ch_sigma[k] * gauss();
    vi = $rtoi(yr * 4096.0 + (yr >= 0 ? 0.5 : -0.5));
    vq = $rtoi(yi * 4096.0 + (yi >= 0 ? 0.5 : -0.5));
    if (vi > 32767) vi = 32767;
    if (vi < -32768) vi = -32768;
    if (vq > 32767) vq = 32767;
    if (vq < -32768) vq = -32768;
    if (((s.part_pos == SIR_SOF_LEN - 1) && (s.frame >= 0)) || s.hdr0_mark) begin
      hdr0_seq[k] = seq_next[k] + 1'b1;
    end
    if ((s.part_pos == SIR_SOF_LEN) && (s.frame >= 0)) begin
      code_now[k]  = s.code;
      frame_now[k] = s.frame;
    end
    eq_valid <= 1'b1;
    eq_i <= vi[15:0];
    eq_q <= vq[15:0];
    eq_tag <= '0;
    eq_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] <= k[3:0];
    eq_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] <= rf_gen[k*SIR_GEN_W+:SIR_GEN_W];
    eq_tag[SIR_TAG_SAT] <= s.sat;
    eq_tag[SIR_TAG_RETUNE] <= retune_pending[k];
    eq_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W] <= seq_next[k];
    retune_pending[k] = 0;
    outq[k].push_back(s);
    seq_next[k]   = seq_next[k] + 1'b1;
    ch_phase[k]   = ch_phase[k] + ch_freq[k];
    ch_phase[k]   = ch_phase[k] - $floor(ch_phase[k]);
    last_issue[k] = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      eq_valid <= 1'b0;
      since_issue = since_issue + 1;
      for (int k = 0; k < NC; k++) last_issue[k] = last_issue[k] + 1;

      // wait budget of the symbol issue, spent in one wait
      for (int k = 0; k < NC; k++) begin
        if ((bar_expire[k] > 0) && (txq[k].size() > 0) && blocked(k)) begin
          bar_held[k]++;
          if (bar_held[k] >= bar_expire[k]) begin
            bar_passed[k] = 1;
            bar_expire[k] = 0;
          end
        end
      end
      if (since_issue >= global_gap) begin
        for (int j = 0; j < NC; j++) begin
          int k;
          k = (rr + j) % NC;
          if ((txq[k].size() > 0) && (last_issue[k] >= issue_gap[k]) && !blocked(
                  k
              ) && (urand() < p_issue)) begin
            issue(k);
            since_issue = 0;
            rr = (k + 1) % NC;
            break;
          end
        end
      end
    end else begin
      eq_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Stub header decoder
  // ==========================================================================
  typedef struct {
    longint due;
    logic [SIR_CAR_W-1:0] car;
    logic [SIR_GEN_W-1:0] gen;
    bit ok;
    logic [1:0] ncorr;
    logic [SIR_HDR_LEN-1:0] code;
  } hd_t;

  hd_t hdq[$];

  // A header of a carrier restarted in the clock it left the engine reaches
  // hd_in one clock later with the old generation.
  bit                   restart_q;
  logic [SIR_CAR_W-1:0] restart_car_q;

  always @(posedge clk) begin
    hd_t h;
    int  k;
    int  errors;
    bit  drop;
    bit  stale;
    hd_out_valid <= 1'b0;
    if (rst_n && hd_in_valid) begin
      k = hd_in_car;
      stale = restart_q && (restart_car_q == hd_in_car);
      cnt_hd_in[k]++;
      if (stale) cnt_hd_stale[k]++;
      hd_in_cycle[k] = cycle;
      errors = $countones(hd_in_bits ^ code_now[k]);
      if (hd_in_bits_chk && !exempt(k, frame_now[k])) begin
        check(errors == 0, $sformatf(
              "car %0d frame %0d header bits differ in %0d", k, frame_now[k], errors));
      end
      hd_in_bit_errors += errors;
      if (errors > 3) hd_in_bad++;
      check(hd_in_gen == rf_gen[k*SIR_GEN_W+:SIR_GEN_W] - (stale ? 1'b1 : 1'b0), "hd_in gen");
      drop = 0;
      h.ok = (errors <= 3);
      foreach (fail_frame[k][i]) if (fail_frame[k][i] == frame_now[k]) h.ok = 0;
      foreach (drop_frame[k][i]) if (drop_frame[k][i] == frame_now[k]) drop = 1;
      h.due  = cycle + HD_LATENCY;
      h.car  = hd_in_car;
      h.gen  = hd_in_gen;
      h.code = code_now[k];
      h.ncorr = (frame_now[k] >= PLANTED_FRAME) ? chance_ncorr[k][1:0] : 2'd0;
      if (late_frame[k] == frame_now[k]) h.due = h.due + late_delay;
      // a result of an older generation, with the opposite outcome, must be ignored
      if (stale_frame[k] == frame_now[k]) begin
        h.gen = hd_in_gen + 1'b1;
        h.ok  = !h.ok;
        hdq.push_back(h);
        h.gen = hd_in_gen;
        h.ok  = !h.ok;
        h.due = h.due + 1;
      end
      if (!drop) hdq.push_back(h);
    end
    if (rst_n && (hdq.size() > 0) && (hdq[0].due <= cycle)) begin
      h = hdq.pop_front();
      hd_out_valid <= 1'b1;
      hd_out_car <= h.car;
      hd_out_gen <= h.gen;
      hd_out_ok <= h.ok;
      hd_out_bits <= h.code[35:18];
      hd_out_code <= h.code;
      hd_out_ncorr <= h.ok ? h.ncorr : 2'd0;
    end
    restart_q     = rst_n && rf_restart_valid;
    restart_car_q = rf_restart_car;
    if (!rst_n) hdq.delete();
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  bit retune_on_ret_acq;
  real scale_real[NC];

  always @(posedge clk) begin
    int   k;
    sym_t s;
    real ferr, perr, fmeas;
    if (rst_n) begin
      // fs symbol stream
      if (fs_valid) begin
        k = fs_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
        if (outq[k].size() == 0) begin
          check(0, $sformatf("car %0d unexpected fs symbol", k));
        end else begin
          s = outq[k].pop_front();
          check(fs_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W] == s.seq, "fs order");
          if (s.chk) begin
            check(fs_kind == s.kind, $sformatf(
                  "car %0d frame %0d pos %0d kind %0d expected %0d",
                  k,
                  s.frame,
                  s.part_pos,
                  fs_kind,
                  s.kind
                  ));
            if (s.kind != SIR_KIND_NONE) begin
              check(fs_index == s.index[5:0], $sformatf(
                    "car %0d frame %0d pos %0d index %0d expected %0d",
                    k,
                    s.frame,
                    s.part_pos,
                    fs_index,
                    s.index
                    ));
            end
            check(
                fs_tag[SIR_TAG_FIRST] == s.first, $sformatf(
                "car %0d frame %0d pos %0d first %0d", k, s.frame, s.part_pos, fs_tag[SIR_TAG_FIRST]
                ));
            check(fs_last == s.last, $sformatf(
                  "car %0d frame %0d pos %0d last %0d", k, s.frame, s.part_pos, fs_last));
            if (s.kind == SIR_KIND_DATA) begin
              check(fs_mod == SIR_MOD_QPSK, "data modulation");
            end
          end
          if (s.chk_disc) begin
            check(fs_discard == s.disc, $sformatf(
                  "car %0d frame %0d pos %0d discard %0d", k, s.frame, s.part_pos, fs_discard));
          end
          if (fs_tag[SIR_TAG_FIRST] && !fs_discard) begin
            cnt_first[k]++;
            fmeas = real'($signed(fs_load_freq)) / 1048576.0;
            ferr  = fmeas - s.freq;
            perr  = real'(fs_load_phase) / 65536.0 - s.phase;
            perr  = perr - $floor(perr + 0.5);
            meas_ferr.push_back(ferr);
            meas_perr.push_back(perr);
          end
        end
      end

      // release and barrier, a new barrier wins over a release in the same clock
      if (fs_rel_valid) begin
        k = fs_rel_car;
        cnt_rel[k]++;
        check(bar_on[k], "release without barrier");
        bar_on[k] = 0;
        rel_cycle[k] = cycle;
      end
      if (fs_bar_valid) begin
        k = fs_bar_car;
        cnt_bar[k]++;
        check(!bar_seq_chk[k] || (fs_bar_seq == hdr0_seq[k] + 12'(SIR_HDR_LEN + SIR_EQ_LOOKAHEAD)), $sformatf(
              "car %0d barrier seq %0d expected %0d",
              k,
              fs_bar_seq,
              hdr0_seq[k] + 12'(SIR_HDR_LEN + SIR_EQ_LOOKAHEAD)
              ));
        // a detection in search, acquire or reacquire replaces an open barrier
        check(!bar_on[k] || (acq_state[k*SIR_ACQ_W+:SIR_ACQ_W] == SIR_ACQ_SEARCH) ||
              (acq_state[k*SIR_ACQ_W+:SIR_ACQ_W] == SIR_ACQ_ACQUIRE) ||
              (acq_state[k*SIR_ACQ_W+:SIR_ACQ_W] == SIR_ACQ_REACQ), "barrier set twice");
        bar_on[k]  = 1;
        bar_seq[k] = fs_bar_seq;
        bar_passed[k] = 0;
        bar_held[k] = 0;
      end
      if (fs_evt_valid) begin
        k = fs_evt_car;
        check(fs_evt != '0, "empty event");
        check(fs_evt_gen == rf_gen[k*SIR_GEN_W+:SIR_GEN_W], "event gen");
        for (int e = 0; e < SIR_FSE_W; e++) if (fs_evt[e]) cnt_evt[k][e]++;
        if ($test$plusargs("verbose"))
          $display("%0d: car %0d event %b seq %0d", cycle, k, fs_evt, seq_next[k]);
      end
      if (fs_ret_valid) begin
        k = fs_ret_car;
        cnt_ret[k]++;
        last_ret_delta[k] = longint'($signed(fs_ret_delta));
        // the mixer applies the retune from the next symbol on
        ch_freq[k] = ch_freq[k] - real'(last_ret_delta[k]) * 16384.0 / scale_real[k] / 1048576.0;
        retune_pending[k] = retune_mark_en[k];
        if (retune_on_ret_acq) set_acq(k, SIR_ACQ_ACQUIRE);
      end
      if (fs_nv_valid) begin
        k = fs_nv_car;
        cnt_nv[k]++;
        last_nv[k] = fs_nv;
        nv_vals.push_back(real'(fs_nv));
      end
      if (fs_skip_valid) begin
        cnt_skip[fs_skip_car]++;
      end
    end
  end

  // ==========================================================================
  // Test helpers
  // ==========================================================================
  task automatic do_reset(input longint unsigned seed);
    if (cycle - case_start > case_longest) case_longest = cycle - case_start;
    case_start = cycle;
    rst_n = 1'b0;
    rng   = seed;
    reset_model();
    rf_cfg = '0;
    rf_gen = '0;
    rf_restart_valid = 1'b0;
    rf_restart_car = '0;
    rf_steer_en = 1'b1;
    acq_state = '0;
    acq_clr_valid = 1'b0;
    acq_clr_car = '0;
    acq_clr_gen = '0;
    cr_freq = '0;
    retune_on_ret_acq = 0;
    p_issue = 1.0;
    since_issue = 0;
    rr = 0;
    for (int k = 0; k < NC; k++) begin
      set_cfg(k, 8'hF0, 3, 4000, 4000, 16384);
      scale_real[k] = 16384.0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic run_until_idle(input longint limit);
    longint t0;
    bit busy;
    t0 = cycle;
    do begin
      @(posedge clk);
      busy = 0;
      for (int k = 0; k < NC; k++) if ((txq[k].size() > 0) || (outq[k].size() > 0)) busy = 1;
      if (cycle - t0 > limit) begin
        check(0, "stream stalled");
        for (int k = 0; k < NC; k++) begin
          if (txq[k].size() > 0)
            $display("  car %0d left %0d symbols, barrier %0d", k, txq[k].size(), bar_on[k]);
        end
        busy = 0;
      end
    end while (busy);
    repeat (400) @(posedge clk);
  endtask

  function automatic real rms(const ref real v[$]);
    /*verilator no_inline_task*/
    real acc;
    acc = 0.0;
    foreach (v[i]) acc += v[i] * v[i];
    return (v.size() > 0) ? $sqrt(acc / v.size()) : 0.0;
  endfunction

  function automatic real maxabs(const ref real v[$]);
    /*verilator no_inline_task*/
    real m;
    m = 0.0;
    foreach (v[i]) if ((v[i] > m) || (-v[i] > m)) m = (v[i] > 0) ? v[i] : -v[i];
    return m;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tb_frame_sync_tests.svh"
  `include "tb_frame_sync_corner.svh"
  `include "tb_frame_sync_est.svh"
  `include "tb_frame_sync_deadline.svh"
  `include "tb_frame_sync_pending.svh"
  `include "tb_frame_sync_corr.svh"
  `include "tb_frame_sync_fix.svh"
  `include "tb_frame_sync_bar.svh"
  `include "tb_frame_sync_lost.svh"

  initial begin
    n_pass = 0;
    n_fail = 0;
    cycle = 0;
    case_start = 0;
    case_longest = 0;
    eq_valid = 1'b0;
    eq_tag = '0;
    eq_i = '0;
    eq_q = '0;
    hd_out_valid = 1'b0;
    hd_out_car = '0;
    hd_out_gen = '0;
    hd_out_ok = 1'b0;
    hd_out_bits = '0;
    hd_out_ncorr = '0;
    hd_out_code = '0;
    n_known = 0;
    run_tests();
    run_pending_tests();
    run_corr_tests();
    run_fix_tests();
    run_bar_tests();
    run_lost_tests();
    if (cycle - case_start > case_longest) case_longest = cycle - case_start;
    $display("longest case %0d clocks, watchdog %0d", case_longest, WATCHDOG);
    $display("%0d passed, %0d failed, %0d known issues", n_pass, n_fail, n_known);
    if (n_fail != 0) $fatal(1, "frame_sync unit test failed");
    $finish;
  end

endmodule
