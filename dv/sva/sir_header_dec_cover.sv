// ============================================================================
// sir_header_dec_cover.sv : header decoder results reached
// ============================================================================

module sir_header_dec_cover (
    clk,
    rst_n,
    valid_s7,
    ok_c,
    hd_out_valid,
    hd_out_ok,
    hd_out_bits,
    hd_out_ncorr
);

  input wire clk;
  input wire rst_n;
  input wire valid_s7;
  input wire ok_c;
  input wire hd_out_valid;
  input wire hd_out_ok;
  input wire [17:0] hd_out_bits;
  input wire [1:0] hd_out_ncorr;

  // corrections of decoded headers
  c_hdr_corrected_0 :
  cover property (@(posedge clk) disable iff (!rst_n) hd_out_valid && hd_out_ok && hd_out_ncorr == 2'd0);
  c_hdr_corrected_1 :
  cover property (@(posedge clk) disable iff (!rst_n) hd_out_valid && hd_out_ok && hd_out_ncorr == 2'd1);
  c_hdr_corrected_2 :
  cover property (@(posedge clk) disable iff (!rst_n) hd_out_valid && hd_out_ok && hd_out_ncorr == 2'd2);
  c_hdr_corrected_3 :
  cover property (@(posedge clk) disable iff (!rst_n) hd_out_valid && hd_out_ok && hd_out_ncorr == 2'd3);

  // failures, and headers decoded to the reserved modulation
  c_hdr_failed :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s7 && !ok_c);
  c_hdr_reserved_mod :
  cover property (@(posedge clk) disable iff (!rst_n) hd_out_valid && hd_out_ok && hd_out_bits[17:16] == 2'd3);

endmodule

bind sir_header_dec sir_header_dec_cover u_sir_header_dec_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_s7    (valid_s7),
    .ok_c        (ok_c),
    .hd_out_valid(hd_out_valid),
    .hd_out_ok   (hd_out_ok),
    .hd_out_bits (hd_out_bits),
    .hd_out_ncorr(hd_out_ncorr)
);
