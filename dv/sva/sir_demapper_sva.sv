// ============================================================================
// sir_demapper_sva.sv : demapper output and state checker
// ============================================================================

module sir_demapper_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        dm_valid,
    input wire [17:0] dm_llr,
    input wire [ 1:0] dm_nllr,
    input wire        dm_skip_valid,
    input wire [ 2:0] hard_s18,
    input wire        out_live,
    input wire        use_hdr,
    input wire        use_sym,
    input wire        skip
);

  function automatic logic llr_good(input logic [5:0] llr, input logic hard);
    return (llr != 6'd0) && (llr[5] == hard) && (llr != 6'b100000);
  endfunction

  // every LLR is nonzero, within +-31 and has the sign of the hard decision
  a_llr0_sign :
  assert property (@(posedge clk) disable iff (!rst_n) dm_valid |-> llr_good(
      dm_llr[5:0], $past(hard_s18[0])
  ));
  a_llr1_sign :
  assert property (@(posedge clk) disable iff (!rst_n) dm_valid && (dm_nllr >= 2'd2) |-> llr_good(
      dm_llr[11:6], $past(hard_s18[1])
  ));
  a_llr2_sign :
  assert property (@(posedge clk) disable iff (!rst_n) dm_valid && (dm_nllr == 2'd3) |-> llr_good(
      dm_llr[17:12], $past(hard_s18[2])
  ));

  // slots above the count are zero, the count is 1 to 3
  a_nllr_range :
  assert property (@(posedge clk) disable iff (!rst_n) dm_valid |-> dm_nllr != 2'd0);
  a_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      dm_valid |-> ((dm_nllr >= 2'd2) || (dm_llr[11:6] == 6'd0)) &&
                   ((dm_nllr == 2'd3) || (dm_llr[17:12] == 6'd0)));

  // one variance step per item at most, a skip is never also an update
  a_step_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({use_hdr, use_sym, skip}));
  a_skip_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) skip |=> dm_skip_valid);
  a_valid_from_live :
  assert property (@(posedge clk) disable iff (!rst_n) dm_valid |-> $past(out_live));

endmodule

bind sir_demapper sir_demapper_sva u_sir_demapper_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .dm_valid     (dm_valid),
    .dm_llr       (dm_llr),
    .dm_nllr      (dm_nllr),
    .dm_skip_valid(dm_skip_valid),
    .hard_s18     (hard_s18),
    .out_live     (out_live),
    .use_hdr      (use_hdr),
    .use_sym      (use_sym),
    .skip         (skip)
);
