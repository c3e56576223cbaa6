// ============================================================================
// tb_timing.sv : timing recovery unit testbench
// ============================================================================

`timescale 1ns / 1ps

module automatic tb_timing;

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer LOOP_DELAY = 10;
  localparam integer WATCHDOG = 2_000_000;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic [NC*SIR_CFG_W-1:0] rf_cfg = '0;
  logic [NC*SIR_GEN_W-1:0] rf_gen = '0;
  logic                    rf_restart_valid = 1'b0;
  logic [   SIR_CAR_W-1:0] rf_restart_car = '0;
  logic                    fe_valid = 1'b0;
  logic                    fe_ready;
  logic [   SIR_TAG_W-1:0] fe_tag = '0;
  logic [   SIR_SMP_W-1:0] fe_i = '0;
  logic [   SIR_SMP_W-1:0] fe_q = '0;
  logic                    fe_last = 1'b0;
  logic                    tim_valid;
  logic [   SIR_TAG_W-1:0] tim_tag;
  logic [   SIR_SMP_W-1:0] tim_i;
  logic [   SIR_SMP_W-1:0] tim_q;
  logic                    tim_bend_valid;
  logic [   SIR_CAR_W-1:0] tim_bend_car;
  logic [   SIR_GEN_W-1:0] tim_bend_gen;
  logic                    acq_mode_valid = 1'b0;
  logic [   SIR_CAR_W-1:0] acq_mode_car = '0;
  logic [   SIR_GEN_W-1:0] acq_mode_gen = '0;
  logic [   SIR_SEQ_W-1:0] acq_mode_seq = '0;
  logic [  SIR_MODE_W-1:0] acq_mode = '0;
  logic                    tim_mode_valid;
  logic [   SIR_CAR_W-1:0] tim_mode_car;
  logic [   SIR_GEN_W-1:0] tim_mode_gen;
  logic [SIR_BURST_CNT_W-1:0] tim_mode_burst;
  logic                    tim_mode_wide;

  sir_timing u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .acq_mode_valid  (acq_mode_valid),
      .acq_mode_car    (acq_mode_car),
      .acq_mode_gen    (acq_mode_gen),
      .acq_mode_seq    (acq_mode_seq),
      .acq_mode        (acq_mode),
      .fe_valid        (fe_valid),
      .fe_ready        (fe_ready),
      .fe_tag          (fe_tag),
      .fe_i            (fe_i),
      .fe_q            (fe_q),
      .fe_last         (fe_last),
      .tim_valid       (tim_valid),
      .tim_tag         (tim_tag),
      .tim_i           (tim_i),
      .tim_q           (tim_q),
      .tim_bend_valid  (tim_bend_valid),
      .tim_bend_car    (tim_bend_car),
      .tim_bend_gen    (tim_bend_gen),
      .tim_mode_valid  (tim_mode_valid),
      .tim_mode_car    (tim_mode_car),
      .tim_mode_gen    (tim_mode_gen),
      .tim_mode_burst  (tim_mode_burst),
      .tim_mode_wide   (tim_mode_wide),
      .rf_stat_car     ({SIR_CAR_W{1'b0}}),
      .tim_stat_corr   ()
  );

  always #1 clk = !clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  // ==========================================================================
  // Reference model, written from the arithmetic in the timing datasheet
  // ==========================================================================
  typedef struct {
    int i;
    int q;
    bit ontime;
    bit sat;
    bit retune;
    int sym;
    real when;
  } out_t;

  typedef struct {
    int hist_i[3];
    int hist_q[3];
    longint resid;
    longint step;
    bit step_ok;
    bit ontime_next;
    int sym;
    bit pend_sat;
    bit pend_retune;
    longint ring[LOOP_DELAY];
    int prev_i;
    int prev_q;
    bit prev_sat;
    int warm;
    bit fast;
    int mid_i;
    int mid_q;
    bit mid_sat;
    longint avg;
    longint integ;
    int older_i;
    int older_q;
    bit older_sat;
    longint prev_pwr;
    int count;
    bit pend_valid;
    int pend_seq;
    int pend_mode;
    bit track;
    bit wide;
    bit found;
    bit lost;
    int bends;
    longint inputs;
    longint level;
    int gain;
    int gain_step;
    int ontimes;
    int gain_last;
  } ref_t;

  ref_t ref_state[NC];
  longint integ_log[NC][$];
  real when_log[NC][$];
  int gain_log[NC][$];
  longint ref_cfg_step[NC];
  int ref_cfg_kp[NC];
  int ref_cfg_ki[NC];
  int ref_cfg_kpt[NC];
  int ref_cfg_kit[NC];
  int ref_cfg_rolloff[NC];

  // relay messages expected from the reference, in order
  typedef struct {
    int car;
    int burst;
    bit wide;
  } relay_t;
  relay_t relay_expect[$];
  relay_t relay_got[$];

  function automatic void ref_clear(int car);
    ref_t blank;
    blank.hist_i = '{0, 0, 0};
    blank.hist_q = '{0, 0, 0};
    blank.resid = 0;
    blank.step = 0;
    blank.step_ok = 0;
    blank.ontime_next = 0;
    blank.sym = 0;
    blank.pend_sat = 0;
    blank.pend_retune = 0;
    foreach (blank.ring[n]) blank.ring[n] = 0;
    blank.prev_i = 0;
    blank.prev_q = 0;
    blank.prev_sat = 0;
    blank.warm = 0;
    blank.fast = 1;
    blank.mid_i = 0;
    blank.mid_q = 0;
    blank.mid_sat = 0;
    blank.avg = 0;
    blank.integ = 0;
    blank.level = 64'h80_0000;
    blank.gain = 0;
    blank.gain_step = 0;
    blank.ontimes = 0;
    blank.gain_last = 0;
    blank.older_i = 0;
    blank.older_q = 0;
    blank.older_sat = 0;
    blank.prev_pwr = 0;
    blank.count = 0;
    blank.pend_valid = 0;
    blank.pend_seq = 0;
    blank.pend_mode = 0;
    blank.track = 0;
    blank.wide = 0;
    blank.found = 0;
    blank.lost = 0;
    blank.bends = 0;
    blank.inputs = 0;
    ref_state[car] = blank;
  endfunction

  function automatic longint clamp(longint v, longint lo, longint hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic longint clamp_step(longint v);
    return clamp(v, 64'd8388608, 64'd17825792);  // 0.5 to 1.0625 in U2.24
  endfunction

  function automatic longint seed(int index);
    longint den = 129 + 2 * index;
    return (2 * (64'd1 << 23) + den) / (2 * den);
  endfunction

  function automatic int calc_mu(longint num, longint step);
    longint half = (step >> 24) & 1;
    longint norm = half ? ((step >> 1) & 64'hFFFFFF) : (step & 64'hFFFFFF);
    longint r0 = seed(int'((norm >> 17) & 63));
    longint e = ((norm >> 6) * r0) >> 16;
    longint f = ((64'd1 << 18) - e) & 64'h3FFFF;
    longint r1 = ((r0 * f) >> 16) & 64'h3FFFF;
    longint frac = (num >> 7) * r1;
    if (half) begin
      if ((frac >> 34) != 0) return 16'hFFFF;
      return int'((frac >> 18) & 64'hFFFF);
    end
    if ((frac >> 33) != 0) return 16'hFFFF;
    return int'((frac >> 17) & 64'hFFFF);
  endfunction

  function automatic int farrow(int x0, int x1, int x2, int x3, int mu);
    longint c3 = x3 - x0 + 3 * (x1 - x2);
    longint c2 = 3 * (x0 + x2 - 2 * x1);
    longint c1 = 6 * x2 - 2 * x0 - 3 * x1 - x3;
    longint h2 = ((c3 * mu) >>> 12) + (c2 * 16);
    longint h1 = ((h2 * mu) >>> 16) + (c1 * 16);
    longint p1 = (h1 * mu) >>> 16;
    longint sc = (p1 * 10923) >>> 16;
    longint y = (x1 * 16 + sc + 8) >>> 4;
    return int'(clamp(y, -32768, 32767));
  endfunction

  function automatic int lead_one(longint v);
    int pos = 0;
    for (int b = 0; b < 32; b++) if ((v >> b) & 1) pos = b;
    return pos;
  endfunction

  // four bits below the leading one of the average
  function automatic int mant_of(longint v);
    int lead = lead_one(v);
    return int'(((v << (31 - lead)) >> 27) & 15);
  endfunction

  // scale tables of the specification, section 6.2
  function automatic longint gardner_scale(int mant);
    int table_g[16] = '{1536, 1536, 1536, 1280, 1280, 1280, 1152, 1152,
                        1088, 1040, 1008, 960, 960, 896, 896, 896};
    return table_g[mant];
  endfunction

  function automatic longint modulus_scale(int rolloff, int mant);
    int table_m[3][16] = '{
        '{384, 320, 320, 288, 254, 224, 224, 192, 192, 160, 144, 144, 132, 124, 112, 112},
        '{448, 384, 320, 288, 272, 248, 224, 192, 192, 160, 160, 144, 136, 130, 120, 112},
        '{496, 448, 384, 320, 320, 288, 264, 240, 224, 192, 192, 192, 160, 160, 144, 136}};
    return table_m[rolloff][mant];
  endfunction

  function automatic void ref_loop(int car, out_t o);
    ref_t s = ref_state[car];
    if (!o.ontime) begin
      s.older_i   = s.mid_i;
      s.older_q   = s.mid_q;
      s.older_sat = s.mid_sat;
      s.mid_i     = o.i;
      s.mid_q     = o.q;
      s.mid_sat   = o.sat;
    end else begin
      bit modulus = ref_cfg_rolloff[car] != 3;
      longint ted = modulus ?
          longint'(s.prev_i) * (s.mid_i - s.older_i) + longint'(s.prev_q) * (s.mid_q - s.older_q) :
          longint'(o.i - s.prev_i) * s.mid_i + longint'(o.q - s.prev_q) * s.mid_q;
      longint pwr = (longint'(o.i) * o.i + longint'(o.q) * o.q) >> 1;
      bit frozen;
      bit pull;
      longint wide;
      longint avg_before = s.avg;
      longint bound = clamp_step(ref_cfg_step[car]) >> 11;
      int lead;
      int shift;
      int kp;
      int ki;
      bit due;
      longint prop;
      longint inc;

      // mode event due at this symbol
      due = s.pend_valid && (((s.count - s.pend_seq) & 4095) < 2048);
      if (due) begin
        // return to search or entry to reacquire: warm-up and pull-in gear
        // again from this symbol
        if ((s.found && !s.pend_mode[SIR_MODE_FOUND]) || (s.track && !s.pend_mode[SIR_MODE_TRACK])) s.warm = 0;
        // lost from an entry to reacquire until frame lock or search
        if (s.track && !s.pend_mode[SIR_MODE_TRACK] && s.pend_mode[SIR_MODE_FOUND]) s.lost = 1;
        else if (s.pend_mode[SIR_MODE_TRACK] || !s.pend_mode[SIR_MODE_FOUND]) s.lost = 0;
        s.track = s.pend_mode[SIR_MODE_TRACK];
        s.pend_valid = 0;
        s.found = s.pend_mode[SIR_MODE_FOUND];
        if (s.pend_mode[SIR_MODE_WIDE] != s.wide) begin
          relay_t r;
          r.car = car;
          r.burst = (s.bends + SIR_MODE_BURSTS) & 255;
          r.wide = s.pend_mode[SIR_MODE_WIDE];
          relay_expect.push_back(r);
          s.wide = r.wide;
        end
      end
      s.count = (s.count + 1) & 4095;
      frozen = o.sat || s.prev_sat || s.mid_sat || (modulus && s.older_sat) || s.warm < 64;
      kp = s.track ? ref_cfg_kpt[car] : ref_cfg_kp[car];
      ki = s.track ? ref_cfg_kit[car] : ref_cfg_ki[car];

      // pull-in gear over the 160 on-time samples after the warm-up, a lower KP
      pull = modulus && !s.track && s.warm >= 64 && s.warm < 224;

      // the normalization uses the average that includes this symbol
      if (!o.sat) s.avg = (s.avg == 0) ? pwr : s.avg - (s.avg >> 3) + (pwr >> 3);
      if (modulus) begin
        // modulus form, normalized by the average before this symbol
        longint slope;
        longint weight;
        lead   = lead_one(avg_before);
        shift  = (lead > 12) ? lead - 12 : 0;
        slope  = clamp(ted >>> shift, -131072, 131071);
        weight = clamp((s.prev_pwr - avg_before) >>> shift, -131072, 131071);
        wide   = slope * weight * modulus_scale(ref_cfg_rolloff[car], mant_of(avg_before));
        shift  = 12 + (s.track ? 2 : 0);
      end else begin
        lead  = lead_one(s.avg);
        wide  = ted * gardner_scale(mant_of(s.avg));
        shift = ((lead > 12) ? lead - 12 : 0) + (s.track ? 2 : 0);
      end
      prop = (frozen || kp == 15) ? 0 : clamp(wide >>> (shift + (pull ? pull_shift(kp, 4) : kp)),
                                              -1048576, 1048576);
      inc  = (frozen || s.lost || ki == 15) ? 0 : clamp(wide >>> (shift + ki), -1048576, 1048576);
      s.ring[o.sym] = clamp(s.integ + inc + prop, -524288, 524288);
      s.integ = clamp(s.integ + inc, -bound, bound);
      integ_log[car].push_back(s.integ);
      s.prev_i   = o.i;
      s.prev_q   = o.q;
      s.prev_sat = o.sat;
      s.prev_pwr = pwr;
      s.fast = s.warm < 64;
      if (s.warm < 224) s.warm++;
    end
    ref_state[car] = s;
  endfunction

  function automatic int pull_shift(int field, int less);
    return (field > less) ? field - less : 0;
  endfunction

  // output level steps: a decision at the on-time sample of symbol 0 of the
  // ring, applied at the next one
  function automatic out_t ref_gain(int car, out_t o);
    ref_t s = ref_state[car];
    out_t raw = o;
    if (o.ontime && o.sym == 0) begin
      if (s.gain_step != 0) s.gain_last = s.ontimes;
      s.gain += s.gain_step;
      s.gain_step = 0;
    end
    if (o.ontime) begin
      gain_log[car].push_back(s.gain);
      s.ontimes++;
    end
    if (s.gain >= 0) begin
      o.i = int'(clamp(longint'(o.i) <<< s.gain, -32768, 32767));
      o.q = int'(clamp(longint'(o.q) <<< s.gain, -32768, 32767));
    end else begin
      o.i = o.i >>> -s.gain;
      o.q = o.q >>> -s.gain;
    end
    if (raw.ontime) begin
      longint pwr = (longint'(raw.i) * raw.i + longint'(raw.q) * raw.q) >> 1;
      int weight = s.fast ? 3 : 7;
      if (!raw.sat) s.level = s.level - (s.level >> weight) + (pwr >> weight);
      if (raw.sym == 0 && !s.fast) begin
        int lead = lead_one(s.level) + 2 * s.gain;
        bit raise = !s.lost && s.gain < 3 && (lead <= 20 || (s.gain < 0 && lead <= 22));
        bit lower = s.gain > -3 && (s.gain > 0 ? lead >= 25 : lead >= 26);
        s.gain_step = raise ? 1 : lower ? -1 : 0;
      end
    end
    ref_state[car] = s;
    return o;
  endfunction

  // outputs of one input, in order, loop applied
  function automatic void ref_input(int car, int xi, int xq, bit sat, bit retune,
                                    ref out_t outs[$]);
    ref_t s = ref_state[car];
    longint nominal = clamp_step(ref_cfg_step[car]);
    longint step = s.step_ok ? s.step : nominal;
    longint d = s.resid - step;
    int strobes = (d >= 0) ? 0 : (d >= -(64'd1 << 24)) ? 1 : 2;
    bit first_on = s.ontime_next;
    bit has_on = (strobes == 2) || (strobes == 1 && first_on);
    longint load = clamp_step(nominal + s.ring[s.sym]);
    bit ev_sat = sat || s.pend_sat;
    bit ev_ret = retune || s.pend_retune;
    int on_sym = s.sym;
    outs = {};
    for (int j = 0; j < strobes; j++) begin
      out_t o;
      int   mu = calc_mu(j ? s.resid + (64'd1 << 24) : s.resid, step);
      o.i = farrow(s.hist_i[2], s.hist_i[1], s.hist_i[0], xi, mu);
      o.q = farrow(s.hist_q[2], s.hist_q[1], s.hist_q[0], xq, mu);
      o.ontime = j ? !first_on : first_on;
      o.sat = ev_sat;
      o.retune = j ? 1'b0 : ev_ret;
      o.sym = on_sym;
      o.when = $itor(s.inputs - 2) + mu / 65536.0;
      if (o.ontime) when_log[car].push_back(o.when);
      outs.push_back(o);
    end
    s.hist_i[2] = s.hist_i[1];
    s.hist_i[1] = s.hist_i[0];
    s.hist_i[0] = xi;
    s.hist_q[2] = s.hist_q[1];
    s.hist_q[1] = s.hist_q[0];
    s.hist_q[0] = xq;
    s.resid = d & 64'hFFFFFF;
    s.inputs++;
    s.ontime_next = first_on ^ strobes[0];
    s.pend_sat = (strobes == 0) && ev_sat;
    s.pend_retune = (strobes == 0) && ev_ret;
    if (has_on) begin
      s.step = load;
      s.step_ok = 1;
      s.sym = (s.sym + 1) % LOOP_DELAY;
    end
    ref_state[car] = s;
    foreach (outs[n]) begin
      out_t raw = outs[n];
      ref_loop(car, raw);
      outs[n] = ref_gain(car, outs[n]);
    end
  endfunction

  // ==========================================================================
  // Stimulus and scoreboard
  // ==========================================================================
  typedef struct {
    int car;
    int i;
    int q;
    bit sat;
    bit retune;
    bit last;
    bit restart;
    bit stale;
    bit is_event;
    int evt_seq;
    int evt_mode;
    bit drain;
  } item_t;

  item_t stim[$];
  out_t expect_q[NC][$];
  int bend_expect[NC][$];  // outputs expected before each burst end
  int got_count[NC];
  int exp_count[NC];
  int bend_count[NC];
  int mismatches;
  int stale_seen;
  int restart_drops;
  int ready_low;
  int doubles_seen;
  int gap_max;
  int ontime_log_i[$];
  int ontime_log_q[$];
  int log_car;
  bit order_bad;
  bit last_ontime[NC];
  bit seen_any[NC];

  always @(posedge clk) begin
    if (rst_n && tim_valid) begin
      int c = int'(tim_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]);
      // an old generation is dropped by the receiver in the clock of the
      // carrier's restart and is stale at any other time
      if (tim_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] != rf_gen[c*SIR_GEN_W+:SIR_GEN_W]) begin
        if (rf_restart_valid && rf_restart_car == c) begin
          restart_drops++;
        end else begin
          stale_seen++;
        end
      end else if (expect_q[c].size() == 0) begin
        mismatches++;
        if (mismatches < 10) $display("unexpected output car %0d", c);
      end else begin
        out_t e = expect_q[c].pop_front();
        bit ok = (e.i == $signed(
            tim_i
        )) && (e.q == $signed(
            tim_q
        )) && (e.ontime == tim_tag[SIR_TAG_ONTIME]) && (e.sat == tim_tag[SIR_TAG_SAT]) &&
            (e.retune == tim_tag[SIR_TAG_RETUNE]) && (tim_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W] == 0) &&
            !tim_tag[SIR_TAG_FIRST];
        if (!ok) begin
          mismatches++;
          if (mismatches < 10) begin
            $display(
                "mismatch car %0d out %0d: got %0d %0d on%0b sat%0b ret%0b exp %0d %0d on%0b sat%0b ret%0b",
                c, got_count[c], $signed(tim_i), $signed(tim_q), tim_tag[SIR_TAG_ONTIME],
                tim_tag[SIR_TAG_SAT], tim_tag[SIR_TAG_RETUNE], e.i, e.q, e.ontime, e.sat, e.retune);
          end
        end
        if (seen_any[c] && last_ontime[c] == tim_tag[SIR_TAG_ONTIME]) order_bad = 1;
        seen_any[c] = 1;
        last_ontime[c] = tim_tag[SIR_TAG_ONTIME];
        got_count[c]++;
        if (c == log_car && tim_tag[SIR_TAG_ONTIME]) begin
          ontime_log_i.push_back($signed(tim_i));
          ontime_log_q.push_back($signed(tim_q));
        end
      end
    end
    if (rst_n && tim_bend_valid) begin
      int c = int'(tim_bend_car);
      if (tim_bend_gen == rf_gen[c*SIR_GEN_W+:SIR_GEN_W]) begin
        int due;
        due = (bend_expect[c].size() != 0) ? bend_expect[c].pop_front() : -1;
        // every output of the burst has left by its end marker
        if (due != got_count[c]) begin
          mismatches++;
          if (mismatches < 10)
            $display("burst end car %0d after %0d outputs, expected %0d", c, got_count[c], due);
        end
        bend_count[c]++;
      end
    end
    if (rst_n && !fe_ready) ready_low++;
    if (rst_n && tim_mode_valid) begin
      relay_t r;
      r.car = int'(tim_mode_car);
      r.burst = int'(tim_mode_burst);
      r.wide = tim_mode_wide;
      if (tim_mode_gen == rf_gen[r.car*SIR_GEN_W+:SIR_GEN_W]) relay_got.push_back(r);
    end
  end

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  task automatic drive(input int gap_pct);
    int n = 0;
    while (n < stim.size()) begin
      if (stim[n].restart) begin
        @(negedge clk);
        fe_valid = 1'b0;
        rf_restart_valid = 1'b1;
        rf_restart_car = stim[n].car[SIR_CAR_W-1:0];
        rf_gen[stim[n].car*SIR_GEN_W+:SIR_GEN_W] += 1;
        expect_q[stim[n].car] = {};
        bend_expect[stim[n].car] = {};
        got_count[stim[n].car] = 0;
        seen_any[stim[n].car] = 0;
        @(negedge clk);
        rf_restart_valid = 1'b0;
        n++;
        continue;
      end
      if (stim[n].is_event) begin
        @(negedge clk);
        fe_valid = 1'b0;
        if (stim[n].drain) repeat (40) @(negedge clk);
        acq_mode_valid = 1'b1;
        acq_mode_car = stim[n].car[SIR_CAR_W-1:0];
        acq_mode_gen = rf_gen[stim[n].car*SIR_GEN_W+:SIR_GEN_W] + (stim[n].stale ? 2'd1 : 2'd0);
        acq_mode_seq = stim[n].evt_seq[SIR_SEQ_W-1:0];
        acq_mode = stim[n].evt_mode[SIR_MODE_W-1:0];
        @(negedge clk);
        acq_mode_valid = 1'b0;
        n++;
        continue;
      end
      @(negedge clk);
      if ($urandom_range(99) < gap_pct) begin
        fe_valid = 1'b0;
        continue;
      end
      fe_valid = 1'b1;
      fe_tag = '0;
      fe_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] = stim[n].car[SIR_CAR_W-1:0];
      fe_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] = rf_gen[stim[n].car*SIR_GEN_W+:SIR_GEN_W] +
                                           (stim[n].stale ? 2'd3 : 2'd0);
      fe_tag[SIR_TAG_SAT] = stim[n].sat;
      fe_tag[SIR_TAG_RETUNE] = stim[n].retune;
      fe_i = stim[n].i[15:0];
      fe_q = stim[n].q[15:0];
      fe_last = stim[n].last;
      @(posedge clk);
      while (!fe_ready) @(posedge clk);
      n++;
    end
    @(negedge clk);
    fe_valid = 1'b0;
    repeat (40) @(posedge clk);
  endtask

  // restart expectations after a mid-stream restart are rebuilt by the driver
  task automatic run_case(input string name, input int gap_pct);
    int bad_before = failed;
    for (int c = 0; c < NC; c++) begin
      got_count[c]  = 0;
      bend_count[c] = 0;
      seen_any[c]   = 0;
    end
    mismatches = 0;
    stale_seen = 0;
    order_bad  = 0;
    prepare_split();
    drive(gap_pct);
    check(mismatches == 0, {name, ": outputs bit-exact"});
    for (int c = 0; c < NC; c++) begin
      check(expect_q[c].size() == 0, $sformatf(
            "%s: car %0d all outputs seen (%0d left)", name, c, expect_q[c].size()));
    end
    check(stale_seen == 0, {name, ": no stale output after the restart clock"});
    check(!order_bad, {name, ": midpoint and on-time alternate"});
    check(same_relays(), {name, ": filter relay as the reference"});
    if (failed == bad_before) $display("case %s ok", name);
  endtask

  // expectations for stimulus with restarts: each restart starts a fresh reference
  item_t tail[$];
  task automatic prepare_split();
    // reference runs up to the first restart, the rest is prepared when the
    // driver reaches each restart
    for (int c = 0; c < NC; c++) ref_clear(c);
    relay_expect = {};
    relay_got = {};
    for (int c = 0; c < NC; c++) begin
      when_log[c] = {};
      gain_log[c] = {};
      expect_q[c] = {};
      bend_expect[c] = {};
      exp_count[c] = 0;
    end
    foreach (stim[n]) begin
      out_t outs[$];
      if (stim[n].restart) begin
        // later items of this carrier belong to the new generation
        ref_clear(stim[n].car);
        restart_marks.push_back(n);
        continue;
      end
      if (stim[n].is_event) begin
        if (!stim[n].stale) begin
          ref_state[stim[n].car].pend_valid = 1;
          ref_state[stim[n].car].pend_seq = stim[n].evt_seq & 4095;
          ref_state[stim[n].car].pend_mode = stim[n].evt_mode;
        end
        continue;
      end
      if (stim[n].stale) continue;
      ref_input(stim[n].car, stim[n].i, stim[n].q, stim[n].sat, stim[n].retune, outs);
      if (stim[n].last) ref_state[stim[n].car].bends++;
      if (pending_after_restart(stim[n].car, n)) begin
        foreach (outs[m]) post_q[stim[n].car].push_back(outs[m]);
        post_count[stim[n].car] += outs.size();
        if (stim[n].last) post_bend[stim[n].car].push_back(post_count[stim[n].car]);
      end else begin
        foreach (outs[m]) expect_q[stim[n].car].push_back(outs[m]);
        exp_count[stim[n].car] += outs.size();
        if (stim[n].last) bend_expect[stim[n].car].push_back(exp_count[stim[n].car]);
      end
    end
  endtask

  int restart_marks[$];
  out_t post_q[NC][$];
  int post_bend[NC][$];
  int post_count[NC];

  function automatic bit pending_after_restart(int car, int index);
    foreach (restart_marks[m]) begin
      if (stim[restart_marks[m]].car == car && restart_marks[m] < index) return 1;
    end
    return 0;
  endfunction

  function automatic bit same_relays();
    if (relay_got.size() != relay_expect.size()) return 0;
    foreach (relay_got[n]) begin
      if (relay_got[n].car != relay_expect[n].car || relay_got[n].burst != relay_expect[n].burst ||
          relay_got[n].wide != relay_expect[n].wide)
        return 0;
    end
    return 1;
  endfunction

  function automatic bit same_outs(out_t a[$], out_t b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[n]) begin
      if (a[n].i != b[n].i || a[n].q != b[n].q || a[n].ontime != b[n].ontime) return 0;
    end
    return 1;
  endfunction

  // ==========================================================================
  // Signal generators
  // ==========================================================================
  function automatic real rc_pulse(real t, real beta);
    real pi = 3.14159265358979;
    real s;
    real den;
    if (t > -1e-9 && t < 1e-9) return 1.0;
    s   = $sin(pi * t) / (pi * t);
    den = 1.0 - (2.0 * beta * t) * (2.0 * beta * t);
    if (den < 1e-6 && den > -1e-6) return (pi / 4.0) * s;
    return s * $cos(pi * beta * t) / den;
  endfunction

  int sym_i[];
  int sym_q[];
  real noise_i[$];
  real noise_q[$];
  localparam integer NOISE_OVER = 4;

  // unit-energy root-raised cosine, t in symbols
  function automatic real rrc_pulse(real t, real beta);
    real pi = 3.14159265358979;
    real x = 4.0 * beta * t;
    if (t > -1e-9 && t < 1e-9) return 1.0 - beta + 4.0 * beta / pi;
    if (x * x > 1.0 - 1e-6 && x * x < 1.0 + 1e-6) begin
      return beta / $sqrt(2.0) * ((1.0 + 2.0 / pi) * $sin(pi / (4.0 * beta)) +
                                  (1.0 - 2.0 / pi) * $cos(pi / (4.0 * beta)));
    end
    return ($sin(pi * t * (1.0 - beta)) + x * $cos(pi * t * (1.0 + beta))) /
        (pi * t * (1.0 - x * x));
  endfunction

  // raised-cosine QPSK sampled at sps_true samples per symbol, offset tau symbols
  task automatic make_psk(input int car, input int nsamp, input real sps_true, input real tau,
                          input real amp, input int seed_value, ref int xs_i[$], ref int xs_q[$],
                          input real beta = 0.35, input real esn0_db = 99.0);
    int nsym = int'(nsamp / sps_true) + 40;
    int unused = $urandom(seed_value);
    int span = (beta < 0.3) ? 24 : 8;
    int noise_seed = seed_value;
    real sigma = $sqrt(2.0 / $pow(10.0, esn0_db / 10.0) * NOISE_OVER / 2.0);
    sym_i = new[nsym];
    sym_q = new[nsym];
    foreach (sym_i[k]) begin
      sym_i[k] = $urandom_range(1) ? 1 : -1;
      sym_q[k] = $urandom_range(1) ? 1 : -1;
    end
    noise_i = {};
    noise_q = {};
    if (esn0_db < 90.0) begin
      for (int j = 0; j < nsym * NOISE_OVER; j++) begin
        noise_i.push_back(sigma * $dist_normal(noise_seed, 0, 100000) / 100000.0);
        noise_q.push_back(sigma * $dist_normal(noise_seed, 0, 100000) / 100000.0);
      end
    end
    xs_i = {};
    xs_q = {};
    for (int n = 0; n < nsamp; n++) begin
      real t = n / sps_true - tau;
      real vi = 0.0;
      real vq = 0.0;
      int  k0 = int'($floor(t));
      for (int k = k0 - span; k <= k0 + span; k++) begin
        if (k >= 0 && k < nsym) begin
          real p = rc_pulse(t - k, beta);
          vi += sym_i[k] * p;
          vq += sym_q[k] * p;
        end
      end
      if (esn0_db < 90.0) begin
        int j0 = int'($floor(t * NOISE_OVER));
        for (int j = j0 - 8 * NOISE_OVER; j <= j0 + 8 * NOISE_OVER; j++) begin
          if (j >= 0 && j < noise_i.size()) begin
            real h = rrc_pulse(t - $itor(j) / NOISE_OVER, beta) / NOISE_OVER;
            vi += noise_i[j] * h;
            vq += noise_q[j] * h;
          end
        end
      end
      xs_i.push_back(int'(clamp(longint'($rtoi(vi * amp + (vi >= 0 ? 0.5 : -0.5))), -32768, 32767
                     )));
      xs_q.push_back(int'(clamp(longint'($rtoi(vq * amp + (vq >= 0 ? 0.5 : -0.5))), -32768, 32767
                     )));
    end
  endtask

  function automatic longint step_of(real sps);
    return longint'($rtoi(2.0 / sps * 16777216.0 + 0.5));
  endfunction

  task automatic set_cfg(input int car, input longint step, input int kp, input int ki,
                         input int rolloff = 3, input int kpt = 6, input int kit = 14);
    rf_cfg[car*SIR_CFG_W+SIR_CFG_ENABLE] = 1'b1;
    rf_cfg[car*SIR_CFG_W+SIR_CFG_ROLLOFF_LSB+:2] = rolloff[1:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_TIM_KPT_LSB+:4] = kpt[3:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_TIM_KIT_LSB+:4] = kit[3:0];
    ref_cfg_rolloff[car] = rolloff;
    ref_cfg_kpt[car] = kpt;
    ref_cfg_kit[car] = kit;
    rf_cfg[car*SIR_CFG_W+SIR_CFG_STEP_LSB+:SIR_TIM_STEP_W] = step[SIR_TIM_STEP_W-1:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_TIM_KPA_LSB+:4] = kp[3:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_TIM_KIA_LSB+:4] = ki[3:0];
    ref_cfg_step[car] = step;
    ref_cfg_kp[car] = kp;
    ref_cfg_ki[car] = ki;
  endtask

  task automatic restart_all();
    for (int c = 0; c < NC; c++) begin
      @(negedge clk);
      rf_restart_valid = 1'b1;
      rf_restart_car   = c[SIR_CAR_W-1:0];
      rf_gen[c*SIR_GEN_W+:SIR_GEN_W] += 1;
    end
    @(negedge clk);
    rf_restart_valid = 1'b0;
    for (int c = 0; c < NC; c++) ref_clear(c);
  endtask

  // items for one carrier in bursts of 32 with the last flag
  task automatic push_burst(input int car, input int xs_i[$], input int xs_q[$], input int from,
                            input int count, input int sat_pct);
    for (int n = from; n < from + count && n < xs_i.size(); n++) begin
      item_t it;
      it.car = car;
      it.i = xs_i[n];
      it.q = xs_q[n];
      it.sat = ((n * 7919 + car * 104729) % 100) < sat_pct;
      it.retune = ((n * 6007 + car * 3001) % 100) < 2;
      it.last = (n == from + count - 1) || (n == xs_i.size() - 1);
      it.restart = 0;
      it.stale = 0;
      stim.push_back(it);
    end
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  int   xa_i[$];
  int   xa_q[$];
  int   xb_i[$];
  int   xb_q[$];
  out_t solo[$];

  initial begin
    int seed_ok;
    seed_ok = $urandom(20261);
    log_car = -1;
    for (int c = 0; c < NC; c++) set_cfg(c, step_of(2.5), 15, 15);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    check(fe_ready === 1'b1, "ready after reset");

    // ------------------------------------------------------------------------
    // Seed table against its formula
    // ------------------------------------------------------------------------
    begin
      int bad = 0;
      for (int n = 0; n < 64; n++) begin
        real exact = 32768.0 / (0.5 + (n + 0.5) / 128.0);
        if (seed(n) - exact > 0.5 || exact - seed(n) > 0.5) bad++;
      end
      check(bad == 0, "reciprocal seed formula");
    end

    // ------------------------------------------------------------------------
    // Known case: a cubic input is interpolated exactly
    // ------------------------------------------------------------------------
    begin
      real worst = 0.0;
      for (int m = 0; m < 2000; m++) begin
        int mu = $urandom_range(65535);
        real t = mu / 65536.0;
        real a = $urandom_range(40) - 20.0;
        real b = $urandom_range(400) - 200.0;
        real c = $urandom_range(4000) - 2000.0;
        real d = $urandom_range(8000) - 4000.0;
        int x[4];
        real diff;
        for (int k = 0; k < 4; k++) begin
          x[k] = $rtoi(a * (k - 1) * (k - 1) * (k - 1) + b * (k - 1) * (k - 1) + c * (k - 1) + d);
        end
        diff = farrow(x[0], x[1], x[2], x[3], mu) - (a * t * t * t + b * t * t + c * t + d);
        if (diff < 0.0) diff = -diff;
        if (diff > worst) worst = diff;
      end
      check(worst <= 1.0, $sformatf(
            "reference interpolates cubics within 1 LSB (worst %0.3f)", worst));
    end

    // ------------------------------------------------------------------------
    // Fixed sps values, loop off, single carrier, back to back
    // ------------------------------------------------------------------------
    for (int k = 0; k < 5; k++) begin
      real sps = 2.0 + 0.25 * k;
      int  outs_seen;
      restart_all();
      set_cfg(3, step_of(sps), 15, 15);
      make_psk(3, 600, sps, 0.3, 4000.0, 11 + k, xa_i, xa_q);
      stim = {};
      for (int n = 0; n < 600; n += 32) push_burst(3, xa_i, xa_q, n, 32, 0);
      restart_marks = {};
      run_case($sformatf("sps %0.2f", sps), 0);
      outs_seen = got_count[3];
      check(outs_seen >= int'(2.0 * 600 / sps) - 2 && outs_seen <= int'(2.0 * 600 / sps) + 2,
            $sformatf("sps %0.2f: two outputs per symbol (%0d)", sps, outs_seen));
    end

    // ------------------------------------------------------------------------
    // Wrap every few symbols: step above one doubles, below one skips
    // ------------------------------------------------------------------------
    begin
      int low_before;
      restart_all();
      set_cfg(5, 64'd17616077, 15, 15);  // 1.05: a double every 20 inputs
      make_psk(5, 800, 1.905, 0.1, 6000.0, 5, xa_i, xa_q);
      stim = {};
      for (int n = 0; n < 800; n += 32) push_burst(5, xa_i, xa_q, n, 32, 0);
      restart_marks = {};
      low_before = ready_low;
      run_case("step 1.05", 0);
      check(ready_low - low_before >= 35 && ready_low - low_before <= 45, $sformatf(
            "step 1.05: engine held once per double (%0d)", ready_low - low_before));
      check(got_count[5] >= 836 && got_count[5] <= 842, $sformatf(
            "step 1.05: output count (%0d)", got_count[5]));

      // loop on while doubling, the tightest case for the correction ring
      restart_all();
      set_cfg(5, 64'd17616077, 6, 12);
      make_psk(5, 3000, 1.905 / 1.0002, 0.1, 6000.0, 7, xa_i, xa_q);
      stim = {};
      for (int n = 0; n < 3000; n += 32) push_burst(5, xa_i, xa_q, n, 32, 2);
      restart_marks = {};
      run_case("step 1.05 loop on", 0);

      restart_all();
      set_cfg(6, step_of(2.2), 15, 15);
      make_psk(6, 800, 2.2, 0.6, 6000.0, 6, xa_i, xa_q);
      stim = {};
      for (int n = 0; n < 800; n += 32) push_burst(6, xa_i, xa_q, n, 32, 0);
      restart_marks = {};
      run_case("sps 2.2 skips", 20);
    end

    // ------------------------------------------------------------------------
    // Inputs of an old generation are consumed and ignored
    // ------------------------------------------------------------------------
    begin
      restart_all();
      set_cfg(7, step_of(2.6), 6, 12);
      make_psk(7, 900, 2.6, 0.2, 5000.0, 8, xa_i, xa_q);
      stim = {};
      for (int n = 0; n < 900; n += 32) push_burst(7, xa_i, xa_q, n, 32, 0);
      for (int n = 0; n < stim.size(); n += 7) begin
        item_t junk = stim[n];
        junk.stale = 1;
        junk.last = 0;
        junk.i = 12345;
        junk.q = -12345;
        stim.insert(n, junk);
      end
      restart_marks = {};
      run_case("stale inputs", 10);
    end

    // ------------------------------------------------------------------------
    // Two carriers, loop on, alone and interleaved
    // ------------------------------------------------------------------------
    begin
      out_t alone_a[$];
      out_t alone_b[$];
      restart_all();
      set_cfg(1, step_of(2.5), 6, 12);
      set_cfg(9, step_of(2.1), 6, 12);
      make_psk(1, 3000, 2.5 / 1.0002, 0.4, 3000.0, 21, xa_i, xa_q);
      make_psk(9, 3000, 2.1 * 1.0003, 0.1, 9000.0, 22, xb_i, xb_q);

      // alone
      stim = {};
      for (int n = 0; n < 3000; n += 32) push_burst(1, xa_i, xa_q, n, 32, 3);
      restart_marks = {};
      prepare_split();
      alone_a = expect_q[1];
      run_case("carrier 1 alone", 0);

      // sample by sample
      restart_all();
      stim = {};
      for (int n = 0; n < 3000; n++) begin
        push_burst(1, xa_i, xa_q, n, 1, 3);
        push_burst(9, xb_i, xb_q, n, 1, 3);
      end
      restart_marks = {};
      prepare_split();
      check(same_outs(expect_q[1], alone_a), "reference: carrier 1 independent of carrier 9");
      alone_b = expect_q[9];
      run_case("interleaved by sample", 10);

      // bursts of 32, random order
      restart_all();
      stim = {};
      begin
        int na = 0;
        int nb = 0;
        while (na < 3000 || nb < 3000) begin
          if (nb >= 3000 || (na < 3000 && $urandom_range(1))) begin
            push_burst(1, xa_i, xa_q, na, 32, 3);
            na += 32;
          end else begin
            push_burst(9, xb_i, xb_q, nb, 32, 3);
            nb += 32;
          end
        end
      end
      restart_marks = {};
      prepare_split();
      check(same_outs(expect_q[9], alone_b), "reference: carrier 9 independent of order");
      run_case("interleaved by burst", 5);
    end

    // ------------------------------------------------------------------------
    // Restart in mid traffic
    // ------------------------------------------------------------------------
    begin
      item_t it;
      restart_all();
      set_cfg(2, step_of(2.4), 6, 12);
      set_cfg(12, step_of(2.9), 6, 12);
      make_psk(2, 1200, 2.4, 0.2, 5000.0, 31, xa_i, xa_q);
      make_psk(12, 1200, 2.9, 0.7, 5000.0, 32, xb_i, xb_q);
      stim = {};
      for (int n = 0; n < 600; n++) begin
        push_burst(2, xa_i, xa_q, n, 1, 0);
        push_burst(12, xb_i, xb_q, n, 1, 0);
      end
      it.car = 2;
      it.restart = 1;
      stim.push_back(it);
      for (int n = 600; n < 1200; n++) begin
        push_burst(2, xa_i, xa_q, n, 1, 0);
        push_burst(12, xb_i, xb_q, n, 1, 0);
      end
      restart_marks = {};
      run_restart_case();
    end

    // ------------------------------------------------------------------------
    // Gardner loop pulls in a 100 ppm clock error
    // ------------------------------------------------------------------------
    pull_in(2048.0, 7, 14, 1);
    pull_in(16384.0, 6, 12, 1);
    pull_in(4096.0, 15, 15, 0);

    // ------------------------------------------------------------------------
    // Output level steps for a weak carrier
    // ------------------------------------------------------------------------
    level_steps(300.0, 3);
    level_steps(1200.0, 1);
    level_steps(9600.0, -1);
    level_steps(16000.0, -1);
    level_steps(20000.0, -2);

    // ------------------------------------------------------------------------
    // Loop noise per roll-off, gear change by mode events, filter relay
    // ------------------------------------------------------------------------
    for (int r = 0; r < 4; r++) begin
      for (int k = 0; k < 3; k++) begin
        rolloff_noise(r, 0, 2.0 + 0.5 * k);
        rolloff_noise(r, 1, 2.0 + 0.5 * k);
      end
    end
    gear_case();
    pull_in_restart(0);
    pull_in_restart(2);
    fresh_start_case("return to search", 1 << SIR_MODE_FOUND, 0, 0);
    fresh_start_case("entry to reacquire", (1 << SIR_MODE_FOUND) | (1 << SIR_MODE_TRACK), 1 << SIR_MODE_FOUND,
                     2000);
    outage_in_reacquire();

    // ------------------------------------------------------------------------
    // Detector gain over the level range
    // ------------------------------------------------------------------------
    for (int r = 0; r < 4; r++) detector_gain(r);

    $display("outputs with the old generation in their restart clock: %0d", restart_drops);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "timing unit test failed");
    $finish;
  end

  // Detector output seen by the loop, read from the loop pipeline at s17
  // with the loop off. The scaled output is taken before the shift by the
  // gain field. The fixed scale of the earlier design (2^10 for the Gardner
  // detector, C of the roll-off for the modulus form) is applied to the same
  // detector values for comparison.
  bit  probe_on = 0;
  real probe_new_sum;
  real probe_old_sum;
  int  probe_count;
  int  probe_skip;

  always @(posedge clk) begin
    if (probe_on && u_dut.u_loop.valid_s17 && u_dut.u_loop.car_s17 == 4) begin
      longint detect = u_dut.u_loop.detect_s17;
      longint scaled = u_dut.u_loop.u_pi.scaled_s17;
      int norm = int'(u_dut.u_loop.prop_shift_s17) - 15;
      longint fixed = (ref_cfg_rolloff[4] == 3) ? 1024 : (ref_cfg_rolloff[4] == 1) ? 136 :
                      (ref_cfg_rolloff[4] == 2) ? 160 : 128;
      if (probe_skip > 0) begin
        probe_skip--;
      end else begin
        probe_new_sum += $itor(scaled >>> norm);
        probe_old_sum += $itor((detect * fixed) >>> norm);
        probe_count++;
      end
    end
  end

  // mean detector output at a fixed strobe offset, new and fixed scale
  task automatic detector_mean(input int rolloff, input real amp, input real tau, output real mean_new,
                               output real mean_old);
    real betas[4] = '{0.05, 0.10, 0.20, 0.35};
    int  nsamp = 3000;
    restart_all();
    set_cfg(4, step_of(2.5), 15, 15, rolloff, 15, 15);
    make_psk(4, nsamp, 2.5, tau, amp, 61, xa_i, xa_q, betas[rolloff]);
    stim = {};
    for (int n = 0; n < nsamp; n += 32) push_burst(4, xa_i, xa_q, n, 32, 0);
    restart_marks = {};
    probe_new_sum = 0.0;
    probe_old_sum = 0.0;
    probe_count = 0;
    probe_skip = 150;
    probe_on = 1;
    run_case($sformatf("detector gain roll-off %0.2f amp %0.0f offset %0.2f", betas[rolloff], amp, tau), 0);
    probe_on = 0;
    mean_new = probe_new_sum / probe_count;
    mean_old = probe_old_sum / probe_count;
  endtask

  // Gain as the slope between strobe offsets of +-0.05 symbol about the
  // symbol centre, with the loop off, at 33 levels
  // 2^(1/8) apart from 6 dB above the nominal on-time rms of 5500 to 18 dB
  // below it, the span of the level steps. The spread is the largest gain
  // over the smallest.
  task automatic detector_gain(input int rolloff);
    real betas[4] = '{0.05, 0.10, 0.20, 0.35};
    real lo_new = 1e30;
    real hi_new = 0.0;
    real lo_old = 1e30;
    real hi_old = 0.0;
    real nominal_new = 0.0;
    real nominal_old = 0.0;
    real phase = 0.0;
    real unused_new;
    real unused_old;
    string name;
    // strobe phase of the free-running NCO against the symbols
    detector_mean(rolloff, 3900.0, 0.0, unused_new, unused_old);
    foreach (when_log[4][n]) begin
      real t = when_log[4][n] / 2.5;
      phase += t - $floor(t + 0.5);
    end
    phase /= when_log[4].size();
    for (int j = -8; j <= 24; j++) begin
      real amp = 3900.0 * $pow(2.0, -j / 8.0);
      real late_new;
      real late_old;
      real early_new;
      real early_old;
      real gain_new;
      real gain_old;
      detector_mean(rolloff, amp, phase - 0.05, late_new, late_old);
      detector_mean(rolloff, amp, phase + 0.05, early_new, early_old);
      gain_new = (late_new - early_new) / 0.1;
      gain_old = (late_old - early_old) / 0.1;
      if (gain_new < 0.0) gain_new = -gain_new;
      if (gain_old < 0.0) gain_old = -gain_old;
      if (gain_new < lo_new) lo_new = gain_new;
      if (gain_new > hi_new) hi_new = gain_new;
      if (gain_old < lo_old) lo_old = gain_old;
      if (gain_old > hi_old) hi_old = gain_old;
      if (j == 0) begin
        nominal_new = gain_new;
        nominal_old = gain_old;
      end
    end
    name = $sformatf("detector gain roll-off %0.2f", betas[rolloff]);
    $display("%s: spread %0.2f (fixed scale %0.2f), at the nominal level %0.0f (fixed scale %0.0f)",
             name, hi_new / lo_new, hi_old / lo_old, nominal_new, nominal_old);
    check(hi_new <= 1.35 * lo_new, {name, ": spread over the level range at most 1.35"});
  endtask

  // Excursion of the integrator from the clock error after the first quarter,
  // in ppm of the step, and jitter of the on-time strobes about their mean,
  // in UI rms, against the bounds of the loop model (acquisition gear)
  task automatic rolloff_noise(input int rolloff, input bit noisy, input real sps);
    real betas[4] = '{0.05, 0.10, 0.20, 0.35};
    real sps_true = sps / 1.0001;
    real tau = 0.3;
    longint step = step_of(sps);
    real ideal = $itor(step) * 1e-4;
    real excursion = 0.0;
    real mean = 0.0;
    real var_sum = 0.0;
    real jitter;
    real bound_excursion;
    real bound_jitter;
    int nsamp = int'(12000 * sps);
    int total;
    int first;
    string name;
    name = $sformatf("roll-off %0.2f sps %0.1f %s", betas[rolloff], sps, noisy ? "4 dB" : "clean");
    restart_all();
    set_cfg(4, step, 7, 14, rolloff);
    make_psk(4, nsamp, sps_true, tau, 3900.0, 51 + rolloff, xa_i, xa_q, betas[rolloff],
             noisy ? 4.0 : 99.0);
    stim = {};
    for (int n = 0; n < nsamp; n += 32) push_burst(4, xa_i, xa_q, n, 32, 0);
    restart_marks = {};
    integ_log[4] = {};
    run_case(name, 0);
    total = integ_log[4].size();
    for (int n = total / 4; n < total; n++) begin
      real d = $itor(integ_log[4][n]) - ideal;
      if (d < 0.0) d = -d;
      if (d > excursion) excursion = d;
    end
    excursion = excursion / $itor(step) * 1e6;
    first = when_log[4].size() / 4;
    for (int n = first; n < when_log[4].size(); n++) begin
      real t = when_log[4][n] / sps_true - tau;
      mean += t - $floor(t + 0.5);
    end
    mean /= (when_log[4].size() - first);
    for (int n = first; n < when_log[4].size(); n++) begin
      real t = when_log[4][n] / sps_true - tau;
      real e = t - $floor(t + 0.5) - mean;
      var_sum += e * e;
    end
    jitter = $sqrt(var_sum / (when_log[4].size() - first));
    bound_excursion = noisy ? 1000.0 : (rolloff == 3) ? 300.0 : 60.0;
    bound_jitter = noisy ? 0.15 : (rolloff == 3) ? 0.01 : 0.005;
    $display("%s: excursion %0.0f ppm (bound %0.0f), jitter %0.4f UI (bound %0.3f)", name,
             excursion, bound_excursion, jitter, bound_jitter);
    check(excursion <= bound_excursion, {name, ": integrator excursion within the model bound"});
    check(jitter <= bound_jitter, {name, ": jitter within the model bound"});
  endtask

  task automatic add_event(input int car, input int seq, input int mode, input bit stale,
                           input bit drain);
    item_t it;
    it.car = car;
    it.i = 0;
    it.q = 0;
    it.sat = 0;
    it.retune = 0;
    it.last = 0;
    it.restart = 0;
    it.stale = stale;
    it.is_event = 1;
    it.evt_seq = seq;
    it.evt_mode = mode;
    it.drain = drain;
    stim.push_back(it);
  endtask

  // Gear change at an exact symbol index, the filter relay on a change of
  // the wide bit only, a stale event and a late one
  task automatic gear_case();
    out_t exact[$];
    out_t shifted[$];
    int late_at = 0;
    restart_all();
    set_cfg(6, step_of(2.5), 7, 14, 0);
    make_psk(6, 12000, 2.5 / 1.0001, 0.3, 3900.0, 61, xa_i, xa_q, 0.05, 99.0);
    for (int pass = 0; pass < 2; pass++) begin
      stim = {};
      for (int n = 0; n < 12000; n += 32) begin
        push_burst(6, xa_i, xa_q, n, 32, 0);
        if (n == 512) add_event(6, pass ? 1001 : 1000, 2, 0, 0);
        if (n == 3008) add_event(6, 1500, 3, 0, 0);
        if (n == 5024) add_event(6, 2100, 2, 0, 0);
        if (n == 6016) add_event(6, 2500, 0, 1, 0);
        if (n == 10016) add_event(6, 3000, 1, 0, 1);
      end
      restart_marks = {};
      prepare_split();
      if (pass == 0) exact = expect_q[6];
      else shifted = expect_q[6];
    end
    check(!same_outs(exact, shifted), "gear change: reference differs with the index one later");
    foreach (stim[n]) if (stim[n].is_event && stim[n].evt_seq == 1001) stim[n].evt_seq = 1000;
    restart_marks = {};
    run_case("gear change", 0);
    check(relay_expect.size() == 3, $sformatf(
          "gear change: three relay messages expected (%0d)", relay_expect.size()));
    foreach (relay_got[n]) begin
      $display("gear change: relay car %0d burst %0d wide %0b", relay_got[n].car,
               relay_got[n].burst, relay_got[n].wide);
    end
  endtask

  // Pull-in gear after a restart: QPSK at 4 dB at 24 timing offsets spread
  // over one symbol, sps 2.5. The rms strobe error over on-time samples 192
  // to 255 must meet the bound of the loop model.
  task automatic pull_in_restart(input int rolloff);
    real betas[4] = '{0.05, 0.10, 0.20, 0.35};
    real sum = 0.0;
    int count = 0;
    real rms;
    string name;
    name = $sformatf("pull-in from a restart, roll-off %0.2f", betas[rolloff]);
    for (int n = 0; n < 24; n++) begin
      real tau = (n + 0.5) / 24.0;
      restart_all();
      set_cfg(4, step_of(2.5), 7, 14, rolloff);
      make_psk(4, 750, 2.5, tau, 3900.0, 71 + n + 30 * rolloff, xa_i, xa_q, betas[rolloff], 4.0);
      stim = {};
      for (int m = 0; m < 750; m += 32) push_burst(4, xa_i, xa_q, m, 32, 0);
      restart_marks = {};
      when_log[4] = {};
      run_case($sformatf("%s, offset %0.3f", name, tau), 0);
      for (int k = 192; k < 256 && k < when_log[4].size(); k++) begin
        real t = when_log[4][k] / 2.5 - tau;
        real e = t - $floor(t + 0.5);
        sum += e * e;
        count++;
      end
    end
    rms = $sqrt(sum / count);
    $display("%s: %0.3f UI rms at on-time samples 192-255 (bound 0.15)", name, rms);
    check(count == 24 * 64, {name, ": 64 on-time samples measured per offset"});
    check(rms <= 0.15, {name, ": strobe error within the model bound"});
  endtask

  // Return to search and entry to reacquire: a carrier found at symbol 200
  // (in frame lock for the reacquire case) drops by 18 dB at on-time sample
  // 1000, where a mode event takes it to search or to reacquire. The
  // reference without that event sets the last level step later than 128
  // samples after the drop, and the unit must match the reference with it
  // bit-exactly. After a return to search the last step comes within 128
  // samples of the drop. In reacquire no step is raised, and the carrier,
  // found again at symbol lock_at, takes its last step within 128 samples
  // of that frame lock.
  task automatic fresh_start_case(input string name, input int found_mode, input int drop_mode,
                                  input int lock_at);
    int drop = 1000;
    int late_step = 0;
    int late_gain = 0;
    int from = (lock_at > 0) ? lock_at : drop;
    int raised = 0;
    string mark;
    restart_all();
    set_cfg(7, step_of(2.125), 7, 14, 0);
    make_psk(7, 6400, 2.125, 0.3, 3900.0, 83, xa_i, xa_q, 0.05, 99.0);
    for (int n = int'(drop * 2.125); n < xa_i.size(); n++) begin
      xa_i[n] = xa_i[n] / 8;
      xa_q[n] = xa_q[n] / 8;
    end
    for (int pass = 0; pass < 2; pass++) begin
      stim = {};
      for (int n = 0; n < 6400; n += 32) begin
        push_burst(7, xa_i, xa_q, n, 32, 0);
        if (n == 256) add_event(7, 200, found_mode, 0, 0);
        if (pass == 1 && n == 1024) add_event(7, drop, drop_mode, 0, 0);
        if (pass == 1 && lock_at > 0 && n == 2400) add_event(7, lock_at, found_mode, 0, 0);
      end
      restart_marks = {};
      if (pass == 0) begin
        prepare_split();
        late_step = ref_state[7].gain_last;
        late_gain = ref_state[7].gain;
      end else begin
        run_case(name, 0);
      end
    end
    for (int k = drop; k < from && k < gain_log[7].size(); k++) begin
      if (gain_log[7][k] > 0) raised++;
    end
    mark = (lock_at > 0) ? "frame lock" : "drop";
    $display("%s: gain %0d, last step %0d on-time samples after the %s (%0d after the drop without the event)",
             name, ref_state[7].gain, ref_state[7].gain_last - from, mark, late_step - drop);
    check(ref_state[7].gain == late_gain && ref_state[7].gain > 0,
          {name, ": same final step as without the event"});
    check(ref_state[7].gain_last - from <= 128, {name, ": last step within 128 on-time samples"});
    check(late_step - drop > 128, {name, ": the reference without the event steps later"});
    check(gain_log[7].size() > from && raised == 0, {name, ": no step raised before the frame lock"});
  endtask

  // Outage in reacquire: a carrier with a 100 ppm clock error, in frame lock
  // from symbol 200, falls by 20 dB at on-time sample 1000, where it enters
  // reacquire, and comes back at its level at sample 2000. Frame lock follows
  // at sample 2400. The integrator must keep its value and the step must
  // stay at 0 through reacquire, so the returning carrier meets the clock
  // and level it left with.
  task automatic outage_in_reacquire();
    int gone = 1000;
    int back = 2000;
    int relock = 2400;
    int raised = 0;
    int moved = 0;
    real sum = 0.0;
    real rms;
    string name = "outage in reacquire";
    restart_all();
    set_cfg(7, step_of(2.125), 7, 14, 3);
    make_psk(7, 6400, 2.125 / 1.0001, 0.3, 3900.0, 89, xa_i, xa_q, 0.35, 20.0);
    for (int n = int'(gone * 2.125); n < int'(back * 2.125); n++) begin
      xa_i[n] = xa_i[n] / 10;
      xa_q[n] = xa_q[n] / 10;
    end
    stim = {};
    for (int n = 0; n < 6400; n += 32) begin
      push_burst(7, xa_i, xa_q, n, 32, 0);
      if (n == 256) add_event(7, 200, (1 << SIR_MODE_FOUND) | (1 << SIR_MODE_TRACK), 0, 0);
      if (n == 1024) add_event(7, gone, 1 << SIR_MODE_FOUND, 0, 0);
      if (n == 3200) add_event(7, relock, (1 << SIR_MODE_FOUND) | (1 << SIR_MODE_TRACK), 0, 0);
    end
    restart_marks = {};
    ontime_log_i = {};
    ontime_log_q = {};
    log_car = 7;
    integ_log[7] = {};
    run_case(name, 0);
    log_car = -1;
    for (int k = gone; k < relock && k < gain_log[7].size(); k++) begin
      if (gain_log[7][k] != 0) raised++;
      if (integ_log[7][k] != integ_log[7][gone-1]) moved++;
    end
    for (int k = back; k < back + 100 && k < ontime_log_i.size(); k++) begin
      sum += $itor(ontime_log_i[k]) * ontime_log_i[k] + $itor(ontime_log_q[k]) * ontime_log_q[k];
    end
    rms = $sqrt(sum / 100.0);
    $display("%s: integrator %0d at the entry, %0d on-time samples off it and %0d off step 0 in reacquire, on-time rms %0.0f after the return",
             name, integ_log[7][gone-1], moved, raised, rms);
    check(gain_log[7].size() > relock && raised == 0, {name, ": step 0 through the outage"});
    check(integ_log[7].size() > relock && moved == 0 && integ_log[7][gone-1] != 0,
          {name, ": integrator held through the outage"});
    check(ontime_log_i.size() >= back + 100 && rms >= 2048.0 && rms < 11585.0,
          {name, ": rms in the window after the return"});
  endtask

  // restart case: expectations before and after the restart
  task automatic run_restart_case();
    int mark = -1;
    foreach (stim[n]) if (stim[n].restart) mark = n;
    for (int c = 0; c < NC; c++) begin
      got_count[c] = 0;
      bend_count[c] = 0;
      seen_any[c] = 0;
      post_q[c] = {};
      post_bend[c] = {};
      post_count[c] = 0;
    end
    mismatches = 0;
    stale_seen = 0;
    order_bad = 0;
    restart_marks = {};
    prepare_split();
    fork
      drive(0);
      begin
        // swap in the new generation's expectations right after the restart
        wait (rf_restart_valid);
        @(negedge clk);
        expect_q[stim[mark].car] = post_q[stim[mark].car];
        bend_expect[stim[mark].car] = post_bend[stim[mark].car];
      end
    join
    check(mismatches == 0, "restart: outputs bit-exact before and after");
    check(expect_q[2].size() == 0 && expect_q[12].size() == 0, "restart: all outputs seen");
    check(stale_seen == 0, "restart: no stale output");
    check(got_count[2] > 450, $sformatf("restart: new generation output (%0d)", got_count[2]));
  endtask

  // weak or strong carrier: outputs bit-exact with the level steps, and the on-time rms
  // of the last 2000 symbols inside the window of 2048 to 8192
  task automatic level_steps(input real amp, input int steps);
    real sum = 0.0;
    real rms;
    int  total;
    restart_all();
    set_cfg(5, step_of(2.125), 7, 14);
    make_psk(5, 20000, 2.125, 0.3, amp, 43, xa_i, xa_q);
    stim = {};
    for (int n = 0; n < 20000; n += 32) push_burst(5, xa_i, xa_q, n, 32, 0);
    restart_marks = {};
    ontime_log_i = {};
    ontime_log_q = {};
    log_car = 5;
    run_case($sformatf("level steps amp %0.0f", amp), 0);
    log_car = -1;
    total = ontime_log_i.size();
    for (int n = total - 2000; n < total; n++) begin
      sum += $itor(ontime_log_i[n]) * ontime_log_i[n] + $itor(ontime_log_q[n]) * ontime_log_q[n];
    end
    rms = $sqrt(sum / 2000.0);
    $display("level steps amp %0.0f: gain %0d from on-time sample %0d, on-time rms %0.0f", amp,
             ref_state[5].gain, ref_state[5].gain_last, rms);
    check(ref_state[5].gain == steps, $sformatf("level steps amp %0.0f: %0d steps", amp, steps));
    check(ref_state[5].gain_last <= 128, $sformatf(
          "level steps amp %0.0f: last step by on-time sample 128", amp));
    // output window of the step rule, M + 2G of 21 to 24 with a boost and
    // 23 to 25 with a cut
    if (steps < 0) begin
      check(rms >= 4096.0 && rms < 11585.0, $sformatf("level steps amp %0.0f: rms in the window", amp));
    end else begin
      check(rms >= 2048.0 && rms < 8192.0, $sformatf("level steps amp %0.0f: rms in the window", amp));
    end
  endtask

  // long run with a clock error, eye measured in windows of 500 symbols
  // against the input amplitude times the final level step
  task automatic pull_in(input real amp, input int kp, input int ki, input bit expect_lock);
    real sps_nom = 2.5;
    real worst_late = -100.0;
    real worst_any = -100.0;
    real integ_mean = 0.0;
    real out_amp;
    longint ideal = step_of(sps_nom) / 10000;
    int total;
    int windows;
    restart_all();
    set_cfg(4, step_of(sps_nom), kp, ki);
    make_psk(4, 50000, sps_nom / 1.0001, 0.45, amp, 41, xa_i, xa_q);
    stim = {};
    for (int n = 0; n < 50000; n += 32) push_burst(4, xa_i, xa_q, n, 32, 0);
    restart_marks = {};
    ontime_log_i = {};
    ontime_log_q = {};
    integ_log[4] = {};
    log_car = 4;
    run_case($sformatf("pull-in amp %0.0f kp %0d", amp, kp), 0);
    log_car = -1;
    total   = ontime_log_i.size();
    windows = total / 500;
    out_amp = amp * (2.0 ** ref_state[4].gain);
    for (int w = 0; w < windows; w++) begin
      real err_sum = 0.0;
      real mse;
      for (int n = w * 500; n < (w + 1) * 500; n++) begin
        real ei = $itor(ontime_log_i[n]) - (ontime_log_i[n] >= 0 ? out_amp : -out_amp);
        real eq = $itor(ontime_log_q[n]) - (ontime_log_q[n] >= 0 ? out_amp : -out_amp);
        err_sum += ei * ei + eq * eq;
      end
      mse = 10.0 * $log10(err_sum / (1000.0 * out_amp * out_amp));
      if (mse > worst_any) worst_any = mse;
      if (w >= windows / 2 && mse > worst_late) worst_late = mse;
    end
    for (int n = integ_log[4].size() / 2; n < integ_log[4].size(); n++) begin
      integ_mean += integ_log[4][n];
    end
    integ_mean /= (integ_log[4].size() - integ_log[4].size() / 2);
    $display(
        "pull-in amp %0.0f kp %0d ki %0d: mean integrator %0.0f (ideal %0d), eye error %0.1f dB late, %0.1f dB worst",
        amp, kp, ki, integ_mean, ideal, worst_late, worst_any);
    if (expect_lock) begin
      check(worst_late < -20.0, $sformatf("pull-in amp %0.0f: eye error below -20 dB", amp));
      check(integ_mean > ideal * 0.8 && integ_mean < ideal * 1.2, $sformatf(
            "pull-in amp %0.0f: integrator within 20%% of the clock error", amp));
    end else begin
      check(worst_any > -6.0, "loop off: clock error closes the eye");
    end
  endtask

endmodule
