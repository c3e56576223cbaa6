// ============================================================================
// tb_equalizer.sv : equalizer unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_equalizer;

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer WATCHDOG = 2000000;
  localparam integer FB_LATENCY = 14;  // equalizer output to feedback record
  localparam real ONE = 4096.0;
  localparam real TWO_PI = 6.283185307179586;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                    rst_n;
  logic [NC*SIR_CFG_W-1:0] rf_cfg;
  logic [NC*SIR_GEN_W-1:0] rf_gen;
  logic                    rf_restart_valid;
  logic [   SIR_CAR_W-1:0] rf_restart_car;
  logic [NC*SIR_ACQ_W-1:0] acq_state;
  logic                    iss_valid;
  logic [   SIR_TAG_W-1:0] iss_tag;
  logic [   SIR_SMP_W-1:0] iss_mid_i;
  logic [   SIR_SMP_W-1:0] iss_mid_q;
  logic [   SIR_SMP_W-1:0] iss_on_i;
  logic [   SIR_SMP_W-1:0] iss_on_q;
  logic                    cr_fb_valid;
  logic [   SIR_TAG_W-1:0] cr_fb_tag;
  logic [ SIR_PHASE_W-1:0] cr_fb_phase;
  logic                    cr_fb_dd;
  logic [             1:0] cr_fb_mod;
  logic                    fs_bar_valid;
  logic [   SIR_CAR_W-1:0] fs_bar_car;
  logic [   SIR_GEN_W-1:0] fs_bar_gen;
  logic [   SIR_SEQ_W-1:0] fs_bar_seq;
  logic [   SIR_CAR_W-1:0] rf_stat_car;
  wire  [SIR_EQ_TAP_W-1:0] eq_stat_main;
  wire                     eq_valid;
  wire  [   SIR_TAG_W-1:0] eq_tag;
  wire  [   SIR_SMP_W-1:0] eq_i;
  wire  [   SIR_SMP_W-1:0] eq_q;
  wire                     eq_range_valid;
  wire  [   SIR_CAR_W-1:0] eq_range_car;

  sir_equalizer u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .acq_state       (acq_state),
      .iss_valid       (iss_valid),
      .iss_tag         (iss_tag),
      .iss_mid_i       (iss_mid_i),
      .iss_mid_q       (iss_mid_q),
      .iss_on_i        (iss_on_i),
      .iss_on_q        (iss_on_q),
      .cr_fb_valid     (cr_fb_valid),
      .cr_fb_tag       (cr_fb_tag),
      .cr_fb_phase     (cr_fb_phase),
      .cr_fb_dd        (cr_fb_dd),
      .cr_fb_mod       (cr_fb_mod),
      .fs_bar_valid    (fs_bar_valid),
      .fs_bar_car      (fs_bar_car),
      .fs_bar_gen      (fs_bar_gen),
      .fs_bar_seq      (fs_bar_seq),
      .rf_stat_car     (rf_stat_car),
      .eq_stat_main    (eq_stat_main),
      .eq_valid        (eq_valid),
      .eq_tag          (eq_tag),
      .eq_i            (eq_i),
      .eq_q            (eq_q),
      .eq_range_valid  (eq_range_valid),
      .eq_range_car    (eq_range_car)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Checks listed in the known issues as "unit-equalizer <check>", a tab, the
  // outcome and the reason are reported but not counted when they fail and
  // their text contains the outcome.
  string known[$];
  string known_outcome[$];
  int known_failed = 0;

  function automatic bit has_text(input string text, input string part);
    if (part.len() == 0) return 0;
    for (int k = 0; k + part.len() <= text.len(); k++) begin
      if (text.substr(k, k + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  task automatic load_known();
    string line;
    int first;
    int second;
    int fd = $fopen("../../tests/known_issues.txt", "r");
    if (fd == 0) $fatal(1, "known issues list not found");
    while ($fgets(line, fd) != 0) begin
      if (line.len() > 15 && line.substr(0, 14) == "unit-equalizer ") begin
        first  = -1;
        second = -1;
        for (int k = 15; k < line.len(); k++) begin
          if (line[k] == "\t" && first < 0) first = k;
          else if (line[k] == "\t" && second < 0) second = k;
        end
        if (first < 0 || second < 0 || second == first + 1 || second + 2 >= line.len()) begin
          $fatal(1, "known issues line without check, outcome and reason: %s", line);
        end
        known.push_back(line.substr(15, first - 1));
        known_outcome.push_back(line.substr(first + 1, second - 1));
      end
    end
    $fclose(fd);
  endtask

  task automatic check(input bit ok, input string what);
    bit listed = 0;
    bit matched = 0;
    foreach (known[k]) begin
      if (known[k] == what) begin
        listed  = 1;
        matched = has_text(what, known_outcome[k]);
      end
    end
    if (ok) begin
      passed++;
      $display("PASS %s%s", what, listed ? " (listed as a known issue)" : "");
    end else if (matched) begin
      known_failed++;
      $display("KNOWN %s", what);
    end else begin
      failed++;
      $display("FAIL %s%s", what, listed ? " (listed outcome not in the check)" : "");
    end
  endtask

  // ==========================================================================
  // Stimulus streams, one per carrier
  // ==========================================================================
  // QPSK symbols through a T/2 pulse (ISI-free at the on-time samples), a
  // two-ray channel with a T/2 echo, a gain and a carrier phase.
  int stim_mid_i[NC][$];
  int stim_mid_q[NC][$];
  int stim_on_i[NC][$];
  int stim_on_q[NC][$];
  bit stim_sat[NC][$];
  real sym_re[NC][$];
  real sym_im[NC][$];

  int out_i[NC][$];
  int out_q[NC][$];
  int out_tag[NC][$];
  int issued_tag[NC][$];

  // feedback responder settings
  bit resp_on[NC];
  int resp_phase[NC];
  int resp_mod[NC];
  int resp_start[NC];

  function automatic int unsigned xorshift(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int to_fix(input real value);
    real scaled = value * ONE;
    int  rounded = (scaled >= 0.0) ? int'(scaled + 0.5) : -int'(-scaled + 0.5);
    if (rounded > 32767) rounded = 32767;
    if (rounded < -32768) rounded = -32768;
    return rounded;
  endfunction

  task automatic make_stream(input int car, input int count, input int unsigned seed,
                             input real gain, input real echo_mag, input real echo_arg,
                             input real phase);
    real a_re[$];
    real a_im[$];
    real x_re[$];
    real x_im[$];
    int unsigned state = seed;
    real c_re = echo_mag * $cos(echo_arg);
    real c_im = echo_mag * $sin(echo_arg);
    real g_re = gain * $cos(phase);
    real g_im = gain * $sin(phase);
    stim_mid_i[car].delete();
    stim_mid_q[car].delete();
    stim_on_i[car].delete();
    stim_on_q[car].delete();
    stim_sat[car].delete();
    sym_re[car].delete();
    sym_im[car].delete();
    for (int n = 0; n < count + 3; n++) begin
      int unsigned bits = xorshift(state);
      a_re.push_back(bits[0] ? -0.7071067811865476 : 0.7071067811865476);
      a_im.push_back(bits[1] ? -0.7071067811865476 : 0.7071067811865476);
    end
    // T/2 samples x[2n] = a[n], x[2n+1] between a[n] and a[n+1]
    for (int n = 0; n < count; n++) begin
      real mid_re;
      real mid_im;
      real prev_re = (n > 0) ? a_re[n-1] : 0.0;
      real prev_im = (n > 0) ? a_im[n-1] : 0.0;
      mid_re = 0.62 * (a_re[n] + a_re[n+1]) - 0.08 * (prev_re + a_re[n+2]);
      mid_im = 0.62 * (a_im[n] + a_im[n+1]) - 0.08 * (prev_im + a_im[n+2]);
      x_re.push_back(a_re[n]);
      x_im.push_back(a_im[n]);
      x_re.push_back(mid_re);
      x_im.push_back(mid_im);
    end
    // pair n is (r[2n-1], r[2n]) with r = g * (x + c * x delayed by T/2)
    for (int n = 0; n < count; n++) begin
      real r_re[2];
      real r_im[2];
      for (int h = 0; h < 2; h++) begin
        int  m = 2 * n - 1 + h;
        real s_re = (m >= 0) ? x_re[m] : 0.0;
        real s_im = (m >= 0) ? x_im[m] : 0.0;
        real d_re = (m >= 1) ? x_re[m-1] : 0.0;
        real d_im = (m >= 1) ? x_im[m-1] : 0.0;
        real t_re = s_re + c_re * d_re - c_im * d_im;
        real t_im = s_im + c_re * d_im + c_im * d_re;
        r_re[h] = g_re * t_re - g_im * t_im;
        r_im[h] = g_re * t_im + g_im * t_re;
      end
      stim_mid_i[car].push_back(to_fix(r_re[0]));
      stim_mid_q[car].push_back(to_fix(r_im[0]));
      stim_on_i[car].push_back(to_fix(r_re[1]));
      stim_on_q[car].push_back(to_fix(r_im[1]));
      stim_sat[car].push_back(1'b0);
      sym_re[car].push_back(a_re[n]);
      sym_im[car].push_back(a_im[n]);
    end
  endtask

  // Gaussian sample from two uniform draws (Box-Muller)
  function automatic real gauss(inout int unsigned state);
    real u1 = (real'(xorshift(state)) + 1.0) / 4294967297.0;
    real u2 = real'(xorshift(state)) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  // raised-cosine pulse, t in symbols
  function automatic real rc_pulse(input real t, input real beta);
    real pi_t = 3.141592653589793 * t;
    real sinc = (t == 0.0) ? 1.0 : $sin(pi_t) / pi_t;
    real den = 1.0 - (2.0 * beta * t) ** 2;
    if (den < 1e-6 && den > -1e-6) return sinc * 3.141592653589793 / 4.0;
    return sinc * $cos(beta * pi_t) / den;
  endfunction

  // QPSK through a raised-cosine pulse, received with a delay that ramps
  // linearly by ramp symbols from symbol start over span symbols, plus AWGN
  task automatic make_drift_stream(input int car, input int count, input int unsigned seed,
                                   input real beta, input int start, input int span,
                                   input real ramp, input real sigma);
    localparam int TAIL = 48;
    real a_re[$];
    real a_im[$];
    int unsigned state = seed;
    stim_mid_i[car].delete();
    stim_mid_q[car].delete();
    stim_on_i[car].delete();
    stim_on_q[car].delete();
    stim_sat[car].delete();
    sym_re[car].delete();
    sym_im[car].delete();
    for (int n = 0; n < count + TAIL; n++) begin
      int unsigned bits = xorshift(state);
      a_re.push_back(bits[0] ? -0.7071067811865476 : 0.7071067811865476);
      a_im.push_back(bits[1] ? -0.7071067811865476 : 0.7071067811865476);
    end
    // pair n holds the samples at n - 1/2 and n
    for (int n = 0; n < count; n++) begin
      real r_re[2];
      real r_im[2];
      for (int h = 0; h < 2; h++) begin
        real t = real'(n) - 0.5 + 0.5 * real'(h);
        real delay;
        real acc_re = 0.0;
        real acc_im = 0.0;
        if (t <= real'(start)) delay = 0.0;
        else if (t >= real'(start + span)) delay = ramp;
        else delay = ramp * (t - real'(start)) / real'(span);
        for (int m = n - TAIL; m <= n + TAIL; m++) begin
          if (m >= 0) begin
            real p = rc_pulse(t - delay - real'(m), beta);
            acc_re += a_re[m] * p;
            acc_im += a_im[m] * p;
          end
        end
        r_re[h] = acc_re + sigma * gauss(state);
        r_im[h] = acc_im + sigma * gauss(state);
      end
      stim_mid_i[car].push_back(to_fix(r_re[0]));
      stim_mid_q[car].push_back(to_fix(r_im[0]));
      stim_on_i[car].push_back(to_fix(r_re[1]));
      stim_on_q[car].push_back(to_fix(r_im[1]));
      stim_sat[car].push_back(1'b0);
      sym_re[car].push_back(a_re[n]);
      sym_im[car].push_back(a_im[n]);
    end
  endtask

  // Symbols on the axes at exactly SIR_SYM_ONE, so the CMA error of a unit
  // tap is zero and the taps never move, and midpoints drawn at random, so
  // a window off by one sample shows at once
  task automatic make_axis_stream(input int car, input int count, input int unsigned seed);
    int unsigned state = seed;
    stim_mid_i[car].delete();
    stim_mid_q[car].delete();
    stim_on_i[car].delete();
    stim_on_q[car].delete();
    stim_sat[car].delete();
    sym_re[car].delete();
    sym_im[car].delete();
    for (int n = 0; n < count; n++) begin
      int unsigned bits = xorshift(state);
      int value = bits[0] ? -SIR_SYM_ONE : SIR_SYM_ONE;
      stim_on_i[car].push_back(bits[1] ? value : 0);
      stim_on_q[car].push_back(bits[1] ? 0 : value);
      stim_mid_i[car].push_back(int'(bits[15:4]) - 2048);
      stim_mid_q[car].push_back(int'(bits[27:16]) - 2048);
      stim_sat[car].push_back(1'b0);
      sym_re[car].push_back(real'(stim_on_i[car][n]) / ONE);
      sym_im[car].push_back(real'(stim_on_q[car][n]) / ONE);
    end
  endtask

  // ==========================================================================
  // Settings and restart
  // ==========================================================================
  task automatic set_steps(input int car, input int cma, input int lms, input int leak);
    rf_cfg[car*SIR_CFG_W+SIR_CFG_EQ_CMA_LSB+:4]  = cma[3:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_EQ_LMS_LSB+:4]  = lms[3:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_EQ_LEAK_LSB+:4] = leak[3:0];
  endtask

  // Most cases model a carrier in lock, whose shifts move the window, so the
  // carrier is marked as framed after its restart as if it had seen a barrier.
  bit restart_framed = 1'b1;

  task automatic restart(input int car);
    @(negedge clk);
    rf_restart_valid = 1'b1;
    rf_restart_car = car[SIR_CAR_W-1:0];
    rf_gen[car*SIR_GEN_W+:SIR_GEN_W] = rf_gen[car*SIR_GEN_W+:SIR_GEN_W] + 1'b1;
    @(negedge clk);
    rf_restart_valid = 1'b0;
    // the restart reaches the carrier's state one clock after the port
    @(negedge clk);
    if (restart_framed) u_dut.framed_q[car] = 1'b1;
    out_i[car].delete();
    out_q[car].delete();
    out_tag[car].delete();
    issued_tag[car].delete();
  endtask

  // ==========================================================================
  // Issue, at most one pair every 2 clocks and one per carrier every 8
  // ==========================================================================
  task automatic run(input bit [NC-1:0] cars, input int unsigned sched_seed, input int gap_pct);
    int next[NC];
    longint last_issue[NC];
    int unsigned state = sched_seed;
    bit busy = 1'b1;
    for (int c = 0; c < NC; c++) begin
      next[c] = 0;
      last_issue[c] = -100;
    end
    while (busy) begin
      int pick = -1;
      int start = xorshift(state) % NC;
      @(negedge clk);
      iss_valid = 1'b0;
      busy = 1'b0;
      for (int c = 0; c < NC; c++) begin
        if (cars[c] && next[c] < stim_on_i[c].size()) busy = 1'b1;
      end
      if (xorshift(state) % 100 >= gap_pct) begin
        for (int o = 0; o < NC; o++) begin
          int c = (start + o) % NC;
          if (pick < 0 && cars[c] && next[c] < stim_on_i[c].size() && cycle - last_issue[c] >= 8) begin
            pick = c;
          end
        end
      end
      if (pick >= 0) begin
        logic [SIR_TAG_W-1:0] tag;
        tag = '0;
        tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] = pick[SIR_CAR_W-1:0];
        tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] = rf_gen[pick*SIR_GEN_W+:SIR_GEN_W];
        tag[SIR_TAG_SAT] = stim_sat[pick][next[pick]];
        tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W] = next[pick][SIR_SEQ_W-1:0];
        iss_valid = 1'b1;
        iss_tag = tag;
        iss_mid_i = stim_mid_i[pick][next[pick]][15:0];
        iss_mid_q = stim_mid_q[pick][next[pick]][15:0];
        iss_on_i = stim_on_i[pick][next[pick]][15:0];
        iss_on_q = stim_on_q[pick][next[pick]][15:0];
        issued_tag[pick].push_back(int'(tag));
        last_issue[pick] = cycle;
        next[pick]++;
        @(negedge clk);
        iss_valid = 1'b0;
      end
    end
    repeat (40) @(negedge clk);
  endtask

  // ==========================================================================
  // Output monitor and feedback responder
  // ==========================================================================
  typedef struct {
    longint due;
    logic [SIR_TAG_W-1:0] tag;
    int phase;
    int mode;
  } record_t;

  record_t pending[$];

  always @(posedge clk) begin : monitor
    int c;
    int s;
    if (eq_valid) begin
      c = eq_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
      s = eq_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W];
      out_i[c].push_back(int'($signed(eq_i)));
      out_q[c].push_back(int'($signed(eq_q)));
      out_tag[c].push_back(int'(eq_tag));
      if (resp_on[c] && s >= resp_start[c]) begin
        record_t r;
        r.due   = cycle + FB_LATENCY;
        r.tag   = eq_tag;
        r.phase = resp_phase[c];
        r.mode  = resp_mod[c];
        pending.push_back(r);
      end
    end
  end

  always @(negedge clk) begin : responder
    record_t r;
    cr_fb_valid = 1'b0;
    if (pending.size() > 0 && pending[0].due <= cycle) begin
      r = pending.pop_front();
      cr_fb_valid = 1'b1;
      cr_fb_tag = r.tag;
      cr_fb_phase = r.phase[15:0];
      cr_fb_dd = 1'b1;
      cr_fb_mod = r.mode[1:0];
    end
  end

  // ==========================================================================
  // Tap write-backs and main tap readout
  // ==========================================================================
  // While a carrier is watched, the readout index alternates between it and
  // an idle carrier, and every read is checked against the taps written
  // back before it. The expected main tap comes from |re| + |im| in full
  // precision, so a tap within 10% of the largest also counts. The centre
  // is that of the energies of the taps smoothed by [1 2 1].
  localparam real MAIN_TIE = 0.9;
  localparam int MAIN_DELAY = 7;  // tap write-back to the main tap register
  localparam int CENTRE_TAP = 3;

  int watch_car = -1;
  int idle_car = 15;
  longint write_at[$];
  real write_energy[$];  // eight per write-back
  real centre_max;
  int main_seen[8];
  int main_reads;
  int main_bad;
  int idle_bad;
  int stat_shift[2];

  // tap shifts of the watched carrier
  int shifts;

  always @(posedge clk) begin
    if (watch_car >= 0 && u_dut.taps_we && int'(u_dut.car_d[6]) == watch_car &&
        (u_dut.shift_late_s6 || u_dut.shift_early_s6)) begin
      shifts++;
    end
  end

  task automatic watch_start(input int car);
    watch_car = car;
    shifts = 0;
    write_at.delete();
    write_energy.delete();
    centre_max = 0.0;
    main_reads = 0;
    main_bad = 0;
    idle_bad = 0;
    for (int k = 0; k < 8; k++) main_seen[k] = 0;
  endtask

  always @(posedge clk) begin : tap_monitor
    real energy[8];
    real total;
    real moment;
    real w_re[10];
    real w_im[10];
    real s_re;
    real s_im;
    real centre;
    if (watch_car >= 0 && u_dut.taps_we && int'(u_dut.car_d[6]) == watch_car) begin
      total = 0.0;
      moment = 0.0;
      w_re[0] = 0.0;
      w_im[0] = 0.0;
      w_re[9] = 0.0;
      w_im[9] = 0.0;
      for (int k = 0; k < 8; k++) begin
        w_re[k+1] = real'($signed(u_dut.taps_wr[k*48+:24])) / 1048576.0;
        w_im[k+1] = real'($signed(u_dut.taps_wr[k*48+24+:24])) / 1048576.0;
        energy[k] = ((w_re[k+1] < 0.0) ? -w_re[k+1] : w_re[k+1]) +
            ((w_im[k+1] < 0.0) ? -w_im[k+1] : w_im[k+1]);
      end
      for (int k = 0; k < 8; k++) begin
        s_re = w_re[k] + 2.0 * w_re[k+1] + w_re[k+2];
        s_im = w_im[k] + 2.0 * w_im[k+1] + w_im[k+2];
        total += s_re * s_re + s_im * s_im;
        moment += real'(k - 3) * (s_re * s_re + s_im * s_im);
      end
      if (total > 0.0) begin
        centre = moment / total;
        if (centre < 0.0) centre = -centre;
        if (centre > centre_max) centre_max = centre;
      end
      write_at.push_back(cycle);
      for (int k = 0; k < 8; k++) write_energy.push_back(energy[k]);
      if (write_at.size() > 8) begin
        void'(write_at.pop_front());
        for (int k = 0; k < 8; k++) void'(write_energy.pop_front());
      end
    end
  end

  always @(negedge clk) begin : stat_reader
    int asked;
    longint sampled;
    int value;
    int last;
    real top;
    asked = stat_shift[1];
    stat_shift[1] = stat_shift[0];
    if (watch_car >= 0) begin
      sampled = cycle - 1;
      value = int'(eq_stat_main);
      if (asked == idle_car) begin
        if (value != CENTRE_TAP) idle_bad++;
      end else if (asked == watch_car) begin
        last = -1;
        for (int w = 0; w < write_at.size(); w++) begin
          if (write_at[w] <= sampled - MAIN_DELAY) last = w;
        end
        if (last >= 0) begin
          top = 0.0;
          for (int k = 0; k < 8; k++) begin
            if (write_energy[last*8+k] > top) top = write_energy[last*8+k];
          end
          main_reads++;
          main_seen[value]++;
          if (write_energy[last*8+value] < MAIN_TIE * top) main_bad++;
        end
      end
      rf_stat_car = (int'(rf_stat_car) == watch_car) ? idle_car[SIR_CAR_W-1:0] :
          watch_car[SIR_CAR_W-1:0];
    end
    stat_shift[0] = int'(rf_stat_car);
  end

  // ==========================================================================
  // Scripted shifts, barrier and range pulses
  // ==========================================================================
  // While a carrier is scripted, its shift decisions are overwritten after
  // every centre write, so only the scripted shifts are made. A script entry
  // for the centre write of pair m sets the decision, which stays set until
  // the shift is made. Without a deferral that is the write-back of pair
  // m + 1.
  localparam int BAR_LATENCY = 10;  // first header symbol out to the barrier

  int script_car = -1;
  int script_writes;
  int script_pair[$];
  int script_dir[$];  // +1 taps one symbol earlier (later signal), -1 later
  int script_pending;
  int script_made[$];  // pairs whose write-back made a shift
  int range_pulses[NC];
  bit script_due;

  // The barrier of pair bar_seq is sent BAR_LATENCY clocks after the output
  // of the first header symbol, bar_seq - 39, as the frame synchronizer does.
  // A second barrier, bar_next, can replace it in the same way.
  int bar_car = -1;
  int bar_seq;
  int bar_next;
  longint bar_due = -1;
  longint bar_next_due = -1;

  always @(posedge clk) begin
    script_due <= 1'b0;
    if (script_car >= 0 && u_dut.centre_live[12] && int'(u_dut.centre_car_d[12]) == script_car) begin
      script_due <= 1'b1;
      script_writes <= script_writes + 1;
    end
    if (script_car >= 0 && u_dut.taps_we && int'(u_dut.car_d[6]) == script_car &&
        (u_dut.shift_late_s6 || u_dut.shift_early_s6)) begin
      script_pending = 0;
      script_made.push_back(int'(u_dut.tag_d[6][SIR_TAG_SEQ_LSB+:SIR_SEQ_W]) + SIR_EQ_LOOKAHEAD);
    end
    if (eq_range_valid) range_pulses[eq_range_car]++;
    if (bar_car >= 0 && eq_valid && int'(eq_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]) == bar_car &&
        int'(eq_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W]) == bar_seq - SIR_HDR_LEN - SIR_EQ_LOOKAHEAD) begin
      bar_due <= cycle + BAR_LATENCY;
    end
    if (bar_car >= 0 && eq_valid && int'(eq_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]) == bar_car &&
        int'(eq_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W]) == bar_next - SIR_HDR_LEN - SIR_EQ_LOOKAHEAD) begin
      bar_next_due <= cycle + BAR_LATENCY;
    end
  end

  always @(negedge clk) begin : barrier
    fs_bar_valid = 1'b0;
    if (bar_car >= 0 && cycle == bar_due) begin
      fs_bar_valid = 1'b1;
      fs_bar_car = bar_car[SIR_CAR_W-1:0];
      fs_bar_gen = rf_gen[bar_car*SIR_GEN_W+:SIR_GEN_W];
      fs_bar_seq = bar_seq[SIR_SEQ_W-1:0];
    end
    if (bar_car >= 0 && cycle == bar_next_due) begin
      fs_bar_valid = 1'b1;
      fs_bar_car = bar_car[SIR_CAR_W-1:0];
      fs_bar_gen = rf_gen[bar_car*SIR_GEN_W+:SIR_GEN_W];
      fs_bar_seq = bar_next[SIR_SEQ_W-1:0];
    end
  end

  always @(negedge clk) begin : scripter
    if (script_due) begin
      foreach (script_pair[k]) begin
        if (script_pair[k] == script_writes - 1) script_pending = script_dir[k];
      end
      u_dut.late_q[script_car] = (script_pending > 0);
      u_dut.early_q[script_car] = (script_pending < 0);
    end
  end

  // ==========================================================================
  // Measurements
  // ==========================================================================
  // rms of |y| - 1 over outputs [first, last)
  function automatic real modulus_rms(input int car, input int first, input int last);
    real acc = 0.0;
    for (int n = first; n < last; n++) begin
      real m = $sqrt(real'(out_i[car][n]) ** 2 + real'(out_q[car][n]) ** 2) / ONE;
      acc += (m - 1.0) ** 2;
    end
    return $sqrt(acc / real'(last - first));
  endfunction

  // rms of y * exp(-j*phase) - a over outputs [first, last)
  function automatic real symbol_rms(input int car, input int first, input int last,
                                     input real phase);
    real acc = 0.0;
    for (int n = first; n < last; n++) begin
      real y_re = real'(out_i[car][n]) / ONE;
      real y_im = real'(out_q[car][n]) / ONE;
      real z_re = y_re * $cos(phase) + y_im * $sin(phase);
      real z_im = y_im * $cos(phase) - y_re * $sin(phase);
      acc += (z_re - sym_re[car][n]) ** 2 + (z_im - sym_im[car][n]) ** 2;
    end
    return $sqrt(acc / real'(last - first));
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  int keep_i  [$];
  int keep_q  [$];
  int keep_tag[$];
  int keep2_i [$];
  int keep2_q [$];

  // --------------------------------------------------------------------------
  // Mean output modulus in DD-LMS at one input gain
  // --------------------------------------------------------------------------
  function automatic real mean_modulus(input int car, input int first, input int last);
    real acc = 0.0;
    for (int n = first; n < last; n++) begin
      acc += $sqrt(real'(out_i[car][n]) ** 2 + real'(out_q[car][n]) ** 2) / ONE;
    end
    return acc / real'(last - first);
  endfunction

  task automatic lms_gain_run(input int car, input real gain, input int unsigned seed,
                              input int unsigned sched_seed, output real modulus);
    localparam int COUNT = 16000;
    set_steps(car, 7, 9, 13);
    make_stream(car, COUNT, seed, gain, 0.0, 0.0, 0.0);
    resp_on[car] = 1'b1;
    resp_phase[car] = 0;
    resp_mod[car] = SIR_MOD_QPSK;
    resp_start[car] = 0;
    restart(car);
    run(16'h0001 << car, sched_seed, 20);
    resp_on[car] = 1'b0;
    modulus = mean_modulus(car, COUNT - 2003, COUNT - 3);
  endtask

  // --------------------------------------------------------------------------
  // Drift of the delay in DD-LMS, shifts expected
  // --------------------------------------------------------------------------
  // Every output must carry its own symbol, so a shift that drops or repeats
  // one shows as symbol errors for the rest of the run.
  task automatic drift_case(input string name, input int car, input int count,
                            input int unsigned seed, input int span, input real ramp,
                            input int unsigned sched_seed, input int expect_shifts,
                            input real centre_bound);
    int  outs;
    int  errors = 0;
    int  flagged = 0;
    real worst_rms = 0.0;
    set_steps(car, 9, 9, 12);
    make_drift_stream(car, count, seed, 0.05, 1000, span, ramp, 0.022);
    resp_on[car] = 1'b1;
    resp_phase[car] = 0;
    resp_mod[car] = SIR_MOD_QPSK;
    resp_start[car] = 0;
    range_pulses[car] = 0;
    restart(car);
    watch_start(car);
    run(16'h0001 << car, sched_seed, 20);
    watch_car = -1;
    resp_on[car] = 1'b0;
    outs = out_i[car].size();
    // decision error in windows of 250 outputs after the first 250
    for (int first = 250; first + 250 <= outs; first += 250) begin
      real acc = 0.0;
      for (int n = first; n < first + 250; n++) begin
        real y_re = real'(out_i[car][n]) / ONE;
        real y_im = real'(out_q[car][n]) / ONE;
        real d_re = (y_re < 0.0) ? -0.7071067811865476 : 0.7071067811865476;
        real d_im = (y_im < 0.0) ? -0.7071067811865476 : 0.7071067811865476;
        acc += (y_re - d_re) ** 2 + (y_im - d_im) ** 2;
      end
      if ($sqrt(acc / 250.0) > worst_rms) worst_rms = $sqrt(acc / 250.0);
    end
    for (int n = 0; n < outs; n++) begin
      if ((out_i[car][n] < 0) != (sym_re[car][n] < 0.0) ||
          (out_q[car][n] < 0) != (sym_im[car][n] < 0.0)) begin
        errors++;
      end
      if (out_tag[car][n][SIR_TAG_EQRANGE]) flagged++;
    end
    $display("  %s: %0d shifts, %0d symbol errors in %0d outputs, error rms %.4f worst of 250",
             name, shifts, errors, outs, worst_rms);
    $display("  %s: centre at most %.2f taps off, main tap read %0d times:", name, centre_max,
             main_reads);
    $display("    w0 %0d, w1 %0d, w2 %0d, w3 %0d, w4 %0d, w5 %0d, w6 %0d, w7 %0d", main_seen[0],
             main_seen[1], main_seen[2], main_seen[3], main_seen[4], main_seen[5], main_seen[6],
             main_seen[7]);
    check(outs == count - 3 && shifts == expect_shifts && errors == 0,
          $sformatf("%s: %0d shift, every output on its own symbol", name, expect_shifts));
    check(flagged == 0 && range_pulses[car] == 0, $sformatf("%s: no shift past the range", name));
    check(main_reads > 1000 && main_bad == 0 && idle_bad == 0,
          $sformatf("%s: main tap readout follows the taps, idle carrier reads 3", name));
    check(main_seen[0] + main_seen[1] + main_seen[5] + main_seen[6] + main_seen[7] == 0 &&
          (expect_shifts == 0 || (main_seen[2] > 0 && main_seen[4] > 0)) &&
          centre_max < centre_bound,
          $sformatf("%s: main tap within one position of w3, centre below %.3f taps", name,
                    centre_bound));
    check(worst_rms < 0.15, $sformatf("%s: decision error below 0.15 rms", name));
  endtask

  // --------------------------------------------------------------------------
  // Drift of two symbols towards newer samples, past the window range
  // --------------------------------------------------------------------------
  // The first shift takes the offset to +1 and the second cannot move the
  // window, so the outputs from the flagged one on repeat one symbol.
  task automatic range_drift_case();
    localparam int CAR = 8;
    localparam int COUNT = 43000;
    int outs;
    int flag_first = -1;
    int flagged = 0;
    int errors = 0;
    set_steps(CAR, 9, 9, 12);
    make_drift_stream(CAR, COUNT, 32'h5eed_0040, 0.05, 1000, 40000, 2.0, 0.022);
    resp_on[CAR] = 1'b1;
    resp_phase[CAR] = 0;
    resp_mod[CAR] = SIR_MOD_QPSK;
    resp_start[CAR] = 0;
    range_pulses[CAR] = 0;
    restart(CAR);
    watch_start(CAR);
    run(16'h0001 << CAR, 32'h0000_1111, 20);
    watch_car = -1;
    resp_on[CAR] = 1'b0;
    outs = out_i[CAR].size();
    for (int n = 0; n < outs; n++) begin
      if (out_tag[CAR][n][SIR_TAG_EQRANGE]) begin
        flagged++;
        if (flag_first < 0) flag_first = n;
      end
    end
    // symbol n before the flag, n - 1 from the flag on
    for (int n = 1; n < outs; n++) begin
      int m = (flag_first >= 0 && n >= flag_first) ? n - 1 : n;
      if ((out_i[CAR][n] < 0) != (sym_re[CAR][m] < 0.0) ||
          (out_q[CAR][n] < 0) != (sym_im[CAR][m] < 0.0)) begin
        errors++;
      end
    end
    $display("  range drift: %0d shifts, %0d range pulses, %0d outputs flagged from %0d, %0d symbol errors",
             shifts, range_pulses[CAR], flagged, flag_first, errors);
    check(outs == COUNT - 3 && shifts == 2 && range_pulses[CAR] == 1 && flagged == 69 &&
          flag_first > 1000 && errors <= 1,
          "range drift: the second shift repeats one symbol, flags 69 outputs and pulses once");
  endtask

  // --------------------------------------------------------------------------
  // Scripted shifts against the testbench's window model
  // --------------------------------------------------------------------------
  // A shift decided after pair m is made at the write-back of pair m + 1, or
  // at the barrier pair when m + 1 lies from barrier - 34 to barrier - 1, and
  // applies from the output of the pair after it, two outputs back. A second
  // barrier whose pair - 35 lies in that window extends it to its own pair.
  localparam int DEFER_LEAD = 34;

  int script_mismatches;
  int script_off_symbol;
  int script_bad_tags;
  int script_flag_first;
  int script_flag_last;
  int script_flagged;
  int script_range_at;
  int script_offsets[int];
  int script_expect_made[$];

  task automatic script_case(input int car, input int count, input int unsigned seed,
                             input int pairs[$], input int dirs[$], input int barrier,
                             input int barrier_next);
    localparam int OFFSET_MIN = -3;
    localparam int OFFSET_MAX = 1;
    int tap = 3;
    int offset = 0;
    bit lost = 1'b0;
    int model_i;
    int model_q;
    int apply_at[$];
    int window_start = barrier - DEFER_LEAD;
    int window_end = barrier - 1;
    script_mismatches = 0;
    script_off_symbol = 0;
    script_bad_tags = 0;
    script_flag_first = -1;
    script_flag_last = -1;
    script_flagged = 0;
    script_range_at = -1;
    script_offsets.delete();
    script_expect_made.delete();
    script_made.delete();
    if (barrier_next >= 0 && barrier_next - DEFER_LEAD - 1 >= window_start &&
        barrier_next - DEFER_LEAD - 1 <= window_end) begin
      window_end = barrier_next - 1;
    end
    foreach (pairs[k]) begin
      int made = pairs[k] + 1;
      if (barrier >= 0 && made >= window_start && made <= window_end) made = window_end + 1;
      script_expect_made.push_back(made);
      apply_at.push_back(made - 2);
    end
    set_steps(car, 6, 6, 0);
    make_axis_stream(car, count, seed);
    range_pulses[car] = 0;
    script_pair = pairs;
    script_dir = dirs;
    script_writes = 0;
    script_pending = 0;
    restart(car);
    script_car = car;
    bar_car = (barrier >= 0) ? car : -1;
    bar_seq = barrier;
    bar_next = barrier_next;
    watch_start(car);
    run(16'h0001 << car, seed ^ 32'h0000_1010, 30);
    watch_car = -1;
    script_car = -1;
    bar_car = -1;
    for (int s = 0; s < out_i[car].size(); s++) begin
      int pair;
      foreach (apply_at[k]) begin
        if (s == apply_at[k]) begin
          // the window moves only on a framed carrier
          if (dirs[k] > 0) begin
            tap -= 2;
            if (restart_framed) begin
              if (offset < OFFSET_MAX) offset++;
              else script_range_at = s;
            end
          end else begin
            tap += 2;
            if (restart_framed) begin
              if (offset > OFFSET_MIN) offset--;
              else script_range_at = s;
            end
          end
          script_offsets[offset] = 1;
          // a tap moved off the span is dropped
          if (tap < 0 || tap > 7) lost = 1'b1;
        end
      end
      // tap k sits on sample k of pairs s-1+offset to s+2+offset
      pair = s - 1 + offset + tap / 2;
      if (lost) begin
        model_i = 0;
        model_q = 0;
      end else if (tap % 2 == 1) begin
        model_i = stim_on_i[car][pair];
        model_q = stim_on_q[car][pair];
      end else begin
        model_i = stim_mid_i[car][pair];
        model_q = stim_mid_q[car][pair];
      end
      if (out_i[car][s] != model_i || out_q[car][s] != model_q) script_mismatches++;
      if (script_range_at < 0 && (out_i[car][s] != stim_on_i[car][s] || out_q[car][s] != stim_on_q[car][s])) begin
        script_off_symbol++;
      end
      if (out_tag[car][s][SIR_TAG_SEQ_LSB+:SIR_SEQ_W] != s[SIR_SEQ_W-1:0] ||
          !out_tag[car][s][SIR_TAG_EQLAT]) begin
        script_bad_tags++;
      end
      if (out_tag[car][s][SIR_TAG_EQRANGE]) begin
        script_flagged++;
        if (script_flag_first < 0) script_flag_first = s;
        script_flag_last = s;
      end
    end
    $display("  %0d shifts made at pairs%s (model%s), %0d outputs, %0d off the model", shifts,
             pair_list(script_made), pair_list(script_expect_made), out_i[car].size(), script_mismatches);
    $display("  past the range at output %0d, flagged outputs %0d to %0d, %0d range pulses",
             script_range_at, script_flag_first, script_flag_last, range_pulses[car]);
  endtask

  function automatic string pair_list(input int pairs[$]);
    pair_list = "";
    foreach (pairs[k]) pair_list = {pair_list, $sformatf(" %0d", pairs[k])};
  endfunction

  // every output equals the model, the sequence is continuous and the shifts
  // are made where the model makes them
  function automatic bit script_exact(input int car, input int count);
    script_exact = script_made == script_expect_made && out_i[car].size() == count - 3 &&
        script_mismatches == 0 && script_bad_tags == 0;
  endfunction

  // one range pulse and 69 outputs flagged from the output of the slip
  function automatic bit script_flag_once(input int car, input int range_output);
    script_flag_once = script_range_at == range_output && script_flag_first == range_output &&
        script_flag_last == range_output + 68 && script_flagged == 69 && range_pulses[car] == 1;
  endfunction

  task automatic shift_case();
    localparam int CAR = 14;
    localparam int COUNT = 400;
    int pairs[$] = '{40, 80, 120, 130, 170, 180, 220, 260};
    int dirs[$] = '{1, -1, -1, -1, 1, 1, 1, 1};
    script_case(CAR, COUNT, 32'h5eed_0030, pairs, dirs, -1, -1);
    check(script_exact(CAR, COUNT), "shifts: every output equals the window model, sequence continuous");
    check(script_off_symbol == 0 && script_offsets.exists(1) && script_offsets.exists(-2),
          "shifts: each way and twice in a row, every output keeps its symbol");
    check(script_flag_once(CAR, 259), "shifts: a shift past the range flags 69 outputs and pulses once");
  endtask

  // Three shifts towards older samples take the offset to -3 and the unit
  // tap off the span, so the outputs from then on are zero, and the fourth
  // shift passes the range.
  task automatic range_older_case();
    localparam int CAR = 6;
    localparam int COUNT = 240;
    int pairs[$] = '{40, 60, 80, 120};
    int dirs[$] = '{-1, -1, -1, -1};
    script_case(CAR, COUNT, 32'h5eed_0050, pairs, dirs, -1, -1);
    check(script_exact(CAR, COUNT) && script_offsets.exists(-3) && script_off_symbol == 40,
          "range at -3: every output equals the window model, sequence continuous");
    check(script_flag_once(CAR, 119), "range at -3: the shift past the range flags 69 outputs and pulses once");
  endtask

  // The barrier pair is 200, so shifts are deferred from pair 166 to 199.
  // The decision after pair 164 is made at pair 165, the first pair that a
  // barrier can miss, and the one after pair 180 waits for pair 200.
  task automatic defer_case();
    localparam int CAR = 9;
    localparam int COUNT = 300;
    localparam int BARRIER = 200;
    int pairs[$] = '{100, 164, 180};
    int dirs[$] = '{1, -1, 1};
    script_case(CAR, COUNT, 32'h5eed_0060, pairs, dirs, BARRIER, -1);
    check(script_exact(CAR, COUNT) && script_off_symbol == 0 && script_range_at < 0,
          "defer: a shift inside the header window waits for the barrier pair, every output on the model");
  endtask

  // Before its first barrier a carrier has no frame alignment, and a shift
  // moves the taps but not the window, so the output repeats one symbol
  // after the shift towards newer samples and skips it again after the
  // shift back.
  task automatic unframed_case();
    localparam int CAR = 5;
    localparam int COUNT = 200;
    int pairs[$] = '{40, 80};
    int dirs[$] = '{1, -1};
    bit repeated = 1'b1;
    restart_framed = 1'b0;
    script_case(CAR, COUNT, 32'h5eed_0080, pairs, dirs, -1, -1);
    restart_framed = 1'b1;
    for (int s = 39; s < 79; s++) begin
      if (out_i[CAR][s] != stim_on_i[CAR][s-1] || out_q[CAR][s] != stim_on_q[CAR][s-1]) repeated = 1'b0;
    end
    check(script_exact(CAR, COUNT) && repeated && script_flagged == 0 && range_pulses[CAR] == 0,
          "unframed: a shift before the first barrier keeps the window, no flag and no range pulse");
  endtask

  // A second barrier at pair 215 arrives while the window of the first still
  // holds its pair 180, so the window runs on to pair 214.
  task automatic defer_replace_case();
    localparam int CAR = 7;
    localparam int COUNT = 300;
    int pairs[$] = '{164, 178};
    int dirs[$] = '{-1, 1};
    script_case(CAR, COUNT, 32'h5eed_0070, pairs, dirs, 200, 215);
    check(script_exact(CAR, COUNT) && script_off_symbol == 0 && script_range_at < 0,
          "defer: a replacing barrier extends the window to its own pair, every output on the model");
  endtask

  task automatic run_tests();
    load_known();
    rst_n = 1'b0;
    rf_cfg = '0;
    rf_gen = '0;
    rf_restart_valid = 1'b0;
    rf_restart_car = '0;
    acq_state = '0;
    rf_stat_car = '0;
    fs_bar_valid = 1'b0;
    fs_bar_car = '0;
    fs_bar_gen = '0;
    fs_bar_seq = '0;
    iss_valid = 1'b0;
    iss_tag = '0;
    iss_mid_i = '0;
    iss_mid_q = '0;
    iss_on_i = '0;
    iss_on_q = '0;
    for (int c = 0; c < NC; c++) begin
      resp_on[c] = 1'b0;
      resp_phase[c] = 0;
      resp_mod[c] = SIR_MOD_QPSK;
      resp_start[c] = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // ------------------------------------------------------------------------
    // 1. Unit gain after restart, latency, tags
    // ------------------------------------------------------------------------
    begin
      bit ok_tags = 1'b1;
      bit ok_pass = 1'b1;
      set_steps(0, 15, 15, 0);
      restart(0);
      make_stream(0, 40, 32'h1234_5678, 1.0, 0.0, 0.0, 0.0);
      run(16'h0001, 32'h0000_0101, 0);
      check(out_i[0].size() == 37, "restart: first three inputs give no output");
      for (int n = 0; n < out_i[0].size(); n++) begin
        if (n < 20 && ((out_i[0][n] - stim_on_i[0][n]) > 1 || (stim_on_i[0][n] - out_i[0][n]) > 1 ||
                       (out_q[0][n] - stim_on_q[0][n]) > 1 || (stim_on_q[0][n] - out_q[0][n]) > 1)) begin
          ok_pass = 1'b0;
        end
      end
      foreach (out_tag[0][n]) begin
        if (!out_tag[0][n][SIR_TAG_EQLAT] || out_tag[0][n][SIR_TAG_EQRANGE]) ok_tags = 1'b0;
        out_tag[0][n][SIR_TAG_EQLAT] = 1'b0;
        if (out_tag[0][n] != issued_tag[0][n]) ok_tags = 1'b0;
      end
      check(ok_tags, "restart: output s carries the tag of input s, at the longer latency");
      check(ok_pass, "restart: centre tap is one, output equals the on-time sample");
    end

    // ------------------------------------------------------------------------
    // 2. CMA from a wrong gain
    // ------------------------------------------------------------------------
    begin
      real rms_before;
      real rms_after;
      set_steps(1, 6, 15, 0);
      restart(1);
      make_stream(1, 2500, 32'h0bad_cafe, 0.5, 0.0, 0.0, 0.7);
      run(16'h0002, 32'h0000_0202, 20);
      rms_before = modulus_rms(1, 0, 20);
      rms_after  = modulus_rms(1, 2000, 2497);
      $display("  cma gain: modulus rms %.4f before, %.4f after", rms_before, rms_after);
      check(rms_before > 0.4 && rms_after < 0.02, "cma: gain 0.5 normalized to unit modulus");
    end

    // ------------------------------------------------------------------------
    // 3. CMA on a two-ray channel
    // ------------------------------------------------------------------------
    begin
      real rms_before;
      real rms_after;
      set_steps(2, 7, 15, 0);
      restart(2);
      make_stream(2, 6000, 32'h5eed_0003, 1.0, 0.4, 1.1, 0.0);
      run(16'h0004, 32'h0000_0303, 20);
      rms_before = modulus_rms(2, 0, 200);
      rms_after  = modulus_rms(2, 5000, 5997);
      $display("  cma two-ray: modulus rms %.4f before, %.4f after", rms_before, rms_after);
      check(rms_before > 0.05 && rms_after < 0.01, "cma: two-ray echo 0.4 at T/2 equalized");
    end

    // ------------------------------------------------------------------------
    // 4. Decision-directed LMS with feedback records
    // ------------------------------------------------------------------------
    begin
      real phase = 0.5;
      real with_fb;
      real without_fb;
      int  errors = 0;
      set_steps(4, 15, 6, 0);
      restart(4);
      make_stream(4, 3000, 32'h5eed_0004, 0.8, 0.3, 2.0, phase);
      resp_on[4] = 1'b0;
      run(16'h0010, 32'h0000_0404, 20);
      without_fb = symbol_rms(4, 2500, 2997, phase);
      restart(4);
      resp_on[4] = 1'b1;
      resp_phase[4] = int'(phase / TWO_PI * 65536.0);
      resp_mod[4] = SIR_MOD_QPSK;
      run(16'h0010, 32'h0000_0404, 20);
      with_fb = symbol_rms(4, 2500, 2997, phase);
      for (int n = 2500; n < 2997; n++) begin
        real y_re;
        real y_im;
        real z_re;
        real z_im;
        y_re = real'(out_i[4][n]);
        y_im = real'(out_q[4][n]);
        z_re = y_re * $cos(phase) + y_im * $sin(phase);
        z_im = y_im * $cos(phase) - y_re * $sin(phase);
        if ((z_re < 0.0) != (sym_re[4][n] < 0.0) || (z_im < 0.0) != (sym_im[4][n] < 0.0)) errors++;
      end
      $display("  dd-lms: symbol rms %.4f without records, %.4f with records, %0d errors",
               without_fb, with_fb, errors);
      check(without_fb > 0.15, "dd-lms: no adaptation without records (CMA step 2^-15)");
      check(with_fb < 0.03 && errors == 0,
            "dd-lms: records of s-4 drive the error to the decision");
      resp_on[4] = 1'b0;
    end

    // ------------------------------------------------------------------------
    // 5. Leakage on every update
    // ------------------------------------------------------------------------
    begin
      int probe = 40;
      longint w = 1 << 20;
      int expect_i;
      set_steps(5, 15, 15, 4);
      restart(5);
      make_stream(5, probe + 4, 32'h1, 0.0, 0.0, 0.0, 0.0);
      stim_on_i[5][probe] = 8192;
      run(16'h0020, 32'h0000_0505, 0);
      // updates happen from the fourth visit on, so the probe sees probe leaks
      for (int n = 0; n < probe; n++) w = w - (w >>> 4);
      expect_i = int'(((w >>> 6) * 8192 + 8192) >>> 14);
      $display("  leak: output %0d, expected %0d", out_i[5][probe], expect_i);
      check(out_i[5][probe] == expect_i && out_q[5][probe] == 0,
            "leak: w -= w >> 4 on every update");
    end

    // ------------------------------------------------------------------------
    // 6. Saturation freezes the taps
    // ------------------------------------------------------------------------
    begin
      bit  exact = 1'b1;
      bit  sat_tag = 1'b1;
      real rms_after;
      set_steps(6, 6, 15, 12);
      restart(6);
      make_stream(6, 3000, 32'h5eed_0006, 0.5, 0.0, 0.0, 0.0);
      for (int n = 0; n < 1000; n++) stim_sat[6][n] = 1'b1;
      run(16'h0040, 32'h0000_0606, 20);
      for (int n = 0; n < 990; n++) begin
        if (out_i[6][n] != stim_on_i[6][n] || out_q[6][n] != stim_on_q[6][n]) exact = 1'b0;
        if (!out_tag[6][n][SIR_TAG_SAT]) sat_tag = 1'b0;
      end
      rms_after = modulus_rms(6, 2500, 2997);
      $display("  sat: modulus rms %.4f after the burst", rms_after);
      check(exact, "sat: no update and no leak while sat is set");
      check(sat_tag, "sat: sat tag passed to the output");
      check(rms_after < 0.04, "sat: adaptation resumes after the burst (leak 2^-12)");
    end

    // ------------------------------------------------------------------------
    // 7. Two interleaved carriers match each alone
    // ------------------------------------------------------------------------
    begin
      bit same3 = 1'b1;
      bit same9 = 1'b1;
      set_steps(3, 7, 15, 6);
      set_steps(9, 9, 6, 8);
      make_stream(3, 1500, 32'h5eed_0007, 0.7, 0.4, 0.3, 0.2);
      make_stream(9, 1500, 32'h5eed_0009, 1.3, 0.2, 2.5, -1.0);
      resp_phase[9] = int'(-1.0 / TWO_PI * 65536.0) & 16'hffff;
      resp_mod[9]   = SIR_MOD_QPSK;
      resp_start[9] = 300;
      restart(3);
      run(16'h0008, 32'h0000_0707, 10);
      keep_i = out_i[3];
      keep_q = out_q[3];
      keep_tag = out_tag[3];
      resp_on[9] = 1'b1;
      restart(9);
      run(16'h0200, 32'h0000_0909, 40);
      keep2_i = out_i[9];
      keep2_q = out_q[9];
      restart(3);
      restart(9);
      run(16'h0208, 32'h0000_0a0a, 30);
      $display("  isolation: sizes %0d/%0d and %0d/%0d", out_i[3].size(), keep_i.size(),
               out_i[9].size(), keep2_i.size());
      same3 = (out_i[3] == keep_i) && (out_q[3] == keep_q);
      for (int n = 0; n < keep_tag.size(); n++) begin
        // the generation differs between the runs
        if ((out_tag[3][n] & ~32'h30) != (keep_tag[n] & ~32'h30)) same3 = 1'b0;
      end
      same9 = (out_i[9] == keep2_i) && (out_q[9] == keep2_q) && (out_i[9].size() == 1497);
      check(same3, "isolation: carrier 3 bit-identical alone and interleaved");
      check(same9, "isolation: carrier 9 with DD records bit-identical alone and interleaved");
      resp_on[9] = 1'b0;
    end

    // ------------------------------------------------------------------------
    // 8. Restart in mid-traffic and stale generations
    // ------------------------------------------------------------------------
    begin
      int before_count;
      make_stream(7, 200, 32'h5eed_0008, 1.0, 0.0, 0.0, 0.0);
      set_steps(7, 15, 15, 0);
      restart(7);
      fork
        run(16'h0080, 32'h0000_0b0b, 0);
        begin
          repeat (600) @(negedge clk);
          rf_restart_valid = 1'b1;
          rf_restart_car = 4'd7;
          rf_gen[7*SIR_GEN_W+:SIR_GEN_W] = rf_gen[7*SIR_GEN_W+:SIR_GEN_W] + 1'b1;
          @(negedge clk);
          rf_restart_valid = 1'b0;
        end
      join
      before_count = out_i[7].size();
      $display("  restart: %0d outputs of 200 before the generation changed", before_count);
      check(before_count < 198 && before_count > 0,
            "restart: stale generation dropped after restart");
    end

    // ------------------------------------------------------------------------
    // 9. Timing offset drifting by one symbol, later and earlier
    // ------------------------------------------------------------------------
    // Roll-off 0.05, Es/N0 30 dB, the steps and leakage of the test plan and
    // DD-LMS from the first output. The delay is constant for 1000 symbols,
    // ramps by one symbol over 20000 (50 ppm) and then stays. The one shift
    // moves the window with the taps, so no symbol is lost or repeated.
    drift_case("drift later", 10, 23000, 32'h5eed_0010, 20000, 1.0, 32'h0000_0c0c, 1, 1.5);
    drift_case("drift earlier", 11, 23000, 32'h5eed_0011, 20000, -1.0, 32'h0000_0c0d, 1, 1.5);

    // the shift lands on the same symbol beside another carrier
    begin
      keep_i = out_i[10];
      keep_q = out_q[10];
      make_drift_stream(10, 23000, 32'h5eed_0010, 0.05, 1000, 20000, 1.0, 0.022);
      resp_on[10] = 1'b1;
      restart(10);
      restart(3);
      run(16'h0400 | 16'h0008, 32'h0000_0d0d, 40);
      resp_on[10] = 1'b0;
      check(out_i[10] == keep_i && out_q[10] == keep_q,
            "drift later: bit-identical outputs alone and beside carrier 3");
    end

    // ------------------------------------------------------------------------
    // 10. Timing offset drifting by 0.6 symbol, held by the outer leakage
    // ------------------------------------------------------------------------
    // Following the delay would put the centre near 1.2 taps, past the
    // 1.125 of a shift. In DD-LMS the outer-tap leakage holds it below that.
    drift_case("held later", 12, 16000, 32'h5eed_0020, 10000, 0.6, 32'h0000_0e0e, 0, 1.125);
    drift_case("held earlier", 13, 16000, 32'h5eed_0021, 10000, -0.6, 32'h0000_0e0f, 0, 1.125);

    // ------------------------------------------------------------------------
    // 11. Scripted shifts with a unit tap
    // ------------------------------------------------------------------------
    // The taps stay a unit tap, so the testbench's model of every output is
    // the sample under the tap at the model's window offset. Shifts are made
    // each way, twice in a row towards older samples, and finally once past
    // the range towards newer samples, which moves the tap off the span.
    shift_case();

    // ------------------------------------------------------------------------
    // 12. Drift of two symbols, the second shift past the range
    // ------------------------------------------------------------------------
    range_drift_case();

    // ------------------------------------------------------------------------
    // 13. Scripted shift past the range at offset -3
    // ------------------------------------------------------------------------
    range_older_case();

    // ------------------------------------------------------------------------
    // 14. Scripted shift inside a header, deferred to the barrier pair
    // ------------------------------------------------------------------------
    defer_case();
    defer_replace_case();

    // ------------------------------------------------------------------------
    // 15. Shifts before the first barrier keep the window
    // ------------------------------------------------------------------------
    unframed_case();

    // ------------------------------------------------------------------------
    // 16. Gain of DD-LMS at three input levels
    // ------------------------------------------------------------------------
    // The steps and leakage of the test plan, a clean channel and records
    // from the first output. The LMS step grows with the input power, so a
    // fixed leakage leaves the gain short of its unit at the low level.
    begin
      real gain_low;
      real gain_unit;
      real gain_high;
      lms_gain_run(14, 0.5, 32'h5eed_0016, 32'h0000_1616, gain_low);
      lms_gain_run(14, 1.0, 32'h5eed_0017, 32'h0000_1617, gain_unit);
      lms_gain_run(14, 1.8, 32'h5eed_0018, 32'h0000_1618, gain_high);
      $display("  level: mean modulus %.4f, %.4f and %.4f at input gains 0.5, 1.0 and 1.8",
               gain_low, gain_unit, gain_high);
      check(gain_low > 0.95 && gain_unit > 0.95 && gain_high > 0.95,
            "level: DD-LMS gain within 5% of unit at input gains 0.5, 1.0 and 1.8");
      check(gain_low > gain_unit - 0.02, "level: gain at input gain 0.5 within 0.02 of that at 1.0");
    end

    $display("%0d passed, %0d failed, %0d known issues", passed, failed, known_failed);
    if (failed != 0) $fatal(1, "equalizer tests failed");
    $finish;
  endtask

  initial run_tests();

endmodule
