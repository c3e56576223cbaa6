// ============================================================================
// sir_header_dec_sva.sv : header decoder pipeline and result checker
// ============================================================================

module sir_header_dec_sva #(
    parameter integer LATENCY = 8
) (
    input wire        clk,
    input wire        rst_n,
    input wire        hd_in_valid,
    input wire [ 3:0] hd_in_car,
    input wire [ 1:0] hd_in_gen,
    input wire [35:0] hd_in_bits,
    input wire        hd_out_valid,
    input wire [ 3:0] hd_out_car,
    input wire [ 1:0] hd_out_gen,
    input wire        hd_out_ok,
    input wire [17:0] hd_out_bits,
    input wire [ 1:0] hd_out_ncorr,
    input wire [35:0] hd_out_code,
    input wire        valid_s7,
    input wire        ok_c,
    input wire [ 2:0] deg_s7,
    input wire [ 2:0] len_s7,
    input wire [ 5:0] nroots_c
);

  // fixed latency, nothing lost or added
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) hd_in_valid |-> ##LATENCY hd_out_valid);
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) hd_out_valid |-> $past(
      hd_in_valid, LATENCY
  ));

  // tag and word travel with the header
  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) hd_out_valid |-> (hd_out_car == $past(
      hd_in_car, LATENCY
  )) && (hd_out_gen == $past(
      hd_in_gen, LATENCY
  )));
  a_bits_of_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_out_valid |-> hd_out_bits == hd_out_code[35:18]);

  // failure returns the word unchanged, success flips exactly ncorr bits
  a_fail_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_out_valid && !hd_out_ok |->
      (hd_out_ncorr == 2'd0) && (hd_out_code == $past(
      hd_in_bits, LATENCY
  )));
  a_ok_distance :
  assert property (@(posedge clk) disable iff (!rst_n) hd_out_valid && hd_out_ok |-> $countones(
      hd_out_code ^ $past(hd_in_bits, LATENCY)
  ) == hd_out_ncorr);

  // a correction always has as many roots as the locator degree
  a_roots_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s7 && ok_c |-> (nroots_c == {3'd0, deg_s7}) && (deg_s7 == len_s7) &&
                           (len_s7 <= 3'd3));

endmodule

bind sir_header_dec sir_header_dec_sva u_sir_header_dec_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .hd_in_valid (hd_in_valid),
    .hd_in_car   (hd_in_car),
    .hd_in_gen   (hd_in_gen),
    .hd_in_bits  (hd_in_bits),
    .hd_out_valid(hd_out_valid),
    .hd_out_car  (hd_out_car),
    .hd_out_gen  (hd_out_gen),
    .hd_out_ok   (hd_out_ok),
    .hd_out_bits (hd_out_bits),
    .hd_out_ncorr(hd_out_ncorr),
    .hd_out_code (hd_out_code),
    .valid_s7    (valid_s7),
    .ok_c        (ok_c),
    .deg_s7      (deg_s7),
    .len_s7      (len_s7),
    .nroots_c    (nroots_c)
);
