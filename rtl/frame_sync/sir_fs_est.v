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
  output wire hd_in_valid;
  output wire [SIR_CAR_W-1:0] hd_in_car;
  output wire [SIR_GEN_W-1:0] hd_in_gen;
  output wire [SIR_HDR_LEN-1:0] hd_in_bits;
  output wire hfail_valid;
  output wire [SIR_CAR_W-1:0] hfail_car;
  output wire ret_valid;
  output wire [SIR_CAR_W-1:0] ret_car;
  output wire [SIR_GEN_W-1:0] ret_gen;
  output wire [SIR_NCO_W-1:0] ret_delta;
  output wire nv_valid;
  output wire [SIR_CAR_W-1:0] nv_car;
  output wire [SIR_GEN_W-1:0] nv_gen;
  output wire [SIR_NV_W-1:0] nv_value;
  output wire skip_valid;
  output wire [SIR_CAR_W-1:0] skip_car;
  output wire [NC*SIR_PHASE_W-1:0] load_phase;
  output wire [NC*SIR_FREQ_W-1:0] load_freq;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer PH_W = 21;  // phase ramp, 2^-21 cycle
  localparam integer REF_W = 8;  // twice the reference symbol index
  localparam integer CD_W = 24;  // CORDIC data
  localparam integer ANG_W = 18;  // CORDIC angle, 2^-18 cycle
  localparam integer ACC_W = 44;
  localparam integer CTAG_W = 8;

  // ==========================================================================
  // Engine nets
  // ==========================================================================
  // job selection and the job carrier's stored results
  wire start_job;
  wire [1:0] pick_job;
  wire [SIR_CAR_W-1:0] pick_car;
  wire [CNT_W-1:0] car_base;
  wire car_est_ok;
  wire car_refine;
  wire car_search;
  wire [SIR_FREQ_W-1:0] car_cr_freq;
  wire [SIR_HDR_LEN-1:0] car_code;
  wire [SIR_FREQ_W-1:0] car_freq;
  wire [PH_W-1:0] car_phase;
  wire [REF_W-1:0] car_ref;

  // job registers
  wire [4:0] state_q;
  wire [1:0] job_q;
  wire [1:0] step_q;
  wire [SIR_CAR_W-1:0] job_car_q;
  wire job_live;
  wire [SIR_CAR_W-1:0] rr_q;
  wire [SLOT_W-1:0] job_base_q;
  wire job_search_q;
  wire [SIR_FREQ_W-1:0] job_freq_q;
  wire [PH_W-1:0] job_phase_q;
  wire [REF_W-1:0] job_ref_q;
  wire [1:0] pass_q;
  wire [6:0] n_first_q;
  wire [2:0] bshift_q;
  wire [6:0] n_q;
  wire [PH_W-1:0] ramp_cur;
  wire [SIR_PHASE_W-1:0] theta_68;

  // derotated symbols
  wire p1_valid;
  wire p1_sat;
  wire cd_out_valid;
  wire [CD_W-1:0] cd_out_x;
  wire [CD_W-1:0] cd_out_y;
  wire [ANG_W-1:0] cd_out_angle;
  wire [CTAG_W-1:0] cd_out_tag;

  // pass results
  wire cd_vec;
  wire [SIR_HDR_LEN-1:0] hbits_q;
  wire sat_q;
  wire [ACC_W-1:0] acc_re;
  wire [CD_W-1:0] norm_acc_re;
  wire [CD_W-1:0] norm_acc_im;
  wire [CD_W-1:0] norm_sum_re;
  wire [CD_W-1:0] norm_sum_im;
  wire norm_done;
  wire [ANG_W-1:0] ang_sum_q;
  wire [SIR_FREQ_W-1:0] freq_step;
  wire [42:0] nv_prod_q;

  // ==========================================================================
  // Job selection and per-carrier results
  // ==========================================================================
  sir_fs_jobs u_jobs (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .det_valid       (det_valid),
      .det_car         (det_car),
      .det_base        (det_base),
      .det_refine      (det_refine),
      .det_search      (det_search),
      .det_cr_freq     (det_cr_freq),
      .hend_valid      (hend_valid),
      .hend_car        (hend_car),
      .nv_req_valid    (nv_req_valid),
      .nv_req_car      (nv_req_car),
      .nv_req_code     (nv_req_code),
      .state_q         (state_q),
      .job_q           (job_q),
      .step_q          (step_q),
      .job_car_q       (job_car_q),
      .job_live        (job_live),
      .job_freq_q      (job_freq_q),
      .job_phase_q     (job_phase_q),
      .job_ref_q       (job_ref_q),
      .theta_68        (theta_68),
      .rr_q            (rr_q),
      .start_job       (start_job),
      .pick_job        (pick_job),
      .pick_car        (pick_car),
      .car_base        (car_base),
      .car_est_ok      (car_est_ok),
      .car_refine      (car_refine),
      .car_search      (car_search),
      .car_cr_freq     (car_cr_freq),
      .car_code        (car_code),
      .car_freq        (car_freq),
      .car_phase       (car_phase),
      .car_ref         (car_ref),
      .load_phase      (load_phase),
      .load_freq       (load_freq)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  sir_fs_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .sym_count       (sym_count),
      .start_job       (start_job),
      .pick_job        (pick_job),
      .pick_car        (pick_car),
      .car_base        (car_base),
      .car_est_ok      (car_est_ok),
      .car_refine      (car_refine),
      .car_search      (car_search),
      .car_cr_freq     (car_cr_freq),
      .car_freq        (car_freq),
      .car_phase       (car_phase),
      .car_ref         (car_ref),
      .sat_q           (sat_q),
      .norm_done       (norm_done),
      .cd_vec          (cd_vec),
      .cd_out_tag      (cd_out_tag),
      .freq_step       (freq_step),
      .ang_sum_q       (ang_sum_q),
      .hbits_q         (hbits_q),
      .nv_prod_q       (nv_prod_q),
      .state_q         (state_q),
      .job_q           (job_q),
      .step_q          (step_q),
      .job_car_q       (job_car_q),
      .job_live        (job_live),
      .rr_q            (rr_q),
      .job_base_q      (job_base_q),
      .job_search_q    (job_search_q),
      .job_freq_q      (job_freq_q),
      .job_phase_q     (job_phase_q),
      .job_ref_q       (job_ref_q),
      .pass_q          (pass_q),
      .n_first_q       (n_first_q),
      .bshift_q        (bshift_q),
      .n_q             (n_q),
      .ramp_cur        (ramp_cur),
      .theta_68        (theta_68),
      .hd_in_valid     (hd_in_valid),
      .hd_in_car       (hd_in_car),
      .hd_in_gen       (hd_in_gen),
      .hd_in_bits      (hd_in_bits),
      .hfail_valid     (hfail_valid),
      .hfail_car       (hfail_car),
      .nv_valid        (nv_valid),
      .nv_car          (nv_car),
      .nv_gen          (nv_gen),
      .nv_value        (nv_value),
      .skip_valid      (skip_valid),
      .skip_car        (skip_car)
  );

  // ==========================================================================
  // Store read and derotation
  // ==========================================================================
  sir_fs_derot u_derot (
      .clk         (clk),
      .rst_n       (rst_n),
      .state_q     (state_q),
      .job_car_q   (job_car_q),
      .job_base_q  (job_base_q),
      .n_q         (n_q),
      .ramp_cur    (ramp_cur),
      .pass_q      (pass_q),
      .hbits_q     (hbits_q),
      .norm_acc_re (norm_acc_re),
      .norm_acc_im (norm_acc_im),
      .norm_sum_re (norm_sum_re),
      .norm_sum_im (norm_sum_im),
      .st_rd_en    (st_rd_en),
      .st_rd_addr  (st_rd_addr),
      .st_rd_data  (st_rd_data),
      .p1_valid    (p1_valid),
      .p1_sat      (p1_sat),
      .cd_out_valid(cd_out_valid),
      .cd_out_x    (cd_out_x),
      .cd_out_y    (cd_out_y),
      .cd_out_angle(cd_out_angle),
      .cd_out_tag  (cd_out_tag)
  );

  // ==========================================================================
  // Lag products and slicer
  // ==========================================================================
  sir_fs_lag u_lag (
      .clk         (clk),
      .rst_n       (rst_n),
      .state_q     (state_q),
      .job_q       (job_q),
      .pass_q      (pass_q),
      .n_first_q   (n_first_q),
      .bshift_q    (bshift_q),
      .car_code    (car_code),
      .p1_valid    (p1_valid),
      .p1_sat      (p1_sat),
      .cd_out_valid(cd_out_valid),
      .cd_out_x    (cd_out_x),
      .cd_out_y    (cd_out_y),
      .cd_out_angle(cd_out_angle),
      .cd_out_tag  (cd_out_tag),
      .cd_vec      (cd_vec),
      .hbits_q     (hbits_q),
      .sat_q       (sat_q),
      .acc_re      (acc_re),
      .norm_acc_re (norm_acc_re),
      .norm_acc_im (norm_acc_im),
      .norm_sum_re (norm_sum_re),
      .norm_sum_im (norm_sum_im),
      .norm_done   (norm_done),
      .ang_sum_q   (ang_sum_q),
      .freq_step   (freq_step)
  );

  // ==========================================================================
  // Retune and noise scaling
  // ==========================================================================
  sir_fs_retune u_retune (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .det_valid       (det_valid),
      .det_car         (det_car),
      .nv_req_valid    (nv_req_valid),
      .nv_req_car      (nv_req_car),
      .state_q         (state_q),
      .job_car_q       (job_car_q),
      .job_live        (job_live),
      .job_search_q    (job_search_q),
      .job_freq_q      (job_freq_q),
      .acc_re          (acc_re),
      .nv_prod_q       (nv_prod_q),
      .ret_valid       (ret_valid),
      .ret_car         (ret_car),
      .ret_gen         (ret_gen),
      .ret_delta       (ret_delta)
  );

endmodule
