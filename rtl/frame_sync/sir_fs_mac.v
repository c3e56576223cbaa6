// ============================================================================
// sir_fs_mac.v : complex multiply-accumulate and vector normalisation
// ============================================================================

module sir_fs_mac #(
    parameter integer R_W   = 18,
    parameter integer SUM_W = 24,
    parameter integer ACC_W = 44,
    parameter integer FIT_W = 22,
    parameter integer OUT_W = 24
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             mul_valid,
    input  wire [  R_W-1:0] a_re,
    input  wire [  R_W-1:0] a_im,
    input  wire [  R_W-1:0] b_re,
    input  wire [  R_W-1:0] b_im,
    input  wire [SUM_W-1:0] sum_re,
    input  wire [SUM_W-1:0] sum_im,
    input  wire             norm_load,
    input  wire             norm_step,
    output wire [ACC_W-1:0] acc_re,
    output wire [OUT_W-1:0] norm_acc_re,
    output wire [OUT_W-1:0] norm_acc_im,
    output wire [OUT_W-1:0] norm_sum_re,
    output wire [OUT_W-1:0] norm_sum_im,
    output wire             norm_done
);

  // --------------------------------------------------------------------------
  // a times conj(b), one product per clock
  // --------------------------------------------------------------------------
  reg             m1_valid;
  reg [2*R_W-1:0] m1_rr;
  reg [2*R_W-1:0] m1_ii;
  reg [2*R_W-1:0] m1_ir;
  reg [2*R_W-1:0] m1_ri;
  reg             m2_valid;
  reg [  2*R_W:0] m2_re;
  reg [  2*R_W:0] m2_im;
  reg [ACC_W-1:0] acc_re_q;
  reg [ACC_W-1:0] acc_im_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid <= 1'b0;
      m2_valid <= 1'b0;
    end else begin
      m1_valid <= mul_valid;
      m2_valid <= m1_valid;
    end
  end

  always @(posedge clk) begin
    m1_rr <= $signed(a_re) * $signed(b_re);
    m1_ii <= $signed(a_im) * $signed(b_im);
    m1_ir <= $signed(a_im) * $signed(b_re);
    m1_ri <= $signed(a_re) * $signed(b_im);
    m2_re <= {m1_rr[2*R_W-1], m1_rr} + {m1_ii[2*R_W-1], m1_ii};
    m2_im <= {m1_ir[2*R_W-1], m1_ir} - {m1_ri[2*R_W-1], m1_ri};
    if (clear) begin
      acc_re_q <= {ACC_W{1'b0}};
      acc_im_q <= {ACC_W{1'b0}};
    end else if (m2_valid) begin
      acc_re_q <= acc_re_q + {{(ACC_W - 2 * R_W - 1) {m2_re[2*R_W]}}, m2_re};
      acc_im_q <= acc_im_q + {{(ACC_W - 2 * R_W - 1) {m2_im[2*R_W]}}, m2_im};
    end
  end

  // --------------------------------------------------------------------------
  // Normalisation, one bit per clock
  // --------------------------------------------------------------------------
  reg [ACC_W-1:0] norm_re_q;
  reg [ACC_W-1:0] norm_im_q;
  reg [ACC_W-1:0] norm2_re_q;
  reg [ACC_W-1:0] norm2_im_q;

  function automatic fits(input [ACC_W-FIT_W:0] top);
    fits = (top == {(ACC_W - FIT_W + 1) {1'b0}}) || (top == {(ACC_W - FIT_W + 1) {1'b1}});
  endfunction

  wire fit_acc = fits(norm_re_q[ACC_W-1:FIT_W-1]) && fits(norm_im_q[ACC_W-1:FIT_W-1]);
  wire fit_sum = fits(norm2_re_q[ACC_W-1:FIT_W-1]) && fits(norm2_im_q[ACC_W-1:FIT_W-1]);

  always @(posedge clk) begin
    if (norm_load) begin
      norm_re_q  <= acc_re_q;
      norm_im_q  <= acc_im_q;
      norm2_re_q <= {{(ACC_W - SUM_W) {sum_re[SUM_W-1]}}, sum_re};
      norm2_im_q <= {{(ACC_W - SUM_W) {sum_im[SUM_W-1]}}, sum_im};
    end else if (norm_step) begin
      if (!fit_acc) begin
        norm_re_q <= $signed(norm_re_q) >>> 1;
        norm_im_q <= $signed(norm_im_q) >>> 1;
      end
      if (!fit_sum) begin
        norm2_re_q <= $signed(norm2_re_q) >>> 1;
        norm2_im_q <= $signed(norm2_im_q) >>> 1;
      end
    end
  end

  assign acc_re      = acc_re_q;
  assign norm_acc_re = norm_re_q[OUT_W-1:0];
  assign norm_acc_im = norm_im_q[OUT_W-1:0];
  assign norm_sum_re = norm2_re_q[OUT_W-1:0];
  assign norm_sum_im = norm2_im_q[OUT_W-1:0];
  assign norm_done   = fit_acc && fit_sum;

  wire unused_bits = &{1'b0, norm_re_q[ACC_W-1:OUT_W], norm_im_q[ACC_W-1:OUT_W],
                       norm2_re_q[ACC_W-1:OUT_W], norm2_im_q[ACC_W-1:OUT_W]};

endmodule
