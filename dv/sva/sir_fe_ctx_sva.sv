// ============================================================================
// sir_fe_ctx_sva.sv : context shadow checker
// ============================================================================

module sir_fe_ctx_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        swap,
    input wire        locked,
    input wire        commit,
    input wire        pending,
    input wire        ret_valid_q,
    input wire [ 2:0] state_q,
    input wire [31:0] rf_gen,
    input wire        rf_restart_valid,
    input wire [ 3:0] rf_restart_car,
    input wire [ 3:0] key_car_q,
    input wire [ 1:0] key_gen_q,
    input wire        store_ok
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a carrier boundary only meets a shadow committed to it
  a_swap_locked :
  assert property (swap |-> locked);

  // at most one commit waits for its line
  a_commit_single :
  assert property (commit |-> !pending);

  // the line of a committed burst has landed before its first sample
  a_swap_landed :
  assert property (swap |-> !ret_valid_q);

  // a committed shadow is taken within a bounded time
  int lock_clocks;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lock_clocks <= 0;
    else lock_clocks <= locked ? lock_clocks + 1 : 0;
  end

  a_lock_progress :
  assert property (lock_clocks < 256);

  a_state_legal :
  assert property (state_q <= 3'd4);

  // the registered store test matches the direct one, except that a key
  // whose carrier restarted one clock earlier is never stored
  wire key_restart = rf_restart_valid && (rf_restart_car == key_car_q);
  wire direct_store = (state_q == 3'd4) && (rf_gen[key_car_q*2+:2] == key_gen_q) && !key_restart;
  wire key_restart_before = $past(rf_restart_valid) && ($past(rf_restart_car) == key_car_q);

  a_store_direct :
  assert property (store_ok |-> direct_store);

  a_store_taken :
  assert property (direct_store && !key_restart_before |-> store_ok);

endmodule

bind sir_fe_ctx sir_fe_ctx_sva u_sir_fe_ctx_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .swap            (swap),
    .locked          (locked),
    .commit          (commit),
    .pending         (pend_q),
    .ret_valid_q     (ret_valid_q),
    .state_q         (state_q),
    .rf_gen          (rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .key_car_q       (key_car_q),
    .key_gen_q       (key_gen_q),
    .store_ok        (store_ok)
);
