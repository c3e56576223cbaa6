// ============================================================================
// sir_cic_sva.sv : CIC lane checker
// ============================================================================

module sir_cic_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire [7:0] ratio,
    input wire [7:0] count_q,
    input wire       half_q,
    input wire [4:0] valid_q,
    input wire       pair_push,
    input wire       pair_full,
    input wire       pair_empty
);

  // a pair is never pushed into a full FIFO
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pair_push |-> !pair_full);

  // restart empties the lane in one clock
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |=> count_q == 8'd0 && !half_q && valid_q == 5'd0 && pair_empty);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && ratio >= 8'd2 && $stable(
      ratio
  ) |-> count_q < ratio);

endmodule

bind sir_cic sir_cic_sva u_sir_cic_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .ratio     (ratio),
    .count_q   (count_q),
    .half_q    (half_q),
    .valid_q   (valid_q),
    .pair_push (pair_push),
    .pair_full (pair_full),
    .pair_empty(pair_empty)
);
