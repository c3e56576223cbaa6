// ============================================================================
// sir_fs_lag.v : estimator lag products, slicer and angle capture
// ============================================================================

module sir_fs_lag #(
    parameter integer NC = 8,
    parameter integer CW = 3
) (
    clk,
    rst_n,
    slot_clear,
    slot_pass,
    slot_first,
    slot_bshift,
    cd_out_valid,
    cd_out_x,
    cd_out_y,
    cd_out_angle,
    cd_out_tag,
    slice_we,
    slice_slot,
    slice_index,
    slice_bit,
    mul_valid,
    mul_slot,
    mul_a_re,
    mul_a_im,
    mul_b_re,
    mul_b_im,
    sum_slot,
    sum_re,
    sum_im,
    vec_done,
    vec_done_slot,
    ang_acc_q,
    ang_sum
);

  `include "sir_defs.vh"


  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer CD_W = 24;  // CORDIC data
  localparam integer ANG_W = 18;  // CORDIC angle, 2^-18 cycle
  localparam integer R_W = 18;  // rotated symbol, Q3.12 times the CORDIC gain
  localparam integer SUM_W = 24;
  localparam integer BLK_W = R_W + 6;
  localparam integer CTAG_W = CW + 8;
  localparam signed [R_W-1:0] UNIT_GAIN = 18'sd6745;  // 4096 times the CORDIC gain

  // passes
  localparam [1:0] PASS_FREQ = 2'd0;
  localparam [1:0] PASS_SLICE = 2'd1;
  localparam [1:0] PASS_NV = 2'd2;
  localparam [1:0] PASS_FOLD = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [NC-1:0] slot_clear;
  input wire [NC*2-1:0] slot_pass;
  input wire [NC*7-1:0] slot_first;
  input wire [NC*3-1:0] slot_bshift;
  input wire cd_out_valid;
  input wire [CD_W-1:0] cd_out_x;
  input wire [CD_W-1:0] cd_out_y;
  input wire [ANG_W-1:0] cd_out_angle;
  input wire [CTAG_W-1:0] cd_out_tag;
  output reg slice_we;
  output reg [CW-1:0] slice_slot;
  output reg [5:0] slice_index;
  output reg slice_bit;
  output reg mul_valid;
  output reg [CW-1:0] mul_slot;
  output reg [R_W-1:0] mul_a_re;
  output reg [R_W-1:0] mul_a_im;
  output reg [R_W-1:0] mul_b_re;
  output reg [R_W-1:0] mul_b_im;
  input wire [CW-1:0] sum_slot;
  output wire [SUM_W-1:0] sum_re;
  output wire [SUM_W-1:0] sum_im;
  output reg vec_done;
  output reg [CW-1:0] vec_done_slot;
  output reg [ANG_W-1:0] ang_acc_q;
  output reg [ANG_W-1:0] ang_sum;

  // ==========================================================================
  // Pass consumers
  // ==========================================================================
  wire cd_rot = cd_out_valid && !cd_out_tag[CTAG_W-1];
  wire cd_vec = cd_out_valid && cd_out_tag[CTAG_W-1];
  wire [CW-1:0] cd_slot = cd_out_tag[CTAG_W-2:CTAG_W-1-CW];
  wire [6:0] cd_n = cd_out_tag[6:0];
  wire [1:0] pass_k = slot_pass[cd_slot*2+:2];
  wire [6:0] first_k = slot_first[cd_slot*7+:7];
  wire [2:0] bshift_k = slot_bshift[cd_slot*3+:3];
  wire [R_W-1:0] r_x = cd_out_x[R_W+3:4];
  wire [R_W-1:0] r_y = cd_out_y[R_W+3:4];
  wire [6:0] cd_rel = cd_n - first_k;
  wire [6:0] block_mask = (7'd1 << bshift_k) - 7'd1;
  wire block_end = ((cd_rel & block_mask) == block_mask);
  wire first_block = ((cd_rel & ~block_mask) == 7'd0);
  wire [5:0] cd_h = cd_n[5:0] - 6'd32;

  // the folded pass slices each header symbol and turns it by its decision
  wire fold_hdr = (pass_k == PASS_FOLD) && !(cd_n < 7'd32);
  wire fold_neg = fold_hdr && r_x[R_W-1];
  wire [R_W-1:0] f_x = r_x ^ {R_W{fold_neg}};
  wire [R_W-1:0] f_y = r_y ^ {R_W{fold_neg}};

  // per-slot block sums, previous block mean and mean sum
  reg [BLK_W-1:0] blk_re_r[0:NC-1];
  reg [BLK_W-1:0] blk_im_r[0:NC-1];
  reg [R_W-1:0] prev_re_r[0:NC-1];
  reg [R_W-1:0] prev_im_r[0:NC-1];
  reg [SUM_W-1:0] sum_re_r[0:NC-1];
  reg [SUM_W-1:0] sum_im_r[0:NC-1];

  wire [BLK_W-1:0] blk_re_new = blk_re_r[cd_slot] + {{6{f_x[R_W-1]}}, f_x} + {{(BLK_W - 1) {1'b0}}, fold_neg};
  wire [BLK_W-1:0] blk_im_new = blk_im_r[cd_slot] + {{6{f_y[R_W-1]}}, f_y} + {{(BLK_W - 1) {1'b0}}, fold_neg};
  wire [BLK_W-1:0] mean_re = $signed(blk_re_new) >>> bshift_k;
  wire [BLK_W-1:0] mean_im = $signed(blk_im_new) >>> bshift_k;
  wire [R_W-1:0] err_re = r_x - UNIT_GAIN;
  wire freq_op = cd_rot && ((pass_k == PASS_FREQ) || (pass_k == PASS_FOLD));

  assign sum_re = sum_re_r[sum_slot];
  assign sum_im = sum_im_r[sum_slot];

  integer c;

  always @(posedge clk) begin
    for (c = 0; c < NC; c = c + 1) begin
      if (slot_clear[c]) begin
        blk_re_r[c] <= {BLK_W{1'b0}};
        blk_im_r[c] <= {BLK_W{1'b0}};
        sum_re_r[c] <= {SUM_W{1'b0}};
        sum_im_r[c] <= {SUM_W{1'b0}};
      end else if (freq_op && (cd_slot == c[CW-1:0])) begin
        if (block_end) begin
          blk_re_r[c]  <= {BLK_W{1'b0}};
          blk_im_r[c]  <= {BLK_W{1'b0}};
          prev_re_r[c] <= mean_re[R_W-1:0];
          prev_im_r[c] <= mean_im[R_W-1:0];
          sum_re_r[c]  <= sum_re_r[c] + {{(SUM_W - R_W) {mean_re[R_W-1]}}, mean_re[R_W-1:0]};
          sum_im_r[c]  <= sum_im_r[c] + {{(SUM_W - R_W) {mean_im[R_W-1]}}, mean_im[R_W-1:0]};
        end else begin
          blk_re_r[c] <= blk_re_new;
          blk_im_r[c] <= blk_im_new;
        end
      end
    end
  end

  // multiplier operands: a times conj(b)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= 1'b0;
    end else begin
      mul_valid <= cd_rot && ((pass_k == PASS_NV) || (freq_op && block_end && !first_block));
    end
  end

  always @(posedge clk) begin
    mul_slot <= cd_slot;
    if (pass_k == PASS_NV) begin
      mul_a_re <= err_re;
      mul_a_im <= r_y;
      mul_b_re <= err_re;
      mul_b_im <= r_y;
    end else begin
      mul_a_re <= mean_re[R_W-1:0];
      mul_a_im <= mean_im[R_W-1:0];
      mul_b_re <= prev_re_r[cd_slot];
      mul_b_im <= prev_im_r[cd_slot];
    end
  end

  // slicer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_we    <= 1'b0;
      slice_slot  <= {CW{1'b0}};
      slice_index <= 6'd0;
      slice_bit   <= 1'b0;
    end else begin
      slice_we    <= cd_rot && ((pass_k == PASS_SLICE) || fold_hdr);
      slice_slot  <= cd_slot;
      slice_index <= cd_h;
      slice_bit   <= r_x[R_W-1];
    end
  end

  // vectoring results, the accumulated product first and the mean sum next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_done      <= 1'b0;
      vec_done_slot <= {CW{1'b0}};
    end else begin
      vec_done      <= cd_vec && cd_out_tag[0];
      vec_done_slot <= cd_slot;
    end
  end

  always @(posedge clk) begin
    if (cd_vec && !cd_out_tag[0]) begin
      ang_acc_q <= cd_out_angle;
    end
    if (cd_vec && cd_out_tag[0]) begin
      ang_sum <= cd_out_angle;
    end
  end

  wire unused_bits = &{1'b0, cd_out_x[CD_W-1:R_W+4], cd_out_x[3:0], cd_out_y[CD_W-1:R_W+4], cd_out_y[3:0]};

endmodule
