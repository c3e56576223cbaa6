// ============================================================================
// sir_fe_ctx_sva.sv : context shadow checker
// ============================================================================

module sir_fe_ctx_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       swap,
    input wire       locked,
    input wire       commit,
    input wire       pending,
    input wire       ret_valid_q,
    input wire [2:0] state_q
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

endmodule

bind sir_fe_ctx sir_fe_ctx_sva u_sir_fe_ctx_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .swap       (swap),
    .locked     (locked),
    .commit     (commit),
    .pending    (pend_q),
    .ret_valid_q(ret_valid_q),
    .state_q    (state_q)
);
