// ============================================================================
// sir_fs_mac_norm_sva.sv : estimator normalisation checker
// ============================================================================

module sir_fs_mac_norm_sva #(
    parameter integer ACC_W = 44
) (
    clk,
    rst_n,
    norm_load,
    norm_step,
    norm_re_q,
    norm_im_q,
    norm2_re_q,
    norm2_im_q
);

  input wire clk;
  input wire rst_n;
  input wire norm_load;
  input wire norm_step;
  input wire [ACC_W-1:0] norm_re_q;
  input wire [ACC_W-1:0] norm_im_q;
  input wire [ACC_W-1:0] norm2_re_q;
  input wire [ACC_W-1:0] norm2_im_q;

  wire [3:0] sign_now = {
    norm2_im_q[ACC_W-1], norm2_re_q[ACC_W-1], norm_im_q[ACC_W-1], norm_re_q[ACC_W-1]
  };

  // --------------------------------------------------------------------------
  // Scaling keeps the quadrant of both vectors
  // --------------------------------------------------------------------------
  // A sign error in the phase sum of the first pass is removed by the later
  // passes, so the estimate alone does not show it.
  a_norm_keeps_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      (norm_step && !norm_load) |=> (sign_now == $past(sign_now)));

endmodule

bind sir_fs_mac sir_fs_mac_norm_sva #(
    .ACC_W(ACC_W)
) u_sir_fs_mac_norm_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .norm_load (norm_load),
    .norm_step (norm_step),
    .norm_re_q (norm_re_q),
    .norm_im_q (norm_im_q),
    .norm2_re_q(norm2_re_q),
    .norm2_im_q(norm2_im_q)
);
