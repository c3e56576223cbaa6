// ============================================================================
// sir_fs_est.v : shared frequency, phase, header and noise engine
// ============================================================================

module sir_fs_est (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    rf_steer_en,
    det_valid,
    det_car,
    det_base,
    det_refine,
    det_search,
    det_cr_freq,
    hend_valid,
    hend_car,
    nv_req_valid,
    nv_req_car,
    nv_req_code,
    sym_count,
    st_rd_en,
    st_rd_addr,
    st_rd_data,
    hd_in_valid,
    hd_in_car,
    hd_in_gen,
    hd_in_bits,
    hfail_valid,
    hfail_car,
    ret_valid,
    ret_car,
    ret_gen,
    ret_delta,
    nv_valid,
    nv_car,
    nv_gen,
    nv_value,
    skip_valid,
    skip_car,
    load_phase,
    load_freq
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer CNT_W = 16;
  localparam integer SLOT_W = 7;
  localparam integer ST_W = 2 * SIR_SMP_W + 1;
  localparam integer ST_ADDR_W = SIR_CAR_W + SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire rf_steer_en;
  input wire det_valid;
  input wire [SIR_CAR_W-1:0] det_car;
  input wire [CNT_W-1:0] det_base;
  input wire det_refine;
  input wire det_search;
  input wire [SIR_FREQ_W-1:0] det_cr_freq;
  input wire hend_valid;
  input wire [SIR_CAR_W-1:0] hend_car;
  input wire nv_req_valid;
  input wire [SIR_CAR_W-1:0] nv_req_car;
  input wire [SIR_HDR_LEN-1:0] nv_req_code;
  input wire [NC*CNT_W-1:0] sym_count;
  output wire st_rd_en;
  output wire [ST_ADDR_W-1:0] st_rd_addr;
  input wire [ST_W-1:0] st_rd_data;
  output reg hd_in_valid;
  output reg [SIR_CAR_W-1:0] hd_in_car;
  output reg [SIR_GEN_W-1:0] hd_in_gen;
  output reg [SIR_HDR_LEN-1:0] hd_in_bits;
  output reg hfail_valid;
  output reg [SIR_CAR_W-1:0] hfail_car;
  output reg ret_valid;
  output reg [SIR_CAR_W-1:0] ret_car;
  output reg [SIR_GEN_W-1:0] ret_gen;
  output reg [SIR_NCO_W-1:0] ret_delta;
  output reg nv_valid;
  output reg [SIR_CAR_W-1:0] nv_car;
  output reg [SIR_GEN_W-1:0] nv_gen;
  output reg [SIR_NV_W-1:0] nv_value;
  output reg skip_valid;
  output reg [SIR_CAR_W-1:0] skip_car;
  output wire [NC*SIR_PHASE_W-1:0] load_phase;
  output wire [NC*SIR_FREQ_W-1:0] load_freq;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer PH_W = 21;  // phase ramp, 2^-21 cycle
  localparam integer REF_W = 8;  // twice the reference symbol index
  localparam integer CD_W = 24;  // CORDIC data
  localparam integer ANG_W = 18;  // CORDIC angle, 2^-18 cycle
  localparam integer R_W = 18;  // rotated symbol, Q3.12 times the CORDIC gain
  localparam integer ACC_W = 44;
  localparam integer SUM_W = 24;
  localparam integer FIT_W = 22;  // vector input magnitude below 2^21
  localparam integer CTAG_W = 8;
  localparam integer DRAIN = 26;
  localparam integer NV_GUARD = 140;  // symbols after the SOF that keep the header intact
  localparam signed [R_W-1:0] UNIT_GAIN = 18'sd6745;  // 4096 times the CORDIC gain
  localparam [15:0] NV_SCALE = 16'd42963;  // 2^30 / (36 * 256 * gain^2)
  localparam [SIR_PHASE_W-1:0] QUARTER_PI = 16'd8192;

  // jobs
  localparam [1:0] JOB_EST = 2'd0;
  localparam [1:0] JOB_HDR = 2'd1;
  localparam [1:0] JOB_NV = 2'd2;

  // passes
  localparam [1:0] PASS_FREQ = 2'd0;
  localparam [1:0] PASS_SLICE = 2'd1;
  localparam [1:0] PASS_NV = 2'd2;

  // sequencer states
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_START = 5'd1;
  localparam [4:0] S_SETUP = 5'd2;
  localparam [4:0] S_RAMP = 5'd3;
  localparam [4:0] S_RUN = 5'd4;
  localparam [4:0] S_DRAIN = 5'd5;
  localparam [4:0] S_NORM = 5'd6;
  localparam [4:0] S_VEC_ACC = 5'd7;
  localparam [4:0] S_VEC_SUM = 5'd8;
  localparam [4:0] S_VWAIT = 5'd9;
  localparam [4:0] S_UPD = 5'd10;
  localparam [4:0] S_UPD2 = 5'd11;
  localparam [4:0] S_NEXT = 5'd12;
  localparam [4:0] S_FIN = 5'd13;
  localparam [4:0] S_FIN2 = 5'd14;
  localparam [4:0] S_FIN3 = 5'd15;
  localparam [4:0] S_FIN4 = 5'd16;
  localparam [4:0] S_NVFIN = 5'd17;
  localparam [4:0] S_NVFIN2 = 5'd18;
  localparam [4:0] S_DONE = 5'd19;

  function automatic [SIR_GEN_W-1:0] gen_of(input [SIR_CAR_W-1:0] car);
    gen_of = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
  endfunction

  // lowest set bit at or after the pointer, wrapping
  function automatic [SIR_CAR_W:0] pick(input [NC-1:0] req, input [SIR_CAR_W-1:0] ptr);
    integer i;
    reg [SIR_CAR_W-1:0] idx;
    begin
      pick = {1'b0, {SIR_CAR_W{1'b0}}};
      for (i = NC - 1; i >= 0; i = i - 1) begin
        idx = ptr + i[SIR_CAR_W-1:0];
        if (req[idx]) begin
          pick = {1'b1, idx};
        end
      end
    end
  endfunction

  // ==========================================================================
  // Per-carrier requests and results
  // ==========================================================================
  reg [NC-1:0] est_pend_r;
  reg [NC-1:0] hdr_pend_r;
  reg [NC-1:0] nv_pend_r;
  reg [NC-1:0] est_ok_r;
  reg [NC-1:0] refine_r;
  reg [NC-1:0] search_r;
  reg [CNT_W-1:0] base_r[0:NC-1];
  reg [SIR_FREQ_W-1:0] cr_freq_r[0:NC-1];
  reg [SIR_HDR_LEN-1:0] code_r[0:NC-1];
  reg [SIR_FREQ_W-1:0] freq_r[0:NC-1];
  reg [PH_W-1:0] phase_r[0:NC-1];
  reg [REF_W-1:0] ref_r[0:NC-1];
  reg [SIR_PHASE_W-1:0] load_phase_r[0:NC-1];
  reg [SIR_FREQ_W-1:0] load_freq_r[0:NC-1];

  // job registers
  reg [4:0] state_q;
  reg [1:0] job_q;
  reg [1:0] step_q;
  reg [SIR_CAR_W-1:0] job_car_q;
  reg [SIR_GEN_W-1:0] job_gen_q;
  reg job_kill_q;
  reg [SIR_CAR_W-1:0] rr_q;
  reg [SLOT_W-1:0] job_base_q;
  reg job_refine_q;
  reg job_search_q;
  reg [SIR_FREQ_W-1:0] job_freq_q;
  reg [PH_W-1:0] job_phase_q;
  reg [REF_W-1:0] job_ref_q;
  reg [SIR_HDR_LEN-1:0] hbits_q;
  reg sat_q;
  reg [1:0] pass_q;
  reg [6:0] n_first_q;
  reg [6:0] n_last_q;
  reg [2:0] bshift_q;
  reg [6:0] n_q;
  reg [PH_W-1:0] ramp_q;
  reg [5:0] wait_q;
  reg [PH_W-1:0] mul_ramp_q;
  reg [ANG_W-1:0] ang_acc_q;
  reg [ANG_W-1:0] ang_sum_q;
  reg got_acc_q;
  reg got_sum_q;

  wire [ACC_W-1:0] acc_re;
  wire [CD_W-1:0] norm_acc_re;
  wire [CD_W-1:0] norm_acc_im;
  wire [CD_W-1:0] norm_sum_re;
  wire [CD_W-1:0] norm_sum_im;
  wire norm_done;

  wire job_live = !job_kill_q && (job_gen_q == gen_of(
      job_car_q
  )) && !(rf_restart_valid && (rf_restart_car == job_car_q));

  // ==========================================================================
  // Job selection
  // ==========================================================================
  wire [SIR_CAR_W:0] pick_nv = pick(nv_pend_r, rr_q);
  wire [SIR_CAR_W:0] pick_est = pick(est_pend_r, rr_q);
  wire [SIR_CAR_W:0] pick_hdr = pick(hdr_pend_r & ~est_pend_r, rr_q);
  wire pick_any = pick_nv[SIR_CAR_W] || pick_est[SIR_CAR_W] || pick_hdr[SIR_CAR_W];
  wire [1:0] pick_job = pick_nv[SIR_CAR_W] ? JOB_NV : (pick_est[SIR_CAR_W] ? JOB_EST : JOB_HDR);
  wire [SIR_CAR_W-1:0] pick_car = pick_nv[SIR_CAR_W] ? pick_nv[SIR_CAR_W-1:0] :
       (pick_est[SIR_CAR_W] ? pick_est[SIR_CAR_W-1:0] : pick_hdr[SIR_CAR_W-1:0]);
  wire start_job = (state_q == S_IDLE) && pick_any;

  // pass program
  reg [1:0] prog_pass;
  reg [6:0] prog_first;
  reg [6:0] prog_last;
  reg [2:0] prog_bshift;

  always @(*) begin
    prog_pass   = PASS_FREQ;
    prog_first  = 7'd0;
    prog_last   = 7'd31;
    prog_bshift = 3'd0;
    case (job_q)
      JOB_EST: begin
        prog_bshift = (step_q == 2'd0) ? 3'd0 : ((step_q == 2'd1) ? 3'd2 : 3'd4);
      end
      JOB_HDR: begin
        if (step_q == 2'd1) begin
          prog_first  = 7'd4;
          prog_last   = 7'd67;
          prog_bshift = 3'd5;
        end else begin
          prog_pass  = PASS_SLICE;
          prog_first = 7'd32;
          prog_last  = 7'd67;
        end
      end
      default: begin
        prog_pass  = PASS_NV;
        prog_first = 7'd32;
        prog_last  = 7'd67;
      end
    endcase
  end

  // ==========================================================================
  // Store read and symbol preparation
  // ==========================================================================
  wire in_run = (state_q == S_RUN);
  assign st_rd_en   = in_run;
  assign st_rd_addr = {job_car_q, job_base_q + n_q};

  reg             p1_valid;
  reg [      6:0] p1_n;
  reg [ANG_W-1:0] p1_angle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= in_run;
    end
  end

  // the CORDIC turns by minus the ramp phase
  wire [PH_W-1:0] ramp_cur = (n_q == n_first_q) ? (job_phase_q + mul_ramp_q) : ramp_q;
  wire [PH_W-1:0] ramp_neg = ~ramp_cur + 1'b1;

  always @(posedge clk) begin
    p1_n     <= n_q;
    p1_angle <= ramp_neg[PH_W-1:PH_W-ANG_W] + {{(ANG_W - 1) {1'b0}}, ramp_neg[PH_W-ANG_W-1]};
  end

  wire [SIR_SMP_W-1:0] p1_i = st_rd_data[2*SIR_SMP_W-1:SIR_SMP_W];
  wire [SIR_SMP_W-1:0] p1_q = st_rd_data[SIR_SMP_W-1:0];
  wire p1_sat = st_rd_data[ST_W-1];
  wire [5:0] p1_h = p1_n[5:0] - 6'd32;
  wire p1_sof = (p1_n < 7'd32);
  wire p1_bit = p1_sof ? SIR_SOF_WORD[5'd31-p1_n[4:0]] : hbits_q[p1_h];
  wire p1_neg = (pass_q != PASS_SLICE) && p1_bit;

  // multiply by (-j)^(n mod 2) and by the known symbol sign
  reg [SIR_SMP_W:0] p1_x;
  reg [SIR_SMP_W:0] p1_y;

  always @(*) begin
    if (p1_n[0]) begin
      p1_x = {p1_q[SIR_SMP_W-1], p1_q};
      p1_y = -{p1_i[SIR_SMP_W-1], p1_i};
    end else begin
      p1_x = {p1_i[SIR_SMP_W-1], p1_i};
      p1_y = {p1_q[SIR_SMP_W-1], p1_q};
    end
    if (p1_neg) begin
      p1_x = -p1_x;
      p1_y = -p1_y;
    end
  end

  // ==========================================================================
  // Shared CORDIC
  // ==========================================================================
  reg               cd_in_valid;
  reg               cd_in_vector;
  reg  [  CD_W-1:0] cd_in_x;
  reg  [  CD_W-1:0] cd_in_y;
  reg  [ ANG_W-1:0] cd_in_angle;
  reg  [CTAG_W-1:0] cd_in_tag;
  wire              cd_out_valid;
  wire [  CD_W-1:0] cd_out_x;
  wire [  CD_W-1:0] cd_out_y;
  wire [ ANG_W-1:0] cd_out_angle;
  wire [CTAG_W-1:0] cd_out_tag;

  // tag: {vector, n} or {vector, sum select}
  always @(*) begin
    cd_in_valid  = 1'b0;
    cd_in_vector = 1'b0;
    cd_in_x      = {{(CD_W - SIR_SMP_W - 5) {p1_x[SIR_SMP_W]}}, p1_x, 4'd0};
    cd_in_y      = {{(CD_W - SIR_SMP_W - 5) {p1_y[SIR_SMP_W]}}, p1_y, 4'd0};
    cd_in_angle  = p1_angle;
    cd_in_tag    = {1'b0, p1_n};
    if (p1_valid) begin
      cd_in_valid = 1'b1;
    end else if (state_q == S_VEC_ACC) begin
      cd_in_valid  = 1'b1;
      cd_in_vector = 1'b1;
      cd_in_x      = norm_acc_re;
      cd_in_y      = norm_acc_im;
      cd_in_tag    = {1'b1, 7'd0};
    end else if (state_q == S_VEC_SUM) begin
      cd_in_valid  = 1'b1;
      cd_in_vector = 1'b1;
      cd_in_x      = norm_sum_re;
      cd_in_y      = norm_sum_im;
      cd_in_tag    = {1'b1, 7'd1};
    end
  end

  sir_cordic #(
      .DATA_W(CD_W),
      .TAG_W (CTAG_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cd_in_valid),
      .in_vector(cd_in_vector),
      .in_x     (cd_in_x),
      .in_y     (cd_in_y),
      .in_angle (cd_in_angle),
      .in_tag   (cd_in_tag),
      .out_valid(cd_out_valid),
      .out_x    (cd_out_x),
      .out_y    (cd_out_y),
      .out_angle(cd_out_angle),
      .out_tag  (cd_out_tag)
  );

  // ==========================================================================
  // Pass consumers
  // ==========================================================================
  wire             cd_rot = cd_out_valid && !cd_out_tag[CTAG_W-1];
  wire             cd_vec = cd_out_valid && cd_out_tag[CTAG_W-1];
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
          hbits_q <= code_reversed(code_r[job_car_q]);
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
  reg  [SIR_FREQ_W-1:0] freq_step;

  always @(*) begin
    case (bshift_q)
      3'd0:    freq_step = {ang_acc_wide[SIR_FREQ_W-3:0], 2'b00};
      3'd2:    freq_step = ang_acc_wide[SIR_FREQ_W-1:0];
      3'd4:    freq_step = ang_acc_wide[SIR_FREQ_W+1:2];
      default: freq_step = {ang_acc_wide[SIR_FREQ_W+1], ang_acc_wide[SIR_FREQ_W+1:3]};
    endcase
  end

  wire [REF_W-1:0] pass_ref = {1'b0, n_first_q} + {1'b0, n_last_q};
  wire [REF_W-1:0] ramp_start_ofs = {n_first_q, 1'b0} - job_ref_q;
  wire [REF_W-1:0] load_ofs = 8'd136 - job_ref_q;
  reg  [REF_W-1:0] mul_ofs;

  always @(*) begin
    case (state_q)
      S_RAMP:  mul_ofs = ramp_start_ofs;
      S_UPD:   mul_ofs = pass_ref - job_ref_q;
      default: mul_ofs = load_ofs;
    endcase
  end

  always @(posedge clk) begin
    mul_ramp_q <= $signed(job_freq_q) * $signed(mul_ofs);
  end

  // ==========================================================================
  // Retune and noise scaling
  // ==========================================================================
  localparam integer SCALE_W = 24;
  wire [SCALE_W-1:0] job_scale = rf_cfg[job_car_q*SIR_CFG_W+SIR_CFG_SCALE_LSB+:SCALE_W];
  reg [SIR_FREQ_W+11:0] ret_lo_q;
  reg [SIR_FREQ_W+11:0] ret_hi_q;
  wire [SIR_FREQ_W+SCALE_W-1:0] ret_prod = {ret_hi_q, 12'd0} + {{12{ret_lo_q[SIR_FREQ_W+11]}}, ret_lo_q};
  reg [SIR_NCO_W-1:0] ret_next_q;
  reg [42:0] nv_prod_q;

  always @(posedge clk) begin
    ret_lo_q   <= $signed(job_freq_q) * $signed({1'b0, job_scale[11:0]});
    ret_hi_q   <= $signed(job_freq_q) * $signed({1'b0, job_scale[23:12]});
    ret_next_q <= {
      {(SIR_NCO_W - SIR_FREQ_W - SCALE_W + 14) {ret_prod[SIR_FREQ_W+SCALE_W-1]}},
      ret_prod[SIR_FREQ_W+SCALE_W-1:14]
    };
    nv_prod_q  <= acc_re[40:14] * NV_SCALE;
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  wire [CNT_W-1:0] job_count = sym_count[job_car_q*CNT_W+:CNT_W];
  wire [CNT_W-1:0] job_dist = job_count - base_r[job_car_q];
  wire nv_late = (job_dist > NV_GUARD[CNT_W-1:0]);
  wire [PH_W-1:0] phase_68 = job_phase_q + mul_ramp_q;
  wire [SIR_PHASE_W-1:0] theta_68 = phase_68[PH_W-1:PH_W-SIR_PHASE_W] - QUARTER_PI;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= S_IDLE;
      job_q        <= JOB_EST;
      step_q       <= 2'd0;
      job_car_q    <= {SIR_CAR_W{1'b0}};
      job_gen_q    <= {SIR_GEN_W{1'b0}};
      job_kill_q   <= 1'b0;
      rr_q         <= {SIR_CAR_W{1'b0}};
      job_base_q   <= {SLOT_W{1'b0}};
      job_refine_q <= 1'b0;
      job_search_q <= 1'b0;
      job_freq_q   <= {SIR_FREQ_W{1'b0}};
      job_phase_q  <= {PH_W{1'b0}};
      job_ref_q    <= {REF_W{1'b0}};
      pass_q       <= PASS_FREQ;
      n_first_q    <= 7'd0;
      n_last_q     <= 7'd0;
      bshift_q     <= 3'd0;
      n_q          <= 7'd0;
      ramp_q       <= {PH_W{1'b0}};
      wait_q       <= 6'd0;
      got_acc_q    <= 1'b0;
      got_sum_q    <= 1'b0;
      hd_in_valid  <= 1'b0;
      hd_in_car    <= {SIR_CAR_W{1'b0}};
      hd_in_gen    <= {SIR_GEN_W{1'b0}};
      hd_in_bits   <= {SIR_HDR_LEN{1'b0}};
      hfail_valid  <= 1'b0;
      hfail_car    <= {SIR_CAR_W{1'b0}};
      nv_valid     <= 1'b0;
      nv_car       <= {SIR_CAR_W{1'b0}};
      nv_gen       <= {SIR_GEN_W{1'b0}};
      nv_value     <= {SIR_NV_W{1'b0}};
      skip_valid   <= 1'b0;
      skip_car     <= {SIR_CAR_W{1'b0}};
    end else begin
      hd_in_valid <= 1'b0;
      hfail_valid <= 1'b0;
      nv_valid    <= 1'b0;
      skip_valid  <= 1'b0;
      if (rf_restart_valid && (rf_restart_car == job_car_q) && (state_q != S_IDLE)) begin
        job_kill_q <= 1'b1;
      end
      if (cd_vec && !cd_out_tag[0]) begin
        got_acc_q <= 1'b1;
      end
      if (cd_vec && cd_out_tag[0]) begin
        got_sum_q <= 1'b1;
      end

      case (state_q)
        S_IDLE: begin
          if (start_job) begin
            state_q    <= S_START;
            job_q      <= pick_job;
            step_q     <= 2'd0;
            job_car_q  <= pick_car;
            job_gen_q  <= gen_of(pick_car);
            job_kill_q <= 1'b0;
            rr_q       <= pick_car + 1'b1;
          end
        end

        S_START: begin
          job_base_q   <= base_r[job_car_q][SLOT_W-1:0];
          job_refine_q <= refine_r[job_car_q];
          job_search_q <= search_r[job_car_q];
          if (job_q == JOB_EST) begin
            job_freq_q  <= {SIR_FREQ_W{1'b0}};
            job_phase_q <= {PH_W{1'b0}};
            job_ref_q   <= {REF_W{1'b0}};
          end else begin
            job_freq_q  <= freq_r[job_car_q];
            job_phase_q <= phase_r[job_car_q];
            job_ref_q   <= ref_r[job_car_q];
          end
          if ((job_q == JOB_HDR) && !refine_r[job_car_q]) begin
            job_freq_q <= cr_freq_r[job_car_q];
          end
          if ((job_q == JOB_HDR) && !est_ok_r[job_car_q]) begin
            hfail_valid <= job_live;
            hfail_car   <= job_car_q;
            state_q     <= S_DONE;
          end else if ((job_q == JOB_NV) && nv_late) begin
            state_q <= S_DONE;
          end else begin
            state_q <= S_SETUP;
          end
        end

        S_SETUP: begin
          pass_q    <= prog_pass;
          n_first_q <= prog_first;
          n_last_q  <= prog_last;
          bshift_q  <= prog_bshift;
          n_q       <= prog_first;
          got_acc_q <= 1'b0;
          got_sum_q <= 1'b0;
          state_q   <= S_RAMP;
        end

        S_RAMP: begin
          state_q <= S_RUN;
        end

        S_RUN: begin
          ramp_q <= ramp_cur + {job_freq_q, 1'b0};
          if (n_q == n_last_q) begin
            wait_q  <= DRAIN[5:0];
            state_q <= S_DRAIN;
          end else begin
            n_q <= n_q + 7'd1;
          end
        end

        S_DRAIN: begin
          if (wait_q != 6'd0) begin
            wait_q <= wait_q - 6'd1;
          end else if (pass_q == PASS_FREQ) begin
            state_q <= S_NORM;
          end else begin
            state_q <= S_NEXT;
          end
        end

        S_NORM: begin
          if (norm_done) begin
            state_q <= S_VEC_ACC;
          end
        end

        S_VEC_ACC: state_q <= S_VEC_SUM;

        S_VEC_SUM: state_q <= S_VWAIT;

        S_VWAIT: begin
          if (got_acc_q && got_sum_q) begin
            state_q <= S_UPD;
          end
        end

        S_UPD: begin
          state_q <= S_UPD2;
        end

        S_UPD2: begin
          job_freq_q  <= job_freq_q + freq_step;
          job_phase_q <= job_phase_q + mul_ramp_q + {ang_sum_q, 3'd0};
          job_ref_q   <= pass_ref;
          state_q     <= S_NEXT;
        end

        S_NEXT: begin
          case (job_q)
            JOB_EST: begin
              if ((step_q == 2'd0) && sat_q) begin
                skip_valid <= job_live;
                skip_car   <= job_car_q;
                state_q    <= S_DONE;
              end else if (step_q == 2'd2) begin
                state_q <= S_DONE;
              end else begin
                step_q  <= step_q + 2'd1;
                state_q <= S_SETUP;
              end
            end
            JOB_HDR: begin
              if (job_refine_q && (step_q == 2'd0)) begin
                if (sat_q) begin
                  skip_valid <= job_live;
                  skip_car   <= job_car_q;
                  state_q    <= S_FIN;
                end else begin
                  step_q  <= 2'd1;
                  state_q <= S_SETUP;
                end
              end else if (job_refine_q && (step_q == 2'd1)) begin
                step_q  <= 2'd2;
                state_q <= S_SETUP;
              end else begin
                state_q <= S_FIN;
              end
            end
            default: begin
              if (sat_q) begin
                skip_valid <= job_live;
                skip_car   <= job_car_q;
                state_q    <= S_DONE;
              end else begin
                state_q <= S_NVFIN;
              end
            end
          endcase
        end

        // header to the decoder, load values
        S_FIN: begin
          hd_in_valid <= job_live;
          hd_in_car   <= job_car_q;
          hd_in_gen   <= job_gen_q;
          hd_in_bits  <= code_reversed(hbits_q);
          state_q     <= S_FIN2;
        end

        S_FIN2: state_q <= S_FIN3;

        S_FIN3: state_q <= S_FIN4;

        S_FIN4: state_q <= S_DONE;

        S_NVFIN: state_q <= S_NVFIN2;

        S_NVFIN2: begin
          nv_valid <= job_live;
          nv_car   <= job_car_q;
          nv_gen   <= job_gen_q;
          nv_value <= (nv_prod_q[42:32] != 11'd0) ? {SIR_NV_W{1'b1}} : nv_prod_q[31:16];
          state_q  <= S_DONE;
        end

        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Per-carrier registers
  // ==========================================================================
  wire job_end = (state_q == S_DONE);
  wire est_end = job_end && (job_q == JOB_EST) && job_live;
  wire hdr_end = (state_q == S_FIN4) && job_live;
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_pend_r <= {NC{1'b0}};
      hdr_pend_r <= {NC{1'b0}};
      nv_pend_r  <= {NC{1'b0}};
      est_ok_r   <= {NC{1'b0}};
      refine_r   <= {NC{1'b0}};
      search_r   <= {NC{1'b0}};
      for (c = 0; c < NC; c = c + 1) begin
        base_r[c]       <= {CNT_W{1'b0}};
        cr_freq_r[c]    <= {SIR_FREQ_W{1'b0}};
        code_r[c]       <= {SIR_HDR_LEN{1'b0}};
        freq_r[c]       <= {SIR_FREQ_W{1'b0}};
        phase_r[c]      <= {PH_W{1'b0}};
        ref_r[c]        <= {REF_W{1'b0}};
        load_phase_r[c] <= {SIR_PHASE_W{1'b0}};
        load_freq_r[c]  <= {SIR_FREQ_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (rf_restart_valid && (rf_restart_car == c[SIR_CAR_W-1:0])) begin
          est_pend_r[c] <= 1'b0;
          hdr_pend_r[c] <= 1'b0;
          nv_pend_r[c]  <= 1'b0;
          est_ok_r[c]   <= 1'b0;
        end else begin
          // job start consumes the request
          if (start_job && (pick_car == c[SIR_CAR_W-1:0])) begin
            case (pick_job)
              JOB_EST: est_pend_r[c] <= 1'b0;
              JOB_HDR: hdr_pend_r[c] <= 1'b0;
              default: nv_pend_r[c] <= 1'b0;
            endcase
          end
          if (det_valid && (det_car == c[SIR_CAR_W-1:0])) begin
            est_pend_r[c] <= 1'b1;
            est_ok_r[c]   <= 1'b0;
            refine_r[c]   <= det_refine;
            search_r[c]   <= det_search;
            base_r[c]     <= det_base;
            cr_freq_r[c]  <= det_cr_freq;
          end
          if (hend_valid && (hend_car == c[SIR_CAR_W-1:0])) begin
            hdr_pend_r[c] <= 1'b1;
          end
          if (nv_req_valid && (nv_req_car == c[SIR_CAR_W-1:0])) begin
            nv_pend_r[c] <= 1'b1;
            code_r[c]    <= nv_req_code;
          end
          if (est_end && (job_car_q == c[SIR_CAR_W-1:0]) &&
              !(det_valid && (det_car == c[SIR_CAR_W-1:0]))) begin
            est_ok_r[c] <= (step_q == 2'd2);
            freq_r[c]   <= job_freq_q;
            phase_r[c]  <= job_phase_q;
            ref_r[c]    <= job_ref_q;
          end
          if (hdr_end && (job_car_q == c[SIR_CAR_W-1:0])) begin
            freq_r[c]       <= job_freq_q;
            phase_r[c]      <= job_phase_q;
            ref_r[c]        <= job_ref_q;
            load_phase_r[c] <= theta_68;
            load_freq_r[c]  <= job_freq_q;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Pending search retunes
  // ==========================================================================
  // A search retune is parked here once its header has gone to the decoder,
  // and it is sent on the decoded-header pulse (nv_req), so a false detection
  // whose header fails or times out never moves the NCO.
  reg [NC-1:0] ret_pend_r;
  reg [SIR_NCO_W-1:0] ret_hold_r[0:NC-1];

  wire ret_park = (state_q == S_FIN2) && job_live && job_search_q;
  wire ret_send = nv_req_valid && ret_pend_r[nv_req_car] && rf_steer_en &&
       !(rf_restart_valid && (rf_restart_car == nv_req_car));
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < NC; r = r + 1) begin
        ret_pend_r[r] <= 1'b0;
      end
    end else begin
      for (r = 0; r < NC; r = r + 1) begin
        if ((rf_restart_valid && (rf_restart_car == r[SIR_CAR_W-1:0])) ||
            (det_valid && (det_car == r[SIR_CAR_W-1:0]))) begin
          ret_pend_r[r] <= 1'b0;
        end else if (ret_park && (job_car_q == r[SIR_CAR_W-1:0])) begin
          ret_pend_r[r] <= 1'b1;
        end else if (nv_req_valid && (nv_req_car == r[SIR_CAR_W-1:0])) begin
          ret_pend_r[r] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ret_park) begin
      ret_hold_r[job_car_q] <= ret_next_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
      ret_car   <= {SIR_CAR_W{1'b0}};
      ret_gen   <= {SIR_GEN_W{1'b0}};
      ret_delta <= {SIR_NCO_W{1'b0}};
    end else begin
      ret_valid <= ret_send;
      ret_car   <= nv_req_car;
      ret_gen   <= gen_of(nv_req_car);
      ret_delta <= ret_hold_r[nv_req_car];
    end
  end

  wire unused_bits = &{1'b0, cd_out_x[CD_W-1:R_W+4], cd_out_x[3:0], cd_out_y[CD_W-1:R_W+4],
                       cd_out_y[3:0], nv_prod_q[15:0], acc_re[ACC_W-1:41], acc_re[13:0], phase_68[PH_W-SIR_PHASE_W-1:0]};

  genvar k;
  generate
    for (k = 0; k < NC; k = k + 1) begin : g_load
      assign load_phase[k*SIR_PHASE_W+:SIR_PHASE_W] = load_phase_r[k];
      assign load_freq[k*SIR_FREQ_W+:SIR_FREQ_W]    = load_freq_r[k];
    end
  endgenerate

endmodule
