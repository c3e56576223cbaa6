// ============================================================================
// sir_fs_lag.v : estimator lag products, slicer and angle capture
// ============================================================================

module sir_fs_lag (
    clk,
    rst_n,
    state_q,
    job_q,
    pass_q,
    n_first_q,
    bshift_q,
    car_code,
    p1_valid,
    p1_sat,
    cd_out_valid,
    cd_out_x,
    cd_out_y,
    cd_out_angle,
    cd_out_tag,
    cd_vec,
    hbits_q,
    sat_q,
    acc_re,
    norm_acc_re,
    norm_acc_im,
    norm_sum_re,
    norm_sum_im,
    norm_done,
    ang_sum_q,
    freq_step
);

  `include "sir_defs.vh"


  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer CD_W = 24;  // CORDIC data
  localparam integer ANG_W = 18;  // CORDIC angle, 2^-18 cycle
  localparam integer R_W = 18;  // rotated symbol, Q3.12 times the CORDIC gain
  localparam integer ACC_W = 44;
  localparam integer SUM_W = 24;
  localparam integer FIT_W = 22;  // vector input magnitude below 2^21
  localparam integer CTAG_W = 8;
  localparam signed [R_W-1:0] UNIT_GAIN = 18'sd6745;  // 4096 times the CORDIC gain

  // jobs
  localparam [1:0] JOB_NV = 2'd2;

  // passes
  localparam [1:0] PASS_FREQ = 2'd0;
  localparam [1:0] PASS_SLICE = 2'd1;
  localparam [1:0] PASS_NV = 2'd2;

  // sequencer states
  localparam [4:0] S_START = 5'd1;
  localparam [4:0] S_SETUP = 5'd2;
  localparam [4:0] S_DRAIN = 5'd5;
  localparam [4:0] S_NORM = 5'd6;

  input wire clk;
  input wire rst_n;
  input wire [4:0] state_q;
  input wire [1:0] job_q;
  input wire [1:0] pass_q;
  input wire [6:0] n_first_q;
  input wire [2:0] bshift_q;
  input wire [SIR_HDR_LEN-1:0] car_code;
  input wire p1_valid;
  input wire p1_sat;
  input wire cd_out_valid;
  input wire [CD_W-1:0] cd_out_x;
  input wire [CD_W-1:0] cd_out_y;
  input wire [ANG_W-1:0] cd_out_angle;
  input wire [CTAG_W-1:0] cd_out_tag;
  output wire cd_vec;
  output reg [SIR_HDR_LEN-1:0] hbits_q;
  output reg sat_q;
  output wire [ACC_W-1:0] acc_re;
  output wire [CD_W-1:0] norm_acc_re;
  output wire [CD_W-1:0] norm_acc_im;
  output wire [CD_W-1:0] norm_sum_re;
  output wire [CD_W-1:0] norm_sum_im;
  output wire norm_done;
  output reg [ANG_W-1:0] ang_sum_q;
  output reg [SIR_FREQ_W-1:0] freq_step;

  // ==========================================================================
  // Pass consumers
  // ==========================================================================
  wire cd_rot = cd_out_valid && !cd_out_tag[CTAG_W-1];
  assign cd_vec = cd_out_valid && cd_out_tag[CTAG_W-1];
  wire [      6:0] cd_n = cd_out_tag[6:0];
  wire [  R_W-1:0] r_x = cd_out_x[R_W+3:4];
  wire [  R_W-1:0] r_y = cd_out_y[R_W+3:4];
  wire [      6:0] cd_rel = cd_n - n_first_q;
  wire [      6:0] block_mask = (7'd1 << bshift_q) - 7'd1;
  wire             block_end = ((cd_rel & block_mask) == block_mask);
  wire             first_block = ((cd_rel & ~block_mask) == 7'd0);
  wire [      5:0] cd_h = cd_n[5:0] - 6'd32;

  reg  [  R_W+5:0] blk_re_q;
  reg  [  R_W+5:0] blk_im_q;
  reg  [  R_W-1:0] prev_re_q;
  reg  [  R_W-1:0] prev_im_q;
  reg  [SUM_W-1:0] sum_re_q;
  reg  [SUM_W-1:0] sum_im_q;

  wire [  R_W+5:0] blk_re_new = blk_re_q + {{6{r_x[R_W-1]}}, r_x};
  wire [  R_W+5:0] blk_im_new = blk_im_q + {{6{r_y[R_W-1]}}, r_y};
  wire [  R_W+5:0] mean_re = $signed(blk_re_new) >>> bshift_q;
  wire [  R_W+5:0] mean_im = $signed(blk_im_new) >>> bshift_q;
  wire [  R_W-1:0] err_re = r_x - UNIT_GAIN;

  // multiplier operands: a times conj(b)
  reg              mul_valid;
  reg  [  R_W-1:0] mul_a_re;
  reg  [  R_W-1:0] mul_a_im;
  reg  [  R_W-1:0] mul_b_re;
  reg  [  R_W-1:0] mul_b_im;

  wire             clear_pass = (state_q == S_SETUP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= 1'b0;
    end else begin
      mul_valid <= cd_rot && ((pass_q == PASS_NV) ||
                              ((pass_q == PASS_FREQ) && block_end && !first_block));
    end
  end

  always @(posedge clk) begin
    if (clear_pass) begin
      blk_re_q <= {(R_W + 6) {1'b0}};
      blk_im_q <= {(R_W + 6) {1'b0}};
      sum_re_q <= {SUM_W{1'b0}};
      sum_im_q <= {SUM_W{1'b0}};
    end else if (cd_rot && (pass_q == PASS_FREQ)) begin
      if (block_end) begin
        blk_re_q  <= {(R_W + 6) {1'b0}};
        blk_im_q  <= {(R_W + 6) {1'b0}};
        prev_re_q <= mean_re[R_W-1:0];
        prev_im_q <= mean_im[R_W-1:0];
        sum_re_q  <= sum_re_q + {{(SUM_W - R_W) {mean_re[R_W-1]}}, mean_re[R_W-1:0]};
        sum_im_q  <= sum_im_q + {{(SUM_W - R_W) {mean_im[R_W-1]}}, mean_im[R_W-1:0]};
      end else begin
        blk_re_q <= blk_re_new;
        blk_im_q <= blk_im_new;
      end
    end
    if (pass_q == PASS_NV) begin
      mul_a_re <= err_re;
      mul_a_im <= r_y;
      mul_b_re <= err_re;
      mul_b_im <= r_y;
    end else begin
      mul_a_re <= mean_re[R_W-1:0];
      mul_a_im <= mean_im[R_W-1:0];
      mul_b_re <= prev_re_q;
      mul_b_im <= prev_im_q;
    end
  end

  // slicer and saturation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hbits_q <= {SIR_HDR_LEN{1'b0}};
      sat_q   <= 1'b0;
    end else begin
      if (state_q == S_START) begin
        hbits_q <= {SIR_HDR_LEN{1'b0}};
        if (job_q == JOB_NV) begin
          hbits_q <= code_reversed(car_code);
        end
      end else if (cd_rot && (pass_q == PASS_SLICE)) begin
        hbits_q[cd_h] <= r_x[R_W-1];
      end
      if (state_q == S_SETUP) begin
        sat_q <= 1'b0;
      end else if (p1_valid && p1_sat) begin
        sat_q <= 1'b1;
      end
    end
  end

  function automatic [SIR_HDR_LEN-1:0] code_reversed(input [SIR_HDR_LEN-1:0] code);
    integer i;
    begin
      for (i = 0; i < SIR_HDR_LEN; i = i + 1) begin
        code_reversed[i] = code[SIR_HDR_LEN-1-i];
      end
    end
  endfunction

  reg [ANG_W-1:0] ang_acc_q;

  // ==========================================================================
  // Complex multiply, accumulate and vector normalisation
  // ==========================================================================
  sir_fs_mac #(
      .R_W  (R_W),
      .SUM_W(SUM_W),
      .ACC_W(ACC_W),
      .FIT_W(FIT_W),
      .OUT_W(CD_W)
  ) u_mac (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_pass),
      .mul_valid  (mul_valid),
      .a_re       (mul_a_re),
      .a_im       (mul_a_im),
      .b_re       (mul_b_re),
      .b_im       (mul_b_im),
      .sum_re     (sum_re_q),
      .sum_im     (sum_im_q),
      .norm_load  (state_q == S_DRAIN),
      .norm_step  (state_q == S_NORM),
      .acc_re     (acc_re),
      .norm_acc_re(norm_acc_re),
      .norm_acc_im(norm_acc_im),
      .norm_sum_re(norm_sum_re),
      .norm_sum_im(norm_sum_im),
      .norm_done  (norm_done)
  );

  always @(posedge clk) begin
    if (cd_vec && !cd_out_tag[0]) begin
      ang_acc_q <= cd_out_angle;
    end
    if (cd_vec && cd_out_tag[0]) begin
      ang_sum_q <= cd_out_angle;
    end
  end


  // ==========================================================================
  // Estimate update
  // ==========================================================================
  // frequency step from the lag of the block pairs, in 2^-20 cycle per symbol
  wire [SIR_FREQ_W+1:0] ang_acc_wide = {{4{ang_acc_q[ANG_W-1]}}, ang_acc_q};

  always @(*) begin
    case (bshift_q)
      3'd0:    freq_step = {ang_acc_wide[SIR_FREQ_W-3:0], 2'b00};
      3'd2:    freq_step = ang_acc_wide[SIR_FREQ_W-1:0];
      3'd4:    freq_step = ang_acc_wide[SIR_FREQ_W+1:2];
      default: freq_step = {ang_acc_wide[SIR_FREQ_W+1], ang_acc_wide[SIR_FREQ_W+1:3]};
    endcase
  end

  wire unused_bits = &{1'b0, cd_out_x[CD_W-1:R_W+4], cd_out_x[3:0], cd_out_y[CD_W-1:R_W+4], cd_out_y[3:0]};

endmodule
