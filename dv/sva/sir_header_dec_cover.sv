// ============================================================================
// sir_header_dec_cover.sv : header decoder results reached
// ============================================================================

module sir_header_dec_cover (
    clk,
    rst_n,
    valid_s7,
    locator_ok_c,
    mod_ok_c,
    hd_out_valid,
    hd_out_ok,
    hd_out_ncorr
);

  input wire clk;
  input wire rst_n;
  input wire valid_s7;
  input wire locator_ok_c;
  input wire mod_ok_c;
  input wire hd_out_valid;
  input wire hd_out_ok;
  input wire [1:0] hd_out_ncorr;

  // corrections of accepted headers
  c_hdr_corrected_0 :
  cover property (@(posedge clk) disable iff (!rst_n) hd_out_valid && hd_out_ok && hd_out_ncorr == 2'd0);
  c_hdr_corrected_1 :
  cover property (@(posedge clk) disable iff (!rst_n) hd_out_valid && hd_out_ok && hd_out_ncorr == 2'd1);
  c_hdr_corrected_2 :
  cover property (@(posedge clk) disable iff (!rst_n) hd_out_valid && hd_out_ok && hd_out_ncorr == 2'd2);
  c_hdr_corrected_3 :
  cover property (@(posedge clk) disable iff (!rst_n) hd_out_valid && hd_out_ok && hd_out_ncorr == 2'd3);

  // refusals, told apart in the last stage before the output register
  c_hdr_failed :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s7 && !locator_ok_c);
  c_hdr_reserved_mod :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s7 && locator_ok_c && !mod_ok_c);

endmodule

bind sir_header_dec sir_header_dec_cover u_sir_header_dec_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_s7    (valid_s7),
    .locator_ok_c(locator_ok_c),
    .mod_ok_c    (mod_ok_c),
    .hd_out_valid(hd_out_valid),
    .hd_out_ok   (hd_out_ok),
    .hd_out_ncorr(hd_out_ncorr)
);
