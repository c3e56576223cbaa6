// ============================================================================
// tb_filter.sv : filter engine testbench with reference model
// ============================================================================

module tb_filter;

  import sir_fe_ref_pkg::sir_fe_ref;

  `include "sir_defs.vh"
  `include "sir_fe_tables.vh"

  localparam int NC = SIR_NCAR;
  localparam int BURST = SIR_FE_BURST;
  localparam int REGION = 128;
  localparam longint WATCHDOG = 2_000_000;
  localparam int ISO_CAR = 5;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                       clk = 1'b0;
  logic                       rst_n;
  logic [   NC*SIR_CFG_W-1:0] rf_cfg;
  logic [   NC*SIR_GEN_W-1:0] rf_gen;
  logic                       rf_restart_valid;
  logic [      SIR_CAR_W-1:0] rf_restart_car;
  logic                       cic_valid;
  logic [      SIR_TAG_W-1:0] cic_tag;
  logic [    4*SIR_CIC_W-1:0] cic_data;
  logic [             NC-1:0] acq_room;
  logic                       tim_mode_valid;
  logic [      SIR_CAR_W-1:0] tim_mode_car;
  logic [      SIR_GEN_W-1:0] tim_mode_gen;
  logic [SIR_BURST_CNT_W-1:0] tim_mode_burst;
  logic                       tim_mode_wide;
  logic                       fe_valid;
  logic                       fe_ready;
  logic [      SIR_TAG_W-1:0] fe_tag;
  logic [      SIR_SMP_W-1:0] fe_i;
  logic [      SIR_SMP_W-1:0] fe_q;
  logic                       fe_last;
  logic                       fe_start_valid;
  logic [      SIR_CAR_W-1:0] fe_start_car;
  logic [      SIR_GEN_W-1:0] fe_start_gen;
  logic                       fe_ovf_valid;
  logic [      SIR_CAR_W-1:0] fe_ovf_car;

  always #1 clk = ~clk;

  sir_filter_engine u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .cic_valid       (cic_valid),
      .cic_tag         (cic_tag),
      .cic_data        (cic_data),
      .acq_room        (acq_room),
      .tim_mode_valid  (tim_mode_valid),
      .tim_mode_car    (tim_mode_car),
      .tim_mode_gen    (tim_mode_gen),
      .tim_mode_burst  (tim_mode_burst),
      .tim_mode_wide   (tim_mode_wide),
      .fe_valid        (fe_valid),
      .fe_ready        (fe_ready),
      .fe_tag          (fe_tag),
      .fe_i            (fe_i),
      .fe_q            (fe_q),
      .fe_last         (fe_last),
      .fe_start_valid  (fe_start_valid),
      .fe_start_car    (fe_start_car),
      .fe_start_gen    (fe_start_gen),
      .fe_ovf_valid    (fe_ovf_valid),
      .fe_ovf_car      (fe_ovf_car)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int     passed = 0;
  int     failed = 0;
  longint cyc = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL @%0d: %s", cyc, what);
    end
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef sir_fe_ref_pkg::pair_t pair_t;

  sir_fe_ref ref_m      [NC];
  pair_t     acc_q      [NC]                                   [$];  // accepted, not yet consumed
  int        acc_cnt    [NC];  // accepted since restart
  int        out_cnt    [NC];  // checked outputs since restart
  bit        pend_ret   [NC];
  bit        ovf_mode   [NC];
  longint    restart_cyc[NC];
  int        expect_ovf [ $];
  int        bus_restarts = 0;  // pairs on the bus in their carrier's restart clock

  // Filter choice. A decided burst of carrier k has the index mode_starts[k],
  // the number of its bursts started since its restart. A due pending event
  // sets the choice from that burst on.
  localparam int BURST_MOD = 1 << SIR_BURST_CNT_W;
  int mode_starts      [NC];
  bit mode_cur         [NC];
  bit mode_pend        [NC];
  int mode_pgen        [NC];
  int mode_pburst      [NC];
  bit mode_pwide       [NC];
  int exp_set_q        [NC] [$];  // decided, not started
  int burst_log        [NC] [$];  // set of each full burst
  bit want_wide        [NC];
  int mode_events = 0;
  int mode_dropped = 0;
  int mode_late = 0;

  task automatic mode_clear(int k);
    mode_starts[k] = 0;
    mode_cur[k]    = 0;
    mode_pend[k]   = 0;
    want_wide[k]   = 0;
    exp_set_q[k].delete();
    burst_log[k].delete();
  endtask

  task automatic model_restart(int k);
    acc_q[k].delete();
    acc_cnt[k]  = 0;
    out_cnt[k]  = 0;
    pend_ret[k] = 0;
    ref_m[k].restart(rf_cfg[k*SIR_CFG_W+:SIR_CFG_W]);
    restart_cyc[k] = cyc;
    mode_clear(k);
  endtask

  function automatic int cur_gen(int k);
    return int'(rf_gen[k*SIR_GEN_W+:SIR_GEN_W]);
  endfunction

  function automatic bit mode_due(int k);
    return mode_pend[k] && mode_pgen[k] == cur_gen(k) &&
        ((mode_starts[k] - mode_pburst[k]) & (BURST_MOD - 1)) < BURST_MOD / 2;
  endfunction

  task automatic mode_decide(int k);
    if (mode_due(k)) begin
      if (mode_starts[k] != mode_pburst[k]) mode_late++;
      mode_cur[k]  = mode_pwide[k];
      mode_pend[k] = 0;
    end
    exp_set_q[k].push_back(int'(mode_cur[k]));
  endtask

  task automatic mode_event(int k, int g, int b, bit w);
    mode_events++;
    if (g != cur_gen(k) || (rf_restart_valid && int'(rf_restart_car) == k)) begin
      mode_dropped++;
      return;
    end
    mode_pend[k]   = 1;
    mode_pgen[k]   = g;
    mode_pburst[k] = b;
    mode_pwide[k]  = w;
  endtask

  // ==========================================================================
  // Stimulus: CIC pair sources and the pair arbiter
  // ==========================================================================
  typedef struct packed {
    logic [3:0] car;
    logic [1:0] gen;
    pair_t      p;
  } item_t;

  item_t       fifo             [ $];
  int unsigned rng              [NC];
  int          period           [NC];
  int          phase            [NC];
  bit          src_on           [NC];
  int          amp              [NC];
  int          clip_left        [NC];
  int          clip_rate        [NC];
  int          retune_rate      [NC];
  int          sent             [NC];
  int          ready_pct;
  bit          inject_first = 0;
  int          hold_max = 1;
  int          hold_left = 0;

  function automatic int unsigned xorshift(inout int unsigned s);
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    return s;
  endfunction

  // full amplitude selects a full-scale square wave, whose overshoot saturates the filters
  function automatic logic signed [15:0] sample (int k);
    int v;
    if (amp[k] >= 32767) begin
      v = ((sent[k] / 24) % 2 != 0) ? 32767 : -32768;
      return v[15:0];
    end
    v = int'(xorshift(rng[k]) % (2 * amp[k] + 1)) - amp[k];
    return v[15:0];
  endfunction

  function automatic pair_t make_pair(int k);
    pair_t p;
    p.i0 = sample (k);
    p.q0 = sample (k);
    p.i1 = sample (k);
    p.q1 = sample (k);
    if (clip_left[k] > 0) begin
      clip_left[k]--;
      p.sat = 1'b1;
    end else if (clip_rate[k] != 0 && xorshift(rng[k]) % clip_rate[k] == 0) begin
      clip_left[k] = int'(xorshift(rng[k]) % 40);
      p.sat = 1'b1;
    end else begin
      p.sat = 1'b0;
    end
    p.retune = (retune_rate[k] != 0) && (xorshift(rng[k]) % retune_rate[k] == 0);
    return p;
  endfunction

  // ==========================================================================
  // Output checker state
  // ==========================================================================
  int     burst_car;
  int     burst_gen;
  int     burst_len;
  int     burst_set;
  bit     burst_open;
  int     start_q_car   [ $];
  int     start_q_gen   [ $];
  longint start_q_cyc   [ $];
  int     start_q_set   [ $];
  int     burst_exp;
  longint room_low_since[NC];
  int     lat_min;
  int     lat_max;
  bit     iso_record;
  bit     iso_compare;
  int     iso_i         [ $];
  int     iso_q         [ $];
  int     iso_tag       [ $];
  int     iso_idx;
  bit     mon_valid;
  item_t  mon_item;
  int     stale_outputs;
  int     ovf_seen;
  int     sat_seen;
  int     retune_seen;
  int     clip_seen;
  int     cov_set       [ 4] [2];
  int     cov_cls       [ 4];
  int     cov_mid;
  int     fill_max;
  int     starts_seen;
  int     bursts_done;
  bit     tput_on = 0;
  bit     tput_busy;
  int     tput_clk;
  int     tput_out;
  int     tput_held;
  int     tput_fill;
  bit     gap_on = 0;
  int     gap_clk;
  int     gap_idle;

  task automatic close_burst();
    logic [SIR_CFG_W-1:0] cfg;
    if (burst_open && burst_len == BURST && burst_set >= 0) begin
      cfg = rf_cfg[burst_car*SIR_CFG_W+:SIR_CFG_W];
      cov_set[cfg[SIR_CFG_ROLLOFF_LSB+:2]][burst_set]++;
      cov_cls[ref_m[burst_car].cls]++;
      if (cfg[SIR_CFG_SPSFRAC_LSB+:4] == 4'd8) cov_mid++;
    end
    if (burst_open && burst_len > 0 && burst_set >= 0) begin
      check(burst_set == burst_exp, $sformatf(
            "car %0d burst used set %0d, mode %0d", burst_car, burst_set, burst_exp));
    end
    if (burst_open && burst_len == BURST) burst_log[burst_car].push_back(burst_set);
    burst_open = 0;
    burst_len  = 0;
    burst_set  = -1;
  endtask

  longint present_cyc;
  bit     presenting;
  longint last_xfer_cyc;
  int     last_xfer_car;
  bit     last_xfer_last;
  int     tight_switch;

  task automatic on_output();
    int k, g, yi[2], yq[2];
    bit sat, retune, mr, mw;
    pair_t p;
    k = int'(fe_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]);
    g = int'(fe_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W]);
    // the model forgets a carrier in the clock of its restart
    if (g != cur_gen(k) || restart_cyc[k] == cyc) begin
      stale_outputs++;
      check(present_cyc <= restart_cyc[k], $sformatf("stale output of car %0d gen %0d", k, g));
      return;
    end

    // burst framing
    if (burst_open && burst_car != k) begin
      check(cur_gen(burst_car) != burst_gen || cyc - restart_cyc[burst_car] < 100, $sformatf(
            "burst of car %0d cut after %0d outputs by car %0d", burst_car, burst_len, k));
      close_burst();
    end
    if (!burst_open) begin
      while (start_q_car.size() > 0 && (start_q_gen[0] != cur_gen(
          start_q_car[0]
      ) || (start_q_car[0] != k && cyc - restart_cyc[start_q_car[0]] < 100))) begin
        void'(start_q_car.pop_front());
        void'(start_q_gen.pop_front());
        void'(start_q_cyc.pop_front());
        void'(start_q_set.pop_front());
      end
      check(start_q_car.size() > 0 && start_q_car[0] == k && start_q_gen[0] == g, $sformatf(
            "burst of car %0d without matching fe_start", k));
      burst_exp = -1;
      if (start_q_car.size() > 0) begin
        if (int'(cyc - start_q_cyc[0]) < lat_min) lat_min = int'(cyc - start_q_cyc[0]);
        if (int'(cyc - start_q_cyc[0]) > lat_max) lat_max = int'(cyc - start_q_cyc[0]);
        burst_exp = start_q_set[0];
        void'(start_q_car.pop_front());
        void'(start_q_gen.pop_front());
        void'(start_q_cyc.pop_front());
        void'(start_q_set.pop_front());
      end
      burst_open = 1;
      burst_car  = k;
      burst_gen  = g;
      burst_len  = 0;
      burst_set  = -1;
    end
    burst_len++;
    check(fe_last == (burst_len == BURST), $sformatf(
          "car %0d fe_last %0d at output %0d of burst", k, fe_last, burst_len));

    // values
    if (acc_q[k].size() == 0) begin
      check(0, $sformatf("output of car %0d without an input pair", k));
      return;
    end
    p = acc_q[k].pop_front();
    ref_m[k].step(p, yi, yq, sat, retune);
    out_cnt[k]++;
    mr = (int'($signed(fe_i)) == yi[0]) && (int'($signed(fe_q)) == yq[0]);
    mw = (int'($signed(fe_i)) == yi[1]) && (int'($signed(fe_q)) == yq[1]);
    check((burst_exp == 0) ? mr : (burst_exp == 1) ? mw : 0, $sformatf(
          "car %0d output %0d set %0d: got %0d,%0d want rrc %0d,%0d wide %0d,%0d",
          k,
          out_cnt[k],
          burst_exp,
          $signed(
              fe_i
          ),
          $signed(
              fe_q
          ),
          yi[0],
          yq[0],
          yi[1],
          yq[1]
          ));
    if (burst_set < 0) begin
      if (mr && !mw) burst_set = 0;
      if (mw && !mr) burst_set = 1;
    end else begin
      check((burst_set == 0) ? mr : mw, $sformatf("car %0d filter changed inside a burst", k));
    end
    check(fe_tag[SIR_TAG_SAT] == sat, $sformatf(
          "car %0d output %0d sat %0d want %0d", k, out_cnt[k], fe_tag[SIR_TAG_SAT], sat));
    check(fe_tag[SIR_TAG_RETUNE] == retune, $sformatf("car %0d output %0d retune", k, out_cnt[k]));
    check(fe_tag[SIR_TAG_W-1:SIR_TAG_RETUNE+1] == '0, "unused tag bits set");
    sat_seen += int'(sat);
    retune_seen += int'(retune);
    clip_seen += int'($signed(fe_i) == 32767 || $signed(fe_i) == -32768);

    if (k == ISO_CAR && iso_record) begin
      iso_i.push_back(int'($signed(fe_i)));
      iso_q.push_back(int'($signed(fe_q)));
      iso_tag.push_back(int'(fe_tag) & ~(3 << SIR_TAG_GEN_LSB));
    end
    if (k == ISO_CAR && iso_compare) begin
      check(iso_idx < iso_i.size() && iso_i[iso_idx] == int'($signed(fe_i
            )) && iso_q[iso_idx] == int'($signed(fe_q
            )) && iso_tag[iso_idx] == (int'(fe_tag) & ~(3 << SIR_TAG_GEN_LSB)), $sformatf(
            "isolation: car %0d output %0d differs from the run alone", k, iso_idx));
      iso_idx++;
    end

    if (fe_last) begin
      bursts_done++;
      close_burst();
    end
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      mon_valid = 0;
    end else begin
      // pair taken in the previous clock: generation and clear apply now
      if (mon_valid) begin
        int k;
        k = int'(mon_item.car);
        if (int'(mon_item.gen) == cur_gen(k) && !(rf_restart_valid && rf_restart_car == k)) begin
          if (ovf_mode[k] && acc_cnt[k] >= REGION) begin
            expect_ovf.push_back(k);
            if (mon_item.p.retune) pend_ret[k] = 1;
          end else begin
            pair_t p;
            p = mon_item.p;
            p.retune = p.retune | pend_ret[k];
            pend_ret[k] = 0;
            acc_q[k].push_back(p);
            acc_cnt[k]++;
          end
        end
      end
      if (cic_valid && rf_restart_valid && cic_tag[3:0] == rf_restart_car) bus_restarts++;
      mon_valid = cic_valid;
      mon_item.car = cic_tag[3:0];
      mon_item.gen = cic_tag[5:4];
      mon_item.p = {cic_data, 1'b0, 1'b0};
      mon_item.p.sat = cic_tag[SIR_TAG_SAT];
      mon_item.p.retune = cic_tag[SIR_TAG_RETUNE];

      // a decision sees the events of earlier clocks, and a restart wins
      if (u_dut.u_sched.res_valid) mode_decide(int'(u_dut.u_sched.res_car));
      if (tim_mode_valid) begin
        mode_event(int'(tim_mode_car), int'(tim_mode_gen), int'(tim_mode_burst), tim_mode_wide);
      end

      if (rf_restart_valid) model_restart(int'(rf_restart_car));

      if (fe_valid && !presenting) begin
        presenting  = 1;
        present_cyc = cyc;
      end
      if (fe_valid && fe_ready) begin
        on_output();
        presenting = 0;
        if (last_xfer_last && last_xfer_cyc == cyc - 1 &&
            last_xfer_car != int'(fe_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W])) begin
          tight_switch++;
        end
        last_xfer_cyc  = cyc;
        last_xfer_car  = int'(fe_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]);
        last_xfer_last = fe_last;
      end

      if (fe_start_valid) begin
        int k;
        k = int'(fe_start_car);
        starts_seen++;
        start_q_car.push_back(k);
        start_q_gen.push_back(int'(fe_start_gen));
        start_q_cyc.push_back(cyc);
        check(exp_set_q[k].size() > 0 || restart_cyc[k] == cyc, $sformatf(
              "fe_start car %0d without a decision", k));
        start_q_set.push_back((exp_set_q[k].size() > 0) ? exp_set_q[k].pop_front() : -1);
        if (restart_cyc[k] != cyc) mode_starts[k] = (mode_starts[k] + 1) % BURST_MOD;
        check(int'(fe_start_gen) == cur_gen(k) || cyc - restart_cyc[k] <= 2, $sformatf(
              "fe_start car %0d with stale gen", k));
        check(!(room_low_since[k] >= 0 && cyc - room_low_since[k] > 16), $sformatf(
              "fe_start car %0d while acq_room low", k));
      end

      tput_busy = u_dut.u_sched.run_q || u_dut.u_sched.prep_valid_q;
      for (int k = 0; k < NC; k++) begin
        int f;
        logic [7:0] unres;
        f = int'(u_dut.u_inbuf.wr_ptr_q[k] - u_dut.u_inbuf.rd_ptr_q[k]);
        if (f > fill_max && !ovf_mode[k]) fill_max = f;
        if (tput_on && f > tput_fill) tput_fill = f;
        unres = u_dut.u_inbuf.wr_ptr_q[k] - u_dut.u_inbuf.res_ptr_q[k];
        if (acq_room[k] && int'(unres) >= BURST) tput_busy = 1;
      end

      // engine busy: a burst running, prepared or ready to be decided
      if (tput_on) begin
        if (tput_busy) tput_clk++;
        if (tput_busy && fe_valid && !fe_ready) tput_held++;
        if (fe_valid && fe_ready) tput_out++;
      end

      // clocks without a pair issued while every carrier has a backlog
      if (gap_on) begin
        gap_clk++;
        if (!u_dut.u_sched.issue) gap_idle++;
      end

      if (fe_ovf_valid) begin
        check(expect_ovf.size() > 0 && expect_ovf[0] == int'(fe_ovf_car), $sformatf(
              "unexpected overflow of car %0d", fe_ovf_car));
        if (expect_ovf.size() > 0) void'(expect_ovf.pop_front());
        ovf_seen++;
      end
    end
  end

  task automatic model_reset_all();
    for (int k = 0; k < NC; k++) begin
      acc_q[k].delete();
      acc_cnt[k] = 0;
      out_cnt[k] = 0;
      pend_ret[k] = 0;
      restart_cyc[k] = cyc;
      mode_clear(k);
    end
    mode_req_q.delete();
    expect_ovf.delete();
    start_q_car.delete();
    start_q_gen.delete();
    start_q_cyc.delete();
    start_q_set.delete();
    burst_open = 0;
    burst_len = 0;
    burst_set = -1;
    presenting = 0;
    last_xfer_last = 0;
    fifo.delete();
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================
  typedef struct {
    int car;
    int gen;
    int burst;
    bit wide;
  } mode_req_t;
  mode_req_t mode_req_q[$];

  longint cyc_drv = 0;
  always @(posedge clk) begin
    cyc_drv <= cyc_drv + 1;
    if (!rst_n) begin
      // a pair waiting for the first clock after reset
      cic_valid <= inject_first;
      cic_tag <= '0;
      cic_data <= 64'h0123_4567_89ab_cdef;
      fe_ready <= 1'b1;
      tim_mode_valid <= 1'b0;
    end else begin
      // one mode event per clock, a negative field takes the current value
      if (mode_req_q.size() > 0) begin
        mode_req_t m;
        m = mode_req_q.pop_front();
        tim_mode_valid <= 1'b1;
        tim_mode_car   <= 4'(m.car);
        tim_mode_gen   <= (m.gen < 0) ? rf_gen[m.car*SIR_GEN_W+:SIR_GEN_W] : 2'(m.gen);
        tim_mode_burst <= (m.burst < 0) ? 8'(mode_starts[m.car]) : 8'(m.burst);
        tim_mode_wide  <= m.wide;
      end else begin
        tim_mode_valid <= 1'b0;
        tim_mode_car   <= 'x;
        tim_mode_gen   <= 'x;
        tim_mode_burst <= 'x;
        tim_mode_wide  <= 'x;
      end

      for (int k = 0; k < NC; k++) begin
        if (src_on[k] && period[k] > 0 && (cyc_drv % period[k]) == phase[k]) begin
          item_t it;
          it.car = k[3:0];
          it.gen = rf_gen[k*SIR_GEN_W+:SIR_GEN_W];
          it.p   = make_pair(k);
          fifo.push_back(it);
          sent[k]++;
        end
      end
      if (fifo.size() > 0) begin
        item_t it;
        it = fifo.pop_front();
        cic_valid <= 1'b1;
        cic_tag <= '0;
        cic_tag[3:0] <= it.car;
        cic_tag[5:4] <= it.gen;
        cic_tag[SIR_TAG_SAT] <= it.p.sat;
        cic_tag[SIR_TAG_RETUNE] <= it.p.retune;
        cic_data <= {it.p.q1, it.p.i1, it.p.q0, it.p.i0};
      end else begin
        cic_valid <= 1'b0;
        cic_data  <= 'x;
      end
      // the timing unit holds for one clock at a time
      if (hold_left > 0) begin
        hold_left <= hold_left - 1;
        fe_ready  <= 1'b0;
      end else if (fe_ready && int'($urandom_range(99)) < ready_pct) begin
        hold_left <= int'($urandom_range(hold_max - 1));
        fe_ready  <= 1'b0;
      end else begin
        fe_ready <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Control tasks
  // ==========================================================================
  task automatic tick(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_cfg(int k, int roll, int ratio, int spsfrac, int satth);
    logic [SIR_CFG_W-1:0] cfg;
    cfg = '0;
    cfg[SIR_CFG_ENABLE] = 1'b1;
    cfg[SIR_CFG_ROLLOFF_LSB+:2] = roll[1:0];
    cfg[SIR_CFG_RATIO_LSB+:8] = ratio[7:0];
    cfg[SIR_CFG_SPSFRAC_LSB+:8] = spsfrac[7:0];
    cfg[SIR_CFG_SATTH_LSB+:8] = satth[7:0];
    rf_cfg[k*SIR_CFG_W+:SIR_CFG_W] <= cfg;
  endtask

  // Restarts are driven from one process. The generation changes with the
  // pulse, or one clock after it, and a restart can be aimed at the clock in
  // which a burst of the carrier starts.
  bit late_gen = 0;
  bit req_pending = 0;
  int req_car;
  bit req_late;
  bit req_at_start;
  bit req_at_prep;
  bit req_at_bus;
  int late_car = -1;

  // carrier of the pair that goes on the bus at the next edge
  int bus_next_car = -1;
  always @(negedge clk) bus_next_car = (fifo.size() > 0) ? int'(fifo[0].car) : -1;

  always @(posedge clk) begin
    rf_restart_valid <= 1'b0;
    if (!rst_n) rf_gen <= '0;
    if (late_car >= 0) begin
      rf_gen[late_car*SIR_GEN_W+:SIR_GEN_W] <= rf_gen[late_car*SIR_GEN_W+:SIR_GEN_W] + 1'b1;
      late_car = -1;
    end
    if (req_pending && ((!req_at_start && !req_at_prep && !req_at_bus) ||
        (req_at_bus && bus_next_car == req_car) ||
        (req_at_start && u_dut.u_sched.start && int'(u_dut.u_sched.prep_car_q) == req_car) ||
        (req_at_prep && u_dut.u_sched.prep_valid_q && int'(u_dut.u_sched.prep_car_q) == req_car)))
        begin
      rf_restart_valid <= 1'b1;
      rf_restart_car   <= 4'(req_car);
      if (req_late) late_car = req_car;
      else rf_gen[req_car*SIR_GEN_W+:SIR_GEN_W] <= rf_gen[req_car*SIR_GEN_W+:SIR_GEN_W] + 1'b1;
      req_pending = 0;
    end
  end

  task automatic restart(int k, int roll, int ratio, int spsfrac, int satth, bit at_start = 0,
                         bit at_prep = 0, bit at_bus = 0);
    set_cfg(k, roll, ratio, spsfrac, satth);
    req_car = k;
    req_late = late_gen;
    req_at_start = at_start;
    req_at_prep = at_prep;
    req_at_bus = at_bus;
    req_pending = 1;
    while (req_pending) tick(1);
    tick(3);
  endtask

  task automatic set_room(int k, bit v);
    acq_room[k] <= v;
    if (!v && acq_room[k]) room_low_since[k] = cyc + 1;
    if (v) room_low_since[k] = -1;
  endtask

  // the choice from the carrier's next decided burst on
  task automatic set_wide(int k, bit v);
    want_wide[k] = v;
    mode_req_q.push_back('{car: k, gen: -1, burst: -1, wide: v});
  endtask

  task automatic send_mode(int k, bit v, int burst, int gen = -1);
    mode_req_q.push_back('{car: k, gen: gen,
                         burst: ((burst % BURST_MOD) + BURST_MOD) % BURST_MOD, wide: v});
  endtask

  task automatic wait_starts(int k, int n);
    while (mode_starts[k] < n) tick(1);
    tick(1);
  endtask

  // every full burst of carrier k since its restart, at least count of them,
  // used the search filter exactly in the index ranges [first, last)
  task automatic check_log(string name, int k, int count, int first0, int last0, int first1 = -1,
                           int last1 = -1);
    int want;
    check(burst_log[k].size() >= count, $sformatf(
          "%s: car %0d has %0d full bursts, %0d expected", name, k, burst_log[k].size(), count));
    for (int b = 0; b < burst_log[k].size(); b++) begin
      want = ((b >= first0 && b < last0) || (b >= first1 && b < last1)) ? 1 : 0;
      // the first burst after a restart can leave both sets at zero
      check(burst_log[k][b] == want || (b == 0 && burst_log[k][b] < 0), $sformatf(
            "%s: car %0d burst %0d used set %0d, %0d expected", name, k, b, burst_log[k][b], want));
    end
  endtask

  task automatic stop_sources();
    for (int k = 0; k < NC; k++) src_on[k] = 0;
  endtask

  // wait for the FIFO to empty and the engine to finish every full burst
  task automatic drain(string name);
    int quiet;
    stop_sources();
    quiet = 0;
    while (quiet < 600) begin
      tick(1);
      if (fifo.size() == 0 && !fe_valid && !cic_valid) quiet++;
      else quiet = 0;
    end
    for (int k = 0; k < NC; k++) begin
      if (acq_room[k]) begin
        check(out_cnt[k] == acc_cnt[k] - (acc_cnt[k] % BURST), $sformatf(
              "%s: car %0d has %0d outputs for %0d accepted pairs", name, k, out_cnt[k], acc_cnt[k]
              ));
      end
    end
    check(expect_ovf.size() == 0, $sformatf(
          "%s: %0d expected overflows missing", name, expect_ovf.size()));
    expect_ovf.delete();
    $display("%s: done at clock %0d, %0d bursts so far", name, cyc, bursts_done);
  endtask

  task automatic measure(string name, int clocks);
    tput_clk  = 0;
    tput_held = 0;
    tput_out  = 0;
    tput_fill = 0;
    tput_on   = 1;
    tick(clocks);
    tput_on = 0;
    $display(
        "%s: %0d outputs in %0d busy clocks, %0d of them held by fe_ready, %.4f per unheld clock",
        name, tput_out, tput_clk, tput_held, real'(tput_out) / real'(tput_clk - tput_held));
    $display("%s: largest region fill %0d pairs", name, tput_fill);
    check(tput_clk >= clocks / 2, $sformatf(
          "%s: engine busy for %0d of %0d clocks", name, tput_clk, clocks));
  endtask

  task automatic throughput(string name, int clocks);
    measure(name, clocks);
    check(tput_out * 100 >= (tput_clk - tput_held) * 99, $sformatf(
          "%s: %0d outputs in %0d busy clocks, below 0.99 per clock", name, tput_out, tput_clk));
  endtask

  // every clock of the window issues a pair, except the clock of each restart
  // that cuts a running burst
  task automatic no_bubble(string name, int clocks, int cuts = 0);
    gap_clk  = 0;
    gap_idle = 0;
    gap_on   = 1;
    tick(clocks);
    gap_on = 0;
    $display("%s: %0d clocks, %0d without an issued pair", name, gap_clk, gap_idle);
    check(gap_idle == cuts, $sformatf(
          "%s: %0d clocks without an issued pair, %0d expected", name, gap_idle, cuts));
  endtask

  // hold every listed carrier until it has a backlog of the given bursts
  // One nonblocking write of the whole vector, because writes of single bits
  // with a loop index in one time step are not all kept by the simulator.
  task automatic build_backlog(int first, int count, int bursts = 3);
    logic [NC-1:0] mask;
    mask = '0;
    for (int k = first; k < first + count; k++) begin
      mask[k] = 1'b1;
      room_low_since[k] = cyc + 1;
    end
    acq_room <= acq_room & ~mask;
    for (int k = first; k < first + count; k++) begin
      while (acc_q[k].size() < bursts * BURST + 8) tick(1);
    end
    for (int k = first; k < first + count; k++) room_low_since[k] = -1;
    acq_room <= acq_room | mask;
    // wait for the first issue after the release
    while (!u_dut.u_sched.issue) tick(1);
  endtask

  task automatic source(int k, int per, int ph, int a, int clip, int ret);
    period[k] = per;
    phase[k] = ph;
    amp[k] = a;
    clip_rate[k] = clip;
    retune_rate[k] = ret;
    clip_left[k] = 0;
    sent[k] = 0;
    src_on[k] = 1;
  endtask

  // Search set of roll-off 0.05 against the spectrum of an RRC of roll-off
  // 0.35, at every grid point from DC past the band edge. The limit covers
  // the window of the 63 taps, largest where the root has its steep edge.
  localparam real SEARCH_RRC = 0.35;
  localparam real SEARCH_TOL = 0.06;

  function automatic real rrc_amplitude(real f, real a);
    real x;
    x = (f < 0.0) ? -f : f;
    if (x <= 0.5 * (1.0 - a)) return 1.0;
    if (x >= 0.5 * (1.0 + a)) return 0.0;
    return $sqrt(0.5 * (1.0 + $cos(3.141592653589793 / a * (x - 0.5 * (1.0 - a)))));
  endfunction

  task automatic search_response();
    int word;
    real sps, f, gain, want, error, worst;
    worst = 0.0;
    for (int g = 0; g < SIR_FE_GRID_PTS; g++) begin
      // roll-off code 0, search set
      word = SIR_FE_GRID_PTS + g;
      sps  = 2.0 + real'(g) / real'(SIR_FE_GRID_PTS - 1);
      for (int n = 0; n <= 32; n++) begin
        f = 0.025 * real'(n);
        gain = real'(sir_fe_ref_pkg::rom_tap(word, SIR_FE_RRC_UNIQUE - 1));
        for (int u = 0; u < SIR_FE_RRC_UNIQUE - 1; u++) begin
          gain += 2.0 * real'(sir_fe_ref_pkg::rom_tap(word, u)) *
              $cos(2.0 * 3.141592653589793 * f / sps * real'(SIR_FE_RRC_UNIQUE - 1 - u));
        end
        gain  = gain / 32768.0;
        want  = rrc_amplitude(f, SEARCH_RRC);
        error = (gain > want) ? gain - want : want - gain;
        if (error > worst) worst = error;
        check(error < SEARCH_TOL, $sformatf(
              "search set of roll-off 0.05 at sps %.4f: gain %.3f at %.3f symbol rates, %.3f expected",
              sps,
              gain,
              f,
              want
              ));
      end
    end
    $display("search response: roll-off 0.05 search set within %.3f of the RRC of roll-off %.2f",
             worst, SEARCH_RRC);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  int rolls [16] = '{0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3};
  int ratios[16] = '{2, 3, 4, 5, 6, 7, 8, 9, 12, 16, 34, 64, 128, 2, 3, 100};
  int fracs [16] = '{0, 8, 24, 40, 100, 128, 136, 200, 255, 248, 72, 56, 17, 183, 231, 1};
  int satths[16] = '{16, 0, 255, 32, 8, 64, 16, 4, 128, 20, 12, 40, 2, 200, 16, 24};

  initial begin
    rst_n = 1'b0;
    rf_cfg = '0;

    acq_room = '1;
    ready_pct = 0;
    lat_min = 1 << 30;
    lat_max = 0;
    burst_set = -1;
    for (int k = 0; k < NC; k++) begin
      ref_m[k] = new();
      rng[k] = 32'h1234_5678 + 32'h9e37_79b9 * (k + 1);
      src_on[k] = 0;
      mode_clear(k);
      room_low_since[k] = -1;
      restart_cyc[k] = -1000;
      ovf_mode[k] = 0;
    end
    tick(5);
    rst_n = 1'b1;
    tick(5);

    // ------------------------------------------------------------------------
    // 1: one carrier alone, every set switch at burst boundaries
    // ------------------------------------------------------------------------
    restart(3, 3, 2, 128, 16);
    ready_pct = 5;
    source(3, 4, 0, 12000, 300, 97);
    tick(3000);
    set_wide(3, 1);
    tick(2000);
    set_wide(3, 0);
    tick(1500);
    drain("single carrier");

    // ------------------------------------------------------------------------
    // 2: sixteen carriers interleaved, every class, roll-off and sps
    // ------------------------------------------------------------------------
    for (int k = 0; k < NC; k++) begin
      restart(k, rolls[k], ratios[k], fracs[k], satths[k]);
      set_wide(k, (k % 5) == 0);
    end
    for (int k = 0; k < NC; k++) begin
      source(k, 16 + 3 * k, k % 3, (k == 7) ? 32767 : 9000 + 1000 * k, 150 + 20 * k, 211);
    end
    ready_pct = 8;
    for (int step = 0; step < 20; step++) begin
      tick(1000);
      set_wide(step % NC, !want_wide[step%NC]);
      if (step % 4 == 1) begin
        set_room((step * 7) % NC, 0);
        tick(60);
        set_room((step * 7) % NC, 1);
      end
    end
    drain("interleaved");

    // ------------------------------------------------------------------------
    // 3: plan at 400 MS/s, worst phase alignment, random holds, restarts
    // ------------------------------------------------------------------------
    for (int k = 0; k < NC; k++) begin
      restart(k, rolls[k], (k < 3) ? 2 : 34, fracs[k], satths[k]);
      set_wide(k, 0);
    end
    // three carriers at R = 2 and thirteen at R = 34 give 0.941 pairs per clock
    for (int k = 0; k < NC; k++) begin
      source(k, (k < 3) ? 4 : 68, 0, 11000, 400, 0);
    end
    ready_pct = 2;
    tick(2000);
    measure("plan limit", 10000);
    // restarts of the prepared carrier before its burst starts
    for (int n = 0; n < 3; n++) begin
      restart(n * 5 + 4, rolls[n*5+4], 34, fracs[n*5+4], satths[n*5+4], 0, 1);
      tick(1500);
    end
    // restarts in the clock of the first issue of a burst
    for (int n = 0; n < 4; n++) begin
      late_gen = n[0];
      restart(n * 4 + 2, rolls[n*4+2], (n == 0) ? 2 : 34, fracs[n*4+2], satths[n*4+2], 1);
      tick(1500);
    end
    // restarts in mid-burst
    for (int n = 0; n < 6; n++) begin
      int victim;
      victim = (n * 5 + 1) % NC;
      while (!(fe_start_valid && fe_start_car == victim)) tick(1);
      tick(3 + 9 * n);
      late_gen = n[0];
      restart(victim, rolls[victim], (victim < 3) ? 2 : 34, fracs[victim], satths[victim]);
      tick(1500);
    end
    // restarts in the clock in which a pair of the carrier is on the bus
    bus_restarts = 0;
    for (int n = 0; n < 6; n++) begin
      int victim;
      victim = (n * 3 + 4) % NC;
      late_gen = n[0];
      restart(victim, rolls[victim], (victim < 3) ? 2 : 34, fracs[victim], satths[victim], 0, 0,
              1);
      tick(1500);
    end
    check(bus_restarts == 6, $sformatf("%0d of 6 restarts met a pair on the bus", bus_restarts));
    late_gen = 0;
    tick(6000);
    drain("plan limit");
    check(lat_min < (1 << 30), "latency measured");
    check(tight_switch > 100, $sformatf("%0d carrier switches without a gap", tight_switch));

    // ------------------------------------------------------------------------
    // 4: overflow of one held carrier, the others untouched
    // ------------------------------------------------------------------------
    for (int k = 0; k < 4; k++) restart(k, rolls[k], 2, fracs[k], 16);
    set_room(1, 0);
    ovf_mode[1] = 1;
    source(0, 5, 0, 8000, 0, 0);
    // the overflows come within the restart window of carrier 1, where the
    // bound checker allows them
    source(1, 5, 1, 8000, 0, 7);
    source(2, 9, 2, 8000, 0, 0);
    source(3, 11, 3, 8000, 0, 0);
    while (sent[1] < REGION + 20) tick(1);
    src_on[1] = 0;
    tick(200);
    set_room(1, 1);
    while (acc_q[1].size() > 0) tick(1);
    ovf_mode[1] = 0;
    source(1, 5, 1, 8000, 0, 0);
    tick(4000);
    drain("overflow");
    check(ovf_seen == 20, $sformatf("%0d overflows reported, 20 expected", ovf_seen));

    // ------------------------------------------------------------------------
    // 5: isolation, one carrier alone and then with fifteen others
    // ------------------------------------------------------------------------
    rng[ISO_CAR] = 32'hcafe_f00d;
    restart(ISO_CAR, 0, 3, 136, 20);
    iso_record = 1;
    source(ISO_CAR, 6, 0, 15000, 250, 0);
    while (sent[ISO_CAR] < 1600) tick(1);
    src_on[ISO_CAR] = 0;
    drain("isolation, alone");
    iso_record   = 0;

    rng[ISO_CAR] = 32'hcafe_f00d;
    // two carriers at R = 2, this one at R = 3 and thirteen at R = 24: 0.937 pairs per clock
    for (int k = 0; k < NC; k++) restart(k, rolls[k], (k < 2) ? 2 : 24, fracs[k], satths[k]);
    restart(ISO_CAR, 0, 3, 136, 20);
    iso_compare = 1;
    iso_idx = 0;
    for (int k = 0; k < NC; k++) begin
      if (k != ISO_CAR) source(k, (k < 2) ? 4 : 48, 0, 11000, 400, 0);
    end
    source(ISO_CAR, 6, 0, 15000, 250, 0);
    ready_pct = 2;
    while (sent[ISO_CAR] < 1600) tick(1);
    src_on[ISO_CAR] = 0;
    drain("isolation, shared");
    iso_compare = 0;
    check(iso_idx == iso_i.size() && iso_idx > 0, $sformatf(
          "isolation: %0d of %0d outputs compared", iso_idx, iso_i.size()));

    // ------------------------------------------------------------------------
    // 6: random restarts, filter and room changes, holds of up to 3 clocks
    // ------------------------------------------------------------------------
    for (int k = 0; k < NC; k++) begin
      restart(k, int'($urandom_range(3)), (k < 2) ? 2 : int'($urandom_range(128, 3)),
              int'($urandom_range(255)), int'($urandom_range(64)));
      set_wide(k, $urandom_range(1));
    end
    for (int k = 0; k < NC; k++) begin
      source(k, (k < 2) ? 4 : int'($urandom_range(200, 40)), int'($urandom_range(3)),
             int'($urandom_range(30000, 2000)), int'($urandom_range(400, 50)), 131);
    end
    ready_pct = 3;
    hold_max  = 3;
    for (int n = 0; n < 40; n++) begin
      int k;
      tick(int'($urandom_range(900, 300)));
      k = int'($urandom_range(NC - 1));
      case ($urandom_range(
          2
      ))
        0: begin
          if (cyc - restart_cyc[k] > SIR_RESTART_GUARD) begin
            restart(k, int'($urandom_range(3)), (k < 2) ? 2 : int'($urandom_range(128, 3)),
                    int'($urandom_range(255)), int'($urandom_range(64)));
          end
        end
        1: set_wide(k, !want_wide[k]);
        default: begin
          if (k >= 2) begin
            set_room(k, 0);
            tick(int'($urandom_range(60, 5)));
            set_room(k, 1);
          end
        end
      endcase
    end
    hold_max = 1;
    drain("random");

    // ------------------------------------------------------------------------
    // 7: reset in mid-traffic, a pair in the first clock after it
    // ------------------------------------------------------------------------
    for (int k = 0; k < 8; k++) restart(k, rolls[k], ratios[k], fracs[k], satths[k]);
    for (int k = 0; k < 8; k++) source(k, 12 + 5 * k, k, 10000, 300, 150);
    ready_pct = 5;
    tick(3000);
    @(negedge clk);
    rst_n = 1'b0;
    stop_sources();
    model_reset_all();
    inject_first = 1;
    tick(3);
    @(negedge clk);
    rst_n = 1'b1;
    tick(1);
    inject_first = 0;
    tick(20);
    check(acc_cnt[0] == 1, "pair in the first clock after reset accepted");
    for (int k = 0; k < 8; k++) restart(k, rolls[k], ratios[k], fracs[k], satths[k]);
    for (int k = 0; k < 8; k++) source(k, 12 + 5 * k, k, 10000, 300, 150);
    tick(4000);
    drain("reset in traffic");

    // ------------------------------------------------------------------------
    // 8: back-to-back bursts of one carrier, one pair per clock in
    // ------------------------------------------------------------------------
    restart(6, 2, 2, 40, 16);
    set_wide(6, 0);
    set_room(6, 0);
    ready_pct = 0;
    source(6, 1, 0, 11000, 400, 0);
    tick(96);
    set_room(6, 1);
    tick(100);
    throughput("throughput, one carrier", 3000);
    drain("throughput, one carrier");

    // ------------------------------------------------------------------------
    // 9: back-to-back bursts of eight carriers, half of them on the search
    //    filter, every switch without a bubble
    // ------------------------------------------------------------------------
    for (int k = 0; k < 8; k++) begin
      restart(k, rolls[k], 34, fracs[k], satths[k]);
      set_wide(k, k[0]);
    end
    ready_pct = 0;
    for (int k = 0; k < 8; k++) source(k, 10, k, 12000, 0, 0);
    build_backlog(0, 8, 2);
    no_bubble("carrier switches", 600);
    drain("carrier switches");

    // ------------------------------------------------------------------------
    // 10: one carrier whose filter choice changes at every burst, then two
    //     carriers with the choice changing under them
    // ------------------------------------------------------------------------
    restart(4, 0, 2, 72, 16);
    set_wide(4, 0);
    source(4, 1, 0, 12000, 0, 0);
    build_backlog(4, 1, 2);
    fork
      no_bubble("search filter switches, one carrier", 200);
      for (int n = 0; n < 6; n++) begin
        while (!(fe_start_valid && fe_start_car == 4)) tick(1);
        set_wide(4, !want_wide[4]);
        tick(1);
      end
    join
    drain("search filter switches, one carrier");
    restart(4, 0, 2, 72, 16);
    restart(5, 3, 2, 200, 16);
    set_wide(4, 1);
    set_wide(5, 0);
    source(4, 3, 0, 12000, 0, 0);
    source(5, 3, 1, 12000, 0, 0);
    build_backlog(4, 2);
    fork
      no_bubble("search filter switches, two carriers", 300);
      for (int n = 0; n < 8; n++) begin
        tick(37);
        set_wide(4 + n % 2, !want_wide[4+n%2]);
      end
    join
    drain("search filter switches, two carriers");

    // ------------------------------------------------------------------------
    // 11: bursts right after restarts: a restarted carrier joins the queue,
    //     and a running burst is cut in mid-burst by a restart
    // ------------------------------------------------------------------------
    for (int k = 0; k < 8; k++) restart(k, rolls[k], 34, fracs[k], satths[k]);
    for (int k = 0; k < 8; k++) source(k, 12, k, 12000, 0, 0);
    build_backlog(0, 8, 2);
    fork
      no_bubble("bursts after restarts", 900, 2);
      begin
        restart(9, 1, 2, 40, 16);
        source(9, 4, 0, 12000, 0, 0);
        tick(150);
        while (!(fe_start_valid && fe_start_car == 3)) tick(1);
        tick(20);
        restart(3, rolls[3], 34, fracs[3], satths[3]);
        source(3, 12, 3, 12000, 0, 0);
        // cut after 13 pairs, while the RRC shadow still waits for the burst
        while (!(fe_start_valid && fe_start_car == 5)) tick(1);
        tick(11);
        restart(5, rolls[5], 34, fracs[5], satths[5]);
        source(5, 12, 5, 12000, 0, 0);
      end
    join
    drain("bursts after restarts");

    // ------------------------------------------------------------------------
    // 12: mode events at exact burst indices, late, of a stale generation,
    //     pending at a restart, and on two carriers in turn
    // ------------------------------------------------------------------------
    ready_pct = 2;
    restart(7, 0, 2, 100, 16);
    source(7, 3, 0, 12000, 300, 0);
    send_mode(7, 1, 5);
    wait_starts(7, 7);
    send_mode(7, 0, 9);
    wait_starts(7, 14);
    drain("mode event at a burst index");
    check_log("mode event at a burst index", 7, 14, 5, 9);

    // The event comes right after a start, before the next burst is decided,
    // and names a burst that has already run.
    restart(7, 1, 3, 40, 16);
    source(7, 3, 0, 12000, 0, 0);
    wait_starts(7, 4);
    while (!(fe_start_valid && fe_start_car == 7)) tick(1);
    tick(1);
    begin
      int late_at;
      late_at = mode_starts[7];
      send_mode(7, 1, late_at - 3);
      wait_starts(7, late_at + 5);
      drain("late mode event");
      check_log("late mode event", 7, late_at + 5, late_at, 1 << 30);
    end

    // A stale event neither applies nor replaces the pending one.
    restart(7, 2, 2, 200, 16);
    source(7, 3, 0, 12000, 0, 0);
    wait_starts(7, 2);
    send_mode(7, 1, 6);
    send_mode(7, 0, 4, (cur_gen(7) + 3) % 4);
    wait_starts(7, 10);
    drain("stale mode event");
    check_log("stale mode event", 7, 10, 6, 1 << 30);

    // A restart clears the choice and the pending event. Four restarts bring
    // the generation back, so a pending event left over would apply at burst 9.
    restart(7, 3, 2, 8, 16);
    source(7, 3, 0, 12000, 0, 0);
    send_mode(7, 1, 2);
    wait_starts(7, 5);
    send_mode(7, 1, 9);
    wait_starts(7, 6);
    for (int n = 0; n < 4; n++) begin
      if (n > 0) tick(SIR_RESTART_GUARD + 10);
      restart(7, 3, 2, 8, 16);
    end
    wait_starts(7, 14);
    drain("restart with a mode event pending");
    check_log("restart with a mode event pending", 7, 14, 0, 0);

    // Two carriers, events back to back, and a newer event of carrier 9
    // replacing its pending one.
    restart(8, 0, 2, 128, 16);
    restart(9, 1, 2, 64, 16);
    source(8, 3, 0, 12000, 0, 0);
    source(9, 3, 1, 11000, 0, 0);
    wait_starts(8, 2);
    wait_starts(9, 2);
    begin
      int on8, on9, off8, off9;
      on8 = mode_starts[8] + 3;
      on9 = mode_starts[9] + 6;
      send_mode(8, 1, on8);
      send_mode(9, 1, on9 - 2);
      send_mode(9, 1, on9);
      wait_starts(8, on8 + 2);
      wait_starts(9, on9 + 1);
      off8 = mode_starts[8] + 2;
      off9 = mode_starts[9] + 3;
      send_mode(9, 0, off9);
      send_mode(8, 0, off8);
      wait_starts(8, off8 + 3);
      wait_starts(9, off9 + 3);
      drain("mode events on two carriers");
      check_log("mode events on two carriers", 8, off8 + 3, on8, off8);
      check_log("mode events on two carriers", 9, off9 + 3, on9, off9);
    end
    search_response();
    check(mode_late > 0 && mode_dropped > 0, $sformatf(
          "mode events: %0d late, %0d dropped", mode_late, mode_dropped));

    for (int r = 0; r < 4; r++) begin
      for (int f = 0; f < 2; f++) begin
        check(cov_set[r][f] > 0, $sformatf("no burst with roll-off %0d filter %0d", r, f));
      end
      check(cov_cls[r] > 0, $sformatf("no burst with ratio class %0d", r));
    end
    check(cov_mid > 0, "no burst midway between grid points");
    check(sat_seen > 0 && retune_seen > 0 && clip_seen > 0, "tags and clipping exercised");
    check(starts_seen - bursts_done >= 10, "restarts aborted running bursts");
    $display("bursts %0d, starts %0d, stale outputs held %0d", bursts_done, starts_seen,
             stale_outputs);
    $display("outputs with sat %0d, retune %0d, clipped %0d, midway bursts %0d", sat_seen,
             retune_seen, clip_seen, cov_mid);
    $display("carrier switches without a gap %0d", tight_switch);
    $display("mode events %0d, late %0d, dropped %0d", mode_events, mode_late, mode_dropped);
    $display("largest region fill outside the overflow test %0d pairs", fill_max);
    $display("latency fe_start to first output: %0d to %0d clocks", lat_min, lat_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "filter engine test failed");
    $finish;
  end

endmodule
