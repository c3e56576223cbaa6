// ============================================================================
// tb_acq.sv : acquisition controller unit testbench
// ============================================================================

`timescale 1ns / 1ps

module automatic tb_acq;

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer REGION = 128;
  localparam integer WATCHDOG = 1_000_000;
  localparam integer FRAME_SYMS = SIR_SOF_LEN + SIR_HDR_LEN + SIR_BLOCK_LEN;
  localparam integer BAR_FROM_SOF = SIR_SOF_LEN + SIR_HDR_LEN + SIR_EQ_LOOKAHEAD;
  // deepest queue that leaves room for a burst with two in flight
  localparam integer ROOM_DEPTH = REGION - 3 * SIR_BURST_SYMS;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic [NC*SIR_CFG_W-1:0] rf_cfg = '0;
  logic [NC*SIR_GEN_W-1:0] rf_gen = '0;
  logic                    rf_restart_valid = 1'b0;
  logic [   SIR_CAR_W-1:0] rf_restart_car = '0;
  logic                    tim_valid = 1'b0;
  logic [   SIR_TAG_W-1:0] tim_tag = '0;
  logic [   SIR_SMP_W-1:0] tim_i = '0;
  logic [   SIR_SMP_W-1:0] tim_q = '0;
  logic                    tim_bend_valid = 1'b0;
  logic [   SIR_CAR_W-1:0] tim_bend_car = '0;
  logic [   SIR_GEN_W-1:0] tim_bend_gen = '0;
  logic                    fe_start_valid = 1'b0;
  logic [   SIR_CAR_W-1:0] fe_start_car = '0;
  logic [   SIR_GEN_W-1:0] fe_start_gen = '0;
  logic [          NC-1:0] acq_room;
  logic                    acq_mode_valid;
  logic [   SIR_CAR_W-1:0] acq_mode_car;
  logic [   SIR_GEN_W-1:0] acq_mode_gen;
  logic [   SIR_SEQ_W-1:0] acq_mode_seq;
  logic [  SIR_MODE_W-1:0] acq_mode;
  logic [NC*SIR_ACQ_W-1:0] acq_state;
  logic                    iss_valid;
  logic [   SIR_TAG_W-1:0] iss_tag;
  logic [   SIR_SMP_W-1:0] iss_mid_i;
  logic [   SIR_SMP_W-1:0] iss_mid_q;
  logic [   SIR_SMP_W-1:0] iss_on_i;
  logic [   SIR_SMP_W-1:0] iss_on_q;
  logic                    fs_bar_valid = 1'b0;
  logic [   SIR_CAR_W-1:0] fs_bar_car = '0;
  logic [   SIR_GEN_W-1:0] fs_bar_gen = '0;
  logic [   SIR_SEQ_W-1:0] fs_bar_seq = '0;
  logic                    fs_bar_free = 1'b1;
  logic                    acq_pass_valid;
  logic [   SIR_CAR_W-1:0] acq_pass_car;
  logic [   SIR_GEN_W-1:0] acq_pass_gen;
  logic [   SIR_SEQ_W-1:0] acq_pass_seq;
  logic                    fs_rel_valid = 1'b0;
  logic [   SIR_CAR_W-1:0] fs_rel_car = '0;
  logic [   SIR_GEN_W-1:0] fs_rel_gen = '0;
  logic                    fs_evt_valid = 1'b0;
  logic [   SIR_CAR_W-1:0] fs_evt_car = '0;
  logic [   SIR_GEN_W-1:0] fs_evt_gen = '0;
  logic [   SIR_FSE_W-1:0] fs_evt = '0;
  logic [   SIR_SEQ_W-1:0] fs_evt_seq = '0;
  logic [          NC-1:0] cr_lock = '0;
  logic [NC*SIR_SEQ_W-1:0] cr_lock_seq = '0;
  logic                    acq_clr_valid;
  logic [   SIR_CAR_W-1:0] acq_clr_car;
  logic [   SIR_GEN_W-1:0] acq_clr_gen;
  logic                    acq_ovf_valid;
  logic [   SIR_CAR_W-1:0] acq_ovf_car;
  logic                    acq_lol_valid;
  logic [   SIR_CAR_W-1:0] acq_lol_car;

  sir_acq_ctrl u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .tim_valid       (tim_valid),
      .tim_tag         (tim_tag),
      .tim_i           (tim_i),
      .tim_q           (tim_q),
      .tim_bend_valid  (tim_bend_valid),
      .tim_bend_car    (tim_bend_car),
      .tim_bend_gen    (tim_bend_gen),
      .fe_start_valid  (fe_start_valid),
      .fe_start_car    (fe_start_car),
      .fe_start_gen    (fe_start_gen),
      .acq_room        (acq_room),
      .acq_state       (acq_state),
      .acq_mode_valid  (acq_mode_valid),
      .acq_mode_car    (acq_mode_car),
      .acq_mode_gen    (acq_mode_gen),
      .acq_mode_seq    (acq_mode_seq),
      .acq_mode        (acq_mode),
      .iss_valid       (iss_valid),
      .iss_tag         (iss_tag),
      .iss_mid_i       (iss_mid_i),
      .iss_mid_q       (iss_mid_q),
      .iss_on_i        (iss_on_i),
      .iss_on_q        (iss_on_q),
      .fs_bar_valid    (fs_bar_valid),
      .fs_bar_car      (fs_bar_car),
      .fs_bar_gen      (fs_bar_gen),
      .fs_bar_seq      (fs_bar_seq),
      .fs_bar_free     (fs_bar_free),
      .fs_rel_valid    (fs_rel_valid),
      .fs_rel_car      (fs_rel_car),
      .fs_rel_gen      (fs_rel_gen),
      .acq_pass_valid  (acq_pass_valid),
      .acq_pass_car    (acq_pass_car),
      .acq_pass_gen    (acq_pass_gen),
      .acq_pass_seq    (acq_pass_seq),
      .fs_evt_valid    (fs_evt_valid),
      .fs_evt_car      (fs_evt_car),
      .fs_evt_gen      (fs_evt_gen),
      .fs_evt          (fs_evt),
      .fs_evt_seq      (fs_evt_seq),
      .cr_lock         (cr_lock),
      .cr_lock_seq     (cr_lock_seq),
      .acq_clr_valid   (acq_clr_valid),
      .acq_clr_car     (acq_clr_car),
      .acq_clr_gen     (acq_clr_gen),
      .acq_ovf_valid   (acq_ovf_valid),
      .acq_ovf_car     (acq_ovf_car),
      .acq_lol_valid   (acq_lol_valid),
      .acq_lol_car     (acq_lol_car)
  );

  always #1 clk = !clk;

  int unsigned cycle = 0;
  int passed = 0;
  int failed = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  typedef struct {
    logic [15:0] mid_i;
    logic [15:0] mid_q;
    logic [15:0] on_i;
    logic [15:0] on_q;
    bit          sat;
    bit          retune;
  } pair_t;

  pair_t expect_q[NC][$];
  int issued[NC];
  int next_seq[NC];
  int last_issue[NC];
  int last_any;
  int bad_data;
  int bad_gap;
  int clr_seen[NC];
  int lol_seen[NC];
  int ovf_seen[NC];
  int clr_bad_gen;

  // mode as the receivers see it: the last event of the current generation
  logic [SIR_MODE_W-1:0] mode_rx[NC];
  logic [ SIR_SEQ_W-1:0] mode_idx_rx[NC];
  int mode_cnt[NC];
  int mode_bad_gen;

  // A symbol with the old generation in the clock of its carrier's restart
  // is dropped here as the receivers drop it. At any other time it is stale.
  int restart_drops;
  wire iss_at_restart = rf_restart_valid && (rf_restart_car == iss_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]);
  wire iss_old_gen = iss_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] !=
                     rf_gen[iss_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]*SIR_GEN_W+:SIR_GEN_W];

  always @(posedge clk) begin
    if (rst_n && iss_valid && iss_old_gen && iss_at_restart) begin
      restart_drops++;
      if (cycle - last_any < 2) bad_gap++;
      last_any = cycle;
    end else if (rst_n && iss_valid) begin
      int c = int'(iss_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]);
      if (iss_old_gen) begin
        bad_data++;
        $display("stale issue car %0d", c);
      end else if (expect_q[c].size() == 0) begin
        bad_data++;
        $display("unexpected issue car %0d", c);
      end else begin
        pair_t e = expect_q[c].pop_front();
        if (e.mid_i != iss_mid_i || e.mid_q != iss_mid_q || e.on_i != iss_on_i ||
            e.on_q != iss_on_q || e.sat != iss_tag[SIR_TAG_SAT] ||
            e.retune != iss_tag[SIR_TAG_RETUNE] ||
            iss_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W] != next_seq[c][SIR_SEQ_W-1:0]) begin
          bad_data++;
          if (bad_data < 10) begin
            $display("issue mismatch car %0d seq %0d (expected %0d)", c,
                     iss_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W], next_seq[c]);
          end
        end
      end
      next_seq[c]++;
      issued[c]++;
      if (cycle - last_any < 2 || cycle - last_issue[c] < 8) bad_gap++;
      last_any = cycle;
      last_issue[c] = cycle;
    end
    if (rst_n && iss_valid && !(iss_old_gen && iss_at_restart)) begin
      int c = int'(iss_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]);
      int since_bar = int'(12'(iss_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W] - bar_seq[c]));
      if (wait_on[c] && since_bar == 0) depth_at_bar[c] = expect_q[c].size() + 1;
      if (wait_on[c] && since_bar < 2048 && drained_seq[c] < 0 && expect_q[c].size() <= 1) begin
        drained_seq[c] = since_bar;
      end
    end
    for (int c = 0; c < NC; c++) begin
      if (rst_n && wait_on[c] && expect_q[c].size() > depth_max[c]) depth_max[c] = expect_q[c].size();
      if (rst_n && wait_on[c] && !acq_room[c]) room_lost[c]++;
    end
    if (rst_n && acq_clr_valid) begin
      clr_seen[acq_clr_car]++;
      if (acq_clr_gen != rf_gen[acq_clr_car*SIR_GEN_W+:SIR_GEN_W]) clr_bad_gen++;
    end
    if (rst_n && acq_lol_valid) lol_seen[acq_lol_car]++;
    if (rst_n && acq_mode_valid) begin
      if (acq_mode_gen != rf_gen[acq_mode_car*SIR_GEN_W+:SIR_GEN_W]) begin
        mode_bad_gen++;
      end else begin
        mode_rx[acq_mode_car] = acq_mode;
        mode_idx_rx[acq_mode_car] = acq_mode_seq;
        mode_cnt[acq_mode_car]++;
      end
    end
    if (rst_n && acq_ovf_valid) ovf_seen[acq_ovf_car]++;
  end

  // header-wait cases, per carrier
  bit wait_on[NC];
  logic [SIR_SEQ_W-1:0] bar_seq[NC];
  int depth_at_bar[NC];
  int depth_max[NC];
  int drained_seq[NC];
  int room_lost[NC];

  // ==========================================================================
  // Drivers
  // ==========================================================================
  int pair_index[NC];

  function automatic pair_t make_pair(int car, int index, bit sat);
    pair_t p;
    p.mid_i = 16'(car * 4096 + index);
    p.mid_q = 16'(index * 3 + 17);
    p.on_i = 16'(-index - car);
    p.on_q = 16'(car * 7 + index * 5);
    p.sat = sat;
    p.retune = (index % 11) == 3;
    return p;
  endfunction

  task automatic put_sample(input int car, input bit ontime, input logic [15:0] i,
                            input logic [15:0] q, input bit sat, input bit retune);
    @(negedge clk);
    tim_valid = 1'b1;
    tim_tag = '0;
    tim_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] = car[SIR_CAR_W-1:0];
    tim_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
    tim_tag[SIR_TAG_ONTIME] = ontime;
    tim_tag[SIR_TAG_SAT] = sat;
    tim_tag[SIR_TAG_RETUNE] = retune;
    tim_i = i;
    tim_q = q;
    @(negedge clk);
    tim_valid = 1'b0;
  endtask

  // sends one pair; the sat flag rides on the on-time sample, retune on the midpoint
  task automatic send_pair(input int car, input bit sat, input bit keep);
    pair_t p = make_pair(car, pair_index[car], sat);
    pair_index[car]++;
    put_sample(car, 1'b0, p.mid_i, p.mid_q, 1'b0, p.retune);
    put_sample(car, 1'b1, p.on_i, p.on_q, sat, 1'b0);
    if (keep) expect_q[car].push_back(p);
  endtask

  // paced traffic: carrier c sends a pair every pace_x2[c] / 2 clocks, one
  // sample per clock on tim, midpoint then on-time
  int pace_x2[NC];
  longint due_x2[NC];

  task automatic traffic(input int clocks);
    int owed = -1;
    pair_t p;
    for (int c = 0; c < NC; c++) due_x2[c] = 0;
    for (int t = 0; t < clocks || owed >= 0; t++) begin
      @(negedge clk);
      tim_valid = 1'b0;
      if (owed >= 0) begin
        drive_sample(owed, 1'b1, p.on_i, p.on_q, 1'b0);
        expect_q[owed].push_back(p);
        owed = -1;
      end else if (t < clocks) begin
        int pick = -1;
        for (int c = 0; c < NC; c++) begin
          if (pace_x2[c] != 0 && due_x2[c] <= 2 * t && (pick < 0 || due_x2[c] < due_x2[pick])) pick = c;
        end
        if (pick >= 0) begin
          p = make_pair(pick, pair_index[pick], 1'b0);
          pair_index[pick]++;
          drive_sample(pick, 1'b0, p.mid_i, p.mid_q, p.retune);
          due_x2[pick] += pace_x2[pick];
          owed = pick;
        end
      end
    end
    @(negedge clk);
    tim_valid = 1'b0;
  endtask

  task automatic drive_sample(input int car, input bit ontime, input logic [15:0] i,
                              input logic [15:0] q, input bit retune);
    tim_valid = 1'b1;
    tim_tag = '0;
    tim_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] = car[SIR_CAR_W-1:0];
    tim_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
    tim_tag[SIR_TAG_ONTIME] = ontime;
    tim_tag[SIR_TAG_RETUNE] = retune;
    tim_i = i;
    tim_q = q;
  endtask

  // barrier at the first data symbol plus look-ahead of a frame whose SOF
  // starts two symbols after the last one sent, less the symbols of the
  // frame already sent
  task automatic header_wait(input int car, input int frame_started);
    int ahead = expect_q[car].size() + 2 + BAR_FROM_SOF - frame_started;
    bar_seq[car] = 12'(next_seq[car] + ahead);
    depth_at_bar[car] = -1;
    depth_max[car] = 0;
    drained_seq[car] = -1;
    room_lost[car] = 0;
    wait_on[car] = 1'b1;
    barrier(car, int'(bar_seq[car]));
  endtask

  task automatic wait_drained(input int car);
    int guard = 0;
    while (expect_q[car].size() != 0 && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
  endtask

  // sends n pairs and waits until they are issued
  task automatic feed(input int car, input int n, input bit sat);
    for (int k = 0; k < n; k++) send_pair(car, sat, 1'b1);
    wait_drained(car);
  endtask

  // seq of the symbol that raised the next event
  int evt_seq_next = 0;

  task automatic event_pulse(input int car, input int bit_index, input bit stale);
    @(negedge clk);
    fs_evt_valid = 1'b1;
    fs_evt_seq = evt_seq_next[SIR_SEQ_W-1:0];
    fs_evt_car = car[SIR_CAR_W-1:0];
    fs_evt_gen = rf_gen[car*SIR_GEN_W+:SIR_GEN_W] + (stale ? 2'd1 : 2'd0);
    fs_evt = '0;
    fs_evt[bit_index] = 1'b1;
    @(negedge clk);
    fs_evt_valid = 1'b0;
    repeat (5) @(posedge clk);
  endtask

  task automatic barrier(input int car, input int seq);
    @(negedge clk);
    fs_bar_valid = 1'b1;
    fs_bar_car   = car[SIR_CAR_W-1:0];
    fs_bar_gen   = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
    fs_bar_seq   = seq[SIR_SEQ_W-1:0];
    @(negedge clk);
    fs_bar_valid = 1'b0;
  endtask

  task automatic release_barrier(input int car);
    @(negedge clk);
    fs_rel_valid = 1'b1;
    fs_rel_car   = car[SIR_CAR_W-1:0];
    fs_rel_gen   = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
    @(negedge clk);
    fs_rel_valid = 1'b0;
  endtask

  task automatic burst_start(input int car, input bit stale);
    @(negedge clk);
    fe_start_valid = 1'b1;
    fe_start_car   = car[SIR_CAR_W-1:0];
    fe_start_gen   = rf_gen[car*SIR_GEN_W+:SIR_GEN_W] + (stale ? 2'd1 : 2'd0);
    @(negedge clk);
    fe_start_valid = 1'b0;
  endtask

  task automatic burst_end(input int car, input bit stale);
    @(negedge clk);
    tim_bend_valid = 1'b1;
    tim_bend_car   = car[SIR_CAR_W-1:0];
    tim_bend_gen   = rf_gen[car*SIR_GEN_W+:SIR_GEN_W] + (stale ? 2'd1 : 2'd0);
    @(negedge clk);
    tim_bend_valid = 1'b0;
  endtask

  task automatic restart(input int car);
    @(negedge clk);
    rf_restart_valid = 1'b1;
    rf_restart_car   = car[SIR_CAR_W-1:0];
    rf_gen[car*SIR_GEN_W+:SIR_GEN_W] += 1;
    mode_rx[car]    = '0;
    expect_q[car]   = {};
    next_seq[car]   = 0;
    pair_index[car] = 0;
    @(negedge clk);
    rf_restart_valid = 1'b0;
  endtask

  task automatic configure(input int car, input bit enable);
    rf_cfg[car*SIR_CFG_W+:SIR_CFG_W] = '0;
    rf_cfg[car*SIR_CFG_W+SIR_CFG_ENABLE] = enable;
    rf_cfg[car*SIR_CFG_W+SIR_CFG_TRKHDR_LSB+:4] = 4'd2;
    rf_cfg[car*SIR_CFG_W+SIR_CFG_SETTLE_LSB+:16] = 16'd20;
    rf_cfg[car*SIR_CFG_W+SIR_CFG_LOL_LSB+:16] = 16'd50;
    rf_cfg[car*SIR_CFG_W+SIR_CFG_HOLD_LSB+:16] = 16'd10;
    rf_cfg[car*SIR_CFG_W+SIR_CFG_REACQ_LSB+:16] = 16'd30;
    rate(car, 128, 0);
  endtask

  // CIC ratio and SPSFRAC, which set a held wait's expiry of 56 symbol periods
  task automatic rate(input int car, input int ratio, input int spsfrac);
    rf_cfg[car*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W] = ratio[SIR_CFG_RATIO_W-1:0];
    rf_cfg[car*SIR_CFG_W+SIR_CFG_SPSFRAC_LSB+:8] = spsfrac[7:0];
  endtask

  function automatic int expiry_clocks(int car);
    return int'(rf_cfg[car*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W]) *
           (512 + int'(rf_cfg[car*SIR_CFG_W+SIR_CFG_SPSFRAC_LSB+:8])) * 7 / 16;
  endfunction

  function automatic logic [2:0] state_of(int car);
    return acq_state[car*SIR_ACQ_W+:SIR_ACQ_W];
  endfunction

  function automatic bit room_model(int car, int count, int flight);
    return (count + SIR_BURST_SYMS * flight) <= REGION - SIR_BURST_SYMS;
  endfunction

  task automatic expect_state(input int car, input logic [2:0] st, input string what);
    check(state_of(car) == st, $sformatf("%s: state %0d (expected %0d)", what, state_of(car), st));
  endtask

  function automatic bit wide_of(int car);
    return mode_rx[car][SIR_MODE_WIDE];
  endfunction

  // the last mode event of a carrier: its mode and its index
  task automatic expect_mode(input int car, input logic [SIR_MODE_W-1:0] mode, input int index,
                             input string what);
    repeat (2) @(posedge clk);
    check(mode_rx[car] == mode && (index < 0 || mode_idx_rx[car] == index[SIR_SEQ_W-1:0]),
          $sformatf("%s: mode %0d index %0d (expected %0d index %0d)", what, mode_rx[car],
                    mode_idx_rx[car], mode, index));
  endtask


  // ==========================================================================
  // Header waits set and released by symbol index
  // ==========================================================================
  // Reference model of the wait budget of the acquisition controller
  // specification, in 1/1024 pair, for a carrier of the given R and SPSFRAC.
  // A held wait is charged 49 pairs, the backlog drains by the stated rounded
  // drain per symbol, 1 - ceil((a' + 1)(b' + 1) / 256) / 1024 with a' and b'
  // the upper ten bits of ceil(2^20 / R) and ceil(2^28 / (512 + SPSFRAC)), a
  // barrier up to 35 symbols after the held one replaces it for a charge of
  // 2 pairs, one more than 2048 symbols after it starts from zero, and a
  // barrier holds when its wait fits under 110 pairs, a free one only with a
  // second wait in reserve. A mark of 10000 or more is a free detection, and
  // a negative mark a barrier that the next one replaces.
  function automatic int mark_at(int mark);
    int at = (mark < 0) ? -mark : mark;
    return at % 10000;
  endfunction

  function automatic bit mark_free(int mark);
    return ((mark < 0) ? -mark : mark) >= 10000;
  endfunction

  function automatic string hold_rule(int marks[$], int ratio = 2, int spsfrac = 32);
    string held = "";
    bit any = 1'b0;
    int last = 0;
    longint left = 0;
    longint a_table = ((64'd1 << 20) + longint'(ratio) - 1) / longint'(ratio);
    longint b_table = ((64'd1 << 28) + 512 + longint'(spsfrac) - 1) / (512 + longint'(spsfrac));
    longint drain = 1024 - (((a_table >> 10) + 1) * ((b_table >> 10) + 1) + 255) / 256;
    if (drain < 0) drain = 0;
    foreach (marks[i]) begin
      int at = mark_at(marks[i]);
      int ahead = at - last;
      longint base = (!any || ahead > 2048) ? 0 :
                     (ahead <= SIR_HDR_LEN - 1) ? left + 2 * 1024 : left + 49 * 1024;
      longint est = base - longint'(ahead) * drain;
      bit hold;
      if (est < 0) est = 0;
      hold = (est + 49 * 1024 + (mark_free(marks[i]) ? 49 * 1024 : 0)) <= 110 * 1024;
      if (hold) begin
        any  = 1'b1;
        last = at;
        left = est;
      end
      if (marks[i] >= 0) held = {held, hold ? "R" : "P"};
    end
    return held;
  endfunction

  // Writes pairs 0 to n - 1 of a carrier at 8.5 clocks per pair on average:
  // evenly (timing 0), in groups of 16 back to back (1) or with irregular
  // gaps (2).
  task automatic write_stream(input int car, input int n, input int timing);
    int unsigned lfsr = 32'h1d2c;
    for (int k = 0; k < n; k++) begin
      int idle;
      pair_t p = make_pair(car, pair_index[car], 1'b0);
      pair_index[car]++;
      @(negedge clk);
      drive_sample(car, 1'b0, p.mid_i, p.mid_q, p.retune);
      @(negedge clk);
      drive_sample(car, 1'b1, p.on_i, p.on_q, 1'b0);
      expect_q[car].push_back(p);
      case (timing)
        0: idle = 6 + (k % 2);
        1: idle = (k % 16 == 15) ? 16 * 17 / 2 - 32 : 0;
        default: begin
          lfsr = (lfsr >> 1) ^ ((lfsr & 1) ? 32'hb400 : 0);
          idle = int'(lfsr % 14);
        end
      endcase
      repeat (idle) begin
        @(negedge clk);
        tim_valid = 1'b0;
      end
    end
    @(negedge clk);
    tim_valid = 1'b0;
  endtask

  // One run from a restart: each barrier is set as the frame synchronizer
  // sets it, 17 clocks after the issue of the symbol 36 before it, and
  // released rel_delay clocks after the symbol before it has been issued,
  // unless a later barrier came first. Returns R for a barrier whose symbol
  // was issued after its release and P for one passed.
  int bars_set[NC];

  task automatic header_run(input int car, input int marks[$], input int rel_delay,
                            input int timing, output string held, input int ratio = 2,
                            input int spsfrac = 32);
    string result[$];
    int last = 0;
    restart(car);
    rate(car, ratio, spsfrac);
    bars_set[car] = 0;
    foreach (marks[i]) if (mark_at(marks[i]) > last) last = mark_at(marks[i]);
    result = {};
    fork
      write_stream(car, last + 100, timing);
      begin
        foreach (marks[i]) begin
          int at = mark_at(marks[i]);
          while (next_seq[car] < at - 35) @(posedge clk);
          repeat (16) @(posedge clk);
          fs_bar_free = mark_free(marks[i]);
          barrier(car, at);
          fs_bar_free = 1'b1;
          bars_set[car]++;
          if (marks[i] >= 0) begin
            int slot = result.size();
            result.push_back("?");
            fork
              begin
                int mine = bars_set[car];
                while (next_seq[car] < at) @(posedge clk);
                repeat (rel_delay) @(posedge clk);
                if (bars_set[car] == mine) begin
                  result[slot] = (next_seq[car] > at) ? "P" : "R";
                  release_barrier(car);
                end else begin
                  result[slot] = "P";
                end
              end
            join_none
          end
        end
        wait fork;
      end
    join
    wait_drained(car);
    held = "";
    foreach (result[i]) held = {held, result[i]};
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  initial begin
    for (int c = 0; c < NC; c++) configure(c, 1'b1);
    repeat (3) @(posedge clk);
    check(iss_valid === 1'b0 && acq_clr_valid === 1'b0, "outputs quiet in reset");
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    check(acq_room == {NC{1'b1}}, "room everywhere after reset");
    for (int c = 0; c < NC; c++) mode_rx[c] = '0;
    check(mode_cnt.sum() == 0, "no mode event after reset");
    for (int c = 0; c < NC; c++) expect_state(c, SIR_ACQ_SEARCH, "reset");

    // ------------------------------------------------------------------------
    // Queue order, data and sequence numbers
    // ------------------------------------------------------------------------
    feed(1, 40, 1'b0);
    check(issued[1] == 40 && bad_data == 0, "carrier 1: 40 symbols in order");

    // ------------------------------------------------------------------------
    // Issue spacing and round robin with eight carriers backlogged
    // ------------------------------------------------------------------------
    begin
      int first_cycle;
      int last_cycle;
      int total = 0;
      int lo = 1 << 30;
      int hi = 0;
      int base[NC];
      for (int c = 8; c < 16; c++) base[c] = issued[c];
      for (int c = 8; c < 16; c++) barrier(c, 0);
      for (int k = 0; k < 30; k++) begin
        for (int c = 8; c < 16; c++) send_pair(c, 1'b0, 1'b1);
      end
      for (int c = 8; c < 16; c++) release_barrier(c);
      first_cycle = cycle;
      for (int c = 8; c < 16; c++) wait_drained(c);
      for (int c = 8; c < 16; c++) begin
        total += issued[c] - base[c];
      end
      last_cycle = last_any;
      check(total == 240 && bad_data == 0, "eight carriers: all symbols in order");
      check(bad_gap == 0, "spacing: two clocks overall, eight per carrier");
      check(last_cycle - first_cycle <= 2 * 240 + 20, $sformatf(
            "eight carriers: one symbol every two clocks (%0d clocks)", last_cycle - first_cycle));
    end

    // two carriers alone are limited by the per-carrier spacing
    begin
      int first_cycle;
      barrier(2, 0);
      barrier(3, 0);
      for (int k = 0; k < 20; k++) begin
        send_pair(2, 1'b0, 1'b1);
        send_pair(3, 1'b0, 1'b1);
      end
      release_barrier(2);
      release_barrier(3);
      first_cycle = cycle;
      wait_drained(2);
      wait_drained(3);
      check(bad_gap == 0 && last_any - first_cycle >= 8 * 19 && last_any - first_cycle <= 8 * 19 + 8,
            $sformatf(
            "two carriers: eight clocks per carrier (%0d clocks)", last_any - first_cycle));
    end

    // ------------------------------------------------------------------------
    // Barrier
    // ------------------------------------------------------------------------
    begin
      int base = issued[7];
      barrier(7, 5);
      for (int k = 0; k < 20; k++) send_pair(7, 1'b0, 1'b1);
      repeat (200) @(posedge clk);
      check(issued[7] - base == 5, $sformatf("barrier: stops before seq 5 (%0d)", issued[7] - base
            ));
      barrier(7, 5);  // repeated set at the current point holds
      repeat (50) @(posedge clk);
      check(issued[7] - base == 5, "barrier: held at the same point");
      release_barrier(7);
      wait_drained(7);
      check(issued[7] - base == 20 && bad_data == 0, "barrier: release issues the rest");
      // stale release is ignored
      barrier(7, 25);
      for (int k = 0; k < 10; k++) send_pair(7, 1'b0, 1'b1);
      @(negedge clk);
      fs_rel_valid = 1'b1;
      fs_rel_car   = 4'd7;
      fs_rel_gen   = rf_gen[7*SIR_GEN_W+:SIR_GEN_W] + 2'd1;
      @(negedge clk);
      fs_rel_valid = 1'b0;
      repeat (200) @(posedge clk);
      check(issued[7] - base == 25, "barrier: stale release ignored");
      release_barrier(7);
      wait_drained(7);
    end

    // ------------------------------------------------------------------------
    // Room accounting
    // ------------------------------------------------------------------------
    // The queue stays below the header-wait bound, so the limit of 110 is met
    // with four bursts in flight.
    begin
      barrier(4, 0);
      for (int k = 0; k < 38; k++) send_pair(4, 1'b0, 1'b1);
      repeat (4) @(posedge clk);
      check(acq_room[4] == room_model(4, 38, 0) && acq_room[4], "room: 38 queued");
      burst_start(4, 1'b0);
      burst_start(4, 1'b0);
      burst_start(4, 1'b0);
      repeat (2) @(posedge clk);
      check(acq_room[4] == room_model(4, 38, 3) && acq_room[4], "room: 38 queued, 3 bursts");
      burst_start(4, 1'b0);
      repeat (2) @(posedge clk);
      check(acq_room[4] == room_model(4, 38, 4) && acq_room[4], "room: 38 queued, 4 bursts, at the limit");
      send_pair(4, 1'b0, 1'b1);
      repeat (4) @(posedge clk);
      check(acq_room[4] == room_model(4, 39, 4) && !acq_room[4], "room: 39 queued, 4 bursts");
      burst_start(4, 1'b1);
      burst_end(4, 1'b1);
      repeat (2) @(posedge clk);
      check(!acq_room[4], "room: stale start and end ignored");
      burst_end(4, 1'b0);
      repeat (3) @(posedge clk);
      check(acq_room[4] == room_model(4, 39, 3) && acq_room[4], "room: burst end releases");
      // start and end in one clock cancel
      @(negedge clk);
      fe_start_valid = 1'b1;
      fe_start_car   = 4'd4;
      fe_start_gen   = rf_gen[4*SIR_GEN_W+:SIR_GEN_W];
      tim_bend_valid = 1'b1;
      tim_bend_car   = 4'd4;
      tim_bend_gen   = rf_gen[4*SIR_GEN_W+:SIR_GEN_W];
      @(negedge clk);
      fe_start_valid = 1'b0;
      tim_bend_valid = 1'b0;
      repeat (3) @(posedge clk);
      check(u_dut.u_queue.flight_q[4*4+:4] == 4'd3, "room: start and end in one clock");
      release_barrier(4);
      wait_drained(4);
      check(acq_room[4] == room_model(4, 0, 3) && acq_room[4], "room: drained, 3 bursts");
      restart(4);
      repeat (2) @(posedge clk);
      check(u_dut.u_queue.flight_q[4*4+:4] == 4'd0 && acq_room[4], "room: restart clears bursts");
    end

    // ------------------------------------------------------------------------
    // Overflow
    // ------------------------------------------------------------------------
    // Overflow needs a carrier above the plan's symbol rate, so carrier 5 gets
    // the largest timing step. A barrier cannot hold more than HOLD_MAX pairs,
    // so the region is filled while the carrier is disabled. It is enabled
    // again after the on-time sample of the 129th pair, so no issue can make
    // room for that pair.
    begin
      int clr_before = clr_seen[5];
      pair_t extra;
      rf_cfg[5*SIR_CFG_W+SIR_CFG_STEP_LSB+:SIR_TIM_STEP_W] = '1;
      rf_cfg[5*SIR_CFG_W+SIR_CFG_ENABLE] = 1'b0;
      for (int k = 0; k < REGION; k++) send_pair(5, 1'b0, 1'b1);
      repeat (4) @(posedge clk);
      check(ovf_seen[5] == 0 && !acq_room[5], "overflow: full region, no overflow yet");
      extra = make_pair(5, pair_index[5], 1'b0);
      pair_index[5]++;
      put_sample(5, 1'b0, extra.mid_i, extra.mid_q, 1'b0, extra.retune);
      put_sample(5, 1'b1, extra.on_i, extra.on_q, 1'b0, 1'b0);
      rf_cfg[5*SIR_CFG_W+SIR_CFG_ENABLE] = 1'b1;
      repeat (6) @(posedge clk);
      check(ovf_seen[5] == 1, "overflow: pulse on the 129th pair");
      check(clr_seen[5] == clr_before + 1, "overflow: search restarted with a steering clear");
      expect_state(5, SIR_ACQ_SEARCH, "overflow");
      wait_drained(5);
      check(bad_data == 0 && expect_q[5].size() == 0, "overflow: queued symbols intact");
      configure(5, 1'b1);
    end

    // ------------------------------------------------------------------------
    // Header wait of a 50 Msym/s carrier that is never released
    // ------------------------------------------------------------------------
    // The carrier sends a pair every 8.5 clocks and keeps two bursts in flight.
    // The wait must end after 56 symbol periods (476 clocks, 56 pairs), the
    // engine must never lose room, and the backlog must drain.
    begin
      rate(6, 2, 32);
      burst_start(6, 1'b0);
      burst_start(6, 1'b0);
      pace_x2 = '{default: 0};
      pace_x2[6] = 17;
      fork
        traffic(1300 * 17 / 2);
        begin
          repeat (200 * 17 / 2) @(posedge clk);
          header_wait(6, 0);
        end
      join
      wait_drained(6);
      wait_on[6] = 1'b0;
      $display("  long header wait: %0d queued at the end of the wait, deepest %0d, backlog gone %0d symbols after the barrier",
               depth_at_bar[6], depth_max[6], drained_seq[6]);
      check(depth_at_bar[6] >= 56 && depth_at_bar[6] <= 58, $sformatf(
            "long header wait: ends after 56 periods, 56 queued (%0d)", depth_at_bar[6]));
      check(drained_seq[6] >= 0 && drained_seq[6] < 17 * 56, $sformatf(
            "long header wait: backlog gone %0d symbols after the barrier", drained_seq[6]));
      check(room_lost[6] == 0 && depth_max[6] <= ROOM_DEPTH, $sformatf(
            "long header wait: room kept with two bursts (deepest %0d)", depth_max[6]));
      check(ovf_seen[6] == 0 && bad_data == 0 && bad_gap == 0, "long header wait: no loss");
      release_barrier(6);
      burst_end(6, 1'b0);
      burst_end(6, 1'b0);
    end

    // a release before the bound drains as well
    begin
      restart(6);
      pace_x2 = '{default: 0};
      pace_x2[6] = 17;
      fork
        traffic(1200 * 17 / 2);
        begin
          repeat (100 * 17 / 2) @(posedge clk);
          header_wait(6, 0);
          repeat ((SIR_SOF_LEN + SIR_HDR_LEN + 30) * 17 / 2) @(posedge clk);
          release_barrier(6);
        end
      join
      wait_drained(6);
      wait_on[6] = 1'b0;
      check(depth_at_bar[6] < SIR_SQ_HOLD_MAX, $sformatf(
            "released header wait: ends before the bound (%0d)", depth_at_bar[6]));
      check(drained_seq[6] >= 0 && drained_seq[6] < FRAME_SYMS - BAR_FROM_SOF, $sformatf(
            "released header wait: backlog gone %0d symbols after the barrier", drained_seq[6]));
      check(ovf_seen[6] == 0 && bad_data == 0 && bad_gap == 0, "released header wait: no loss");
    end

    // ------------------------------------------------------------------------
    // Header waits of a run of false SOFs
    // ------------------------------------------------------------------------
    // A 50 Msym/s carrier gets a barrier 40 symbols after each wait and no
    // release, as in acquire on noise. Each barrier is a free detection and
    // holds only with a second wait in reserve under the budget cap. A lost
    // release costs 8 pairs more than the budget charges, and the queue must
    // still leave room for a burst with one in flight.
    begin
      int deepest = 0;
      int ends[$];
      bit done = 1'b0;
      rate(13, 2, 32);
      restart(13);
      burst_start(13, 1'b0);
      burst_start(13, 1'b0);
      pace_x2 = '{default: 0};
      pace_x2[13] = 17;
      fork
        begin
          traffic(2600 * 17 / 2);
          done = 1'b1;
        end
        begin
          repeat (100 * 17 / 2) @(posedge clk);
          for (int w = 0; w < 12; w++) begin
            logic [SIR_SEQ_W-1:0] at = 12'(next_seq[13] + expect_q[13].size() + BAR_FROM_SOF);
            barrier(13, int'(at));
            while (12'(next_seq[13] - at - 1) > 12'd2048) @(posedge clk);
            ends.push_back(expect_q[13].size() + 1);
            repeat (40 * 17 / 2) @(posedge clk);
          end
        end
        while (!done) begin
          @(posedge clk);
          if (expect_q[13].size() > deepest) deepest = expect_q[13].size();
        end
      join
      wait_drained(13);
      $display("  run of false SOFs: queue at the end of each wait %p, deepest %0d", ends, deepest);
      check(ends.size() == 12 && ends[0] >= 56 && ends[0] <= 58,
            $sformatf("false SOFs: the first wait ends after 56 periods (%0d)", ends[0]));
      check(deepest + SIR_BURST_SYMS <= 110, $sformatf(
            "false SOFs: room for a burst with one in flight (deepest %0d)", deepest));
      check(ovf_seen[13] == 0 && bad_data == 0 && bad_gap == 0 && acq_room[13],
            "false SOFs: no loss, room kept");

      // The held barriers expired and the others were passed, and none is
      // released. The seq wraps onto it after 4096 symbols, where it must
      // neither hold the carrier nor count as a barrier.
      begin
        int issued_at_wrap = issued[13];
        traffic(4400 * 17 / 2);
        wait_drained(13);
        check(issued[13] - issued_at_wrap >= 4300, $sformatf(
              "false SOFs: a spent barrier holds nothing after the seq wraps (%0d issued)",
              issued[13] - issued_at_wrap));
        check(ovf_seen[13] == 0 && bad_data == 0 && bad_gap == 0, "false SOFs: no loss past the wrap");
      end
      release_barrier(13);
      burst_end(13, 1'b0);
      burst_end(13, 1'b0);
    end

    // ------------------------------------------------------------------------
    // Header waits decided by symbol index
    // ------------------------------------------------------------------------
    // The barriers of a pending frame, two free detections and the
    // confirming frame (symbols 361, 888, 1358 and 1453), then the next
    // frame. Each is set when the detection symbol 40 before it has been
    // issued and released a fixed time after the symbol before it, as the
    // frame synchronizer does. The same symbols are written with three
    // timings. A barrier holds by the rule of the acquisition controller
    // specification, a held one ends by its release, and the outcomes do
    // not depend on the timing.
    begin
      int marks[$] = '{10361, 10888, 11358, 1453, 2545};
      string outcome[3];
      for (int timing = 0; timing < 3; timing++) begin
        header_run(9, marks, 380, timing, outcome[timing]);
        $display("  header waits by symbol index, timing %0d: %s", timing, outcome[timing]);
      end
      check(outcome[0] == hold_rule(marks), $sformatf(
            "header waits: outcome %s by the hold rule %s", outcome[0], hold_rule(marks)));
      check(outcome[1] == outcome[0] && outcome[2] == outcome[0],
            "header waits: the same outcome with every write timing");
      check(ovf_seen[9] == 0 && bad_data == 0 && bad_gap == 0, "header waits: no loss");
    end

    // Detections 63 symbols apart and the confirming frame 81 symbols later,
    // released at the latest time within the plan, with bursty writes.
    begin
      int marks[$] = '{10300, 11309, 11372, 1453, 2545};
      string outcome[3];
      for (int timing = 0; timing < 3; timing++) begin
        header_run(9, marks, 400, timing, outcome[timing]);
        $display("  close detections, timing %0d: %s", timing, outcome[timing]);
      end
      check(outcome[0] == hold_rule(marks), $sformatf(
            "close detections: outcome %s by the hold rule %s", outcome[0], hold_rule(marks)));
      check(outcome[1] == outcome[0] && outcome[2] == outcome[0],
            "close detections: the same outcome with every write timing");
    end

    // A barrier within the header of the held one replaces it and gets its
    // charge back. The replaced barrier is never released, as in the frame
    // synchronizer.
    begin
      int marks[$] = '{-10300, 10320, 1260};
      string outcome;
      header_run(9, marks, 380, 1, outcome);
      check(outcome == hold_rule(marks), $sformatf(
            "replacing barrier: %s (model %s)", outcome, hold_rule(marks)));
    end

    // The pattern of a confirming frame found in acquire: a pending header
    // found in search, free detections 560 and 470 symbols apart, and the
    // confirming SOF 95 symbols after the second. The confirming wait must
    // hold and end by its release with every write timing.
    begin
      int marks[$] = '{10328, 10888, 11358, 1453, 2545};
      string outcome[3];
      for (int timing = 0; timing < 3; timing++) begin
        header_run(9, marks, 400, timing, outcome[timing]);
        $display("  confirming wait behind free detections, timing %0d: %s", timing,
                 outcome[timing]);
        check(outcome[timing].substr(3, 3) == "R", $sformatf(
              "confirming wait, timing %0d: ends by its release (%s)", timing, outcome[timing]));
      end
      check(outcome[0] == hold_rule(marks), $sformatf(
            "confirming wait: outcome %s by the model %s", outcome[0], hold_rule(marks)));
      check(outcome[1] == outcome[0] && outcome[2] == outcome[0],
            "confirming wait: the same outcome with every write timing");
    end

    // A run of detections 36 symbols apart behind a held wait, as at a
    // threshold near zero. Each one is completed by the first data symbol of
    // the frame before, which the frame synchronizer sees only after that
    // frame's wait, so every wait is charged in full and the free detections
    // behind it are passed.
    begin
      int marks[$] = '{1000, 11036, 11072, 11108, 11144, 1180, 2272};
      string outcome[3];
      int ovf_before = ovf_seen[9];
      for (int timing = 0; timing < 3; timing++) begin
        header_run(9, marks, 380, timing, outcome[timing]);
        $display("  detections 36 apart, timing %0d: %s", timing, outcome[timing]);
      end
      check(outcome[0] == hold_rule(marks), $sformatf(
            "detections 36 apart: outcome %s by the hold rule %s", outcome[0], hold_rule(marks)));
      check(outcome[1] == outcome[0] && outcome[2] == outcome[0],
            "detections 36 apart: the same outcome with every write timing");
      check(ovf_seen[9] == ovf_before && bad_data == 0 && bad_gap == 0,
            "detections 36 apart: no loss");
    end

    // A carrier that issues one symbol every 8 clocks by its settings (R = 2,
    // SPSFRAC = 0, no drain by the rule), whose second barrier comes 2,184
    // symbols after the first and so starts from zero, and a third 1,092
    // symbols later. The bound checker follows the same rule at every
    // decision.
    begin
      int marks[$] = '{1456, 3640, 4732};
      string outcome;
      header_run(9, marks, 380, 0, outcome, 2, 0);
      $display("  barrier past the forget distance: %s", outcome);
      check(outcome == hold_rule(marks, 2, 0), $sformatf(
            "barrier past the forget distance: outcome %s by the hold rule %s", outcome,
            hold_rule(marks, 2, 0)));
    end

    // ------------------------------------------------------------------------
    // State machine, carrier 0
    // ------------------------------------------------------------------------
    fsm_walk();

    // ------------------------------------------------------------------------
    // Disabled carrier
    // ------------------------------------------------------------------------
    begin
      int base10 = issued[10];
      configure(10, 1'b0);
      restart(10);
      for (int k = 0; k < 5; k++) send_pair(10, 1'b0, 1'b0);
      event_pulse(10, SIR_FSE_HDR_OK, 1'b0);
      repeat (100) @(posedge clk);
      check(issued[10] == base10, "disabled: no issue");
      expect_state(10, SIR_ACQ_SEARCH, "disabled: stays in search");
      configure(10, 1'b1);
      restart(10);
    end

    // ------------------------------------------------------------------------
    // Restart in mid traffic
    // ------------------------------------------------------------------------
    begin
      int other_base = issued[12];
      int issued_before;
      for (int k = 0; k < 40; k++) begin
        send_pair(11, 1'b0, 1'b1);
        if (k % 2 == 1) send_pair(12, 1'b0, 1'b1);
        if (k == 25) begin
          issued_before = issued[11];
          restart(11);
        end
      end
      check(expect_q[11].size() > 0 || issued[11] > issued_before,
            "restart: carrier 11 had a backlog");
      for (int k = 0; k < 20; k++) send_pair(11, 1'b0, 1'b1);
      wait_drained(11);
      wait_drained(12);
      check(bad_data == 0, "restart: no stale or misordered symbol");
      check(next_seq[11] == 34, $sformatf("restart: new sequence from zero (%0d)", next_seq[11]));
      check(issued[12] - other_base == 20, "restart: other carrier untouched");
    end

    // ------------------------------------------------------------------------
    // Restart in the clock of an issued symbol and of a timing sample
    // ------------------------------------------------------------------------
    // Carrier 11 is restarted in the clock in which one of its symbols leaves
    // issue, and a midpoint with the old generation is on tim in that clock.
    // The symbol is dropped, and the midpoint is never paired with the
    // lone on-time sample that follows.
    begin
      int drops_before = restart_drops;
      int bad_before = bad_data;
      int guard = 0;
      for (int k = 0; k < 6; k++) send_pair(11, 1'b0, 1'b1);
      do begin
        @(negedge clk);
        guard++;
      end while (!(u_dut.u_issue.rd_en && u_dut.u_issue.grant_car == 4'd11) && guard < 100);
      check(guard < 100, "restart meets issue: carrier 11 granted");
      @(negedge clk);
      tim_valid = 1'b1;
      tim_tag = '0;
      tim_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] = 4'd11;
      tim_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] = rf_gen[11*SIR_GEN_W+:SIR_GEN_W];
      tim_i = 16'h1234;
      tim_q = 16'h4321;
      rf_restart_valid = 1'b1;
      rf_restart_car = 4'd11;
      rf_gen[11*SIR_GEN_W+:SIR_GEN_W] += 1;
      mode_rx[11] = '0;
      expect_q[11] = {};
      next_seq[11] = 0;
      pair_index[11] = 0;
      @(negedge clk);
      tim_valid = 1'b0;
      rf_restart_valid = 1'b0;
      put_sample(11, 1'b1, 16'h0111, 16'h0222, 1'b0, 1'b0);
      repeat (40) @(posedge clk);
      check(restart_drops == drops_before + 1, $sformatf(
            "restart meets issue: the old symbol is on the bus once and dropped (%0d)",
            restart_drops - drops_before));
      check(bad_data == bad_before, "restart meets issue: the old midpoint is not paired");
      for (int k = 0; k < 4; k++) send_pair(11, 1'b0, 1'b1);
      wait_drained(11);
      check(bad_data == bad_before && next_seq[11] == 4, $sformatf(
            "restart meets issue: new symbols from zero (%0d)", next_seq[11]));
    end

    // ------------------------------------------------------------------------
    // Every carrier waiting on a header at once
    // ------------------------------------------------------------------------
    // Three carriers at 50 Msym/s and thirteen at 3.1 Msym/s (R = 34, 2
    // samples per symbol) fill the 400 MS/s plan. All are held at once and the
    // frame synchronizer releases none of them, so every wait ends at the
    // bound and all backlogs compete for issue.
    begin
      for (int c = 0; c < NC; c++) restart(c);
      for (int c = 0; c < NC; c++) pace_x2[c] = (c < 3) ? 17 : 272;
      for (int c = 0; c < NC; c++) rate(c, (c < 3) ? 2 : 34, (c < 3) ? 32 : 0);
      fork
        traffic(2000 * 17 / 2);
        begin
          repeat (200 * 17 / 2) @(posedge clk);
          for (int c = 0; c < NC; c++) header_wait(c, BAR_FROM_SOF);
        end
      join
      for (int c = 0; c < NC; c++) wait_drained(c);
      for (int c = 0; c < NC; c++) begin
        wait_on[c] = 1'b0;
        $display("  all waiting: carrier %0d deepest %0d, backlog gone %0d symbols after the barrier", c,
                 depth_max[c], drained_seq[c]);
        check(depth_max[c] <= ROOM_DEPTH && room_lost[c] == 0, $sformatf(
              "all waiting: carrier %0d deepest %0d, room kept", c, depth_max[c]));
        check(depth_at_bar[c] >= 0 && drained_seq[c] >= 0, $sformatf(
              "all waiting: carrier %0d backlog gone %0d symbols after the barrier", c, drained_seq[c]));
        release_barrier(c);
      end
      check(ovf_seen.sum() == 1 && bad_data == 0 && bad_gap == 0, "all waiting: no loss");
    end

    check(clr_bad_gen == 0, "steering clears carry the current generation");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "acquisition unit test failed");
    $finish;
  end

  // every transition of the state table, in order
  task automatic fsm_walk();
    int c = 0;
    int clr0;
    int lol0;
    int cnt0;
    localparam logic [SIR_MODE_W-1:0] M_WIDE = 4'b0001;
    localparam logic [SIR_MODE_W-1:0] M_FOUND = 4'b1000;
    localparam logic [SIR_MODE_W-1:0] M_FOUND_WIDE = 4'b1001;
    localparam logic [SIR_MODE_W-1:0] M_TRACK = 4'b1010;
    localparam logic [SIR_MODE_W-1:0] M_CR_TRACK = 4'b1110;
    restart(c);
    cr_lock[c] = 1'b0;
    repeat (2) @(posedge clk);
    expect_state(c, SIR_ACQ_SEARCH, "walk start");
    check(!wide_of(c), "search starts matched");

    // alternation of matched and wide search, stamped with the symbol that
    // ends the dwell
    feed(c, 19, 1'b0);
    check(!wide_of(c) && mode_cnt[c] == 0, "matched before the settle time");
    feed(c, 1, 1'b0);
    expect_mode(c, M_WIDE, 19 + SIR_MODE_DELAY, "wide after the settle time");
    feed(c, 20, 1'b0);
    expect_mode(c, 4'b0000, 39 + SIR_MODE_DELAY, "matched again after another settle time");
    feed(c, 20, 1'b0);
    expect_mode(c, M_WIDE, 59 + SIR_MODE_DELAY, "wide again after a third settle time");

    // search to acquire and back
    event_pulse(c, SIR_FSE_SOF, 1'b1);
    expect_state(c, SIR_ACQ_SEARCH, "stale SOF ignored");
    event_pulse(c, SIR_FSE_SOF, 1'b0);
    expect_state(c, SIR_ACQ_ACQUIRE, "SOF in search");
    check(wide_of(c), "acquire keeps the search filter before its header");
    clr0 = clr_seen[c];
    event_pulse(c, SIR_FSE_HDR_FAIL, 1'b0);
    expect_state(c, SIR_ACQ_SEARCH, "header fail in acquire");
    check(clr_seen[c] == clr0, "a failed header sends no steering clear");
    check(wide_of(c), "search keeps its filter after a failed header");

    // pending header with the wide filter: kept while pending, replaced by a
    // later decoded header, kept through a later failed one, dropped when its
    // window passes, all without a retune or a clear
    cnt0 = mode_cnt[c];
    event_pulse(c, SIR_FSE_SOF, 1'b0);
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    expect_state(c, SIR_ACQ_ACQUIRE, "pending header");
    check(mode_rx[c] == M_FOUND_WIDE && mode_cnt[c] == cnt0 + 1, "pending header keeps the search filter");
    event_pulse(c, SIR_FSE_HDR_FAIL, 1'b0);
    expect_state(c, SIR_ACQ_ACQUIRE, "a later failed header keeps the pending one");
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    expect_state(c, SIR_ACQ_ACQUIRE, "a later decoded header replaces the pending one");
    event_pulse(c, SIR_FSE_SOF_MISS, 1'b0);
    expect_state(c, SIR_ACQ_ACQUIRE, "SOF miss alone keeps the pending header");
    event_pulse(c, SIR_FSE_LOCK_LOST, 1'b0);
    expect_state(c, SIR_ACQ_SEARCH, "pending window passed");
    check(clr_seen[c] == clr0, "a passed window sends no steering clear");
    check(mode_rx[c] == M_WIDE && mode_cnt[c] == cnt0 + 2, "search after a passed window keeps its filter");

    // settle timeout in acquire
    event_pulse(c, SIR_FSE_SOF, 1'b0);
    expect_state(c, SIR_ACQ_ACQUIRE, "SOF in search again");
    evt_seq_next = 300;
    event_pulse(c, SIR_FSE_SETTLE_TO, 1'b0);
    expect_state(c, SIR_ACQ_SEARCH, "settle timeout in acquire");
    check(clr_seen[c] == clr0 + 1, "settle timeout clears the steering");
    expect_mode(c, 4'b0000, 300 + SIR_MODE_DELAY, "search after a settle timeout alternates to matched");

    // confirmation whose header fails
    clr0 = clr_seen[c];
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    event_pulse(c, SIR_FSE_SOF, 1'b0);
    expect_state(c, SIR_ACQ_ACQUIRE, "confirming SOF waits for its header");
    event_pulse(c, SIR_FSE_HDR_FAIL, 1'b0);
    expect_state(c, SIR_ACQ_SEARCH, "failed confirming header");
    check(clr_seen[c] == clr0, "failed confirming header sends no steering clear");

    // toggle to wide, then acquire to frame lock at the confirming header
    feed(c, 20, 1'b0);
    check(wide_of(c), "wide before the confirmation");
    event_pulse(c, SIR_FSE_SOF, 1'b0);
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    evt_seq_next = 4000;
    event_pulse(c, SIR_FSE_SOF, 1'b0);
    expect_state(c, SIR_ACQ_ACQUIRE, "confirming SOF");
    check(wide_of(c), "confirming frame keeps the search filter");
    evt_seq_next = 4090;
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    expect_state(c, SIR_ACQ_FRAMELOCK, "decoded confirming header");
    expect_mode(c, M_TRACK, (4090 + SIR_MODE_DELAY) % 4096,
                "frame lock: matched filter and tracking gear from the first data symbol");
    event_pulse(c, SIR_FSE_HDR_FAIL, 1'b0);
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    expect_state(c, SIR_ACQ_FRAMELOCK, "a failed header restarts the count");
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    expect_state(c, SIR_ACQ_FRAMELOCK, "two good headers without PLL lock");
    cr_lock_seq[c*SIR_SEQ_W+:SIR_SEQ_W] = 12'd1234;
    cr_lock[c] = 1'b1;
    repeat (2) @(posedge clk);
    expect_state(c, SIR_ACQ_TRACK, "good headers and PLL lock");
    expect_mode(c, M_CR_TRACK, 1234 + SIR_MODE_DELAY, "track stamped by the symbol that raised the lock");

    // loss-of-lock timer in track, stamped with the symbol that ends it
    feed(c, 30, 1'b0);
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    lol0 = lol_seen[c];
    feed(c, 49, 1'b0);
    expect_state(c, SIR_ACQ_TRACK, "track below the loss-of-lock time");
    cnt0 = next_seq[c];
    feed(c, 1, 1'b0);
    expect_state(c, SIR_ACQ_REACQ, "loss-of-lock timer");
    check(lol_seen[c] == lol0 + 1, "loss of lock pulsed");
    expect_mode(c, M_FOUND, (cnt0 + SIR_MODE_DELAY) % 4096, "reacquire: acquisition gear");

    // reacquire to frame lock, then track
    evt_seq_next = 12;
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    expect_state(c, SIR_ACQ_FRAMELOCK, "header ok in reacquire");
    expect_mode(c, M_TRACK, 12 + SIR_MODE_DELAY, "frame lock after reacquire: tracking gear");
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    expect_state(c, SIR_ACQ_TRACK, "back to track");
    expect_mode(c, M_CR_TRACK, 12 + SIR_MODE_DELAY, "track stamped by the header over an older lock");

    // hold and return, no mode change
    cnt0 = mode_cnt[c];
    feed(c, 1, 1'b1);
    expect_state(c, SIR_ACQ_HOLD, "saturated symbol in track");
    event_pulse(c, SIR_FSE_LOCK_LOST, 1'b0);
    expect_state(c, SIR_ACQ_HOLD, "lock lost ignored in hold");
    feed(c, 5, 1'b1);
    expect_state(c, SIR_ACQ_HOLD, "hold during saturation");
    feed(c, 1, 1'b0);
    expect_state(c, SIR_ACQ_TRACK, "hold returns to track");
    check(mode_cnt[c] == cnt0, "hold keeps the tracking gear");

    // hold timer
    lol0 = lol_seen[c];
    feed(c, 10, 1'b1);
    expect_state(c, SIR_ACQ_HOLD, "hold below the hold time");
    cnt0 = next_seq[c];
    feed(c, 1, 1'b1);
    expect_state(c, SIR_ACQ_REACQ, "hold timer");
    check(lol_seen[c] == lol0 + 1, "hold timeout pulses loss of lock");
    expect_mode(c, M_FOUND, (cnt0 + SIR_MODE_DELAY) % 4096, "hold timeout: acquisition gear");

    // reacquire timer
    clr0 = clr_seen[c];
    cnt0 = mode_cnt[c];
    feed(c, 29, 1'b0);
    expect_state(c, SIR_ACQ_REACQ, "reacquire below its time");
    feed(c, 1, 1'b0);
    expect_state(c, SIR_ACQ_SEARCH, "reacquire timer");
    check(clr_seen[c] == clr0 + 1, "reacquire timeout clears the steering");
    check(mode_rx[c] == 4'b0000 && mode_cnt[c] == cnt0 + 1, "search after reacquire starts matched");

    // search straight to a pending header, confirmed, lock lost
    cr_lock[c] = 1'b0;
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    expect_state(c, SIR_ACQ_ACQUIRE, "header ok in search");
    event_pulse(c, SIR_FSE_SOF, 1'b0);
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    expect_state(c, SIR_ACQ_FRAMELOCK, "confirmed after header ok in search");
    feed(c, 1, 1'b1);
    expect_state(c, SIR_ACQ_HOLD, "saturated symbol in frame lock");
    feed(c, 1, 1'b0);
    expect_state(c, SIR_ACQ_FRAMELOCK, "hold returns to frame lock");
    lol0 = lol_seen[c];
    event_pulse(c, SIR_FSE_LOCK_LOST, 1'b0);
    expect_state(c, SIR_ACQ_REACQ, "lock lost in frame lock");
    check(lol_seen[c] == lol0 + 1, "lock lost pulses loss of lock");
    cr_lock[c] = 1'b1;

    // track, lock lost
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    expect_state(c, SIR_ACQ_TRACK, "track again");
    event_pulse(c, SIR_FSE_SOF_MISS, 1'b0);
    expect_state(c, SIR_ACQ_TRACK, "SOF miss alone keeps track");
    event_pulse(c, SIR_FSE_LOCK_LOST, 1'b0);
    expect_state(c, SIR_ACQ_REACQ, "lock lost in track");

    // settle timeout in frame lock
    clr0 = clr_seen[c];
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    expect_state(c, SIR_ACQ_FRAMELOCK, "header ok in reacquire before the settle test");
    event_pulse(c, SIR_FSE_SETTLE_TO, 1'b0);
    expect_state(c, SIR_ACQ_SEARCH, "settle timeout in frame lock");
    check(clr_seen[c] == clr0 + 1, "settle timeout in frame lock clears the steering");
    check(!wide_of(c), "search after a settle timeout in frame lock starts matched");
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    event_pulse(c, SIR_FSE_SOF, 1'b0);
    event_pulse(c, SIR_FSE_HDR_OK, 1'b0);
    event_pulse(c, SIR_FSE_LOCK_LOST, 1'b0);
    expect_state(c, SIR_ACQ_REACQ, "lock lost before the restart test");

    // restart from any state goes to search without a clear or a mode event
    clr0 = clr_seen[c];
    cnt0 = mode_cnt[c];
    restart(c);
    repeat (4) @(posedge clk);
    expect_state(c, SIR_ACQ_SEARCH, "restart");
    check(clr_seen[c] == clr0, "restart sends no steering clear");
    check(mode_cnt[c] == cnt0, "restart sends no mode event");
    cr_lock[c] = 1'b0;
    evt_seq_next = 0;
  endtask

endmodule
