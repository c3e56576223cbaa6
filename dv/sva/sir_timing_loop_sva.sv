// ============================================================================
// sir_timing_loop_sva.sv : timing loop integrator bound checker
// ============================================================================

module sir_timing_loop_sva (
    input wire             clk,
    input wire             rst_n,
    input wire [16*21-1:0] integ_q
);

  // every carrier's integrator within +-4096
  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_car
      wire signed [20:0] integ = integ_q[g*21+:21];

      a_integ_bound :
      assert property (@(posedge clk) disable iff (!rst_n) (integ <= 21'sd4096) && (integ >= -21'sd4096));
    end
  endgenerate

endmodule

bind sir_timing_loop sir_timing_loop_sva u_sir_timing_loop_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .integ_q(integ_q)
);
