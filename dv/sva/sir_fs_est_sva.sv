// ============================================================================
// sir_fs_est_sva.sv : estimator lane grants and datapath checker
// ============================================================================

module sir_fs_est_sva (
    clk,
    rst_n,
    sym_valid,
    vec_valid,
    st_rd_en,
    iss_valid_q,
    tail_gnt_q,
    tail_busy
);

  input wire clk;
  input wire rst_n;
  input wire sym_valid;
  input wire vec_valid;
  input wire st_rd_en;
  input wire iss_valid_q;
  input wire tail_gnt_q;
  input wire tail_busy;

  // the CORDIC has one source per clock, the vectoring inputs one clock late
  a_cordic_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(sym_valid && $past(vec_valid)));

  // the store is read only for an issued symbol
  a_read_issued :
  assert property (@(posedge clk) disable iff (!rst_n) st_rd_en == iss_valid_q);

  // no issue while a tail's vectoring inputs are on their way
  a_issue_held :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid_q |-> !$past(tail_busy));

  // two vectoring inputs per tail, so tails start at most every other clock
  a_tail_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tail_gnt_q |=> !tail_gnt_q);

endmodule

bind sir_fs_lane sir_fs_est_sva u_sir_fs_est_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .sym_valid  (sym_valid),
    .vec_valid  (vec_valid),
    .st_rd_en   (st_rd_en),
    .iss_valid_q(iss_valid_q),
    .tail_gnt_q (tail_gnt_q),
    .tail_busy  (tail_busy)
);

module sir_fs_commit_sva (
    clk,
    rst_n,
    hd_ok,
    hfail_ok,
    ld_ok
);

  input wire clk;
  input wire rst_n;
  input wire [1:0] hd_ok;
  input wire [1:0] hfail_ok;
  input wire [1:0] ld_ok;

  // one header outcome per lane and clock, and the load values follow the
  // header of their lane
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) (hd_ok & hfail_ok) == 2'b00);

  a_load_after_header :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_ok & ~$past(hd_ok, 2)) == 2'b00);

endmodule

bind sir_fs_est sir_fs_commit_sva u_sir_fs_commit_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .hd_ok   (hd_ok),
    .hfail_ok(hfail_ok),
    .ld_ok   (ld_ok)
);
