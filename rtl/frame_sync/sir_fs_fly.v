// ============================================================================
// sir_fs_fly.v : flywheel context store and symbol step
// ============================================================================

module sir_fs_fly (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    acq_state,
    cr_freq,
    pre_car,
    sym_valid,
    sym_car,
    sym_gen,
    sym_seq,
    sym_retune,
    sym_count,
    corr_above,
    corr_near,
    corr_peak,
    corr_score,
    corr_peak_score,
    hdr_state,
    hdr_mod,
    hdr_length,
    hdr_pilot,
    ret_valid,
    ret_car,
    clr_valid,
    clr_car,
    load_phase,
    load_freq,
    ann_valid,
    ann_kind,
    ann_index,
    ann_mod,
    ann_first,
    ann_last,
    ann_discard,
    ann_load_phase,
    ann_load_freq,
    det_valid,
    det_coast,
    det_car,
    det_base,
    det_refine,
    det_search,
    det_cr_freq,
    hend_valid,
    hend_car,
    hend_base,
    evt_req_valid,
    evt_req_car,
    evt_req,
    evt_req_seq,
    det_seq,
    fs_bar_valid,
    fs_bar_car,
    fs_bar_gen,
    fs_bar_seq,
    fs_bar_free
);

  `include "sir_defs.vh"
  `include "sir_fs_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer CNT_W = 16;
  localparam integer SCORE_W = 11;  // S6.4, log2 of the normalized metric

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [NC*SIR_ACQ_W-1:0] acq_state;
  input wire [NC*SIR_FREQ_W-1:0] cr_freq;
  input wire [SIR_CAR_W-1:0] pre_car;
  input wire sym_valid;
  input wire [SIR_CAR_W-1:0] sym_car;
  input wire [SIR_GEN_W-1:0] sym_gen;
  input wire [SIR_SEQ_W-1:0] sym_seq;
  input wire sym_retune;
  input wire [CNT_W-1:0] sym_count;
  input wire corr_above;
  input wire corr_near;
  input wire corr_peak;
  input wire [SCORE_W-1:0] corr_score;
  input wire [SCORE_W-1:0] corr_peak_score;
  input wire [NC*2-1:0] hdr_state;
  input wire [NC*2-1:0] hdr_mod;
  input wire [NC*SIR_LEN_FIELD_W-1:0] hdr_length;
  input wire [NC-1:0] hdr_pilot;
  input wire ret_valid;
  input wire [SIR_CAR_W-1:0] ret_car;
  input wire clr_valid;
  input wire [SIR_CAR_W-1:0] clr_car;
  input wire [NC*SIR_PHASE_W-1:0] load_phase;
  input wire [NC*SIR_FREQ_W-1:0] load_freq;
  output wire ann_valid;
  output wire [SIR_KIND_W-1:0] ann_kind;
  output wire [SIR_INDEX_W-1:0] ann_index;
  output wire [1:0] ann_mod;
  output wire ann_first;
  output wire ann_last;
  output wire ann_discard;
  output wire [SIR_PHASE_W-1:0] ann_load_phase;
  output wire [SIR_FREQ_W-1:0] ann_load_freq;
  output wire det_valid;
  output wire det_coast;
  output wire [SIR_CAR_W-1:0] det_car;
  output wire [CNT_W-1:0] det_base;
  output wire det_refine;
  output wire det_search;
  output wire [SIR_FREQ_W-1:0] det_cr_freq;
  output wire hend_valid;
  output wire [SIR_CAR_W-1:0] hend_car;
  output wire [CNT_W-1:0] hend_base;
  output wire evt_req_valid;
  output wire [SIR_CAR_W-1:0] evt_req_car;
  output wire [SIR_FSE_W-1:0] evt_req;
  output wire [SIR_SEQ_W-1:0] evt_req_seq;
  output wire [SIR_SEQ_W-1:0] det_seq;
  output wire fs_bar_valid;
  output wire [SIR_CAR_W-1:0] fs_bar_car;
  output wire [SIR_GEN_W-1:0] fs_bar_gen;
  output wire [SIR_SEQ_W-1:0] fs_bar_seq;
  output wire fs_bar_free;

  // ==========================================================================
  // Per-carrier context
  // ==========================================================================
  reg  [      1:0] fw_r                                        [0:NC-1];
  reg  [   NC-1:0] act_r;
  reg  [      2:0] part_r                                      [0:NC-1];
  reg  [      9:0] idx_r                                       [0:NC-1];
  reg  [      4:0] blk_r                                       [0:NC-1];
  reg  [CNT_W-1:0] pos_r                                       [0:NC-1];
  reg  [      1:0] fmod_r                                      [0:NC-1];
  reg  [      4:0] flen_r                                      [0:NC-1];
  reg  [   NC-1:0] fpil_r;
  reg  [   NC-1:0] fsearch_r;
  reg  [   NC-1:0] crload_r;
  reg  [      3:0] miss_r                                      [0:NC-1];
  reg  [   NC-1:0] anyfree_r;
  reg  [   NC-1:0] free_r;
  reg  [   NC-1:0] started_r;
  reg  [      9:0] r1024_r                                     [0:NC-1];
  reg  [      5:0] q1024_r                                     [0:NC-1];
  reg  [     10:0] r1056_r                                     [0:NC-1];
  reg  [      5:0] q1056_r                                     [0:NC-1];
  reg  [      1:0] settle_r                                    [0:NC-1];
  reg  [     15:0] scount_r                                    [0:NC-1];
  reg  [      6:0] srun_r                                      [0:NC-1];
  reg  [   NC-1:0] exp_act_r;
  reg  [   NC-1:0] exp_own_r;
  reg  [CNT_W-1:0] exp_left_r                                  [0:NC-1];
  reg  [SCORE_W-1:0] score_r                                   [0:NC-1];
  reg  [SCORE_W-1:0] exp_score_r                               [0:NC-1];
  reg  [   NC-1:0] held_act_r;
  reg  [CNT_W-1:0] held_left_r                                 [0:NC-1];
  reg  [SCORE_W-1:0] held_score_r                              [0:NC-1];

  // ==========================================================================
  // Context read, one clock ahead of the symbol step
  // ==========================================================================
  // A symbol of the same carrier is at least 8 clocks away, so the snapshot
  // only has to follow a retune or restart that lands in the same clock.
  reg  [      1:0] sn_fw;
  reg              sn_act;
  reg  [      2:0] sn_part;
  reg  [      9:0] sn_idx;
  reg  [      4:0] sn_blk;
  reg  [CNT_W-1:0] sn_pos;
  reg  [      3:0] sn_miss;
  reg  [      4:0] sn_flen;
  reg  [      1:0] sn_fmod;
  reg              sn_fpil;
  reg              sn_fsearch;
  reg              sn_crload;
  reg              sn_anyfree;
  reg              sn_free;
  reg              sn_started;
  reg  [      9:0] sn_r1024;
  reg  [      5:0] sn_q1024;
  reg  [     10:0] sn_r1056;
  reg  [      5:0] sn_q1056;
  reg  [      1:0] sn_settle;
  reg  [     15:0] sn_scount;
  reg  [      6:0] sn_srun;
  reg              sn_exp_act;
  reg              sn_exp_own;
  reg  [CNT_W-1:0] sn_exp_left;
  reg  [SCORE_W-1:0] sn_score;
  reg  [SCORE_W-1:0] sn_exp_score;
  reg              sn_held_act;
  reg  [CNT_W-1:0] sn_held_left;
  reg  [SCORE_W-1:0] sn_held_score;
  reg              sn_kill;

  // A taken steering clear moves the mixer like a retune and waits the same
  // way. One decode serves the snapshot and the context update.
  wire [   NC-1:0] steer_hit = (ret_valid ? ({{(NC - 1) {1'b0}}, 1'b1} << ret_car) : {NC{1'b0}}) |
                               (clr_valid ? ({{(NC - 1) {1'b0}}, 1'b1} << clr_car) : {NC{1'b0}});
  wire             pre_ret = steer_hit[pre_car];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_fw      <= FW_OFF;
      sn_act     <= 1'b0;
      sn_part    <= P_SOF;
      sn_idx     <= 10'd0;
      sn_blk     <= 5'd0;
      sn_pos     <= {CNT_W{1'b0}};
      sn_miss    <= 4'd0;
      sn_flen    <= 5'd0;
      sn_fmod    <= 2'd0;
      sn_fpil    <= 1'b0;
      sn_fsearch <= 1'b0;
      sn_crload  <= 1'b0;
      sn_anyfree <= 1'b0;
      sn_free    <= 1'b0;
      sn_started <= 1'b0;
      sn_r1024   <= 10'd0;
      sn_q1024   <= 6'd0;
      sn_r1056   <= 11'd0;
      sn_q1056   <= 6'd0;
      sn_settle  <= ST_IDLE;
      sn_scount  <= 16'd0;
      sn_srun    <= 7'd0;
      sn_exp_act <= 1'b0;
      sn_exp_own <= 1'b0;
      sn_exp_left <= {CNT_W{1'b0}};
      sn_score   <= {SCORE_W{1'b0}};
      sn_exp_score <= {SCORE_W{1'b0}};
      sn_held_act <= 1'b0;
      sn_held_left <= {CNT_W{1'b0}};
      sn_held_score <= {SCORE_W{1'b0}};
      sn_kill    <= 1'b0;
    end else begin
      sn_fw      <= fw_r[pre_car];
      sn_act     <= act_r[pre_car];
      sn_part    <= part_r[pre_car];
      sn_idx     <= idx_r[pre_car];
      sn_blk     <= blk_r[pre_car];
      sn_pos     <= pos_r[pre_car];
      sn_miss    <= miss_r[pre_car];
      sn_flen    <= flen_r[pre_car];
      sn_fmod    <= fmod_r[pre_car];
      sn_fpil    <= fpil_r[pre_car];
      sn_fsearch <= fsearch_r[pre_car];
      sn_crload  <= crload_r[pre_car];
      sn_anyfree <= anyfree_r[pre_car];
      sn_free    <= free_r[pre_car];
      sn_started <= started_r[pre_car];
      sn_r1024   <= r1024_r[pre_car];
      sn_q1024   <= q1024_r[pre_car];
      sn_r1056   <= r1056_r[pre_car];
      sn_q1056   <= q1056_r[pre_car];
      sn_settle  <= pre_ret ? ST_MARK : settle_r[pre_car];
      sn_scount  <= pre_ret ? 16'd0 : scount_r[pre_car];
      sn_srun    <= srun_r[pre_car];
      sn_exp_act <= exp_act_r[pre_car];
      sn_exp_own <= exp_own_r[pre_car];
      sn_exp_left <= exp_left_r[pre_car];
      sn_score   <= score_r[pre_car];
      sn_exp_score <= exp_score_r[pre_car];
      sn_held_act <= held_act_r[pre_car];
      sn_held_left <= held_left_r[pre_car];
      sn_held_score <= held_score_r[pre_car];
      sn_kill    <= rf_restart_valid && (rf_restart_car == pre_car);
    end
  end

  // ==========================================================================
  // Symbol step
  // ==========================================================================
  wire [SIR_CAR_W-1:0] c = sym_car;
  wire live = sym_valid && (sym_gen == rf_gen[c*SIR_GEN_W+:SIR_GEN_W]) && !sn_kill &&
       !(rf_restart_valid && (rf_restart_car == c));
  wire [SIR_ACQ_W-1:0] acq = acq_state[c*SIR_ACQ_W+:SIR_ACQ_W];
  wire [3:0] miss_limit = rf_cfg[c*SIR_CFG_W+SIR_CFG_MISS_LSB+:4];
  wire [15:0] settle_limit = rf_cfg[c*SIR_CFG_W+SIR_CFG_SETTLE_LSB+:16];
  wire [1:0] hst = hdr_state[c*2+:2];

  // next context
  wire [1:0] n_fw;
  wire n_act;
  wire [2:0] n_part;
  wire [9:0] n_idx;
  wire [4:0] n_blk;
  wire [CNT_W-1:0] n_pos;
  wire [1:0] n_fmod;
  wire [4:0] n_flen;
  wire n_fpil;
  wire n_fsearch;
  wire n_crload;
  wire [3:0] n_miss;
  wire n_anyfree;
  wire n_free;
  wire n_started;
  wire [9:0] n_r1024;
  wire [5:0] n_q1024;
  wire [10:0] n_r1056;
  wire [5:0] n_q1056;
  wire [1:0] n_settle;
  wire [15:0] n_scount;
  wire [6:0] n_srun;
  wire n_exp_act;
  wire n_exp_own;
  wire [CNT_W-1:0] n_exp_left;
  wire [SCORE_W-1:0] n_exp_score;
  wire n_held_act;
  wire [CNT_W-1:0] n_held_left;
  wire [SCORE_W-1:0] n_held_score;
  wire cur_held_act;
  wire cur_exp_act;
  wire cur_exp_own;
  wire o_confirm;
  wire lock_confirm;

  // step outputs
  wire [SIR_KIND_W-1:0] o_kind;
  wire [SIR_INDEX_W-1:0] o_index;
  wire [1:0] o_mod;
  wire o_first;
  wire o_last;
  wire [1:0] cur_o_mod;
  wire cur_o_first;
  wire cur_o_last;
  wire o_discard;
  wire o_det;
  wire [CNT_W-1:0] o_base;
  wire [SIR_SEQ_W-1:0] o_bar_seq;
  wire o_hend;
  wire [CNT_W-1:0] o_hend_base;
  wire [SIR_FSE_W-1:0] o_evt;
  wire settled;
  wire settle_to;

  // cursor results ahead of the lock decisions
  wire [1:0] cur_fw;
  wire cur_act;
  wire [2:0] cur_part;
  wire [9:0] cur_idx;
  wire [CNT_W-1:0] cur_pos;
  wire cur_fsearch;
  wire cur_crload;
  wire [3:0] cur_miss;
  wire cur_started;
  wire [1:0] cur_settle;
  wire [SIR_KIND_W-1:0] cur_o_kind;
  wire [SIR_INDEX_W-1:0] cur_o_index;
  wire cur_o_discard;
  wire cur_o_det;
  wire cur_o_coast;
  wire cur_o_hend;
  wire [SIR_FSE_W-1:0] cur_o_evt;

  sir_fs_cursor u_cursor (
      .sym_car     (sym_car),
      .sym_seq     (sym_seq),
      .sym_retune  (sym_retune),
      .sym_count   (sym_count),
      .corr_above  (corr_above),
      .corr_near   (corr_near),
      .corr_score  (corr_score),
      .acq         (acq),
      .miss_limit  (miss_limit),
      .settle_limit(settle_limit),
      .hst         (hst),
      .hdr_mod     (hdr_mod),
      .hdr_length  (hdr_length),
      .hdr_pilot   (hdr_pilot),
      .sn_fw       (sn_fw),
      .sn_act      (sn_act),
      .sn_part     (sn_part),
      .sn_idx      (sn_idx),
      .sn_blk      (sn_blk),
      .sn_pos      (sn_pos),
      .sn_miss     (sn_miss),
      .sn_flen     (sn_flen),
      .sn_fmod     (sn_fmod),
      .sn_fpil     (sn_fpil),
      .sn_fsearch  (sn_fsearch),
      .sn_crload   (sn_crload),
      .sn_anyfree  (sn_anyfree),
      .sn_started  (sn_started),
      .sn_r1024    (sn_r1024),
      .sn_q1024    (sn_q1024),
      .sn_r1056    (sn_r1056),
      .sn_q1056    (sn_q1056),
      .sn_settle   (sn_settle),
      .sn_scount   (sn_scount),
      .sn_srun     (sn_srun),
      .sn_exp_act  (sn_exp_act),
      .sn_exp_own  (sn_exp_own),
      .sn_exp_left (sn_exp_left),
      .sn_exp_score(sn_exp_score),
      .sn_held_act (sn_held_act),
      .sn_held_left(sn_held_left),
      .sn_held_score(sn_held_score),
      .sn_score    (sn_score),
      .n_fw        (cur_fw),
      .n_act       (cur_act),
      .n_part      (cur_part),
      .n_idx       (cur_idx),
      .n_blk       (n_blk),
      .n_pos       (cur_pos),
      .n_fmod      (n_fmod),
      .n_flen      (n_flen),
      .n_fpil      (n_fpil),
      .n_fsearch   (cur_fsearch),
      .n_crload    (cur_crload),
      .n_miss      (cur_miss),
      .n_anyfree   (n_anyfree),
      .n_started   (cur_started),
      .n_r1024     (n_r1024),
      .n_q1024     (n_q1024),
      .n_r1056     (n_r1056),
      .n_q1056     (n_q1056),
      .n_settle    (cur_settle),
      .n_scount    (n_scount),
      .n_srun      (n_srun),
      .n_exp_act   (cur_exp_act),
      .n_exp_own   (cur_exp_own),
      .n_exp_left  (n_exp_left),
      .n_exp_score (n_exp_score),
      .n_held_act  (cur_held_act),
      .n_held_left (n_held_left),
      .n_held_score(n_held_score),
      .o_kind      (cur_o_kind),
      .o_index     (cur_o_index),
      .o_mod       (cur_o_mod),
      .o_first     (cur_o_first),
      .o_last      (cur_o_last),
      .o_discard   (cur_o_discard),
      .o_det       (cur_o_det),
      .o_coast     (cur_o_coast),
      .o_base      (o_base),
      .o_bar_seq   (o_bar_seq),
      .o_hend      (cur_o_hend),
      .o_hend_base (o_hend_base),
      .o_evt       (cur_o_evt),
      .o_confirm   (o_confirm),
      .settled     (settled),
      .settle_to   (settle_to)
  );

  sir_fs_lock u_lock (
      .corr_peak    (corr_peak),
      .corr_peak_score(corr_peak_score),
      .sn_score     (sn_score),
      .settled      (settled),
      .settle_to    (settle_to),
      .hst          (hst),
      .acq          (acq),
      .sn_fw        (sn_fw),
      .sn_act       (sn_act),
      .sn_part      (sn_part),
      .sn_anyfree   (sn_anyfree),
      .sn_free      (sn_free),
      .sn_started   (sn_started),
      .sn_r1024     (sn_r1024),
      .sn_q1024     (sn_q1024),
      .sn_r1056     (sn_r1056),
      .sn_q1056     (sn_q1056),
      .cur_fw       (cur_fw),
      .cur_act      (cur_act),
      .cur_part     (cur_part),
      .cur_idx      (cur_idx),
      .cur_pos      (cur_pos),
      .cur_miss     (cur_miss),
      .cur_fsearch  (cur_fsearch),
      .cur_started  (cur_started),
      .cur_crload   (cur_crload),
      .cur_settle   (cur_settle),
      .cur_o_kind   (cur_o_kind),
      .cur_o_index  (cur_o_index),
      .cur_o_mod    (cur_o_mod),
      .cur_o_first  (cur_o_first),
      .cur_o_last   (cur_o_last),
      .cur_o_discard(cur_o_discard),
      .cur_o_det    (cur_o_det),
      .cur_o_hend   (cur_o_hend),
      .cur_o_evt    (cur_o_evt),
      .cur_exp_act  (cur_exp_act),
      .cur_exp_own  (cur_exp_own),
      .cur_held_act (cur_held_act),
      .n_fw         (n_fw),
      .n_act        (n_act),
      .n_part       (n_part),
      .n_idx        (n_idx),
      .n_pos        (n_pos),
      .n_miss       (n_miss),
      .n_fsearch    (n_fsearch),
      .n_started    (n_started),
      .n_crload     (n_crload),
      .n_settle     (n_settle),
      .o_kind       (o_kind),
      .o_index      (o_index),
      .o_mod        (o_mod),
      .o_first      (o_first),
      .o_last       (o_last),
      .o_discard    (o_discard),
      .o_det        (o_det),
      .o_hend       (o_hend),
      .o_evt        (o_evt),
      .n_exp_act    (n_exp_act),
      .n_exp_own    (n_exp_own),
      .n_held_act   (n_held_act),
      .n_free       (n_free),
      .o_confirm    (lock_confirm)
  );

  // normalized metric of the carrier's latest detection, a peak or a window hit
  wire [SCORE_W-1:0] n_score = !o_det ? sn_score : (cur_o_det ? corr_score : corr_peak_score);

  // ==========================================================================
  // Context update
  // ==========================================================================
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NC; k = k + 1) begin
        fw_r[k]     <= FW_OFF;
        part_r[k]   <= P_SOF;
        idx_r[k]    <= 10'd0;
        blk_r[k]    <= 5'd0;
        pos_r[k]    <= {CNT_W{1'b0}};
        fmod_r[k]   <= 2'd0;
        flen_r[k]   <= 5'd0;
        miss_r[k]   <= 4'd0;
        r1024_r[k]  <= 10'd0;
        q1024_r[k]  <= 6'd0;
        r1056_r[k]  <= 11'd0;
        q1056_r[k]  <= 6'd0;
        settle_r[k] <= ST_IDLE;
        scount_r[k] <= 16'd0;
        srun_r[k]   <= 7'd0;
        exp_left_r[k] <= {CNT_W{1'b0}};
        score_r[k]  <= {SCORE_W{1'b0}};
        exp_score_r[k] <= {SCORE_W{1'b0}};
        held_left_r[k] <= {CNT_W{1'b0}};
        held_score_r[k] <= {SCORE_W{1'b0}};
      end
      act_r     <= {NC{1'b0}};
      exp_act_r <= {NC{1'b0}};
      exp_own_r <= {NC{1'b0}};
      held_act_r <= {NC{1'b0}};
      fpil_r    <= {NC{1'b0}};
      fsearch_r <= {NC{1'b0}};
      crload_r  <= {NC{1'b0}};
      anyfree_r <= {NC{1'b0}};
      free_r    <= {NC{1'b0}};
      started_r <= {NC{1'b0}};
    end else begin
      for (k = 0; k < NC; k = k + 1) begin
        if (rf_restart_valid && (rf_restart_car == k[SIR_CAR_W-1:0])) begin
          fw_r[k]      <= FW_OFF;
          act_r[k]     <= 1'b0;
          part_r[k]    <= P_SOF;
          miss_r[k]    <= 4'd0;
          settle_r[k]  <= ST_IDLE;
          anyfree_r[k] <= 1'b0;
          free_r[k]    <= 1'b0;
          started_r[k] <= 1'b0;
          crload_r[k]  <= 1'b0;
          exp_act_r[k] <= 1'b0;
          exp_own_r[k] <= 1'b0;
          held_act_r[k] <= 1'b0;
        end else begin
          if (live && (c == k[SIR_CAR_W-1:0])) begin
            fw_r[k]      <= n_fw;
            act_r[k]     <= n_act;
            part_r[k]    <= n_part;
            idx_r[k]     <= n_idx;
            blk_r[k]     <= n_blk;
            pos_r[k]     <= n_pos;
            fmod_r[k]    <= n_fmod;
            flen_r[k]    <= n_flen;
            fpil_r[k]    <= n_fpil;
            fsearch_r[k] <= n_fsearch;
            crload_r[k]  <= n_crload;
            miss_r[k]    <= n_miss;
            anyfree_r[k] <= n_anyfree;
            free_r[k]    <= n_free;
            started_r[k] <= n_started;
            r1024_r[k]   <= n_r1024;
            q1024_r[k]   <= n_q1024;
            r1056_r[k]   <= n_r1056;
            q1056_r[k]   <= n_q1056;
            settle_r[k]  <= n_settle;
            scount_r[k]  <= n_scount;
            srun_r[k]    <= n_srun;
            exp_act_r[k] <= n_exp_act;
            exp_own_r[k] <= n_exp_own;
            exp_left_r[k] <= n_exp_left;
            score_r[k]   <= n_score;
            exp_score_r[k] <= n_exp_score;
            held_act_r[k] <= n_held_act;
            held_left_r[k] <= n_held_left;
            held_score_r[k] <= n_held_score;
          end
          // a retune or a steering clear restarts the settle wait
          if (steer_hit[k]) begin
            settle_r[k] <= ST_MARK;
            scount_r[k] <= 16'd0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // A barrier leaves with the context write of its detection and carries the
  // free flag that write leaves in the carrier's context. The flag is taken
  // from the next context here, so the port leaves a register.
  wire bar_kill = rf_restart_valid && (rf_restart_car == c);
  wire n_bar_free = live ? n_free : (free_r[c] && !bar_kill);

  sir_fs_annotate u_annotate (
      .clk           (clk),
      .rst_n         (rst_n),
      .live          (live),
      .sym_car       (sym_car),
      .sym_gen       (sym_gen),
      .sym_seq       (sym_seq),
      .acq           (acq),
      .cr_freq       (cr_freq),
      .load_phase    (load_phase),
      .load_freq     (load_freq),
      .o_kind        (o_kind),
      .o_index       (o_index),
      .o_mod         (o_mod),
      .o_first       (o_first),
      .o_last        (o_last),
      .o_discard     (o_discard),
      .o_det         (o_det),
      .o_coast       (cur_o_coast && o_det),
      .o_base        (o_base),
      .o_bar_seq     (o_bar_seq),
      .o_hend        (o_hend),
      .o_hend_base   (o_hend_base),
      .o_evt         (o_evt),
      .o_confirm     ((o_confirm || lock_confirm) && !settle_to),
      .n_crload      (n_crload),
      .n_bar_free    (n_bar_free),
      .ann_valid     (ann_valid),
      .ann_kind      (ann_kind),
      .ann_index     (ann_index),
      .ann_mod       (ann_mod),
      .ann_first     (ann_first),
      .ann_last      (ann_last),
      .ann_discard   (ann_discard),
      .ann_load_phase(ann_load_phase),
      .ann_load_freq (ann_load_freq),
      .det_valid     (det_valid),
      .det_coast     (det_coast),
      .det_car       (det_car),
      .det_base      (det_base),
      .det_refine    (det_refine),
      .det_search    (det_search),
      .det_cr_freq   (det_cr_freq),
      .hend_valid    (hend_valid),
      .hend_car      (hend_car),
      .hend_base     (hend_base),
      .evt_req_valid (evt_req_valid),
      .evt_req_car   (evt_req_car),
      .evt_req       (evt_req),
      .evt_req_seq   (evt_req_seq),
      .det_seq       (det_seq),
      .fs_bar_valid  (fs_bar_valid),
      .fs_bar_car    (fs_bar_car),
      .fs_bar_gen    (fs_bar_gen),
      .fs_bar_seq    (fs_bar_seq),
      .fs_bar_free   (fs_bar_free)
  );

endmodule
