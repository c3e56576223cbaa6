// ============================================================================
// tb_carrier.sv : carrier recovery unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_carrier;

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer WATCHDOG = 3000000;
  localparam real ONE = 4096.0;
  localparam real PI = 3.141592653589793;
  localparam real TWO_PI = 6.283185307179586;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                     rst_n;
  logic [ NC*SIR_CFG_W-1:0] rf_cfg;
  logic [ NC*SIR_GEN_W-1:0] rf_gen;
  logic                     rf_restart_valid;
  logic [    SIR_CAR_W-1:0] rf_restart_car;
  logic                     rf_steer_en;
  logic                     acq_mode_valid;
  logic [    SIR_CAR_W-1:0] acq_mode_car;
  logic [    SIR_GEN_W-1:0] acq_mode_gen;
  logic [    SIR_SEQ_W-1:0] acq_mode_seq;
  logic [   SIR_MODE_W-1:0] acq_mode;
  logic                     fs_valid;
  logic [    SIR_TAG_W-1:0] fs_tag;
  logic [    SIR_SMP_W-1:0] fs_i;
  logic [    SIR_SMP_W-1:0] fs_q;
  logic [   SIR_KIND_W-1:0] fs_kind;
  logic [  SIR_INDEX_W-1:0] fs_index;
  logic [              1:0] fs_mod;
  logic                     fs_last;
  logic                     fs_discard;
  logic                     fs_coast;
  logic [  SIR_PHASE_W-1:0] fs_load_phase;
  logic [   SIR_FREQ_W-1:0] fs_load_freq;
  wire                      cr_valid;
  wire  [    SIR_TAG_W-1:0] cr_tag;
  wire  [    SIR_SMP_W-1:0] cr_i;
  wire  [    SIR_SMP_W-1:0] cr_q;
  wire  [   SIR_KIND_W-1:0] cr_kind;
  wire  [  SIR_INDEX_W-1:0] cr_index;
  wire  [              1:0] cr_mod;
  wire                      cr_last;
  wire                      cr_discard;
  wire                      cr_slip;
  wire                      cr_lost;
  wire                      cr_fb_valid;
  wire  [    SIR_TAG_W-1:0] cr_fb_tag;
  wire  [  SIR_PHASE_W-1:0] cr_fb_phase;
  wire                      cr_fb_dd;
  wire  [              1:0] cr_fb_mod;
  wire  [NC*SIR_FREQ_W-1:0] cr_freq;
  wire  [           NC-1:0] cr_lock;
  wire                      cr_off_valid;
  wire  [    SIR_CAR_W-1:0] cr_off_car;
  wire  [    SIR_GEN_W-1:0] cr_off_gen;
  wire  [    SIR_NCO_W-1:0] cr_off_delta;
  wire                      cr_slip_valid;
  wire  [    SIR_CAR_W-1:0] cr_slip_car;
  wire                      cr_skip_valid;
  wire  [    SIR_CAR_W-1:0] cr_skip_car;

  sir_carrier_rec u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .acq_mode_valid  (acq_mode_valid),
      .acq_mode_car    (acq_mode_car),
      .acq_mode_gen    (acq_mode_gen),
      .acq_mode_seq    (acq_mode_seq),
      .acq_mode        (acq_mode),
      .fs_valid        (fs_valid),
      .fs_tag          (fs_tag),
      .fs_i            (fs_i),
      .fs_q            (fs_q),
      .fs_kind         (fs_kind),
      .fs_index        (fs_index),
      .fs_mod          (fs_mod),
      .fs_last         (fs_last),
      .fs_discard      (fs_discard),
      .fs_coast        (fs_coast),
      .fs_load_phase   (fs_load_phase),
      .fs_load_freq    (fs_load_freq),
      .cr_valid        (cr_valid),
      .cr_tag          (cr_tag),
      .cr_i            (cr_i),
      .cr_q            (cr_q),
      .cr_kind         (cr_kind),
      .cr_index        (cr_index),
      .cr_mod          (cr_mod),
      .cr_last         (cr_last),
      .cr_discard      (cr_discard),
      .cr_slip         (cr_slip),
      .cr_lost         (cr_lost),
      .cr_fb_valid     (cr_fb_valid),
      .cr_fb_tag       (cr_fb_tag),
      .cr_fb_phase     (cr_fb_phase),
      .cr_fb_dd        (cr_fb_dd),
      .cr_fb_mod       (cr_fb_mod),
      .cr_freq         (cr_freq),
      .cr_lock         (cr_lock),
      .cr_off_valid    (cr_off_valid),
      .cr_off_car      (cr_off_car),
      .cr_off_gen      (cr_off_gen),
      .cr_off_delta    (cr_off_delta),
      .cr_slip_valid   (cr_slip_valid),
      .cr_slip_car     (cr_slip_car),
      .cr_skip_valid   (cr_skip_valid),
      .cr_skip_car     (cr_skip_car)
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

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // ==========================================================================
  // Symbol streams
  // ==========================================================================
  typedef struct {
    int  y_i;
    int  y_q;
    int  kind;
    int  index;
    int  mode;
    bit  last;
    bit  discard;
    bit  coast;
    bit  first;
    bit  sat;
    int  load_phase;
    int  load_freq;
    real a_re;
    real a_im;
    real rot;
  } item_t;

  item_t stim[NC][$];

  // channel state per carrier
  real ch_phase[NC];
  real ch_freq[NC];
  real ch_sigma[NC];
  real ch_walk[NC];
  real ch_gain[NC];
  bit ch_random[NC];
  int unsigned ch_rng[NC];
  int data_pos[NC];

  function automatic int unsigned xorshift(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic real uniform(input int car);
    int unsigned v = xorshift(ch_rng[car]);
    return (real'(v) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss(input int car);
    real u1 = uniform(car);
    real u2 = uniform(car);
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic int to_fix(input real value);
    real scaled = value * ONE;
    int  rounded = (scaled >= 0.0) ? int'(scaled + 0.5) : -int'(-scaled + 0.5);
    if (rounded > 32767) rounded = 32767;
    if (rounded < -32768) rounded = -32768;
    return rounded;
  endfunction

  // point angle in units of pi/4
  function automatic int bpsk_point(input int bit_value, input int parity);
    return 1 + 2 * parity + 4 * bit_value;
  endfunction

  task automatic push(input int car, input int point, input int kind, input int index,
                      input int mode, input bit first, input bit last);
    item_t it;
    real   a_re = $cos(real'(point) * PI / 4.0);
    real   a_im = $sin(real'(point) * PI / 4.0);
    real   rot;
    real   r_re;
    real   r_im;
    rot = ch_random[car] ? TWO_PI * uniform(car) : ch_phase[car];
    r_re = ch_gain[car] * (a_re * $cos(rot) - a_im * $sin(rot) + ch_sigma[car] * gauss(car));
    r_im = ch_gain[car] * (a_re * $sin(rot) + a_im * $cos(rot) + ch_sigma[car] * gauss(car));
    it.y_i = to_fix(r_re);
    it.y_q = to_fix(r_im);
    it.kind = kind;
    it.index = index;
    it.mode = mode;
    it.last = last;
    it.discard = 1'b0;
    it.coast = 1'b0;
    it.first = first;
    it.sat = 1'b0;
    it.load_phase = 0;
    it.load_freq = 0;
    it.a_re = a_re;
    it.a_im = a_im;
    it.rot = rot;
    stim[car].push_back(it);
    ch_phase[car] += TWO_PI * ch_freq[car];
    if (ch_walk[car] > 0.0) ch_phase[car] += ch_walk[car] * gauss(car);
  endtask

  task automatic add_none(input int car, input int count);
    for (int n = 0; n < count; n++) push(car, xorshift(ch_rng[car]) % 8, SIR_KIND_NONE, 0, 0, 0, 0);
  endtask

  task automatic add_sof(input int car);
    for (int n = 0; n < SIR_SOF_LEN; n++) begin
      push(car, bpsk_point(SIR_SOF_WORD[31-n], n % 2), SIR_KIND_SOF, n, SIR_MOD_BPSK, 0, 0);
    end
  endtask

  task automatic add_header(input int car, input int mode);
    for (int n = 0; n < SIR_HDR_LEN; n++) begin
      push(car, bpsk_point(xorshift(ch_rng[car]) % 2, n % 2), SIR_KIND_HDR, n, mode, 0, 0);
    end
  endtask

  task automatic add_pilots(input int car, input int mode);
    for (int n = 0; n < SIR_PILOT_LEN; n++) begin
      push(car, bpsk_point(SIR_PILOT_WORD[31-n], n % 2), SIR_KIND_PILOT, n, mode, 0, 0);
    end
  endtask

  // data symbols; the first of a frame loads the phase and frequency given
  task automatic add_data(input int car, input int count, input int mode, input bit first,
                          input real load_phase, input real load_freq, input bit last);
    for (int n = 0; n < count; n++) begin
      int point;
      int r = xorshift(ch_rng[car]);
      if (first && n == 0) data_pos[car] = 0;
      case (mode)
        SIR_MOD_8PSK: point = r % 8;
        SIR_MOD_QPSK: point = 1 + 2 * (r % 4);
        default: point = bpsk_point(r % 2, data_pos[car] % 2);
      endcase
      push(car, point, SIR_KIND_DATA, data_pos[car] % 64, mode, first && n == 0,
           last && n == count - 1);
      data_pos[car]++;
      if (first && n == 0) begin
        real p = load_phase / TWO_PI;
        p = p - $floor(p);
        stim[car][$].load_phase = int'(p * 65536.0) & 16'hffff;
        stim[car][$].load_freq = int'(load_freq * 1048576.0);
      end
    end
  endtask

  // ==========================================================================
  // Settings and restart
  // ==========================================================================
  task automatic set_gains(input int car, input int kpa, input int kia, input int kpt,
                           input int kit, input int foff, input int scale);
    rf_cfg[car*SIR_CFG_W+SIR_CFG_PLL_KPA_LSB+:4] = kpa[3:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_PLL_KIA_LSB+:4] = kia[3:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_PLL_KPT_LSB+:4] = kpt[3:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_PLL_KIT_LSB+:4] = kit[3:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_FOFF_LSB+:4] = foff[3:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_SCALE_LSB+:24] = scale[23:0];
  endtask

  task automatic new_stream(input int car, input int unsigned seed, input real freq,
                            input real phase, input real esn0_db);
    stim[car].delete();
    ch_rng[car] = seed;
    ch_freq[car] = freq;
    ch_phase[car] = phase;
    ch_random[car] = 1'b0;
    ch_walk[car] = 0.0;
    ch_gain[car] = 1.0;
    ch_sigma[car] = $sqrt(0.5 / (10.0 ** (esn0_db / 10.0)));
    data_pos[car] = 0;
  endtask

  // outputs
  int o_i[NC][$];
  int o_q[NC][$];
  bit o_slip[NC][$];
  bit o_lost[NC][$];
  bit o_lock[NC][$];
  int o_freq[NC][$];
  int o_fb_phase[NC][$];
  bit o_fb_dd[NC][$];
  bit o_discard[NC][$];
  int off_delta[NC][$];
  int off_freq[NC][$];
  int off_pos[NC][$];
  int slip_count[NC];
  int skip_count[NC];
  longint issue_cycle[NC][$];

  task automatic clear_outputs(input int car);
    o_i[car].delete();
    o_q[car].delete();
    o_slip[car].delete();
    o_lost[car].delete();
    o_lock[car].delete();
    o_freq[car].delete();
    o_fb_phase[car].delete();
    o_fb_dd[car].delete();
    o_discard[car].delete();
    off_delta[car].delete();
    off_freq[car].delete();
    off_pos[car].delete();
    slip_count[car] = 0;
    skip_count[car] = 0;
    issue_cycle[car].delete();
  endtask

  // mode event for one clock, returns the clock count it was sent in
  task automatic send_mode(input int car, input bit cr_track, input bit found, input int index,
                           output longint sent_at);
    acq_mode_valid = 1'b1;
    acq_mode_car = car[SIR_CAR_W-1:0];
    acq_mode_gen = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
    acq_mode_seq = index[SIR_SEQ_W-1:0];
    acq_mode = '0;
    acq_mode[SIR_MODE_CR_TRACK] = cr_track;
    acq_mode[SIR_MODE_FOUND] = found;
    sent_at = cycle;
    @(negedge clk);
    acq_mode_valid = 1'b0;
  endtask

  // A restart leaves the carrier in mode 0, so it is followed by an event
  // that takes the carrier out of search from its first symbol, in the
  // gear given by restart_track.
  bit [NC-1:0] restart_track = '0;

  task automatic restart(input int car);
    longint sent_at;
    @(negedge clk);
    rf_restart_valid = 1'b1;
    rf_restart_car = car[SIR_CAR_W-1:0];
    rf_gen[car*SIR_GEN_W+:SIR_GEN_W] = rf_gen[car*SIR_GEN_W+:SIR_GEN_W] + 1'b1;
    @(negedge clk);
    rf_restart_valid = 1'b0;
    send_mode(car, restart_track[car], 1'b1, 0, sent_at);
    clear_outputs(car);
  endtask

  always @(posedge clk) begin : monitor
    int c;
    if (cr_valid) begin
      c = cr_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
      o_i[c].push_back(int'($signed(cr_i)));
      o_q[c].push_back(int'($signed(cr_q)));
      o_slip[c].push_back(cr_slip);
      o_lost[c].push_back(cr_lost);
      o_lock[c].push_back(cr_lock[c]);
      o_freq[c].push_back(int'($signed(cr_freq[c*SIR_FREQ_W+:SIR_FREQ_W])));
      o_fb_phase[c].push_back(int'(cr_fb_phase));
      o_fb_dd[c].push_back(cr_fb_dd);
      o_discard[c].push_back(cr_discard);
    end
    if (cr_off_valid) begin
      c = cr_off_car;
      off_delta[c].push_back(int'(cr_off_delta));
      off_freq[c].push_back(int'($signed(cr_freq[c*SIR_FREQ_W+:SIR_FREQ_W])));
      off_pos[c].push_back(o_i[c].size());
    end
    if (cr_slip_valid) slip_count[cr_slip_car]++;
    if (cr_skip_valid) skip_count[cr_skip_car]++;
  end

  // ==========================================================================
  // Issue, at most one symbol every 2 clocks and one per carrier every 8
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
      int pick;
      int start;
      pick  = -1;
      start = xorshift(state) % NC;
      @(negedge clk);
      fs_valid = 1'b0;
      busy = 1'b0;
      for (int c = 0; c < NC; c++) begin
        if (cars[c] && next[c] < stim[c].size()) busy = 1'b1;
      end
      if (xorshift(state) % 100 >= gap_pct) begin
        for (int o = 0; o < NC; o++) begin
          int c;
          c = (start + o) % NC;
          if (pick < 0 && cars[c] && next[c] < stim[c].size() && cycle - last_issue[c] >= 8)
            pick = c;
        end
      end
      if (pick >= 0) begin
        item_t it;
        logic [SIR_TAG_W-1:0] tag;
        it = stim[pick][next[pick]];
        tag = '0;
        tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] = pick[SIR_CAR_W-1:0];
        tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] = rf_gen[pick*SIR_GEN_W+:SIR_GEN_W];
        tag[SIR_TAG_SAT] = it.sat;
        tag[SIR_TAG_FIRST] = it.first;
        tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W] = next[pick][SIR_SEQ_W-1:0];
        fs_valid = 1'b1;
        fs_tag = tag;
        fs_i = it.y_i[15:0];
        fs_q = it.y_q[15:0];
        fs_kind = it.kind[SIR_KIND_W-1:0];
        fs_index = it.index[SIR_INDEX_W-1:0];
        fs_mod = it.mode[1:0];
        fs_last = it.last;
        fs_discard = it.discard;
        fs_coast = it.coast;
        fs_load_phase = it.load_phase[15:0];
        fs_load_freq = it.load_freq[SIR_FREQ_W-1:0];
        last_issue[pick] = cycle;
        issue_cycle[pick].push_back(cycle);
        next[pick]++;
        @(negedge clk);
        fs_valid = 1'b0;
      end
    end
    repeat (40) @(negedge clk);
  endtask

  // one symbol of one carrier, followed by the idle clocks of its spacing
  task automatic issue(input int car, input int n);
    item_t it = stim[car][n];
    logic [SIR_TAG_W-1:0] tag = '0;
    @(negedge clk);
    tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] = car[SIR_CAR_W-1:0];
    tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
    tag[SIR_TAG_SAT] = it.sat;
    tag[SIR_TAG_FIRST] = it.first;
    tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W] = n[SIR_SEQ_W-1:0];
    fs_valid = 1'b1;
    fs_tag = tag;
    fs_i = it.y_i[15:0];
    fs_q = it.y_q[15:0];
    fs_kind = it.kind[SIR_KIND_W-1:0];
    fs_index = it.index[SIR_INDEX_W-1:0];
    fs_mod = it.mode[1:0];
    fs_last = it.last;
    fs_discard = it.discard;
    fs_coast = it.coast;
    fs_load_phase = it.load_phase[15:0];
    fs_load_freq = it.load_freq[SIR_FREQ_W-1:0];
    @(negedge clk);
    fs_valid = 1'b0;
    repeat (6) @(negedge clk);
  endtask

  // ==========================================================================
  // Measurements against the transmitted symbols
  // ==========================================================================
  function automatic real phase_error(input int car, input int n);
    real z_re = real'(o_i[car][n]);
    real z_im = real'(o_q[car][n]);
    real e_re = z_re * stim[car][n].a_re + z_im * stim[car][n].a_im;
    real e_im = z_im * stim[car][n].a_re - z_re * stim[car][n].a_im;
    return $atan2(e_im, e_re);
  endfunction

  function automatic real phase_rms(input int car, input int first, input int last);
    real acc = 0.0;
    for (int n = first; n < last; n++) acc += phase_error(car, n) ** 2;
    return $sqrt(acc / real'(last - first));
  endfunction

  // rms of the loop phase against the channel phase, QPSK and 8PSK symbols
  function automatic real loop_rms(input int car, input int first, input int last);
    real acc = 0.0;
    for (int n = first; n < last; n++) begin
      real d = real'(o_fb_phase[car][n]) * TWO_PI / 65536.0 - stim[car][n].rot;
      d = d - TWO_PI * $floor(d / TWO_PI + 0.5);
      acc += d ** 2;
    end
    return $sqrt(acc / real'(last - first));
  endfunction

  // symbols whose phase error exceeds half the decision sector
  function automatic int decision_errors(input int car, input int first, input int last,
                                         input real half);
    int count = 0;
    for (int n = first; n < last; n++) begin
      real e = phase_error(car, n);
      if (e > half || e < -half) count++;
    end
    return count;
  endfunction

  // Floating-point lock detector on QPSK outputs: the first symbol after
  // from that is unlocked, and the mean metric over level ratio from
  // ratio_first to the end
  task automatic lock_model(input int car, input int from, input int ratio_first,
                            input int last, output int unlock_at, output real ratio);
    real metric = 4096.0;
    real level = 4096.0;
    real acc = 0.0;
    bit  lock = 1'b0;
    unlock_at = -1;
    for (int n = 1; n < last; n++) begin
      real z_re = real'(o_i[car][n-1]);
      real z_im = real'(o_q[car][n-1]);
      real d_re = (z_re < 0.0) ? -0.7071067811865476 : 0.7071067811865476;
      real d_im = (z_im < 0.0) ? -0.7071067811865476 : 0.7071067811865476;
      real e = z_im * d_re - z_re * d_im;
      real r = z_re * d_re + z_im * d_im;
      metric += ((e < 0.0 ? -e : e) * 77.0 / 32.0 - metric) / 128.0;
      level += (r - level) / 128.0;
      if (5.0 * metric < 4.0 * level) lock = 1'b1;
      else if (10.0 * metric > 9.0 * level) lock = 1'b0;
      if (n >= from && !lock && unlock_at < 0) unlock_at = n;
      if (n >= ratio_first) acc += metric / level;
    end
    ratio = acc / real'(last - ratio_first);
  endtask

  // majority rotation, in steps of pi/4, of the symbols first to last - 1
  function automatic int rotation(input int car, input int first, input int last);
    int count[8];
    int result = 0;
    for (int k = 0; k < 8; k++) count[k] = 0;
    for (int n = first; n < last; n++) begin
      int k = int'($floor(phase_error(car, n) / (PI / 4.0) + 0.5));
      count[(k+8)%8]++;
    end
    for (int k = 1; k < 8; k++) if (2 * count[k] > last - first) result = k;
    return result;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  int keep_i [$];
  int keep_q [$];
  int keep_ph[$];
  int keep2_i[$];
  int keep2_q[$];

  task automatic run_tests();
    rst_n = 1'b0;
    rf_cfg = '0;
    rf_gen = '0;
    rf_restart_valid = 1'b0;
    rf_restart_car = '0;
    rf_steer_en = 1'b0;
    acq_mode_valid = 1'b0;
    acq_mode_car = '0;
    acq_mode_gen = '0;
    acq_mode_seq = '0;
    acq_mode = '0;
    fs_valid = 1'b0;
    fs_tag = '0;
    fs_i = '0;
    fs_q = '0;
    fs_kind = '0;
    fs_index = '0;
    fs_mod = '0;
    fs_last = 1'b0;
    fs_discard = 1'b0;
    fs_coast = 1'b0;
    fs_load_phase = '0;
    fs_load_freq = '0;
    for (int c = 0; c < NC; c++) begin
      set_gains(c, 7, 8, 9, 12, 2, 24576);
      clear_outputs(c);
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // ------------------------------------------------------------------------
    // 1. Pass-through before the first data symbol, then the load
    // ------------------------------------------------------------------------
    begin
      bit  exact = 1'b1;
      real load_err;
      restart(0);
      new_stream(0, 32'h0000_1111, 0.0, 1.0, 40.0);
      add_none(0, 20);
      add_data(0, 50, SIR_MOD_QPSK, 1'b1, 1.0, 0.0, 1'b0);
      run(16'h0001, 32'h11, 0);
      for (int n = 0; n < 20; n++) begin
        if (o_i[0][n] != stim[0][n].y_i || o_q[0][n] != stim[0][n].y_q) exact = 1'b0;
      end
      load_err = phase_error(0, 20);
      $display("  load: phase error %.4f rad at the first data symbol", load_err);
      check(exact, "load: symbols before the first data pass unchanged");
      check(load_err < 0.01 && load_err > -0.01,
            "load: first data symbol derotated by the loaded phase");
      check(o_fb_dd[0][19] == 1'b0 && o_fb_dd[0][20] == 1'b1,
            "load: dd flag set from the first data symbol");
    end

    // ------------------------------------------------------------------------
    // 2. Pull-in from 1e-3 cycles per symbol in each modulation
    // ------------------------------------------------------------------------
    for (int m = 0; m < 3; m++) begin
      int  car;
      int  mode;
      real half;
      real freq_err;
      real rms;
      int  errs;
      car  = 1 + m;
      mode = (m == 0) ? SIR_MOD_BPSK : (m == 1) ? SIR_MOD_QPSK : SIR_MOD_8PSK;
      half = (m == 2) ? PI / 8.0 : (m == 1) ? PI / 4.0 : PI / 2.0;
      restart(car);
      new_stream(car, 32'h2000_0000 + car, 1.0e-3, 0.3, 25.0);
      add_data(car, 4000, mode, 1'b1, 0.3, 0.0, 1'b1);
      run(16'h0001 << car, 32'h22 + car, 20);
      freq_err = real'(o_freq[car][3999]) / 1048576.0 - 1.0e-3;
      rms = phase_rms(car, 2000, 4000);
      errs = decision_errors(car, 1000, 4000, half);
      $display("  pull-in %0d: frequency error %.2e, phase rms %.4f rad, %0d errors", mode,
               freq_err, rms, errs);
      check(freq_err < 2.0e-5 && freq_err > -2.0e-5 && rms < 0.05 && errs == 0, $sformatf(
            "pull-in: modulation %0d from 1e-3 cycles/symbol", mode));
      check(o_lock[car][3999] == 1'b1, $sformatf("lock: detector locked in modulation %0d", mode));
    end

    // ------------------------------------------------------------------------
    // 3. Phase jump of 2*pi/8 before a pilot block, repaired as a slip
    // ------------------------------------------------------------------------
    begin
      int  first_slip = -1;
      real rms_before;
      real rms_after;
      restart(4);
      new_stream(4, 32'h0000_4444, 0.0, 0.5, 30.0);
      add_data(4, 900, SIR_MOD_8PSK, 1'b1, 0.5, 0.0, 1'b0);
      ch_phase[4] += TWO_PI / 8.0;
      add_data(4, 124, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b0);
      add_pilots(4, SIR_MOD_8PSK);
      add_data(4, 1024, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b1);
      run(16'h0010, 32'h44, 20);
      for (int n = 0; n < o_slip[4].size(); n++) begin
        if (o_slip[4][n] && first_slip < 0) first_slip = n;
      end
      rms_before = phase_rms(4, 950, 1024);
      rms_after  = phase_rms(4, 1100, 2080);
      $display("  slip: %0d counted, flag from %0d, rms %.3f before and %.3f after the block",
               slip_count[4], first_slip, rms_before, rms_after);
      check(slip_count[4] == 1, "slip: one slip counted at the pilot block");
      check(first_slip == 1024 + 32 + 1, "slip: flagged from the second symbol after the block");
      check(rms_before > 0.6 && rms_after < 0.05, "slip: theta rotated by 2*pi/8");
    end

    // ------------------------------------------------------------------------
    // 4. Lock detector falls on random phases, lost flag until the next SOF
    // ------------------------------------------------------------------------
    begin
      int unlock_at = -1;
      int lost_at = -1;
      int total;
      restart(5);
      new_stream(5, 32'h0000_5555, 0.0, 0.2, 20.0);
      add_data(5, 1500, SIR_MOD_QPSK, 1'b1, 0.2, 0.0, 1'b0);
      ch_random[5] = 1'b1;
      add_data(5, 1000, SIR_MOD_QPSK, 1'b0, 0.0, 0.0, 1'b1);
      ch_random[5] = 1'b0;
      add_sof(5);
      add_header(5, SIR_MOD_QPSK);
      run(16'h0020, 32'h55, 20);
      total = o_lock[5].size();
      for (int n = 1500; n < 2500; n++) begin
        if (!o_lock[5][n] && unlock_at < 0) unlock_at = n;
        if (o_lost[5][n] && lost_at < 0) lost_at = n;
      end
      $display("  lock: locked %0d at 1499, unlocked at %0d, lost from %0d", o_lock[5][1499],
               unlock_at, lost_at);
      check(o_lock[5][1499] && unlock_at > 1500 && unlock_at < 2500,
            "lock: detector falls on random phases");
      // cr_lock is sampled one symbol after the lost flag is formed
      check(lost_at == unlock_at - 1 && o_lost[5][2499] && !o_lost[5][2500] && !o_lost[5][total-1],
            "lock: lost flags the rest of the frame and clears at the SOF");
    end

    // ------------------------------------------------------------------------
    // 4b. Lock threshold at signal levels of 1/4, 1 and 2 of SIR_SYM_ONE
    // ------------------------------------------------------------------------
    // The detector is modelled in floating point from the derotated outputs,
    // as in section 6 of the specification. Its metric over level ratio on
    // random phases must be near one at every level, and the RTL must lose
    // lock where the model does.
    begin
      real levels[3] = '{0.25, 1.0, 2.0};
      for (int l = 0; l < 3; l++) begin
        int  car = 10 + l;
        int  unlock_at = -1;
        int  model_at;
        real ratio;
        restart(car);
        new_stream(car, 32'h0000_5555, 0.0, 0.2, 20.0);
        ch_gain[car] = levels[l];
        add_data(car, 1500, SIR_MOD_QPSK, 1'b1, 0.2, 0.0, 1'b0);
        ch_random[car] = 1'b1;
        add_data(car, 1000, SIR_MOD_QPSK, 1'b0, 0.0, 0.0, 1'b1);
        ch_random[car] = 1'b0;
        run(16'h0001 << car, 32'h5a + l, 20);
        for (int n = 1500; n < 2500; n++) begin
          if (!o_lock[car][n] && unlock_at < 0) unlock_at = n;
        end
        lock_model(car, 1500, 2000, 2500, model_at, ratio);
        $display("  lock level %.2f: locked %0d at 1499, unlocked at %0d, model %0d, ratio %.3f",
                 levels[l], o_lock[car][1499], unlock_at, model_at, ratio);
        check(o_lock[car][1499] && unlock_at > 1500 && unlock_at - model_at <= 4 &&
              model_at - unlock_at <= 4 && ratio > 0.9 && ratio < 1.1, $sformatf(
              "lock level: %.2f of SIR_SYM_ONE locks, and falls on random phases as modelled",
              levels[l]));
      end
    end

    // ------------------------------------------------------------------------
    // 5. Frequency offload into the NCO steering
    // ------------------------------------------------------------------------
    // cr_freq is f >> 12, so for FOFF 2 the share f >> 12 of every symbol is
    // the cr_freq left by the symbol before, or the load at the first.
    begin
      bit exact = 1'b1;
      int scale = 7895160;
      set_gains(6, 7, 8, 9, 12, 2, scale);
      restart(6);
      rf_steer_en = 1'b1;
      new_stream(6, 32'h0000_6666, 1.0e-3, 0.0, 25.0);
      add_data(6, 3000, SIR_MOD_QPSK, 1'b1, 0.0, 1.0e-3, 1'b1);
      run(16'h0040, 32'h66, 20);
      rf_steer_en = 1'b0;
      for (int k = 0; k < off_delta[6].size(); k++) begin
        longint share;
        longint expect_delta;
        share = (k == 0) ? longint'(stim[6][0].load_freq) : longint'(off_freq[6][k]);
        expect_delta = (share * scale + (longint'(1) <<< 25)) >>> 26;
        if (off_delta[6][k] != int'(expect_delta) || off_pos[6][k] != k) exact = 1'b0;
        if (k % 1000 == 0 || k == off_delta[6].size() - 1) begin
          $display("  offload at symbol %0d: share %0d, delta %0d, expected %0d", off_pos[6][k],
                   share, off_delta[6][k], expect_delta);
        end
      end
      check(off_delta[6].size() == 3000, "offload: one share per symbol while steering is enabled");
      check(exact, "offload: delta is f >> 12 times the scale, rounded");
      check(off_delta[1].size() == 0 && off_delta[3].size() == 0,
            "offload: none while steering is disabled");
    end

    // ------------------------------------------------------------------------
    // 5b. Offload through a steering path with a latency
    // ------------------------------------------------------------------------
    // The channel takes each delta into its frequency a fixed number of
    // symbols after the symbol that sent it, as the steering of the mixer bank
    // reaches the loop only after the front end and the symbol queue. The
    // loop carries an offset of 2.4% of the symbol rate, 8.5 samples per
    // symbol, tracking gains and FOFF 4.
    begin
      int  car = 6;
      int  scale = 7895160;
      int  latency = 48;
      int  count = 4000;
      int  applied = 0;
      int  errs;
      real offset = 0.024;
      real steer = 0.0;
      real worst = 0.0;
      real track_err;
      set_gains(car, 7, 8, 8, 11, 4, scale);
      restart_track[car] = 1'b1;
      restart(car);
      rf_steer_en = 1'b1;
      new_stream(car, 32'h0000_6a6a, offset, 0.7, 20.0);
      for (int n = 0; n < count; n++) begin
        while (applied < off_pos[car].size() && off_pos[car][applied] + latency <= n) begin
          steer += real'(off_delta[car][applied]) / 64.0 / real'(scale);
          applied++;
        end
        ch_freq[car] = offset - steer;
        add_data(car, 1, SIR_MOD_8PSK, n == 0, 0.7, offset, n == count - 1);
        issue(car, n);
      end
      repeat (40) @(negedge clk);
      rf_steer_en = 1'b0;
      restart_track[car] = 1'b0;
      for (int n = 100; n + 32 <= count; n += 8) begin
        real rms = loop_rms(car, n, n + 32);
        if (rms > worst) worst = rms;
      end
      errs = decision_errors(car, 100, count, PI / 8.0);
      track_err = real'(o_freq[car][count-1]) / 1048576.0 + steer - offset;
      $display("  steered offload: %0d deltas, %.2f%% of the offset steered, loop error %.2e",
               off_delta[car].size(), 100.0 * steer / offset, track_err);
      $display("  steered offload: worst 32-symbol loop phase rms %.4f rad, %0d errors", worst, errs);
      check(worst < 0.05 && errs == 0,
            "offload: no phase transient with the steering 48 symbols behind the loop");
      check(steer > 0.15 * offset && track_err < 1.0e-4 && track_err > -1.0e-4,
            "offload: the steering takes up the offset that the loop gives away");
    end

    // ------------------------------------------------------------------------
    // 6. Saturation freezes the loop and skips the pilot blend
    // ------------------------------------------------------------------------
    begin
      bit frozen = 1'b1;
      restart(7);
      new_stream(7, 32'h0000_7777, 2.0e-4, 0.4, 25.0);
      add_data(7, 1024, SIR_MOD_8PSK, 1'b1, 0.4, 2.0e-4, 1'b0);
      add_pilots(7, SIR_MOD_8PSK);
      add_data(7, 200, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b1);
      for (int n = 600; n < 700; n++) stim[7][n].sat = 1'b1;
      stim[7][1024+5].sat = 1'b1;
      run(16'h0080, 32'h77, 20);
      for (int n = 602; n < 700; n++) begin
        if (o_freq[7][n] != o_freq[7][601]) frozen = 1'b0;
      end
      $display("  sat: %0d skips, %0d slips", skip_count[7], slip_count[7]);
      check(frozen, "sat: frequency integrator frozen during a sat burst");
      check(skip_count[7] == 1 && slip_count[7] == 0,
            "sat: pilot block with a sat symbol skipped and counted");
      check(phase_rms(7, 1100, 1256) < 0.05, "sat: loop still tracks after the burst");
    end

    // ------------------------------------------------------------------------
    // 7. Two interleaved carriers match each alone
    // ------------------------------------------------------------------------
    begin
      bit same8;
      bit same9;
      restart(8);
      new_stream(8, 32'h0000_8888, 7.0e-4, 1.0, 15.0);
      add_data(8, 1024, SIR_MOD_8PSK, 1'b1, 1.0, 6.0e-4, 1'b0);
      add_pilots(8, SIR_MOD_8PSK);
      add_data(8, 300, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b1);
      add_sof(8);
      add_header(8, SIR_MOD_QPSK);
      add_data(8, 300, SIR_MOD_QPSK, 1'b1, 0.0, 0.0, 1'b1);
      restart(9);
      new_stream(9, 32'h0000_9999, -4.0e-4, -2.0, 8.0);
      add_none(9, 30);
      add_data(9, 1500, SIR_MOD_QPSK, 1'b1, -2.0, -4.0e-4, 1'b1);
      rf_steer_en = 1'b1;
      run(16'h0100, 32'h88, 10);
      keep_i  = o_i[8];
      keep_q  = o_q[8];
      keep_ph = o_fb_phase[8];
      run(16'h0200, 32'h99, 30);
      keep2_i = o_i[9];
      keep2_q = o_q[9];
      restart(8);
      restart(9);
      run(16'h0300, 32'haa, 25);
      rf_steer_en = 1'b0;
      same8 = (o_i[8] == keep_i) && (o_q[8] == keep_q) && (o_fb_phase[8] == keep_ph);
      same9 = (o_i[9] == keep2_i) && (o_q[9] == keep2_q);
      check(same8 && keep_i.size() == stim[8].size(),
            "isolation: carrier 8 bit-identical alone and interleaved");
      check(same9 && keep2_i.size() == stim[9].size(),
            "isolation: carrier 9 bit-identical alone and interleaved");
    end

    // ------------------------------------------------------------------------
    // 8. Discarded frame holds the loop until the next SOF
    // ------------------------------------------------------------------------
    begin
      bit held = 1'b1;
      int start;
      restart(10);
      new_stream(10, 32'h0000_aaaa, 3.0e-4, 0.1, 25.0);
      add_data(10, 600, SIR_MOD_QPSK, 1'b1, 0.1, 3.0e-4, 1'b1);
      add_sof(10);
      add_header(10, SIR_MOD_QPSK);
      start = stim[10].size();
      add_data(10, 300, SIR_MOD_8PSK, 1'b1, 2.0, -1.0e-3, 1'b1);
      for (int n = start; n < start + 300; n++) stim[10][n].discard = 1'b1;
      add_sof(10);
      add_header(10, SIR_MOD_QPSK);
      run(16'h0400, 32'hbb, 20);
      for (int n = start + 2; n < start + 300; n++) begin
        if (o_freq[10][n] != o_freq[10][start+1] || o_fb_dd[10][n]) held = 1'b0;
      end
      check(held, "discard: no load and no update in a discarded frame");
      check(o_fb_dd[10][start+300] && phase_rms(10, start + 340, start + 368) < 0.1,
            "discard: loop runs again from the next SOF");
    end

    // ------------------------------------------------------------------------
    // 9. Slip found at an SOF is flagged on the next frame
    // ------------------------------------------------------------------------
    begin
      int sof_at;
      bit flags_ok = 1'b1;
      restart(11);
      new_stream(11, 32'h0000_bbbb, 0.0, -0.7, 30.0);
      add_data(11, 300, SIR_MOD_8PSK, 1'b1, -0.7, 0.0, 1'b0);
      ch_phase[11] -= TWO_PI / 8.0;
      add_data(11, 300, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b1);
      sof_at = stim[11].size();
      add_sof(11);
      add_header(11, SIR_MOD_8PSK);
      add_data(11, 100, SIR_MOD_8PSK, 1'b1, ch_phase[11], 0.0, 1'b1);
      run(16'h0800, 32'hcc, 20);
      for (int n = 0; n < sof_at + 33; n++) if (o_slip[11][n]) flags_ok = 1'b0;
      for (int n = sof_at + 33; n < stim[11].size(); n++) if (!o_slip[11][n]) flags_ok = 1'b0;
      $display("  sof slip: %0d counted", slip_count[11]);
      check(slip_count[11] == 1, "sof slip: a slip of -2*pi/8 is counted at the SOF");
      check(flags_ok, "sof slip: flagged on the next frame only, from the second header symbol");
      check(phase_rms(11, sof_at + 40, sof_at + 68) < 0.05,
            "sof slip: header derotated after the repair");
    end

    // ------------------------------------------------------------------------
    // 10. Restart in mid-traffic equals a restart at an idle point
    // ------------------------------------------------------------------------
    begin
      item_t full[$];
      int tail_start;
      bit same = 1'b1;
      restart(12);
      new_stream(12, 32'h0000_cccc, 5.0e-4, 0.9, 20.0);
      add_data(12, 400, SIR_MOD_QPSK, 1'b1, 0.9, 5.0e-4, 1'b1);
      add_sof(12);
      add_header(12, SIR_MOD_QPSK);
      add_data(12, 400, SIR_MOD_QPSK, 1'b1, ch_phase[12], 5.0e-4, 1'b1);
      full = stim[12];
      fork
        run(16'h1000, 32'hdd, 20);
        begin
          repeat (2000) @(negedge clk);
          restart(12);
        end
      join
      tail_start = full.size() - o_i[12].size();
      keep_i = o_i[12];
      keep_q = o_q[12];
      restart(12);
      stim[12].delete();
      for (int n = tail_start; n < full.size(); n++) stim[12].push_back(full[n]);
      run(16'h1000, 32'hee, 0);
      same = (o_i[12] == keep_i) && (o_q[12] == keep_q);
      $display("  restart: %0d symbols after the restart in mid-traffic", keep_i.size());
      check(same && tail_start > 100 && tail_start < 500,
            "restart: mid-traffic restart equals an idle restart");
    end

    // ------------------------------------------------------------------------
    // 11. Tracking gear while the carrier is in TRACK
    // ------------------------------------------------------------------------
    begin
      real rms_acq;
      real rms_trk;
      for (int gear = 0; gear < 2; gear++) begin
        restart_track[13] = (gear == 1);
        restart(13);
        new_stream(13, 32'h0000_dddd, 2.0e-4, 0.3, 10.0);
        add_data(13, 3000, SIR_MOD_QPSK, 1'b1, 0.3, 2.0e-4, 1'b1);
        run(16'h2000, 32'hff, 20);
        if (gear == 0) rms_acq = loop_rms(13, 1000, 3000);
        else rms_trk = loop_rms(13, 1000, 3000);
      end
      restart_track = '0;
      $display("  gear: loop phase rms %.4f acquisition, %.4f tracking at 10 dB", rms_acq, rms_trk);
      check(rms_trk < 0.6 * rms_acq, "gear: tracking gains in TRACK give less loop phase noise");
    end

    // ------------------------------------------------------------------------
    // 12. Slips under Wiener phase noise before a pilot block and an SOF
    // ------------------------------------------------------------------------
    begin
      int pilot_at;
      int sof_at;
      int rot_pilot;
      int rot_pilot_after;
      int rot_sof;
      int rot_next;
      int flag_pilot = -1;
      int flag_sof = -1;
      restart_track[14] = 1'b1;
      restart(14);
      new_stream(14, 32'h0000_eeee, 0.0, 0.4, 12.0);
      ch_walk[14] = 0.01;
      add_data(14, 700, SIR_MOD_8PSK, 1'b1, 0.4, 0.0, 1'b0);
      ch_phase[14] -= TWO_PI / 8.0;
      add_data(14, 324, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b0);
      pilot_at = stim[14].size();
      add_pilots(14, SIR_MOD_8PSK);
      add_data(14, 700, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b0);
      ch_phase[14] += TWO_PI / 8.0;
      add_data(14, 324, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b1);
      sof_at = stim[14].size();
      add_sof(14);
      add_header(14, SIR_MOD_8PSK);
      add_data(14, 200, SIR_MOD_8PSK, 1'b1, ch_phase[14], 0.0, 1'b1);
      run(16'h4000, 32'h1414, 20);
      restart_track = '0;
      rot_pilot = rotation(14, pilot_at - 32, pilot_at);
      rot_pilot_after = rotation(14, pilot_at + 32, pilot_at + 64);
      rot_sof = rotation(14, sof_at - 32, sof_at);
      rot_next = rotation(14, sof_at + 68, sof_at + 100);
      for (int n = pilot_at; n < sof_at; n++) if (o_slip[14][n] && flag_pilot < 0) flag_pilot = n;
      for (int n = sof_at; n < stim[14].size(); n++) if (o_slip[14][n] && flag_sof < 0) flag_sof = n;
      $display("  wiener: rotation %0d before the pilots, %0d after, %0d before the SOF, %0d after",
               rot_pilot, rot_pilot_after, rot_sof, rot_next);
      $display("  wiener: %0d slips counted, flags from %0d and %0d", slip_count[14],
               flag_pilot - pilot_at, flag_sof - sof_at);
      check(rot_pilot == 7 && rot_sof == 1, "wiener: forced slips rotate the data by one step");
      check(slip_count[14] == 2, "wiener: both slips counted");
      check(rot_pilot_after == 0 && flag_pilot == pilot_at + 33,
            "wiener: slip repaired and flagged after the pilot block");
      check(rot_next == 0 && flag_sof == sof_at + 33, "wiener: slip at the SOF flagged on the next frame");
    end

    // ------------------------------------------------------------------------
    // 13. Slip partly pulled back during the SOF, residual past pi/16
    // ------------------------------------------------------------------------
    begin
      int sof_at;
      int rot_sof;
      int flag_sof = -1;
      restart_track[15] = 1'b1;
      restart(15);
      new_stream(15, 32'h0000_ffff, 0.0, -1.1, 12.0);
      ch_walk[15] = 0.01;
      add_data(15, 700, SIR_MOD_8PSK, 1'b1, -1.1, 0.0, 1'b0);
      ch_phase[15] -= TWO_PI / 8.0;
      add_data(15, 324, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b1);
      sof_at = stim[15].size();
      // the channel turns back by 0.5 rad over the SOF, so that the block
      // residual averages 0.25 rad
      ch_freq[15] = 0.5 / 32.0 / TWO_PI;
      add_sof(15);
      ch_freq[15] = 0.0;
      add_header(15, SIR_MOD_8PSK);
      add_data(15, 200, SIR_MOD_8PSK, 1'b1, ch_phase[15], 0.0, 1'b1);
      run(16'h8000, 32'h1515, 20);
      restart_track = '0;
      rot_sof = rotation(15, sof_at - 32, sof_at);
      for (int n = sof_at; n < stim[15].size(); n++) if (o_slip[15][n] && flag_sof < 0) flag_sof = n;
      $display("  pulled back: rotation %0d before the SOF, %0d slips counted, flag from %0d", rot_sof,
               slip_count[15], flag_sof - sof_at);
      check(rot_sof == 7, "pulled back: forced slip rotates the data by one step");
      check(slip_count[15] == 1 && flag_sof == sof_at + 33,
            "pulled back: slip with a residual of 0.25 rad counted and flagged on the next frame");
    end

    // ------------------------------------------------------------------------
    // 14. Mode events take effect at the carrier's own symbol index
    // ------------------------------------------------------------------------
    // A reference run keeps the acquisition gains. The gear event names symbol
    // 1200, so every feedback phase up to symbol 1200 matches the reference
    // and the next one, the first formed with the tracking gains, does not.
    // An event to mode 0 at symbol 1700 stops the detector there. The same
    // events sent at other times, next to a busy carrier, must give the same
    // outputs. An event whose index has passed applies at the next symbol.
    begin
      int car = 3;
      int other = 2;
      int switch_at = 1200;
      int search_at = 1700;
      int late_from;
      longint sent_at;
      bit before_same = 1'b1;
      bit dd_ok = 1'b1;
      bit late_ok = 1'b1;
      int ref_ph[$];

      restart(car);
      new_stream(car, 32'h0000_3131, 3.0e-4, 0.6, 12.0);
      add_data(car, 2400, SIR_MOD_QPSK, 1'b1, 0.6, 3.0e-4, 1'b1);
      run(16'h0001 << car, 32'h31, 20);
      ref_ph = o_fb_phase[car];

      restart(car);
      new_stream(car, 32'h0000_3131, 3.0e-4, 0.6, 12.0);
      add_data(car, 2400, SIR_MOD_QPSK, 1'b1, 0.6, 3.0e-4, 1'b1);
      fork
        run(16'h0001 << car, 32'h32, 20);
        begin
          // after the restart's own event has applied, which this one would replace
          while (issue_cycle[car].size() < 10) @(negedge clk);
          send_mode(car, 1'b1, 1'b1, switch_at, sent_at);
          while (issue_cycle[car].size() < 1300) @(negedge clk);
          send_mode(car, 1'b0, 1'b0, search_at, sent_at);
        end
      join
      for (int n = 0; n <= switch_at; n++) if (o_fb_phase[car][n] != ref_ph[n]) before_same = 1'b0;
      for (int n = switch_at; n < search_at; n++) if (!o_fb_dd[car][n]) dd_ok = 1'b0;
      for (int n = search_at; n < 2400; n++) if (o_fb_dd[car][n]) dd_ok = 1'b0;
      $display("  mode: phase at symbol %0d is %0d with the gear event, %0d without",
               switch_at + 1, o_fb_phase[car][switch_at+1], ref_ph[switch_at+1]);
      check(before_same && o_fb_phase[car][switch_at+1] != ref_ph[switch_at+1],
            "mode: tracking gains from exactly the stamped symbol");
      check(dd_ok, "mode: detector stops at exactly the symbol of the event to mode 0");
      keep_i  = o_i[car];
      keep_q  = o_q[car];
      keep_ph = o_fb_phase[car];

      restart(car);
      restart(other);
      new_stream(car, 32'h0000_3131, 3.0e-4, 0.6, 12.0);
      add_data(car, 2400, SIR_MOD_QPSK, 1'b1, 0.6, 3.0e-4, 1'b1);
      new_stream(other, 32'h0000_3232, -2.0e-4, 0.1, 15.0);
      add_data(other, 2400, SIR_MOD_8PSK, 1'b1, 0.1, -2.0e-4, 1'b1);
      fork
        run((16'h0001 << car) | (16'h0001 << other), 32'h33, 5);
        begin
          while (issue_cycle[car].size() < 600) @(negedge clk);
          send_mode(car, 1'b1, 1'b1, switch_at, sent_at);
          while (issue_cycle[car].size() < 1650) @(negedge clk);
          send_mode(car, 1'b0, 1'b0, search_at, sent_at);
        end
      join
      check(o_i[car] == keep_i && o_q[car] == keep_q && o_fb_phase[car] == keep_ph,
            "mode: same outputs with the events sent at other times next to a busy carrier");

      restart(car);
      new_stream(car, 32'h0000_3131, 3.0e-4, 0.6, 12.0);
      add_data(car, 2400, SIR_MOD_QPSK, 1'b1, 0.6, 3.0e-4, 1'b1);
      fork
        run(16'h0001 << car, 32'h34, 20);
        begin
          while (issue_cycle[car].size() < 1500) @(negedge clk);
          send_mode(car, 1'b0, 1'b0, 1000, sent_at);
        end
      join
      late_from = -1;
      for (int n = 0; n < 2400; n++) begin
        if (late_from < 0 && issue_cycle[car][n] > sent_at) late_from = n;
      end
      for (int n = 0; n < 2400; n++) if (o_fb_dd[car][n] != (n < late_from)) late_ok = 1'b0;
      $display("  mode: late event sent with 1500 symbols issued, detector stops at symbol %0d",
               late_from);
      check(late_from >= 1500 && late_ok, "mode: a late event applies at the next symbol");
    end

    // ------------------------------------------------------------------------
    // 15. SOF moved by one symbol in the flywheel window
    // ------------------------------------------------------------------------
    // The symbols reach the unit annotated as the frame synchronizer sends
    // them when it accepts an SOF one symbol off the predicted end. Late: the
    // symbol before the SOF is annotated SOF index 0, SOF symbols 0 to 30 get
    // indices 1 to 31 and SOF symbol 31, the hit, index 31 again. Early: SOF
    // symbol 0 leaves as the last data symbol, SOF symbols 1 to 30 get
    // indices 0 to 29 and SOF symbol 31, the hit, index 31. Neither block
    // may give a correction or a slip.
    for (int late = 0; late < 2; late++) begin
      string name[2] = '{"early", "late"};
      int car = late;
      int sof_at;
      bit flagged = 1'b0;
      restart(car);
      new_stream(car, 32'h0000_1515 + late, 1.0e-4, 0.9, 25.0);
      add_data(car, 400, SIR_MOD_8PSK, 1'b1, 0.9, 1.0e-4, 1'b0);
      if (late == 1) begin
        add_data(car, 200, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b1);
        sof_at = stim[car].size();
        push(car, xorshift(ch_rng[car]) % 8, SIR_KIND_SOF, 0, SIR_MOD_BPSK, 0, 0);
        for (int n = 0; n < 31; n++) begin
          push(car, bpsk_point(SIR_SOF_WORD[31-n], n % 2), SIR_KIND_SOF, n + 1, SIR_MOD_BPSK, 0, 0);
        end
      end else begin
        add_data(car, 199, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b0);
        sof_at = stim[car].size();
        push(car, bpsk_point(SIR_SOF_WORD[31], 0), SIR_KIND_DATA, data_pos[car] % 64, SIR_MOD_8PSK,
             0, 1);
        for (int n = 1; n < 31; n++) begin
          push(car, bpsk_point(SIR_SOF_WORD[31-n], n % 2), SIR_KIND_SOF, n - 1, SIR_MOD_BPSK, 0, 0);
        end
      end
      push(car, bpsk_point(SIR_SOF_WORD[0], 1), SIR_KIND_SOF, 31, SIR_MOD_BPSK, 0, 0);
      add_header(car, SIR_MOD_8PSK);
      add_data(car, 100, SIR_MOD_8PSK, 1'b1, ch_phase[car], 1.0e-4, 1'b1);
      run(16'h0001 << car, 32'h1616 + late, 20);
      for (int n = 0; n < stim[car].size(); n++) if (o_slip[car][n]) flagged = 1'b1;
      $display("  moved SOF %s: %0d slips counted, header phase rms %.4f rad", name[late],
               slip_count[car], phase_rms(car, sof_at + 34, sof_at + 69));
      check(slip_count[car] == 0 && !flagged && phase_rms(car, sof_at + 34, sof_at + 69) < 0.05,
            $sformatf("moved SOF: one symbol %s gives no correction and no slip", name[late]));
    end

    // ------------------------------------------------------------------------
    // 16. Frame coasted behind a missed SOF
    // ------------------------------------------------------------------------
    // The flag comes with header symbol 0, and the load values are those of
    // an estimate over the missed SOF, 2*pi/8 + 0.15 rad off. The SOF itself
    // is sent turned by 2*pi/8, so that its block would give a slip. A
    // locked loop must keep its own phase and frequency and take no block
    // correction. A loop that lost lock on random QPSK phases before the SOF
    // must mark the frame discard, and the next frame, loaded at a found
    // SOF, is delivered again.
    for (int lost = 0; lost < 2; lost++) begin
      string name[2] = '{"locked", "unlocked"};
      int car = 2 + lost;
      int sof_at;
      int data_at;
      int next_at;
      int errs;
      int rot;
      int marked = 0;
      int marked_next = 0;
      int dd = 0;
      bit locked_before;
      restart(car);
      new_stream(car, 32'h0000_1616 + lost, 1.0e-4, 0.4, 20.0);
      add_data(car, 800, SIR_MOD_8PSK, 1'b1, 0.4, 1.0e-4, 1'b0);
      if (lost == 1) begin
        ch_random[car] = 1'b1;
        add_data(car, 1000, SIR_MOD_QPSK, 1'b0, 0.0, 0.0, 1'b0);
        ch_random[car] = 1'b0;
      end
      add_data(car, 50, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b1);
      sof_at = stim[car].size();
      ch_phase[car] += TWO_PI / 8.0;
      add_sof(car);
      ch_phase[car] -= TWO_PI / 8.0;
      add_header(car, SIR_MOD_8PSK);
      stim[car][sof_at+SIR_SOF_LEN].coast = 1'b1;
      data_at = stim[car].size();
      add_data(car, 1024, SIR_MOD_8PSK, 1'b1, ch_phase[car] + TWO_PI / 8.0 + 0.15, 3.0e-4, 1'b1);
      add_sof(car);
      add_header(car, SIR_MOD_8PSK);
      next_at = stim[car].size();
      add_data(car, 300, SIR_MOD_8PSK, 1'b1, ch_phase[car], 1.0e-4, 1'b1);
      run(16'h0001 << car, 32'h1717 + lost, 20);
      locked_before = o_lock[car][sof_at-1];
      rot = rotation(car, data_at + 20, data_at + 1024);
      errs = decision_errors(car, data_at, data_at + 1024, PI / 8.0);
      for (int n = data_at; n < data_at + 1024; n++) begin
        if (o_discard[car][n]) marked++;
        if (o_fb_dd[car][n]) dd++;
      end
      for (int n = sof_at; n < data_at; n++) if (o_discard[car][n]) marked++;
      for (int n = next_at; n < stim[car].size(); n++) if (o_discard[car][n]) marked_next++;
      $display("  coast %s: lock %0d before the SOF, rotation %0d, %0d errors, %0d slips,",
               name[lost], locked_before, rot, errs, slip_count[car]);
      $display("    %0d symbols marked discard, %0d with dd", marked, dd);
      if (lost == 0) begin
        check(locked_before && rot == 0 && errs == 0 && slip_count[car] == 0 && marked == 0,
              "coast: a locked loop keeps its own phase and takes no block correction");
      end else begin
        check(!locked_before && marked == 1024 && dd == 0 && marked_next == 0 &&
              decision_errors(car, next_at, next_at + 300, PI / 8.0) == 0,
              "coast: an unlocked loop marks the coasted frame discard");
      end
    end

    // ------------------------------------------------------------------------
    // 17. Carrier back with a new phase before a coasted header
    // ------------------------------------------------------------------------
    // The SOF is sent 40 dB down, so it is missed, and the carrier returns
    // at header symbol 0 turned by the given angle, 8PSK and one QPSK frame. The lock detector has no
    // time to fall. The loop runs in the tracking gear. The load values are
    // an estimate 0.3 rad from the new phase. The coasted frame must be
    // marked discard, and the next frame, loaded at a found SOF, is
    // delivered again.
    for (int k = 0; k < 6; k++) begin
      real turn_deg[6] = '{25.0, 30.0, 40.0, 100.0, 170.0, 45.0};
      real est_off[6] = '{0.3, 0.3, 0.3, -0.3, -0.3, 0.3};
      int mode = (k == 5) ? SIR_MOD_QPSK : SIR_MOD_8PSK;
      int car = 4 + k;
      int sof_at;
      int data_at;
      int next_at;
      int marked = 0;
      int marked_next = 0;
      int dd = 0;
      int errs_next;
      bit locked_before;
      restart_track[car] = 1'b1;
      restart(car);
      new_stream(car, 32'h0000_1818 + k, 1.0e-4, 0.4, 20.0);
      add_data(car, 800, mode, 1'b1, 0.4, 1.0e-4, 1'b0);
      add_data(car, 50, mode, 1'b0, 0.0, 0.0, 1'b1);
      sof_at = stim[car].size();
      ch_gain[car] = 0.01;
      add_sof(car);
      ch_gain[car] = 1.0;
      ch_phase[car] += turn_deg[k] * PI / 180.0;
      add_header(car, mode);
      stim[car][sof_at+SIR_SOF_LEN].coast = 1'b1;
      data_at = stim[car].size();
      add_data(car, 1024, mode, 1'b1, ch_phase[car] + est_off[k], 1.0e-4, 1'b1);
      add_sof(car);
      add_header(car, mode);
      next_at = stim[car].size();
      add_data(car, 300, mode, 1'b1, ch_phase[car], 1.0e-4, 1'b1);
      run(16'h0001 << car, 32'h1919 + k, 20);
      locked_before = o_lock[car][sof_at-1];
      for (int n = sof_at; n < data_at + 1024; n++) begin
        if (o_discard[car][n]) marked++;
        if (n >= data_at && o_fb_dd[car][n]) dd++;
      end
      for (int n = next_at; n < stim[car].size(); n++) if (o_discard[car][n]) marked_next++;
      errs_next = decision_errors(car, next_at, next_at + 300,
                                  (mode == SIR_MOD_QPSK) ? PI / 4.0 : PI / 8.0);
      $display("  new phase %0.1f deg: lock %0d before the SOF, %0d marked discard, %0d with dd,",
               turn_deg[k], locked_before, marked, dd);
      $display("    next frame %0d marked, %0d errors", marked_next, errs_next);
      check(locked_before && marked == 1024 && dd == 0 && marked_next == 0 && errs_next == 0,
            $sformatf("coast: a carrier back turned by %0.1f deg marks the coasted frame discard",
                      turn_deg[k]));
    end

    // ------------------------------------------------------------------------
    // 18. Faded SOF, phase unchanged
    // ------------------------------------------------------------------------
    // The SOF is sent 25 dB down and the estimate is 25 deg or -40 deg off.
    // The loop runs in the tracking gear. The header shows the loop phase is
    // still right, so the frame keeps it.
    for (int k = 0; k < 2; k++) begin
      real est_deg[2] = '{25.0, -40.0};
      int car = 9 + k;
      int sof_at;
      int data_at;
      int errs;
      int rot;
      int marked = 0;
      bit locked_before;
      restart_track[car] = 1'b1;
      restart(car);
      new_stream(car, 32'h0000_1a1a + k, 1.0e-4, 0.4, 20.0);
      add_data(car, 800, SIR_MOD_8PSK, 1'b1, 0.4, 1.0e-4, 1'b0);
      add_data(car, 50, SIR_MOD_8PSK, 1'b0, 0.0, 0.0, 1'b1);
      sof_at = stim[car].size();
      ch_gain[car] = 0.0562;
      add_sof(car);
      ch_gain[car] = 1.0;
      add_header(car, SIR_MOD_8PSK);
      stim[car][sof_at+SIR_SOF_LEN].coast = 1'b1;
      data_at = stim[car].size();
      add_data(car, 1024, SIR_MOD_8PSK, 1'b1, ch_phase[car] + est_deg[k] * PI / 180.0, 3.0e-4,
               1'b1);
      run(16'h0001 << car, 32'h1b1b + k, 20);
      locked_before = o_lock[car][sof_at-1];
      rot = rotation(car, data_at + 20, data_at + 1024);
      errs = decision_errors(car, data_at, data_at + 1024, PI / 8.0);
      for (int n = sof_at; n < data_at + 1024; n++) if (o_discard[car][n]) marked++;
      $display("  faded SOF, estimate %0.1f deg: lock %0d, rotation %0d, %0d errors, %0d slips,",
               est_deg[k], locked_before, rot, errs, slip_count[car]);
      $display("    %0d marked discard", marked);
      check(locked_before && rot == 0 && errs == 0 && slip_count[car] == 0 && marked == 0,
            $sformatf("coast: a faded SOF with the phase unchanged, estimate %0.1f deg, is delivered",
                      est_deg[k]));
    end

    // ------------------------------------------------------------------------
    // 19. Spread of the header error, floating-point model
    // ------------------------------------------------------------------------
    // Mean error atan(E / L) of a held phase over the 35 summed header
    // symbols. Three times its rms at Es/N0 = 4 dB must stay below the
    // 15 deg limit of the coast rule.
    for (int k = 0; k < 2; k++) begin
      real esn0_db[2] = '{4.0, 20.0};
      int trials = 20000;
      int over = 0;
      real acc = 0.0;
      real rms_deg;
      real sigma = $sqrt(0.5 / (10.0 ** (esn0_db[k] / 10.0)));
      ch_rng[0] = 32'h0000_1c1c + k;
      for (int t = 0; t < trials; t++) begin
        real e_sum = 0.0;
        real l_sum = 0.0;
        real mean_deg;
        for (int n = 0; n < SIR_HDR_LEN - 1; n++) begin
          real re = 1.0 + sigma * gauss(0);
          real im = sigma * gauss(0);
          if (re < 0.0) begin
            re = -re;
            im = -im;
          end
          e_sum += im;
          l_sum += re;
        end
        mean_deg = $atan2(e_sum, l_sum) * 180.0 / PI;
        acc += mean_deg ** 2;
        if (mean_deg > 15.0 || mean_deg < -15.0) over++;
      end
      rms_deg = $sqrt(acc / real'(trials));
      $display("  header error at %0.0f dB: rms %0.2f deg, %0d of %0d trials above 15 deg",
               esn0_db[k], rms_deg, over, trials);
      if (k == 0) check(3.0 * rms_deg < 15.0, "header error: 3 rms at 4 dB below the coast limit");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "carrier recovery tests failed");
    $finish;
  endtask

  initial run_tests();

endmodule
