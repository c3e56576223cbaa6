// ============================================================================
// sir_carrier_rec_cover.sv : slip repair and skipped pilot estimates
// ============================================================================

module sir_carrier_rec_cover (
    clk,
    rst_n,
    cr_slip_valid,
    cr_skip_valid
);

  input wire clk;
  input wire rst_n;
  input wire cr_slip_valid;
  input wire cr_skip_valid;

  c_cr_slip_repaired :
  cover property (@(posedge clk) disable iff (!rst_n) cr_slip_valid);
  c_cr_pilot_skipped_sat :
  cover property (@(posedge clk) disable iff (!rst_n) cr_skip_valid);

endmodule

bind sir_carrier_rec sir_carrier_rec_cover u_sir_carrier_rec_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .cr_slip_valid(cr_slip_valid),
    .cr_skip_valid(cr_skip_valid)
);
