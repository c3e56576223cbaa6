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
    input wire                 units_ready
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

endmodule

bind sir_fe_sched sir_fe_sched_sva #(
    .CAND_W(CAND_W)
) u_sir_fe_sched_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .decide      (decide),
    .start       (start),
    .issue       (issue),
    .prep_valid_q(prep_valid_q),
    .prep_restart(prep_restart),
    .run_dead    (run_dead),
    .run_q       (run_q),
    .run_cnt_q   (run_cnt_q),
    .cand1_q     (cand1_q),
    .cand3_q     (cand3_q),
    .acq_room    (acq_room),
    .coef_ok     (coef_ok),
    .units_ready (units_ready)
);
