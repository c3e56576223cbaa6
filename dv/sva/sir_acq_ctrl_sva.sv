// ============================================================================
// sir_acq_ctrl_sva.sv : symbol queue, issue and state machine checker
// ============================================================================

module sir_acq_ctrl_sva (
    input wire         clk,
    input wire         rst_n,
    input wire [5119:0] rf_cfg,
    input wire         rf_restart_valid,
    input wire [  3:0] rf_restart_car,
    input wire         rd_en,
    input wire [  3:0] grant_car,
    input wire [ 11:0] grant_seq,
    input wire [127:0] wr_ptr,
    input wire [127:0] rd_ptr,
    input wire [191:0] seq_q,
    input wire [191:0] bar_seq_q,
    input wire [ 15:0] bar_q,
    input wire         bar_live,
    input wire         dec_live,
    input wire         dec_hold,
    input wire         dec_free,
    input wire [  3:0] dec_car,
    input wire [ 11:0] dec_seq,
    input wire [  3:0] fs_bar_car,
    input wire [ 11:0] fs_bar_seq,
    input wire [ 63:0] flight_q,
    input wire         bend_live,
    input wire [  3:0] bend_car,
    input wire         start_live,
    input wire [  3:0] start_car,
    input wire [ 47:0] acq_state,
    input wire         acq_clr_valid,
    input wire         acq_lol_valid,
    input wire         acq_ovf_valid,
    input wire [  3:0] acq_ovf_car,
    input wire [ 31:0] rf_gen,
    input wire         acq_mode_valid,
    input wire [  3:0] acq_mode_car,
    input wire [  1:0] acq_mode_gen,
    input wire         queue_valid_w1,
    input wire [ 23:0] queue_tag_w1,
    input wire         queue_live_w1,
    input wire         iss_valid,
    input wire [ 23:0] iss_tag,
    input wire         iss_live
);

  localparam integer REGION = 128;
  localparam integer RESTART_WINDOW = 1024;
  localparam integer CFG_W = 320;
  localparam integer CFG_RATIO_LSB = 3;
  localparam integer CFG_SPSFRAC_LSB = 16;
  localparam integer CFG_STEP_LSB = 64;

  // one symbol every two clocks
  a_issue_gap :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |=> !rd_en);

  // never read an empty region
  a_issue_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> (wr_ptr[grant_car*8+:8] != rd_ptr[grant_car*8+:8]));

  // issue stops at a barrier set two or more clocks ago
  reg       bar_live_q;
  reg [3:0] bar_car_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_live_q <= 1'b0;
      bar_car_q  <= 4'd0;
    end else begin
      bar_live_q <= bar_live;
      bar_car_q  <= fs_bar_car;
    end
  end

  // A barrier holds from its arrival until its decision.
  a_bar_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    bar_live && !(rf_restart_valid && rf_restart_car == fs_bar_car) |=> bar_q[$past(fs_bar_car)]);

  // Wait budget, reference model of the stated rule in 1/1024 pair. The
  // drain per symbol is 1 - ceil((a' + 1)(b' + 1) / 256) / 1024, with a' and
  // b' the upper ten bits of ceil(2^20 / R) and ceil(2^28 / (512 + SPSFRAC)),
  // and a = 0 for R outside 2 to 128. Distances are taken on unwrapped
  // symbol indices, and every decision is checked.
  localparam longint CHARGE_REF = 49 * 1024;
  localparam longint REPLACE_REF = 2 * 1024;
  localparam longint CAP_REF = 110 * 1024;
  localparam integer REPLACE_SPAN = 35;
  localparam integer FORGET_SPAN = 2048;
  longint issued_q   [16];
  longint held_at_q  [16];
  longint left_q     [16];
  bit     held_any_q [16];
  longint need_ref;
  longint est_ref;
  longint drain_ref;
  longint dec_at;
  always_comb begin
    automatic longint ratio = longint'(rf_cfg[dec_car*CFG_W+CFG_RATIO_LSB+:8]);
    automatic longint frac = longint'(rf_cfg[dec_car*CFG_W+CFG_SPSFRAC_LSB+:8]);
    automatic longint a_table = (ratio >= 2 && ratio <= 128) ? ((64'd1 << 20) + ratio - 1) / ratio : 0;
    automatic longint b_table = ((64'd1 << 28) + 512 + frac - 1) / (512 + frac);
    automatic longint product = ((a_table >> 10) + 1) * ((b_table >> 10) + 1);
    automatic longint ahead;
    automatic longint base;
    drain_ref = 1024 - (product + 255) / 256;
    if (drain_ref < 0) drain_ref = 0;
    dec_at = issued_q[dec_car] + longint'(12'(dec_seq - seq_q[dec_car*12+:12]));
    ahead = dec_at - held_at_q[dec_car];
    base = (ahead <= REPLACE_SPAN) ? left_q[dec_car] + REPLACE_REF : left_q[dec_car] + CHARGE_REF;
    est_ref = (!held_any_q[dec_car] || ahead > FORGET_SPAN) ? 0 : base - ahead * drain_ref;
    if (est_ref < 0) est_ref = 0;
    need_ref = est_ref + CHARGE_REF + (dec_free ? CHARGE_REF : 0);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 16; k++) begin
        issued_q[k]   <= 0;
        held_at_q[k]  <= 0;
        left_q[k]     <= 0;
        held_any_q[k] <= 1'b0;
      end
    end else begin
      if (rd_en) issued_q[grant_car] <= issued_q[grant_car] + 1;
      if (dec_live && dec_hold) begin
        held_at_q[dec_car]  <= dec_at;
        left_q[dec_car]     <= est_ref;
        held_any_q[dec_car] <= 1'b1;
      end
      if (rf_restart_valid) begin
        issued_q[rf_restart_car]   <= 0;
        held_any_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  a_budget_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_live && (need_ref <= CAP_REF) |-> dec_hold);
  a_budget_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_live && (need_ref > CAP_REF) |-> !dec_hold);

  // A held wait ends at its release, or once the carrier has been held for 56
  // of its symbol periods, 7 R (512 + SPSFRAC) / 16 clocks, by the request clock.
  int         waited_q [16];
  reg [ 15:0] expired_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired_q <= 16'd0;
      for (int k = 0; k < 16; k++) waited_q[k] <= 0;
    end else begin
      for (int k = 0; k < 16; k++) begin
        automatic bit held = bar_q[k] && seq_q[k*12+:12] == bar_seq_q[k*12+:12];
        automatic int limit = int'(rf_cfg[k*CFG_W+CFG_RATIO_LSB+:8]) *
                              (512 + int'(rf_cfg[k*CFG_W+CFG_SPSFRAC_LSB+:8])) * 7 / 16;
        expired_q[k] <= held && waited_q[k] >= limit;
        if (!held || (rf_restart_valid && rf_restart_car == k)) waited_q[k] <= 0;
        else waited_q[k] <= waited_q[k] + 1;
      end
    end
  end

  // The expired carrier then waits for its grant among up to 16 requesters,
  // two clocks each.
  generate
    for (genvar k = 0; k < 16; k++) begin : g_wait
      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        waited_q[k] <= int'(rf_cfg[k*CFG_W+CFG_RATIO_LSB+:8]) *
                       (512 + int'(rf_cfg[k*CFG_W+CFG_SPSFRAC_LSB+:8])) * 7 / 16 + 2 * 16 + 2);
    end
  endgenerate

  a_issue_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_en && !(bar_live_q && bar_car_q == grant_car) && !expired_q[grant_car] |->
      !(bar_q[grant_car] && (grant_seq == bar_seq_q[grant_car*12+:12])));

  // a barrier must name a symbol that is not issued before it takes effect
  wire [11:0] bar_ahead = fs_bar_seq - seq_q[fs_bar_car*12+:12];
  a_barrier_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    bar_live |-> !bar_ahead[11] && !(rd_en && grant_car == fs_bar_car && grant_seq == fs_bar_seq));
  a_barrier_ahead_next :
  assert property (@(posedge clk) disable iff (!rst_n) bar_live ##1 rd_en |-> !(grant_car == $past(
      fs_bar_car
  ) && grant_seq == $past(
      fs_bar_seq
  )));

  // bursts in flight never go below zero
  a_flight_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    bend_live && !(start_live && start_car == bend_car) |-> (flight_q[bend_car*4+:4] != 4'd0));

  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_car
      wire [7:0] count = wr_ptr[g*8+:8] - rd_ptr[g*8+:8];
      reg  [3:0] since_q;

      // at most one symbol of a carrier every 8 clocks
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          since_q <= 4'd15;
        end else if (rd_en && grant_car == g) begin
          since_q <= 4'd1;
        end else if (since_q != 4'd15) begin
          since_q <= since_q + 1'b1;
        end
      end

      a_carrier_gap :
      assert property (@(posedge clk) disable iff (!rst_n)
        rd_en && grant_car == g |-> since_q >= 4'd8);
      a_count_bound :
      assert property (@(posedge clk) disable iff (!rst_n) count <= 8'(REGION));

      // A carrier is in the plan while enabled with 2 or more samples per
      // symbol and at most 50 Msym/s, 425 MHz x STEP / (4 R) <= 50 MHz.
      wire [25:0] step = rf_cfg[g*CFG_W+CFG_STEP_LSB+:26];
      wire [7:0] ratio = rf_cfg[g*CFG_W+CFG_RATIO_LSB+:8];
      wire in_plan = rf_cfg[g*CFG_W] && (step <= 26'(1 << 24)) &&
                     (40'(step) * 40'd17 <= 40'(ratio) << 27);

      // restart window, SIR_RESTART_GUARD clocks from the restart pulse
      reg [10:0] window_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_q <= 11'd0;
        end else if (rf_restart_valid && rf_restart_car == g) begin
          window_q <= 11'(RESTART_WINDOW);
        end else if (window_q != 11'd0) begin
          window_q <= window_q - 1'b1;
        end
      end

      // no symbol-queue overflow at an accepted plan
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
        acq_ovf_valid && acq_ovf_car == g && window_q == 11'd0 |-> !in_plan);

      // deepest fill, in symbol pairs, kept across resets
      int deepest = 0;
      always @(posedge clk) begin
        if (rst_n && int'(count) > deepest) deepest <= int'(count);
      end

      final begin
        if ($test$plusargs("sir_probe")) begin
          $display("SIR_PROBE squeue carrier=%0d deepest=%0d size=%0d", g, deepest, REGION);
        end
      end

      a_state_legal :
      assert property (@(posedge clk) disable iff (!rst_n) acq_state[g*3+:3] <= 3'd5);
    end
  endgenerate

  // pulses are never X after reset
  a_pulses_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {acq_clr_valid, acq_lol_valid, acq_ovf_valid, rd_en, acq_mode_valid}
  ));

  // a mode event carries its carrier's current generation, except one that
  // meets the carrier's restart and is dropped by the receivers
  a_mode_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_mode_valid && !(rf_restart_valid && rf_restart_car == acq_mode_car) |->
      acq_mode_gen == rf_gen[acq_mode_car*2+:2]);

  // A timing output or an issued symbol can carry an old generation in the
  // clock of its carrier's restart. The queue input and the symbol counts of
  // the state machines never take such an item.
  wire [3:0] queue_car = queue_tag_w1[3:0];
  wire [3:0] iss_car = iss_tag[3:0];
  wire queue_stale = (queue_tag_w1[5:4] != rf_gen[queue_car*2+:2]) ||
                     (rf_restart_valid && rf_restart_car == queue_car);
  wire iss_stale = (iss_tag[5:4] != rf_gen[iss_car*2+:2]) ||
                   (rf_restart_valid && rf_restart_car == iss_car);

  a_queue_drops_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_valid_w1 && queue_stale |-> !queue_live_w1);
  a_queue_takes_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_valid_w1 && !queue_stale |-> queue_live_w1);
  a_count_drops_stale :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid && iss_stale |-> !iss_live);

endmodule

bind sir_acq_ctrl sir_acq_ctrl_sva u_sir_acq_ctrl_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_cfg          (rf_cfg),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .rd_en           (u_issue.rd_en),
    .grant_car       (u_issue.grant_car),
    .grant_seq       (u_issue.grant_seq),
    .wr_ptr          (u_issue.wr_ptr),
    .rd_ptr          (u_issue.rd_ptr_q),
    .seq_q           (u_issue.seq_q),
    .bar_seq_q       (u_issue.bar_seq_q),
    .bar_q           (u_issue.bar_q),
    .bar_live        (u_issue.bar_live),
    .dec_live        (u_issue.live_d4),
    .dec_hold        (u_issue.hold_d4),
    .dec_free        (u_issue.free_d4),
    .dec_car         (u_issue.car_d4),
    .dec_seq         (u_issue.seq_d4),
    .fs_bar_car      (fs_bar_car),
    .fs_bar_seq      (fs_bar_seq),
    .flight_q        (u_queue.flight_q),
    .bend_live       (u_queue.bend_live),
    .bend_car        (u_queue.bend_car_w1),
    .start_live      (u_queue.start_live),
    .start_car       (fe_start_car),
    .acq_state       (acq_state),
    .acq_clr_valid   (acq_clr_valid),
    .acq_lol_valid   (acq_lol_valid),
    .acq_ovf_valid   (acq_ovf_valid),
    .acq_ovf_car     (acq_ovf_car),
    .rf_gen          (rf_gen),
    .acq_mode_valid  (acq_mode_valid),
    .acq_mode_car    (acq_mode_car),
    .acq_mode_gen    (acq_mode_gen),
    .queue_valid_w1  (u_queue.valid_w1),
    .queue_tag_w1    (u_queue.tag_w1),
    .queue_live_w1   (u_queue.live_w1),
    .iss_valid       (iss_valid),
    .iss_tag         (iss_tag),
    .iss_live        (iss_live)
);
