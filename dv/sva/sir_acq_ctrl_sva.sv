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
    input wire [ 95:0] budget,
    input wire         bar_live,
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
  localparam integer HOLD_MAX = 48;
  localparam integer REFILL = 20;
  localparam integer RESTART_WINDOW = 1024;
  localparam integer CFG_W = 320;
  localparam integer CFG_RATIO_LSB = 3;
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

  // Unless the wait budget was empty by the request clock. The budget holds
  // HOLD_MAX pairs, loses one per pair written while held and gains one per
  // REFILL pairs written while not held.
  reg [127:0] wr_last_q;
  reg [ 15:0] expired_q;
  int         budget_q [16];
  int         unheld_q [16];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_last_q <= '0;
      expired_q <= 16'd0;
      for (int k = 0; k < 16; k++) begin
        budget_q[k] <= HOLD_MAX;
        unheld_q[k] <= 0;
      end
    end else begin
      wr_last_q <= wr_ptr;
      for (int k = 0; k < 16; k++) begin
        automatic bit held = bar_q[k] && seq_q[k*12+:12] == bar_seq_q[k*12+:12];
        automatic bit wrote = wr_ptr[k*8+:8] != wr_last_q[k*8+:8];
        automatic int left = budget_q[k] - int'(wrote && held && budget_q[k] > 0);
        expired_q[k] <= (left == 0);
        if (rf_restart_valid && rf_restart_car == k) begin
          budget_q[k]       <= HOLD_MAX;
          unheld_q[k]       <= 0;
          wr_last_q[k*8+:8] <= 8'd0;
        end else if (wrote && held) begin
          budget_q[k] <= left;
        end else if (wrote) begin
          unheld_q[k] <= (unheld_q[k] + 1) % REFILL;
          if (unheld_q[k] == REFILL - 1 && budget_q[k] < HOLD_MAX) budget_q[k] <= budget_q[k] + 1;
        end
      end
    end
  end

  // the controller's budget follows the rule, so waits close together never
  // add more than HOLD_MAX pairs of backlog
  generate
    for (genvar k = 0; k < 16; k++) begin : g_budget
      a_wait_budget :
      assert property (@(posedge clk) disable iff (!rst_n)
        int'(budget[k*6+:6]) == budget_q[k] && budget_q[k] <= HOLD_MAX);
    end
  endgenerate

  // Every header wait ends within HOLD_MAX pairs written while held. The
  // expired carrier then waits for its grant among up to 16 requesters, two
  // clocks each, in which a 50 Msym/s carrier writes up to 4 more pairs.
  int wait_q[16];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 16; k++) wait_q[k] <= 0;
    end else begin
      for (int k = 0; k < 16; k++) begin
        automatic bit held = bar_q[k] && seq_q[k*12+:12] == bar_seq_q[k*12+:12];
        automatic bit wrote = wr_ptr[k*8+:8] != wr_last_q[k*8+:8];
        if (!held || (rf_restart_valid && rf_restart_car == k)) wait_q[k] <= 0;
        else if (wrote) wait_q[k] <= wait_q[k] + 1;
      end
    end
  end
  generate
    for (genvar k = 0; k < 16; k++) begin : g_wait
      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_q[k] <= HOLD_MAX + 4);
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
    .budget          (u_issue.budget_q),
    .bar_live        (u_issue.bar_live),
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
