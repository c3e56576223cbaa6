// ============================================================================
// sir_frame_sync.v : frame synchronizer
// ============================================================================

module sir_frame_sync (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    rf_steer_en,
    acq_state,
    mix_clr_valid,
    mix_clr_car,
    eq_valid,
    eq_tag,
    eq_i,
    eq_q,
    cr_freq,
    fs_valid,
    fs_tag,
    fs_i,
    fs_q,
    fs_kind,
    fs_index,
    fs_mod,
    fs_last,
    fs_discard,
    fs_coast,
    fs_load_phase,
    fs_load_freq,
    hd_in_valid,
    hd_in_car,
    hd_in_gen,
    hd_in_bits,
    hd_out_valid,
    hd_out_car,
    hd_out_gen,
    hd_out_ok,
    hd_out_bits,
    hd_out_ncorr,
    hd_out_code,
    fs_bar_valid,
    fs_bar_car,
    fs_bar_gen,
    fs_bar_seq,
    fs_bar_free,
    fs_rel_valid,
    fs_rel_car,
    fs_rel_gen,
    acq_pass_valid,
    acq_pass_car,
    acq_pass_gen,
    acq_pass_seq,
    fs_evt_valid,
    fs_evt_car,
    fs_evt_gen,
    fs_evt,
    fs_evt_seq,
    fs_ret_valid,
    fs_ret_car,
    fs_ret_gen,
    fs_ret_delta,
    fs_nv_valid,
    fs_nv_car,
    fs_nv_gen,
    fs_nv,
    fs_skip_valid,
    fs_skip_car
);

  `include "sir_defs.vh"
  `include "sir_fs_defs.vh"

  localparam integer NC = SIR_NCAR;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire rf_steer_en;
  input wire [NC*SIR_ACQ_W-1:0] acq_state;
  input wire mix_clr_valid;
  input wire [SIR_CAR_W-1:0] mix_clr_car;
  input wire eq_valid;
  input wire [SIR_TAG_W-1:0] eq_tag;
  input wire [SIR_SMP_W-1:0] eq_i;
  input wire [SIR_SMP_W-1:0] eq_q;
  input wire [NC*SIR_FREQ_W-1:0] cr_freq;
  output wire fs_valid;
  output wire [SIR_TAG_W-1:0] fs_tag;
  output wire [SIR_SMP_W-1:0] fs_i;
  output wire [SIR_SMP_W-1:0] fs_q;
  output wire [SIR_KIND_W-1:0] fs_kind;
  output wire [SIR_INDEX_W-1:0] fs_index;
  output wire [1:0] fs_mod;
  output wire fs_last;
  output wire fs_discard;
  output wire fs_coast;
  output wire [SIR_PHASE_W-1:0] fs_load_phase;
  output wire [SIR_FREQ_W-1:0] fs_load_freq;
  output reg hd_in_valid;
  output reg [SIR_CAR_W-1:0] hd_in_car;
  output reg [SIR_GEN_W-1:0] hd_in_gen;
  output reg [SIR_HDR_LEN-1:0] hd_in_bits;
  input wire hd_out_valid;
  input wire [SIR_CAR_W-1:0] hd_out_car;
  input wire [SIR_GEN_W-1:0] hd_out_gen;
  input wire hd_out_ok;
  input wire [SIR_HDR_K-1:0] hd_out_bits;
  input wire [1:0] hd_out_ncorr;
  input wire [SIR_HDR_LEN-1:0] hd_out_code;
  output wire fs_bar_valid;
  output wire [SIR_CAR_W-1:0] fs_bar_car;
  output wire [SIR_GEN_W-1:0] fs_bar_gen;
  output wire [SIR_SEQ_W-1:0] fs_bar_seq;
  output wire fs_bar_free;
  output wire fs_rel_valid;
  output wire [SIR_CAR_W-1:0] fs_rel_car;
  output wire [SIR_GEN_W-1:0] fs_rel_gen;
  input wire acq_pass_valid;
  input wire [SIR_CAR_W-1:0] acq_pass_car;
  input wire [SIR_GEN_W-1:0] acq_pass_gen;
  input wire [SIR_SEQ_W-1:0] acq_pass_seq;
  output wire fs_evt_valid;
  output wire [SIR_CAR_W-1:0] fs_evt_car;
  output wire [SIR_GEN_W-1:0] fs_evt_gen;
  output wire [SIR_FSE_W-1:0] fs_evt;
  output wire [SIR_SEQ_W-1:0] fs_evt_seq;
  output wire fs_ret_valid;
  output wire [SIR_CAR_W-1:0] fs_ret_car;
  output wire [SIR_GEN_W-1:0] fs_ret_gen;
  output wire [SIR_NCO_W-1:0] fs_ret_delta;
  output wire fs_nv_valid;
  output wire [SIR_CAR_W-1:0] fs_nv_car;
  output wire [SIR_GEN_W-1:0] fs_nv_gen;
  output wire [SIR_NV_W-1:0] fs_nv;
  output wire fs_skip_valid;
  output wire [SIR_CAR_W-1:0] fs_skip_car;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer CNT_W = 16;
  localparam integer SLOT_W = 7;  // 128 stored symbols per carrier
  localparam integer DELAY = 9;  // equalizer input register to fs output
  localparam integer SCORE_W = 11;  // S6.4, log2 of the normalized metric

  // ==========================================================================
  // s0: input register and symbol count
  // ==========================================================================
  wire [SIR_CAR_W-1:0] eq_car = eq_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] eq_gen = eq_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire eq_live = eq_valid && (eq_gen == rf_gen[eq_car*SIR_GEN_W+:SIR_GEN_W]) &&
       !(rf_restart_valid && (rf_restart_car == eq_car));

  reg s0_valid;
  reg [SIR_TAG_W-1:0] s0_tag;
  reg [SIR_SMP_W-1:0] s0_i;
  reg [SIR_SMP_W-1:0] s0_q;
  reg [CNT_W-1:0] s0_count;
  reg [CNT_W-1:0] count_r[0:NC-1];
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      for (c = 0; c < NC; c = c + 1) begin
        count_r[c] <= {CNT_W{1'b0}};
      end
    end else begin
      s0_valid <= eq_live;
      for (c = 0; c < NC; c = c + 1) begin
        if (rf_restart_valid && (rf_restart_car == c[SIR_CAR_W-1:0])) begin
          count_r[c] <= {CNT_W{1'b0}};
        end else if (eq_live && (eq_car == c[SIR_CAR_W-1:0])) begin
          count_r[c] <= count_r[c] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    s0_tag   <= eq_tag;
    s0_i     <= eq_i;
    s0_q     <= eq_q;
    s0_count <= count_r[eq_car];
  end

  wire [SIR_CAR_W-1:0] s0_car = s0_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] s0_gen = s0_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];

  wire [ NC*CNT_W-1:0] count_flat;
  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_count
      assign count_flat[g*CNT_W+:CNT_W] = count_r[g];
    end
  endgenerate

  // ==========================================================================
  // Correlator
  // ==========================================================================
  wire                 corr_valid;
  wire [SIR_CAR_W-1:0] corr_car;
  wire                 corr_full;
  wire                 corr_above;
  wire                 corr_near;
  wire                 corr_peak;
  wire [  SCORE_W-1:0] corr_score;
  wire [  SCORE_W-1:0] corr_peak_score;

  sir_fs_corr u_corr (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .in_valid        (s0_valid),
      .in_car          (s0_car),
      .in_gen          (s0_gen),
      .in_i            (s0_i),
      .in_q            (s0_q),
      .corr_valid      (corr_valid),
      .corr_car        (corr_car),
      .corr_full       (corr_full),
      .corr_above      (corr_above),
      .corr_near       (corr_near),
      .corr_peak       (corr_peak),
      .corr_score      (corr_score),
      .corr_peak_score (corr_peak_score)
  );

  // ==========================================================================
  // Delay line, s1 to s9
  // ==========================================================================
  reg                     dl_valid[  1:DELAY];
  reg     [SIR_TAG_W-1:0] dl_tag  [  1:DELAY];
  reg     [SIR_SMP_W-1:0] dl_i    [  1:DELAY];
  reg     [SIR_SMP_W-1:0] dl_q    [  1:DELAY];
  reg     [    CNT_W-1:0] dl_count[1:DELAY-1];
  integer                 d;
  integer                 v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 1; v <= DELAY; v = v + 1) begin
        dl_valid[v] <= 1'b0;
      end
    end else begin
      dl_valid[1] <= s0_valid;
      for (v = 2; v <= DELAY; v = v + 1) begin
        dl_valid[v] <= dl_valid[v-1];
      end
    end
  end

  always @(posedge clk) begin
    dl_tag[1]   <= s0_tag;
    dl_i[1]     <= s0_i;
    dl_q[1]     <= s0_q;
    dl_count[1] <= s0_count;
    for (d = 2; d <= DELAY; d = d + 1) begin
      dl_tag[d] <= dl_tag[d-1];
      dl_i[d]   <= dl_i[d-1];
      dl_q[d]   <= dl_q[d-1];
    end
    for (d = 2; d < DELAY; d = d + 1) begin
      dl_count[d] <= dl_count[d-1];
    end
  end

  localparam integer FLY = DELAY - 1;
  wire [         SIR_TAG_W-1:0] fly_tag = dl_tag[FLY];

  // ==========================================================================
  // Header wait, results and events
  // ==========================================================================
  wire                          det_valid;
  wire                          det_coast;
  wire [         SIR_CAR_W-1:0] det_car;
  wire [             CNT_W-1:0] det_base;
  wire                          det_refine;
  wire                          det_search;
  wire [        SIR_FREQ_W-1:0] det_cr_freq;
  wire                          hend_valid;
  wire [         SIR_CAR_W-1:0] hend_car;
  wire [             CNT_W-1:0] hend_base;
  wire                          evt_req_valid;
  wire [         SIR_CAR_W-1:0] evt_req_car;
  wire [         SIR_FSE_W-1:0] evt_req;
  wire [         SIR_SEQ_W-1:0] evt_req_seq;
  wire [         SIR_SEQ_W-1:0] det_seq;
  wire [              NC*2-1:0] hdr_state;
  wire [              NC*2-1:0] hdr_mod;
  wire [NC*SIR_LEN_FIELD_W-1:0] hdr_length;
  wire [                NC-1:0] hdr_pilot;
  wire                          nv_req_valid;
  wire [         SIR_CAR_W-1:0] nv_req_car;
  wire [       SIR_HDR_LEN-1:0] nv_req_code;
  wire                          hfail_valid;
  wire [         SIR_CAR_W-1:0] hfail_car;
  wire                          nv_done_valid;
  wire [         SIR_CAR_W-1:0] nv_done_car;
  wire                          ret_valid;
  wire [         SIR_CAR_W-1:0] ret_car;
  wire [    NC*SIR_PHASE_W-1:0] load_phase;
  wire [     NC*SIR_FREQ_W-1:0] load_freq;

  // A header that was lost at its first data symbol is no longer waited for,
  // so it does not go to the decoder.
  wire                          est_hd_valid;
  wire [         SIR_CAR_W-1:0] est_hd_car;
  wire [         SIR_GEN_W-1:0] est_hd_gen;
  wire [       SIR_HDR_LEN-1:0] est_hd_bits;
  wire                          hd_send_valid;
  assign hd_send_valid = est_hd_valid && (hdr_state[est_hd_car*2+:2] == HST_WAIT);

  // header port register
  // The header wait takes the header as sent when it leaves the engine, one
  // clock ahead of the port. A header of a carrier restarted in that clock
  // still goes out with its old generation, so its result is dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_in_valid <= 1'b0;
    end else begin
      hd_in_valid <= hd_send_valid;
    end
  end

  always @(posedge clk) begin
    hd_in_car  <= est_hd_car;
    hd_in_gen  <= est_hd_gen;
    hd_in_bits <= est_hd_bits;
  end

  sir_fs_hdr u_hdr (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .det_valid       (det_valid),
      .det_coast       (det_coast),
      .det_car         (det_car),
      .det_seq         (det_seq),
      .sym_valid       (dl_valid[FLY]),
      .sym_car         (fly_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]),
      .sym_gen         (fly_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W]),
      .sym_seq         (fly_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W]),
      .hd_in_valid     (hd_send_valid),
      .hd_in_car       (est_hd_car),
      .hd_reg_valid    (hd_in_valid),
      .hd_reg_car      (hd_in_car),
      .hfail_valid     (hfail_valid),
      .hfail_car       (hfail_car),
      .pass_valid      (acq_pass_valid),
      .pass_car        (acq_pass_car),
      .pass_gen        (acq_pass_gen),
      .pass_seq        (acq_pass_seq),
      .nv_done_valid   (nv_done_valid),
      .nv_done_car     (nv_done_car),
      .hd_out_valid    (hd_out_valid),
      .hd_out_car      (hd_out_car),
      .hd_out_gen      (hd_out_gen),
      .hd_out_ok       (hd_out_ok),
      .hd_out_bits     (hd_out_bits),
      .hd_out_ncorr    (hd_out_ncorr),
      .hd_out_code     (hd_out_code),
      .evt_req_valid   (evt_req_valid),
      .evt_req_car     (evt_req_car),
      .evt_req         (evt_req),
      .evt_req_seq     (evt_req_seq),
      .hdr_state       (hdr_state),
      .hdr_mod         (hdr_mod),
      .hdr_length      (hdr_length),
      .hdr_pilot       (hdr_pilot),
      .nv_req_valid    (nv_req_valid),
      .nv_req_car      (nv_req_car),
      .nv_req_code     (nv_req_code),
      .fs_rel_valid    (fs_rel_valid),
      .fs_rel_car      (fs_rel_car),
      .fs_rel_gen      (fs_rel_gen),
      .fs_evt_valid    (fs_evt_valid),
      .fs_evt_car      (fs_evt_car),
      .fs_evt_gen      (fs_evt_gen),
      .fs_evt          (fs_evt),
      .fs_evt_seq      (fs_evt_seq)
  );

  // ==========================================================================
  // Estimator engine
  // ==========================================================================
  sir_fs_est u_est (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .det_valid       (det_valid),
      .det_car         (det_car),
      .det_base        (det_base),
      .det_refine      (det_refine),
      .det_search      (det_search),
      .det_cr_freq     (det_cr_freq),
      .hend_valid      (hend_valid),
      .hend_car        (hend_car),
      .hend_base       (hend_base),
      .nv_req_valid    (nv_req_valid),
      .nv_req_car      (nv_req_car),
      .nv_req_code     (nv_req_code),
      .sym_count       (count_flat),
      .st_wr_en        (s0_valid),
      .st_wr_addr      ({s0_car, s0_count[SLOT_W-1:0]}),
      .st_wr_data      ({s0_tag[SIR_TAG_SAT], s0_i, s0_q}),
      .hd_in_valid     (est_hd_valid),
      .hd_in_car       (est_hd_car),
      .hd_in_gen       (est_hd_gen),
      .hd_in_bits      (est_hd_bits),
      .hfail_valid     (hfail_valid),
      .hfail_car       (hfail_car),
      .nv_done_valid   (nv_done_valid),
      .nv_done_car     (nv_done_car),
      .ret_valid       (ret_valid),
      .ret_car         (ret_car),
      .ret_gen         (fs_ret_gen),
      .ret_delta       (fs_ret_delta),
      .nv_valid        (fs_nv_valid),
      .nv_car          (fs_nv_car),
      .nv_gen          (fs_nv_gen),
      .nv_value        (fs_nv),
      .skip_valid      (fs_skip_valid),
      .skip_car        (fs_skip_car),
      .load_phase      (load_phase),
      .load_freq       (load_freq)
  );

  assign fs_ret_valid = ret_valid;
  assign fs_ret_car   = ret_car;

  // ==========================================================================
  // Flywheel and annotation
  // ==========================================================================
  wire                   ann_valid;
  wire [ SIR_KIND_W-1:0] ann_kind;
  wire [SIR_INDEX_W-1:0] ann_index;
  wire [            1:0] ann_mod;
  wire                   ann_first;
  wire                   ann_last;
  wire                   ann_discard;
  wire [SIR_PHASE_W-1:0] ann_load_phase;
  wire [ SIR_FREQ_W-1:0] ann_load_freq;

  sir_fs_fly u_fly (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .acq_state       (acq_state),
      .cr_freq         (cr_freq),
      .pre_car         (dl_tag[FLY-1][SIR_TAG_CAR_LSB+:SIR_CAR_W]),
      .sym_valid       (dl_valid[FLY]),
      .sym_car         (fly_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]),
      .sym_gen         (fly_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W]),
      .sym_seq         (fly_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W]),
      .sym_retune      (fly_tag[SIR_TAG_RETUNE]),
      .sym_count       (dl_count[FLY]),
      .corr_above      (corr_above),
      .corr_near       (corr_near),
      .corr_peak       (corr_peak),
      .corr_score      (corr_score),
      .corr_peak_score (corr_peak_score),
      .hdr_state       (hdr_state),
      .hdr_mod         (hdr_mod),
      .hdr_length      (hdr_length),
      .hdr_pilot       (hdr_pilot),
      .ret_valid       (ret_valid),
      .ret_car         (ret_car),
      .clr_valid       (mix_clr_valid),
      .clr_car         (mix_clr_car),
      .load_phase      (load_phase),
      .load_freq       (load_freq),
      .ann_valid       (ann_valid),
      .ann_kind        (ann_kind),
      .ann_index       (ann_index),
      .ann_mod         (ann_mod),
      .ann_first       (ann_first),
      .ann_last        (ann_last),
      .ann_discard     (ann_discard),
      .ann_load_phase  (ann_load_phase),
      .ann_load_freq   (ann_load_freq),
      .det_valid       (det_valid),
      .det_coast       (det_coast),
      .det_car         (det_car),
      .det_base        (det_base),
      .det_refine      (det_refine),
      .det_search      (det_search),
      .det_cr_freq     (det_cr_freq),
      .hend_valid      (hend_valid),
      .hend_car        (hend_car),
      .hend_base       (hend_base),
      .evt_req_valid   (evt_req_valid),
      .evt_req_car     (evt_req_car),
      .evt_req         (evt_req),
      .evt_req_seq     (evt_req_seq),
      .det_seq         (det_seq),
      .fs_bar_valid    (fs_bar_valid),
      .fs_bar_car      (fs_bar_car),
      .fs_bar_gen      (fs_bar_gen),
      .fs_bar_seq      (fs_bar_seq),
      .fs_bar_free     (fs_bar_free)
  );

  // ==========================================================================
  // fs output
  // ==========================================================================
  wire [SIR_TAG_W-1:0] out_tag = dl_tag[DELAY];

  assign fs_valid = ann_valid && dl_valid[DELAY];
  assign fs_tag = {out_tag[SIR_TAG_W-1:SIR_TAG_FIRST+1], ann_first, out_tag[SIR_TAG_FIRST-1:0]};
  assign fs_i = dl_i[DELAY];
  assign fs_q = dl_q[DELAY];
  assign fs_kind = ann_kind;
  assign fs_index = ann_index;
  assign fs_mod = ann_mod;
  assign fs_last = ann_last;
  assign fs_discard = ann_discard;
  assign fs_coast = det_valid && evt_req[SIR_FSE_SOF_MISS];
  assign fs_load_phase = ann_load_phase;
  assign fs_load_freq = ann_load_freq;

  wire unused_inputs = &{1'b0, corr_valid, corr_car, corr_full, out_tag[SIR_TAG_FIRST]};

endmodule
