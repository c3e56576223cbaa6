// ============================================================================
// sir_fs_lane.v : estimator lane for the carriers of one store bank
// ============================================================================

module sir_fs_lane #(
    parameter integer LANE = 0
) (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    det_valid,
    det_car,
    det_base,
    det_refine,
    det_search,
    det_cr_freq,
    dl_valid,
    dl_car,
    dl_horizon,
    hend_valid,
    hend_car,
    hend_base,
    nv_req_valid,
    nv_req_car,
    nv_req_code,
    sym_count,
    st_rd_en,
    st_rd_addr,
    st_rd_data,
    fin_turn,
    cm_valid,
    cm_car,
    cm_freq,
    cm_acc_re,
    c1_live,
    c1_kind,
    c1_gen,
    c1_hbits,
    c2_valid,
    c2_live,
    c2_kind,
    c2_car,
    c2_gen,
    c3_valid,
    c3_live,
    c3_kind,
    c3_search,
    c3_car,
    c3_gen,
    ld_phase,
    ld_freq
);

  `include "sir_defs.vh"

  localparam integer NCAR = SIR_NCAR;
  localparam integer NC = SIR_NCAR / 2;  // slots of the lane
  localparam integer CNT_W = 16;
  localparam integer SLOT_W = 7;
  localparam integer ST_W = 2 * SIR_SMP_W + 1;
  localparam integer ST_ADDR_W = SIR_CAR_W - 1 + SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire [NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire det_valid;
  input wire [SIR_CAR_W-1:0] det_car;
  input wire [CNT_W-1:0] det_base;
  input wire det_refine;
  input wire det_search;
  input wire [SIR_FREQ_W-1:0] det_cr_freq;
  input wire dl_valid;
  input wire [SIR_CAR_W-1:0] dl_car;
  input wire [17:0] dl_horizon;
  input wire hend_valid;
  input wire [SIR_CAR_W-1:0] hend_car;
  input wire [CNT_W-1:0] hend_base;
  input wire nv_req_valid;
  input wire [SIR_CAR_W-1:0] nv_req_car;
  input wire [SIR_HDR_LEN-1:0] nv_req_code;
  input wire [NCAR*CNT_W-1:0] sym_count;
  output wire st_rd_en;
  output wire [ST_ADDR_W-1:0] st_rd_addr;
  input wire [ST_W-1:0] st_rd_data;
  input wire fin_turn;
  output wire cm_valid;
  output wire [SIR_CAR_W-1:0] cm_car;
  output wire [SIR_FREQ_W-1:0] cm_freq;
  output wire [43:0] cm_acc_re;
  output wire c1_live;
  output wire [5:0] c1_kind;
  output wire [SIR_GEN_W-1:0] c1_gen;
  output wire [SIR_HDR_LEN-1:0] c1_hbits;
  output wire c2_valid;
  output wire c2_live;
  output wire [5:0] c2_kind;
  output wire [SIR_CAR_W-1:0] c2_car;
  output wire [SIR_GEN_W-1:0] c2_gen;
  output wire c3_valid;
  output wire c3_live;
  output wire [5:0] c3_kind;
  output wire c3_search;
  output wire [SIR_CAR_W-1:0] c3_car;
  output wire [SIR_GEN_W-1:0] c3_gen;
  output wire [SIR_PHASE_W-1:0] ld_phase;
  output wire [SIR_FREQ_W-1:0] ld_freq;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer CW = SIR_CAR_W - 1;
  localparam integer PH_W = 21;  // phase ramp, 2^-21 cycle
  localparam integer REF_W = 8;  // twice the reference symbol index
  localparam integer CD_W = 24;  // CORDIC data
  localparam integer ANG_W = 18;  // CORDIC angle, 2^-18 cycle
  localparam integer R_W = 18;  // rotated symbol
  localparam integer ACC_W = 44;
  localparam integer SUM_W = 24;
  localparam integer CTAG_W = CW + 8;
  localparam integer FIN_W = 6;

  // ==========================================================================
  // Engine nets
  // ==========================================================================
  // grants
  wire iss_valid_q;
  wire [CW-1:0] iss_slot_q;
  wire ramp_gnt_q;
  wire [CW-1:0] ramp_slot_q;
  wire tail_gnt_q;
  wire [CW-1:0] tail_slot_q;
  wire fin_gnt_q;
  wire [CW-1:0] fin_slot_q;

  // slot registers
  wire [NC-1:0] slot_clear;
  wire [NC-1:0] slot_busy;
  wire [NC-1:0] slot_kill;
  wire [NC*FIN_W-1:0] slot_kind;
  wire [NC*SIR_GEN_W-1:0] slot_gen;
  wire [NC*2-1:0] slot_job;
  wire [NC*2-1:0] slot_step;
  wire [NC*2-1:0] slot_pass;
  wire [NC*7-1:0] slot_n;
  wire [NC*7-1:0] slot_first;
  wire [NC*7-1:0] slot_last;
  wire [NC*3-1:0] slot_bshift;
  wire [NC-1:0] slot_search;
  wire [NC*SIR_FREQ_W-1:0] slot_freq;
  wire [NC*PH_W-1:0] slot_phase;
  wire [NC*REF_W-1:0] slot_ref;
  wire [NC*PH_W-1:0] slot_ramp;
  wire [NC*SIR_HDR_LEN-1:0] slot_hbits;

  // symbol path
  wire sym_valid;
  wire [CW-1:0] sym_slot;
  wire cd_out_valid;
  wire [CD_W-1:0] cd_out_x;
  wire [CD_W-1:0] cd_out_y;
  wire [ANG_W-1:0] cd_out_angle;
  wire [CTAG_W-1:0] cd_out_tag;
  wire slice_we;
  wire [CW-1:0] slice_slot;
  wire [5:0] slice_index;
  wire slice_bit;
  wire mul_valid;
  wire [CW-1:0] mul_slot;
  wire [R_W-1:0] mul_a_re;
  wire [R_W-1:0] mul_a_im;
  wire [R_W-1:0] mul_b_re;
  wire [R_W-1:0] mul_b_im;

  // pass ends
  wire ramp_ack;
  wire [CW-1:0] ramp_ack_slot;
  wire [PH_W-1:0] ramp_phase;
  wire [PH_W-1:0] ramp_prod;
  wire [ACC_W-1:0] tail_re;
  wire [ACC_W-1:0] tail_im;
  wire [SUM_W-1:0] sum_re;
  wire [SUM_W-1:0] sum_im;
  wire tail_busy;
  wire vec_valid;
  wire [CW-1:0] vec_slot;
  wire vec_sel;
  wire [CD_W-1:0] vec_x;
  wire [CD_W-1:0] vec_y;
  wire vec_done;
  wire [CW-1:0] vec_done_slot;
  wire [ANG_W-1:0] ang_acc_q;
  wire [ANG_W-1:0] ang_sum;
  wire upd_valid;
  wire [CW-1:0] upd_slot;
  wire [SIR_FREQ_W-1:0] upd_freq_in;
  wire [SIR_FREQ_W-1:0] upd_step;
  wire [PH_W-1:0] upd_phase_in;
  wire [PH_W-1:0] upd_mul;
  wire [ANG_W-1:0] upd_ang;
  wire [REF_W-1:0] upd_ref;

  // commit
  wire [ACC_W-1:0] fin_re;

  // ==========================================================================
  // Job slots and grants
  // ==========================================================================
  sir_fs_jobs #(
      .NC  (NC),
      .CW  (CW),
      .LANE(LANE)
  ) u_jobs (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .det_valid       (det_valid),
      .det_car         (det_car),
      .det_base        (det_base),
      .det_refine      (det_refine),
      .det_search      (det_search),
      .det_cr_freq     (det_cr_freq),
      .dl_valid        (dl_valid),
      .dl_car          (dl_car),
      .dl_horizon      (dl_horizon),
      .hend_valid      (hend_valid),
      .hend_car        (hend_car),
      .hend_base       (hend_base),
      .nv_req_valid    (nv_req_valid),
      .nv_req_car      (nv_req_car),
      .nv_req_code     (nv_req_code),
      .sym_count       (sym_count),
      .tail_busy       (tail_busy),
      .fin_turn        (fin_turn),
      .ramp_ack        (ramp_ack),
      .ramp_ack_slot   (ramp_ack_slot),
      .ramp_phase      (ramp_phase),
      .ramp_prod       (ramp_prod),
      .upd_valid       (upd_valid),
      .upd_slot        (upd_slot),
      .upd_freq_in     (upd_freq_in),
      .upd_step        (upd_step),
      .upd_phase_in    (upd_phase_in),
      .upd_mul         (upd_mul),
      .upd_ang         (upd_ang),
      .upd_ref         (upd_ref),
      .sym_valid       (sym_valid),
      .sym_slot        (sym_slot),
      .sym_sat         (st_rd_data[ST_W-1]),
      .slice_we        (slice_we),
      .slice_slot      (slice_slot),
      .slice_index     (slice_index),
      .slice_bit       (slice_bit),
      .iss_valid_q     (iss_valid_q),
      .iss_slot_q      (iss_slot_q),
      .st_rd_addr      (st_rd_addr),
      .ramp_gnt_q      (ramp_gnt_q),
      .ramp_slot_q     (ramp_slot_q),
      .tail_gnt_q      (tail_gnt_q),
      .tail_slot_q     (tail_slot_q),
      .fin_gnt_q       (fin_gnt_q),
      .fin_slot_q      (fin_slot_q),
      .slot_clear      (slot_clear),
      .slot_busy       (slot_busy),
      .slot_kill       (slot_kill),
      .slot_kind       (slot_kind),
      .slot_gen        (slot_gen),
      .slot_job        (slot_job),
      .slot_step       (slot_step),
      .slot_pass       (slot_pass),
      .slot_n          (slot_n),
      .slot_first      (slot_first),
      .slot_last       (slot_last),
      .slot_bshift     (slot_bshift),
      .slot_search     (slot_search),
      .slot_freq       (slot_freq),
      .slot_phase      (slot_phase),
      .slot_ref        (slot_ref),
      .slot_ramp       (slot_ramp),
      .slot_hbits      (slot_hbits)
  );

  // ==========================================================================
  // Store read and derotation
  // ==========================================================================
  assign st_rd_en = iss_valid_q;

  sir_fs_derot #(
      .NC(NC),
      .CW(CW)
  ) u_derot (
      .clk         (clk),
      .rst_n       (rst_n),
      .iss_valid_q (iss_valid_q),
      .iss_slot_q  (iss_slot_q),
      .slot_n      (slot_n),
      .slot_ramp   (slot_ramp),
      .slot_pass   (slot_pass),
      .slot_hbits  (slot_hbits),
      .vec_valid   (vec_valid),
      .vec_slot    (vec_slot),
      .vec_sel     (vec_sel),
      .vec_x       (vec_x),
      .vec_y       (vec_y),
      .st_rd_data  (st_rd_data),
      .sym_valid   (sym_valid),
      .sym_slot    (sym_slot),
      .cd_out_valid(cd_out_valid),
      .cd_out_x    (cd_out_x),
      .cd_out_y    (cd_out_y),
      .cd_out_angle(cd_out_angle),
      .cd_out_tag  (cd_out_tag)
  );

  // ==========================================================================
  // Block means, lag products and slicer
  // ==========================================================================
  sir_fs_lag #(
      .NC(NC),
      .CW(CW)
  ) u_lag (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_clear   (slot_clear),
      .slot_pass    (slot_pass),
      .slot_first   (slot_first),
      .slot_bshift  (slot_bshift),
      .cd_out_valid (cd_out_valid),
      .cd_out_x     (cd_out_x),
      .cd_out_y     (cd_out_y),
      .cd_out_angle (cd_out_angle),
      .cd_out_tag   (cd_out_tag),
      .slice_we     (slice_we),
      .slice_slot   (slice_slot),
      .slice_index  (slice_index),
      .slice_bit    (slice_bit),
      .mul_valid    (mul_valid),
      .mul_slot     (mul_slot),
      .mul_a_re     (mul_a_re),
      .mul_a_im     (mul_a_im),
      .mul_b_re     (mul_b_re),
      .mul_b_im     (mul_b_im),
      .sum_slot     (tail_slot_q),
      .sum_re       (sum_re),
      .sum_im       (sum_im),
      .vec_done     (vec_done),
      .vec_done_slot(vec_done_slot),
      .ang_acc_q    (ang_acc_q),
      .ang_sum      (ang_sum)
  );

  sir_fs_mac #(
      .NC   (NC),
      .CW   (CW),
      .R_W  (R_W),
      .ACC_W(ACC_W)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (slot_clear),
      .mul_valid(mul_valid),
      .mul_slot (mul_slot),
      .a_re     (mul_a_re),
      .a_im     (mul_a_im),
      .b_re     (mul_b_re),
      .b_im     (mul_b_im),
      .tail_slot(tail_slot_q),
      .tail_re  (tail_re),
      .tail_im  (tail_im),
      .fin_slot (fin_slot_q),
      .fin_re   (fin_re)
  );

  // ==========================================================================
  // Pass ends, estimate update and commit
  // ==========================================================================
  sir_fs_seq #(
      .NC  (NC),
      .CW  (CW),
      .LANE(LANE)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .slot_kill       (slot_kill),
      .slot_kind       (slot_kind),
      .slot_gen        (slot_gen),
      .slot_first      (slot_first),
      .slot_last       (slot_last),
      .slot_bshift     (slot_bshift),
      .slot_search     (slot_search),
      .slot_freq       (slot_freq),
      .slot_phase      (slot_phase),
      .slot_ref        (slot_ref),
      .slot_hbits      (slot_hbits),
      .ramp_gnt_q      (ramp_gnt_q),
      .ramp_slot_q     (ramp_slot_q),
      .ramp_ack        (ramp_ack),
      .ramp_ack_slot   (ramp_ack_slot),
      .ramp_phase      (ramp_phase),
      .ramp_prod       (ramp_prod),
      .tail_gnt_q      (tail_gnt_q),
      .tail_slot_q     (tail_slot_q),
      .tail_re         (tail_re),
      .tail_im         (tail_im),
      .sum_re          (sum_re),
      .sum_im          (sum_im),
      .tail_busy       (tail_busy),
      .vec_valid       (vec_valid),
      .vec_slot        (vec_slot),
      .vec_sel         (vec_sel),
      .vec_x           (vec_x),
      .vec_y           (vec_y),
      .vec_done        (vec_done),
      .vec_done_slot   (vec_done_slot),
      .ang_acc_q       (ang_acc_q),
      .ang_sum         (ang_sum),
      .upd_valid       (upd_valid),
      .upd_slot        (upd_slot),
      .upd_freq_in     (upd_freq_in),
      .upd_step        (upd_step),
      .upd_phase_in    (upd_phase_in),
      .upd_mul         (upd_mul),
      .upd_ang         (upd_ang),
      .upd_ref         (upd_ref),
      .fin_gnt_q       (fin_gnt_q),
      .fin_slot_q      (fin_slot_q),
      .fin_re          (fin_re),
      .cm_valid        (cm_valid),
      .cm_car          (cm_car),
      .cm_freq         (cm_freq),
      .cm_acc_re       (cm_acc_re),
      .c1_live         (c1_live),
      .c1_kind         (c1_kind),
      .c1_gen          (c1_gen),
      .c1_hbits        (c1_hbits),
      .c2_valid        (c2_valid),
      .c2_live         (c2_live),
      .c2_kind         (c2_kind),
      .c2_car          (c2_car),
      .c2_gen          (c2_gen),
      .c3_valid        (c3_valid),
      .c3_live         (c3_live),
      .c3_kind         (c3_kind),
      .c3_search       (c3_search),
      .c3_car          (c3_car),
      .c3_gen          (c3_gen),
      .c3_theta        (ld_phase),
      .c3_freq         (ld_freq)
  );

  wire unused_bits = &{1'b0, slot_busy, slot_job, slot_step};

endmodule
