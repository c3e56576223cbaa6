// ============================================================================
// sir_eq_context_sva.sv : equalizer context write-back checker
// ============================================================================

module sir_eq_context_sva (
    clk,
    rst_n,
    valid_s1,
    kill_s1,
    valid_d,
    hist_we,
    taps_we,
    errw_we
);

  input wire clk;
  input wire rst_n;
  input wire valid_s1;
  input wire kill_s1;
  input wire [7:2] valid_d;
  input wire hist_we;
  input wire taps_we;
  input wire errw_we;

  // --------------------------------------------------------------------------
  // Context stores are written only by a live item
  // --------------------------------------------------------------------------
  // A write on an idle clock repeats the last word of the carrier in stage 1,
  // so the outputs stay the same and only this check sees it.
  a_hist_write_live :
  assert property (@(posedge clk) disable iff (!rst_n) hist_we |-> (valid_s1 && !kill_s1));

  a_taps_write_live :
  assert property (@(posedge clk) disable iff (!rst_n) taps_we |-> valid_d[6]);

  a_errw_write_live :
  assert property (@(posedge clk) disable iff (!rst_n) errw_we |-> valid_d[7]);

  // --------------------------------------------------------------------------
  // Every live item writes its history back
  // --------------------------------------------------------------------------
  a_hist_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s1 && !kill_s1) |-> hist_we);

endmodule

bind sir_equalizer sir_eq_context_sva u_sir_eq_context_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid_s1(valid_s1),
    .kill_s1 (kill_s1),
    .valid_d (valid_d),
    .hist_we (hist_we),
    .taps_we (taps_we),
    .errw_we (errw_we)
);
