// ============================================================================
// sir_fs_norm.v : vector normalisation ahead of the vectoring CORDIC
// ============================================================================

module sir_fs_norm #(
    parameter integer ACC_W = 44,
    parameter integer SUM_W = 24,
    parameter integer FIT_W = 22,
    parameter integer OUT_W = 24
) (
    input  wire             clk,
    input  wire [ACC_W-1:0] acc_re,
    input  wire [ACC_W-1:0] acc_im,
    input  wire [SUM_W-1:0] sum_re,
    input  wire [SUM_W-1:0] sum_im,
    output reg  [OUT_W-1:0] norm_acc_re,
    output reg  [OUT_W-1:0] norm_acc_im,
    output reg  [OUT_W-1:0] norm_sum_re,
    output reg  [OUT_W-1:0] norm_sum_im
);

  // Each vector is shifted right, both rails together, by the least amount
  // that brings both rails into FIT_W signed bits.
  localparam integer SH_W = 6;
  localparam integer MAX_SHIFT = ACC_W - FIT_W;

  function automatic [SH_W-1:0] fit_shift(input [ACC_W-1:0] value);
    integer s;
    integer b;
    reg same;
    reg [SH_W-1:0] shift;
    begin
      shift = MAX_SHIFT[SH_W-1:0];
      for (s = MAX_SHIFT; s >= 0; s = s - 1) begin
        same = 1'b1;
        for (b = FIT_W - 1 + s; b < ACC_W; b = b + 1) begin
          if (value[b] != value[ACC_W-1]) begin
            same = 1'b0;
          end
        end
        if (same) begin
          shift = s[SH_W-1:0];
        end
      end
      fit_shift = shift;
    end
  endfunction

  function automatic [SH_W-1:0] max_shift(input [SH_W-1:0] a, input [SH_W-1:0] b);
    max_shift = (a > b) ? a : b;
  endfunction

  // --------------------------------------------------------------------------
  // Shift amounts
  // --------------------------------------------------------------------------
  wire [ACC_W-1:0] sum_re_wide = {{(ACC_W - SUM_W) {sum_re[SUM_W-1]}}, sum_re};
  wire [ACC_W-1:0] sum_im_wide = {{(ACC_W - SUM_W) {sum_im[SUM_W-1]}}, sum_im};

  reg  [ACC_W-1:0] acc_re_q;
  reg  [ACC_W-1:0] acc_im_q;
  reg  [ACC_W-1:0] sum_re_q;
  reg  [ACC_W-1:0] sum_im_q;
  reg  [ SH_W-1:0] acc_shift_q;
  reg  [ SH_W-1:0] sum_shift_q;

  always @(posedge clk) begin
    acc_re_q    <= acc_re;
    acc_im_q    <= acc_im;
    sum_re_q    <= sum_re_wide;
    sum_im_q    <= sum_im_wide;
    acc_shift_q <= max_shift(fit_shift(acc_re), fit_shift(acc_im));
    sum_shift_q <= max_shift(fit_shift(sum_re_wide), fit_shift(sum_im_wide));
  end

  // --------------------------------------------------------------------------
  // Shift
  // --------------------------------------------------------------------------
  wire [ACC_W-1:0] acc_re_n = $signed(acc_re_q) >>> acc_shift_q;
  wire [ACC_W-1:0] acc_im_n = $signed(acc_im_q) >>> acc_shift_q;
  wire [ACC_W-1:0] sum_re_n = $signed(sum_re_q) >>> sum_shift_q;
  wire [ACC_W-1:0] sum_im_n = $signed(sum_im_q) >>> sum_shift_q;

  always @(posedge clk) begin
    norm_acc_re <= acc_re_n[OUT_W-1:0];
    norm_acc_im <= acc_im_n[OUT_W-1:0];
    norm_sum_re <= sum_re_n[OUT_W-1:0];
    norm_sum_im <= sum_im_n[OUT_W-1:0];
  end

  wire unused_bits = &{
    1'b0,
    acc_re_n[ACC_W-1:OUT_W],
    acc_im_n[ACC_W-1:OUT_W],
    sum_re_n[ACC_W-1:OUT_W],
    sum_im_n[ACC_W-1:OUT_W]
  };

endmodule
