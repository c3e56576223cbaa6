// ============================================================================
// sir_fe_inbuf_sva.sv : input buffer pointer checker
// ============================================================================

module sir_fe_inbuf_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       accept,
    input wire       rd_go,
    input wire [3:0] rd_car,
    input wire [7:0] rd_fill,
    input wire [7:0] in_fill,
    input wire [7:0] rd_avail
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // never read an empty region, never write a full one
  a_no_underflow :
  assert property (rd_go |-> rd_fill != 8'd0);

  a_fill_bound :
  assert property (in_fill <= 8'd128);

  a_no_overwrite :
  assert property (accept |-> in_fill < 8'd128);

  // reserved pairs never exceed stored pairs
  a_reserve_bound :
  assert property (rd_avail <= rd_fill);

endmodule

bind sir_fe_inbuf sir_fe_inbuf_sva u_sir_fe_inbuf_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .accept  (accept),
    .rd_go   (rd_go),
    .rd_car  (rd_car),
    .rd_fill (wr_ptr_q[rd_car] - rd_ptr_q[rd_car]),
    .in_fill (in_fill),
    .rd_avail(wr_ptr_q[rd_car] - res_ptr_q[rd_car])
);
