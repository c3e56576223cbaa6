// ============================================================================
// sir_mixer_bank_sva.sv : mixer bank interface checker
// ============================================================================

module sir_mixer_bank_sva #(
    parameter integer NC = 16
) (
    input wire          clk,
    input wire          rst_n,
    input wire          smp_valid,
    input wire [NC-1:0] restart_hit,
    input wire [NC-1:0] ret_hit,
    input wire [NC-1:0] off_hit,
    input wire [NC-1:0] clr_hit,
    input wire          mix_valid,
    input wire [NC-1:0] mix_sat,
    input wire [NC-1:0] mix_retune
);

  localparam integer LATENCY = 7;

  // one output per valid input, a fixed latency later
  a_valid_out :
  assert property (@(posedge clk) disable iff (!rst_n) smp_valid |-> ##LATENCY mix_valid);

  a_invalid_out :
  assert property (@(posedge clk) disable iff (!rst_n) !smp_valid |-> ##LATENCY !mix_valid);

  a_flags_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mix_valid |-> mix_sat == {NC{1'b0}} && mix_retune == {NC{1'b0}});

  // each port addresses one carrier, and a restart drops steering
  a_one_carrier :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      ret_hit
  ) && $onehot0(
      off_hit
  ) && $onehot0(
      clr_hit
  ));

  a_restart_drops_steering :
  assert property (@(posedge clk) disable iff (!rst_n)
      (restart_hit & (ret_hit | off_hit | clr_hit)) == {NC{1'b0}});

endmodule

bind sir_mixer_bank sir_mixer_bank_sva #(
    .NC(NC)
) u_sir_mixer_bank_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .smp_valid  (smp_valid),
    .restart_hit(restart_hit),
    .ret_hit    (ret_hit),
    .off_hit    (off_hit),
    .clr_hit    (clr_hit),
    .mix_valid  (mix_valid),
    .mix_sat    (mix_sat),
    .mix_retune (mix_retune)
);
