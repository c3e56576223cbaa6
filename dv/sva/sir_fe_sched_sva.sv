// ============================================================================
// sir_fe_sched_sva.sv : burst scheduler checker
// ============================================================================

module sir_fe_sched_sva #(
    parameter integer CAND_W = 13
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 decide,
    input wire                 start,
    input wire                 issue,
    input wire                 prep_valid_q,
    input wire                 prep_restart,
    input wire                 run_dead,
    input wire                 run_q,
    input wire [          4:0] run_cnt_q,
    input wire [16*CAND_W-1:0] cand1_q,
    input wire [   CAND_W-1:0] cand3_q,
    input wire [         15:0] acq_room,
    input wire [         15:0] coef_ok,
    input wire                 units_ready,
    input wire [         31:0] rf_gen,
    input wire                 rf_restart_valid,
    input wire [          3:0] rf_restart_car,
    input wire                 tim_mode_valid,
    input wire [          3:0] tim_mode_car,
    input wire [          1:0] tim_mode_gen,
    input wire [          7:0] tim_mode_burst,
    input wire                 tim_mode_wide,
    input wire [          3:0] cand_car,
    input wire [          3:0] prep_car_q,
    input wire                 prep_wide_q,
    input wire                 run_wide_q
);

  localparam integer FILL_W = CAND_W - 5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // reference pick: fullest eligible carrier, lowest index on a tie
  function automatic logic [CAND_W-1:0] fullest(input logic [16*CAND_W-1:0] cands);
    logic [CAND_W-1:0] best;
    best = '0;
    for (int k = 0; k < 16; k++) begin
      if (cands[k*CAND_W+CAND_W-1] && (!best[CAND_W-1] ||
          cands[k*CAND_W+:FILL_W] > best[FILL_W-1:0])) begin
        best = cands[k*CAND_W+:CAND_W];
      end
    end
    return best;
  endfunction

  logic [CAND_W-1:0] expect_pick;
  assign expect_pick = fullest($past(cand1_q, 2));

  a_fullest :
  assert property (##3 1'b1 |-> cand3_q[CAND_W-1] == expect_pick[CAND_W-1] &&
                   (!expect_pick[CAND_W-1] || cand3_q == expect_pick));

  // eligibility as sampled by the first selector stage
  logic [15:0] room_d[1:3];
  logic [15:0] ok_d  [1:3];
  always_ff @(posedge clk) begin
    room_d[1] <= acq_room;
    ok_d[1]   <= coef_ok;
    for (int i = 2; i <= 3; i++) begin
      room_d[i] <= room_d[i-1];
      ok_d[i]   <= ok_d[i-1];
    end
  end

  a_room_at_pick :
  assert property (##3 decide |-> room_d[3][cand3_q[FILL_W+:4]] && ok_d[3][cand3_q[FILL_W+:4]]);

  a_one_prep :
  assert property (decide |-> !prep_valid_q);

  a_start_ready :
  assert property (start |-> prep_valid_q && units_ready);

  a_issue_run :
  assert property (issue |-> run_q);

  // A burst prepared two clocks before the last issue of a full burst starts
  // in the clock of that issue, whatever contexts and sets it needs.
  a_no_bubble :
  assert property (issue && run_cnt_q == 5'd31 && !run_dead && prep_valid_q && !prep_restart &&
                   $past(
      prep_valid_q
  ) && $past(
      prep_valid_q, 2
  ) |-> start);

  c_no_bubble :
  cover property (issue && run_cnt_q == 5'd31 && start);

  // ==========================================================================
  // Filter choice
  // ==========================================================================
  // Own copy of the mode rule: bursts started since the restart, one pending
  // event of the current generation, due from its burst index on within half
  // of the 256 counts.
  logic [7:0] m_count  [16];
  logic       m_pend   [16];
  logic [1:0] m_gen    [16];
  logic [7:0] m_burst  [16];
  logic       m_wide   [16];
  logic       m_cur    [16];
  logic [7:0] m_ahead;
  logic       m_due;
  logic       m_expect;

  always_comb begin
    m_ahead  = m_count[cand_car] - m_burst[cand_car];
    m_due    = m_pend[cand_car] && m_gen[cand_car] == rf_gen[cand_car*2+:2] && m_ahead < 8'd128;
    m_expect = m_due ? m_wide[cand_car] : m_cur[cand_car];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 16; k++) begin
        m_count[k] <= '0;
        m_pend[k]  <= 1'b0;
        m_gen[k]   <= '0;
        m_burst[k] <= '0;
        m_wide[k]  <= 1'b0;
        m_cur[k]   <= 1'b0;
      end
    end else begin
      if (start) m_count[prep_car_q] <= m_count[prep_car_q] + 8'd1;
      if (decide && m_due) begin
        m_cur[cand_car]  <= m_wide[cand_car];
        m_pend[cand_car] <= 1'b0;
      end
      if (tim_mode_valid && tim_mode_gen == rf_gen[tim_mode_car*2+:2]) begin
        m_pend[tim_mode_car]  <= 1'b1;
        m_gen[tim_mode_car]   <= tim_mode_gen;
        m_burst[tim_mode_car] <= tim_mode_burst;
        m_wide[tim_mode_car]  <= tim_mode_wide;
      end
      if (rf_restart_valid) begin
        m_count[rf_restart_car] <= '0;
        m_pend[rf_restart_car]  <= 1'b0;
        m_cur[rf_restart_car]   <= 1'b0;
      end
    end
  end

  a_choice_mode :
  assert property (decide |=> prep_wide_q == $past(m_expect));

  // clocks since the fe_start pulse of each carrier's last burst, so that an
  // event sent up to 6 clocks after that pulse still meets the next decision
  logic [3:0] m_since[16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 16; k++) m_since[k] <= 4'd15;
    end else begin
      for (int k = 0; k < 16; k++) begin
        if (start && prep_car_q == k[3:0]) m_since[k] <= 4'd0;
        else if (m_since[k] != 4'd15) m_since[k] <= m_since[k] + 4'd1;
      end
    end
  end

  a_decide_spacing :
  assert property (decide |-> m_since[cand_car] >= 4'd7);

  // a burst keeps the set chosen at its decision
  a_choice_start :
  assert property (start |=> run_wide_q == $past(prep_wide_q));

  a_choice_held :
  assert property (run_q && !start |=> $stable(run_wide_q));

  c_choice_late :
  cover property (decide && m_due && m_ahead != 8'd0);

endmodule

bind sir_fe_sched sir_fe_sched_sva #(
    .CAND_W(CAND_W)
) u_sir_fe_sched_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .decide          (decide),
    .start           (start),
    .issue           (issue),
    .prep_valid_q    (prep_valid_q),
    .prep_restart    (prep_restart),
    .run_dead        (run_dead),
    .run_q           (run_q),
    .run_cnt_q       (run_cnt_q),
    .cand1_q         (cand1_q),
    .cand3_q         (cand3_q),
    .acq_room        (acq_room),
    .coef_ok         (coef_ok),
    .units_ready     (units_ready),
    .rf_gen          (rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .tim_mode_valid  (tim_mode_valid),
    .tim_mode_car    (tim_mode_car),
    .tim_mode_gen    (tim_mode_gen),
    .tim_mode_burst  (tim_mode_burst),
    .tim_mode_wide   (tim_mode_wide),
    .cand_car        (cand_car),
    .prep_car_q      (prep_car_q),
    .prep_wide_q     (prep_wide_q),
    .run_wide_q      (run_wide_q)
);
