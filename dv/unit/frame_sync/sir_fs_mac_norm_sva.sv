// ============================================================================
// sir_fs_mac_norm_sva.sv : estimator normalisation checker
// ============================================================================

module sir_fs_mac_norm_sva #(
    parameter integer ACC_W = 44,
    parameter integer SUM_W = 24,
    parameter integer OUT_W = 24
) (
    clk,
    rst_n,
    out_valid,
    acc_re,
    acc_im,
    sum_re,
    sum_im,
    norm_acc_re,
    norm_acc_im,
    norm_sum_re,
    norm_sum_im
);

  input wire clk;
  input wire rst_n;
  input wire out_valid;
  input wire [ACC_W-1:0] acc_re;
  input wire [ACC_W-1:0] acc_im;
  input wire [SUM_W-1:0] sum_re;
  input wire [SUM_W-1:0] sum_im;
  input wire [OUT_W-1:0] norm_acc_re;
  input wire [OUT_W-1:0] norm_acc_im;
  input wire [OUT_W-1:0] norm_sum_re;
  input wire [OUT_W-1:0] norm_sum_im;

  wire [3:0] sign_in = {sum_im[SUM_W-1], sum_re[SUM_W-1], acc_im[ACC_W-1], acc_re[ACC_W-1]};
  wire [3:0] sign_out = {
    norm_sum_im[OUT_W-1], norm_sum_re[OUT_W-1], norm_acc_im[OUT_W-1], norm_acc_re[OUT_W-1]
  };

  // --------------------------------------------------------------------------
  // Scaling keeps the quadrant of both vectors
  // --------------------------------------------------------------------------
  // A sign error in the phase sum of the first pass is removed by the later
  // passes, so the estimate alone does not show it.
  a_norm_keeps_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (sign_out == $past(sign_in, 2)));

endmodule

bind sir_fs_seq sir_fs_mac_norm_sva #(
    .ACC_W(ACC_W),
    .SUM_W(SUM_W),
    .OUT_W(CD_W)
) u_sir_fs_mac_norm_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_valid  (t3_valid),
    .acc_re     (t1_acc_re),
    .acc_im     (t1_acc_im),
    .sum_re     (t1_sum_re),
    .sum_im     (t1_sum_im),
    .norm_acc_re(t3_acc_re),
    .norm_acc_im(t3_acc_im),
    .norm_sum_re(t3_sum_re),
    .norm_sum_im(t3_sum_im)
);
