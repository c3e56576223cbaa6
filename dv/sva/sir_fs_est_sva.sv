// ============================================================================
// sir_fs_est_sva.sv : estimator lane grants and datapath checker
// ============================================================================

module sir_fs_est_sva (
    clk,
    rst_n,
    p1_valid,
    vec_valid,
    st_rd_en,
    iss_valid_q,
    tail_gnt_q,
    tail_busy,
    hd_in_valid,
    hfail_valid,
    ld_valid
);

  input wire clk;
  input wire rst_n;
  input wire p1_valid;
  input wire vec_valid;
  input wire st_rd_en;
  input wire iss_valid_q;
  input wire tail_gnt_q;
  input wire tail_busy;
  input wire hd_in_valid;
  input wire hfail_valid;
  input wire ld_valid;

  // the CORDIC has one source per clock
  a_cordic_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(p1_valid && vec_valid));

  // the store is read only for an issued symbol
  a_read_issued :
  assert property (@(posedge clk) disable iff (!rst_n) st_rd_en == iss_valid_q);

  // no issue while a tail's vectoring inputs are on their way
  a_issue_held :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid_q |-> !$past(tail_busy));

  // two vectoring inputs per tail, so tails start at most every other clock
  a_tail_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tail_gnt_q |=> !tail_gnt_q);

  // one header outcome per clock, and the load values follow the header
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(hd_in_valid && hfail_valid));

  a_load_after_header :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid |-> $past(hd_in_valid));

endmodule

bind sir_fs_lane sir_fs_est_sva u_sir_fs_est_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .p1_valid   (p1_valid),
    .vec_valid  (vec_valid),
    .st_rd_en   (st_rd_en),
    .iss_valid_q(iss_valid_q),
    .tail_gnt_q (tail_gnt_q),
    .tail_busy  (tail_busy),
    .hd_in_valid(hd_in_valid),
    .hfail_valid(hfail_valid),
    .ld_valid   (ld_valid)
);
