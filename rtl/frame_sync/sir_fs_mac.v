// ============================================================================
// sir_fs_mac.v : complex multiply and per-slot accumulators
// ============================================================================

module sir_fs_mac #(
    parameter integer NC    = 16,
    parameter integer CW    = 4,
    parameter integer R_W   = 18,
    parameter integer ACC_W = 44
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [   NC-1:0] clear,
    input  wire             mul_valid,
    input  wire [   CW-1:0] mul_slot,
    input  wire [  R_W-1:0] a_re,
    input  wire [  R_W-1:0] a_im,
    input  wire [  R_W-1:0] b_re,
    input  wire [  R_W-1:0] b_im,
    input  wire [   CW-1:0] tail_slot,
    output wire [ACC_W-1:0] tail_re,
    output wire [ACC_W-1:0] tail_im,
    input  wire [   CW-1:0] fin_slot,
    output wire [ACC_W-1:0] fin_re
);

  // --------------------------------------------------------------------------
  // a times conj(b), one product per clock
  // --------------------------------------------------------------------------
  reg             m1_valid;
  reg [   CW-1:0] m1_slot;
  reg [2*R_W-1:0] m1_rr;
  reg [2*R_W-1:0] m1_ii;
  reg [2*R_W-1:0] m1_ir;
  reg [2*R_W-1:0] m1_ri;
  reg             m2_valid;
  reg [   CW-1:0] m2_slot;
  reg [  2*R_W:0] m2_re;
  reg [  2*R_W:0] m2_im;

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
    m1_slot <= mul_slot;
    m1_rr   <= $signed(a_re) * $signed(b_re);
    m1_ii   <= $signed(a_im) * $signed(b_im);
    m1_ir   <= $signed(a_im) * $signed(b_re);
    m1_ri   <= $signed(a_re) * $signed(b_im);
    m2_slot <= m1_slot;
    m2_re   <= {m1_rr[2*R_W-1], m1_rr} + {m1_ii[2*R_W-1], m1_ii};
    m2_im   <= {m1_ir[2*R_W-1], m1_ir} - {m1_ri[2*R_W-1], m1_ri};
  end

  // --------------------------------------------------------------------------
  // Accumulators
  // --------------------------------------------------------------------------
  reg [ACC_W-1:0] acc_re_r[0:NC-1];
  reg [ACC_W-1:0] acc_im_r[0:NC-1];
  integer c;

  always @(posedge clk) begin
    for (c = 0; c < NC; c = c + 1) begin
      if (clear[c]) begin
        acc_re_r[c] <= {ACC_W{1'b0}};
        acc_im_r[c] <= {ACC_W{1'b0}};
      end else if (m2_valid && (m2_slot == c[CW-1:0])) begin
        acc_re_r[c] <= acc_re_r[c] + {{(ACC_W - 2 * R_W - 1) {m2_re[2*R_W]}}, m2_re};
        acc_im_r[c] <= acc_im_r[c] + {{(ACC_W - 2 * R_W - 1) {m2_im[2*R_W]}}, m2_im};
      end
    end
  end

  assign tail_re = acc_re_r[tail_slot];
  assign tail_im = acc_im_r[tail_slot];
  assign fin_re  = acc_re_r[fin_slot];

endmodule
