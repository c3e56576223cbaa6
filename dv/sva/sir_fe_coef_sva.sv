// ============================================================================
// sir_fe_coef_sva.sv : coefficient store checker
// ============================================================================

module sir_fe_coef_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        swap,
    input wire        commit,
    input wire        pending,
    input wire        sh_land_q,
    input wire [ 1:0] sh_state_q,
    input wire        want_valid,
    input wire [ 3:0] want_car,
    input wire [15:0] coef_ok,
    input wire [31:0] rf_gen,
    input wire        rf_restart_valid,
    input wire [ 3:0] rf_restart_car,
    input wire [15:0] pend_q,
    input wire [ 3:0] fm_car_q,
    input wire [ 1:0] fm_state_q,
    input wire        fm_write,
    input wire        fm_current
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_swap_locked :
  assert property (swap |-> sh_state_q == 2'd3);

  // at most one commit waits for its set, and a set has landed when taken
  a_commit_single :
  assert property (commit |-> !pending);

  a_swap_landed :
  assert property (swap |-> !sh_land_q);

  // a set is only wanted once the carrier's taps are formed
  a_want_formed :
  assert property (want_valid && !$past(want_valid) |-> coef_ok[want_car]);

  // generation of the carrier, read when the former latches its settings
  reg [1:0] latched_gen;
  always_ff @(posedge clk) begin
    if (fm_state_q == 2'd1) latched_gen <= rf_gen[fm_car_q*2+:2];
  end

  // the registered carrier test matches the direct one at every write
  wire direct_current = (rf_gen[fm_car_q*2+:2] == latched_gen) && !pend_q[fm_car_q] &&
      !(rf_restart_valid && (rf_restart_car == fm_car_q));

  a_current_direct :
  assert property (fm_write |-> fm_current == direct_current);

endmodule

bind sir_fe_coef sir_fe_coef_sva u_sir_fe_coef_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .swap            (swap),
    .commit          (commit),
    .pending         (sh_pend_q),
    .sh_land_q       (sh_land_q),
    .sh_state_q      (sh_state_q),
    .want_valid      (want_valid),
    .want_car        (want_car),
    .coef_ok         (coef_ok),
    .rf_gen          (rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .pend_q          (pend_q),
    .fm_car_q        (fm_car_q),
    .fm_state_q      (fm_state_q),
    .fm_write        (fm_write),
    .fm_current      (fm_current)
);
