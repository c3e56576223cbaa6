// ============================================================================
// sir_nco_sva.sv : NCO steering and phase checker
// ============================================================================

module sir_nco_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        clear,
    input wire        steer_ret,
    input wire        steer_off,
    input wire        steer_clr,
    input wire        valid_s0,
    input wire        pending_q,
    input wire [31:0] offset_q,
    input wire [31:0] phase_q
);

  // restart clears the whole carrier
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |=> offset_q == 32'd0 && phase_q == 32'd0 && !pending_q);

  // a steering clear wins over adds in the same clock
  a_clear_wins :
  assert property (@(posedge clk) disable iff (!rst_n) steer_clr |=> offset_q == 32'd0);

  // retunes and clears always leave a marker
  a_marker_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      (steer_ret || steer_clr) && !clear |=> pending_q);

  // phase moves only on valid samples
  a_phase_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_s0 && !clear |=> $stable(phase_q));

  a_offset_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !steer_ret && !steer_off && !steer_clr && !clear |=> $stable(
      offset_q
  ));

endmodule

bind sir_nco sir_nco_sva u_sir_nco_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .steer_ret(steer_ret),
    .steer_off(steer_off),
    .steer_clr(steer_clr),
    .valid_s0 (valid_s0),
    .pending_q(pending_q),
    .offset_q (offset_q),
    .phase_q  (phase_q)
);
