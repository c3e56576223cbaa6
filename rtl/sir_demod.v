// ============================================================================
// sir_demod.v : Sirsa-DEMOD top level
// ============================================================================

module sir_demod (
    input  wire        clk,
    input  wire        rst_n,

    input  wire        smp_valid,
    input  wire [11:0] smp_i,
    input  wire [11:0] smp_q,
    input  wire        smp_sat,

    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire        pready,
    output wire [31:0] prdata,
    output wire        pslverr,

    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [63:0] m_axis_tdata,
    output wire [ 3:0] m_axis_tdest,
    output wire [31:0] m_axis_tuser,
    output wire        m_axis_tlast,

    output wire        irq
);

`include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;

  // ==========================================================================
  // Reset
  // ==========================================================================
  wire rst_sync_n;

  sir_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ==========================================================================
  // Inter-unit nets
  // ==========================================================================
  // register file
  wire [NC*SIR_CFG_W-1:0] rf_cfg;
  wire [NC*SIR_GEN_W-1:0] rf_gen;
  wire                    rf_restart_valid;
  wire [   SIR_CAR_W-1:0] rf_restart_car;
  wire                    rf_steer_en;

  // mixer bank
  wire                    mix_valid;
  wire [NC*SIR_MIX_W-1:0] mix_i;
  wire [NC*SIR_MIX_W-1:0] mix_q;
  wire [          NC-1:0] mix_sat;
  wire [          NC-1:0] mix_retune;
  wire [NC*SIR_GEN_W-1:0] mix_gen;
  wire                    mix_clr_valid;
  wire [   SIR_CAR_W-1:0] mix_clr_car;

  // CIC bank
  wire [               NC-1:0] rf_cic_enable;
  wire [NC*SIR_CFG_RATIO_W-1:0] rf_cic_ratio;
  wire [NC*SIR_CFG_SHIFT_W-1:0] rf_cic_shift;
  wire                    cic_valid;
  wire [   SIR_TAG_W-1:0] cic_tag;
  wire [4*SIR_CIC_W-1:0]  cic_data;

  // filter engine
  wire                    fe_valid;
  wire                    fe_ready;
  wire [   SIR_TAG_W-1:0] fe_tag;
  wire [   SIR_SMP_W-1:0] fe_i;
  wire [   SIR_SMP_W-1:0] fe_q;
  wire                    fe_last;
  wire                    fe_start_valid;
  wire [   SIR_CAR_W-1:0] fe_start_car;
  wire [   SIR_GEN_W-1:0] fe_start_gen;
  wire                    fe_ovf_valid;
  wire [   SIR_CAR_W-1:0] fe_ovf_car;

  // timing recovery
  wire                    tim_valid;
  wire [   SIR_TAG_W-1:0] tim_tag;
  wire [   SIR_SMP_W-1:0] tim_i;
  wire [   SIR_SMP_W-1:0] tim_q;
  wire                    tim_bend_valid;
  wire [   SIR_CAR_W-1:0] tim_bend_car;
  wire [   SIR_GEN_W-1:0] tim_bend_gen;
  wire                    tim_mode_valid;
  wire [   SIR_CAR_W-1:0] tim_mode_car;
  wire [   SIR_GEN_W-1:0] tim_mode_gen;
  wire [SIR_BURST_CNT_W-1:0] tim_mode_burst;
  wire                    tim_mode_wide;

  // acquisition controller and symbol issue
  wire [          NC-1:0] acq_room;
  wire [NC*SIR_ACQ_W-1:0] acq_state;
  wire                    acq_mode_valid;
  wire [   SIR_CAR_W-1:0] acq_mode_car;
  wire [   SIR_GEN_W-1:0] acq_mode_gen;
  wire [   SIR_SEQ_W-1:0] acq_mode_seq;
  wire [  SIR_MODE_W-1:0] acq_mode;
  wire                    iss_valid;
  wire [   SIR_TAG_W-1:0] iss_tag;
  wire [   SIR_SMP_W-1:0] iss_mid_i;
  wire [   SIR_SMP_W-1:0] iss_mid_q;
  wire [   SIR_SMP_W-1:0] iss_on_i;
  wire [   SIR_SMP_W-1:0] iss_on_q;
  wire                    acq_clr_valid;
  wire [   SIR_CAR_W-1:0] acq_clr_car;
  wire [   SIR_GEN_W-1:0] acq_clr_gen;
  wire                    acq_ovf_valid;
  wire [   SIR_CAR_W-1:0] acq_ovf_car;
  wire                    acq_lol_valid;
  wire [   SIR_CAR_W-1:0] acq_lol_car;

  // equalizer
  wire                    eq_valid;
  wire [   SIR_TAG_W-1:0] eq_tag;
  wire [   SIR_SMP_W-1:0] eq_i;
  wire [   SIR_SMP_W-1:0] eq_q;

  // frame synchronizer
  wire                    fs_valid;
  wire [   SIR_TAG_W-1:0] fs_tag;
  wire [   SIR_SMP_W-1:0] fs_i;
  wire [   SIR_SMP_W-1:0] fs_q;
  wire [  SIR_KIND_W-1:0] fs_kind;
  wire [ SIR_INDEX_W-1:0] fs_index;
  wire [             1:0] fs_mod;
  wire                    fs_last;
  wire                    fs_discard;
  wire                    fs_coast;
  wire [ SIR_PHASE_W-1:0] fs_load_phase;
  wire [  SIR_FREQ_W-1:0] fs_load_freq;
  wire                    fs_bar_valid;
  wire [   SIR_CAR_W-1:0] fs_bar_car;
  wire [   SIR_GEN_W-1:0] fs_bar_gen;
  wire [   SIR_SEQ_W-1:0] fs_bar_seq;
  wire                    fs_bar_free;
  wire                    acq_pass_valid;
  wire [   SIR_CAR_W-1:0] acq_pass_car;
  wire [   SIR_GEN_W-1:0] acq_pass_gen;
  wire [   SIR_SEQ_W-1:0] acq_pass_seq;
  wire                    fs_rel_valid;
  wire [   SIR_CAR_W-1:0] fs_rel_car;
  wire [   SIR_GEN_W-1:0] fs_rel_gen;
  wire                    fs_evt_valid;
  wire [   SIR_CAR_W-1:0] fs_evt_car;
  wire [   SIR_GEN_W-1:0] fs_evt_gen;
  wire [   SIR_FSE_W-1:0] fs_evt;
  wire [   SIR_SEQ_W-1:0] fs_evt_seq;
  wire                    fs_ret_valid;
  wire [   SIR_CAR_W-1:0] fs_ret_car;
  wire [   SIR_GEN_W-1:0] fs_ret_gen;
  wire [   SIR_NCO_W-1:0] fs_ret_delta;
  wire                    fs_nv_valid;
  wire [   SIR_CAR_W-1:0] fs_nv_car;
  wire [   SIR_GEN_W-1:0] fs_nv_gen;
  wire [    SIR_NV_W-1:0] fs_nv;
  wire                    fs_skip_valid;
  wire [   SIR_CAR_W-1:0] fs_skip_car;

  // header decoder
  wire                    hd_in_valid;
  wire [   SIR_CAR_W-1:0] hd_in_car;
  wire [   SIR_GEN_W-1:0] hd_in_gen;
  wire [ SIR_HDR_LEN-1:0] hd_in_bits;
  wire                    hd_out_valid;
  wire [   SIR_CAR_W-1:0] hd_out_car;
  wire [   SIR_GEN_W-1:0] hd_out_gen;
  wire                    hd_out_ok;
  wire [   SIR_HDR_K-1:0] hd_out_bits;
  wire [             1:0] hd_out_ncorr;
  wire [ SIR_HDR_LEN-1:0] hd_out_code;

  // carrier recovery
  wire                    cr_valid;
  wire [   SIR_TAG_W-1:0] cr_tag;
  wire [   SIR_SMP_W-1:0] cr_i;
  wire [   SIR_SMP_W-1:0] cr_q;
  wire [  SIR_KIND_W-1:0] cr_kind;
  wire [ SIR_INDEX_W-1:0] cr_index;
  wire [             1:0] cr_mod;
  wire                    cr_last;
  wire                    cr_discard;
  wire                    cr_slip;
  wire                    cr_lost;
  wire                    cr_fb_valid;
  wire [   SIR_TAG_W-1:0] cr_fb_tag;
  wire [ SIR_PHASE_W-1:0] cr_fb_phase;
  wire                    cr_fb_dd;
  wire [             1:0] cr_fb_mod;
  wire [NC*SIR_FREQ_W-1:0] cr_freq;
  wire [          NC-1:0] cr_lock;
  wire [NC*SIR_SEQ_W-1:0] cr_lock_seq;
  wire                    cr_off_valid;
  wire [   SIR_CAR_W-1:0] cr_off_car;
  wire [   SIR_GEN_W-1:0] cr_off_gen;
  wire [   SIR_NCO_W-1:0] cr_off_delta;
  wire                    cr_slip_valid;
  wire [   SIR_CAR_W-1:0] cr_slip_car;
  wire                    cr_skip_valid;
  wire [   SIR_CAR_W-1:0] cr_skip_car;

  // demapper
  wire                    dm_valid;
  wire [   SIR_TAG_W-1:0] dm_tag;
  wire [ 3*SIR_LLR_W-1:0] dm_llr;
  wire [             1:0] dm_nllr;
  wire                    dm_last;
  wire                    dm_slip;
  wire                    dm_lost;
  wire                    dm_skip_valid;
  wire [   SIR_CAR_W-1:0] dm_skip_car;

  // output buffer
  wire                    ob_frame_valid;
  wire [   SIR_CAR_W-1:0] ob_frame_car;
  wire                    ob_trunc_valid;
  wire [   SIR_CAR_W-1:0] ob_trunc_car;

  // loop status readout
  wire [     SIR_CAR_W-1:0] rf_stat_car;
  wire [     SIR_NCO_W-1:0] mix_stat_offset;
  wire [SIR_TIM_CORR_W-1:0] tim_stat_corr;
  wire [      SIR_NV_W-1:0] dm_stat_nv;
  wire [  SIR_EQ_TAP_W-1:0] eq_stat_main;
  wire                    eq_range_valid;
  wire [     SIR_CAR_W-1:0] eq_range_car;

  // ==========================================================================
  // Register file and channel plan
  // ==========================================================================
  sir_regfile u_regfile (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .acq_state       (acq_state),
      .cr_lock         (cr_lock),
      .fs_evt_valid    (fs_evt_valid),
      .fs_evt_car      (fs_evt_car),
      .fs_evt_gen      (fs_evt_gen),
      .fs_evt          (fs_evt),
      .hd_out_valid    (hd_out_valid),
      .hd_out_car      (hd_out_car),
      .hd_out_gen      (hd_out_gen),
      .hd_out_ok       (hd_out_ok),
      .hd_out_bits     (hd_out_bits),
      .hd_out_ncorr    (hd_out_ncorr),
      .ob_frame_valid  (ob_frame_valid),
      .ob_frame_car    (ob_frame_car),
      .ob_trunc_valid  (ob_trunc_valid),
      .ob_trunc_car    (ob_trunc_car),
      .cr_slip_valid   (cr_slip_valid),
      .cr_slip_car     (cr_slip_car),
      .fe_ovf_valid    (fe_ovf_valid),
      .fe_ovf_car      (fe_ovf_car),
      .acq_ovf_valid   (acq_ovf_valid),
      .acq_ovf_car     (acq_ovf_car),
      .acq_lol_valid   (acq_lol_valid),
      .acq_lol_car     (acq_lol_car),
      .fs_skip_valid   (fs_skip_valid),
      .fs_skip_car     (fs_skip_car),
      .cr_skip_valid   (cr_skip_valid),
      .cr_skip_car     (cr_skip_car),
      .dm_skip_valid   (dm_skip_valid),
      .dm_skip_car     (dm_skip_car),
      .eq_range_valid  (eq_range_valid),
      .eq_range_car    (eq_range_car),
      .rf_stat_car     (rf_stat_car),
      .mix_stat_offset (mix_stat_offset),
      .tim_stat_corr   (tim_stat_corr),
      .dm_stat_nv      (dm_stat_nv),
      .eq_stat_main    (eq_stat_main),
      .irq             (irq)
  );

  // ==========================================================================
  // Front end
  // ==========================================================================
  sir_mixer_bank u_mixer_bank (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .smp_valid       (smp_valid),
      .smp_i           (smp_i),
      .smp_q           (smp_q),
      .smp_sat         (smp_sat),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .fs_ret_valid    (fs_ret_valid),
      .fs_ret_car      (fs_ret_car),
      .fs_ret_gen      (fs_ret_gen),
      .fs_ret_delta    (fs_ret_delta),
      .cr_off_valid    (cr_off_valid),
      .cr_off_car      (cr_off_car),
      .cr_off_gen      (cr_off_gen),
      .cr_off_delta    (cr_off_delta),
      .acq_clr_valid   (acq_clr_valid),
      .acq_clr_car     (acq_clr_car),
      .acq_clr_gen     (acq_clr_gen),
      .mix_valid       (mix_valid),
      .mix_i           (mix_i),
      .mix_q           (mix_q),
      .mix_sat         (mix_sat),
      .mix_retune      (mix_retune),
      .mix_gen         (mix_gen),
      .mix_clr_valid   (mix_clr_valid),
      .mix_clr_car     (mix_clr_car),
      .rf_stat_car     (rf_stat_car),
      .mix_stat_offset (mix_stat_offset)
  );

  // settings fields of the CIC bank
  genvar car;
  generate
    for (car = 0; car < NC; car = car + 1) begin : g_cic_cfg
      localparam integer CFG = car * SIR_CFG_W;

      assign rf_cic_enable[car] = rf_cfg[CFG+SIR_CFG_ENABLE];
      assign rf_cic_ratio[car*SIR_CFG_RATIO_W+:SIR_CFG_RATIO_W] =
          rf_cfg[CFG+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W];
      assign rf_cic_shift[car*SIR_CFG_SHIFT_W+:SIR_CFG_SHIFT_W] =
          rf_cfg[CFG+SIR_CFG_SHIFT_LSB+:SIR_CFG_SHIFT_W];
    end
  endgenerate

  sir_cic_bank u_cic_bank (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rf_enable       (rf_cic_enable),
      .rf_ratio        (rf_cic_ratio),
      .rf_shift        (rf_cic_shift),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .mix_valid       (mix_valid),
      .mix_i           (mix_i),
      .mix_q           (mix_q),
      .mix_sat         (mix_sat),
      .mix_retune      (mix_retune),
      .mix_gen         (mix_gen),
      .cic_valid       (cic_valid),
      .cic_tag         (cic_tag),
      .cic_data        (cic_data)
  );

  // ==========================================================================
  // Shared filter engine and timing recovery
  // ==========================================================================
  sir_filter_engine u_filter_engine (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .cic_valid       (cic_valid),
      .cic_tag         (cic_tag),
      .cic_data        (cic_data),
      .acq_room        (acq_room),
      .tim_mode_valid  (tim_mode_valid),
      .tim_mode_car    (tim_mode_car),
      .tim_mode_gen    (tim_mode_gen),
      .tim_mode_burst  (tim_mode_burst),
      .tim_mode_wide   (tim_mode_wide),
      .fe_valid        (fe_valid),
      .fe_ready        (fe_ready),
      .fe_tag          (fe_tag),
      .fe_i            (fe_i),
      .fe_q            (fe_q),
      .fe_last         (fe_last),
      .fe_start_valid  (fe_start_valid),
      .fe_start_car    (fe_start_car),
      .fe_start_gen    (fe_start_gen),
      .fe_ovf_valid    (fe_ovf_valid),
      .fe_ovf_car      (fe_ovf_car)
  );

  sir_timing u_timing (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .acq_mode_valid  (acq_mode_valid),
      .acq_mode_car    (acq_mode_car),
      .acq_mode_gen    (acq_mode_gen),
      .acq_mode_seq    (acq_mode_seq),
      .acq_mode        (acq_mode),
      .fe_valid        (fe_valid),
      .fe_ready        (fe_ready),
      .fe_tag          (fe_tag),
      .fe_i            (fe_i),
      .fe_q            (fe_q),
      .fe_last         (fe_last),
      .tim_valid       (tim_valid),
      .tim_tag         (tim_tag),
      .tim_i           (tim_i),
      .tim_q           (tim_q),
      .tim_bend_valid  (tim_bend_valid),
      .tim_bend_car    (tim_bend_car),
      .tim_bend_gen    (tim_bend_gen),
      .tim_mode_valid  (tim_mode_valid),
      .tim_mode_car    (tim_mode_car),
      .tim_mode_gen    (tim_mode_gen),
      .tim_mode_burst  (tim_mode_burst),
      .tim_mode_wide   (tim_mode_wide),
      .rf_stat_car     (rf_stat_car),
      .tim_stat_corr   (tim_stat_corr)
  );

  // ==========================================================================
  // Symbol queue, issue and acquisition
  // ==========================================================================
  sir_acq_ctrl u_acq_ctrl (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .tim_valid       (tim_valid),
      .tim_tag         (tim_tag),
      .tim_i           (tim_i),
      .tim_q           (tim_q),
      .tim_bend_valid  (tim_bend_valid),
      .tim_bend_car    (tim_bend_car),
      .tim_bend_gen    (tim_bend_gen),
      .fe_start_valid  (fe_start_valid),
      .fe_start_car    (fe_start_car),
      .fe_start_gen    (fe_start_gen),
      .acq_room        (acq_room),
      .acq_state       (acq_state),
      .acq_mode_valid  (acq_mode_valid),
      .acq_mode_car    (acq_mode_car),
      .acq_mode_gen    (acq_mode_gen),
      .acq_mode_seq    (acq_mode_seq),
      .acq_mode        (acq_mode),
      .iss_valid       (iss_valid),
      .iss_tag         (iss_tag),
      .iss_mid_i       (iss_mid_i),
      .iss_mid_q       (iss_mid_q),
      .iss_on_i        (iss_on_i),
      .iss_on_q        (iss_on_q),
      .fs_bar_valid    (fs_bar_valid),
      .fs_bar_car      (fs_bar_car),
      .fs_bar_gen      (fs_bar_gen),
      .fs_bar_seq      (fs_bar_seq),
      .fs_bar_free     (fs_bar_free),
      .fs_rel_valid    (fs_rel_valid),
      .fs_rel_car      (fs_rel_car),
      .fs_rel_gen      (fs_rel_gen),
      .acq_pass_valid  (acq_pass_valid),
      .acq_pass_car    (acq_pass_car),
      .acq_pass_gen    (acq_pass_gen),
      .acq_pass_seq    (acq_pass_seq),
      .fs_evt_valid    (fs_evt_valid),
      .fs_evt_car      (fs_evt_car),
      .fs_evt_gen      (fs_evt_gen),
      .fs_evt          (fs_evt),
      .fs_evt_seq      (fs_evt_seq),
      .cr_lock         (cr_lock),
      .cr_lock_seq     (cr_lock_seq),
      .acq_clr_valid   (acq_clr_valid),
      .acq_clr_car     (acq_clr_car),
      .acq_clr_gen     (acq_clr_gen),
      .acq_ovf_valid   (acq_ovf_valid),
      .acq_ovf_car     (acq_ovf_car),
      .acq_lol_valid   (acq_lol_valid),
      .acq_lol_car     (acq_lol_car)
  );

  // ==========================================================================
  // Back end
  // ==========================================================================
  sir_equalizer u_equalizer (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .acq_state       (acq_state),
      .iss_valid       (iss_valid),
      .iss_tag         (iss_tag),
      .iss_mid_i       (iss_mid_i),
      .iss_mid_q       (iss_mid_q),
      .iss_on_i        (iss_on_i),
      .iss_on_q        (iss_on_q),
      .cr_fb_valid     (cr_fb_valid),
      .cr_fb_tag       (cr_fb_tag),
      .cr_fb_phase     (cr_fb_phase),
      .cr_fb_dd        (cr_fb_dd),
      .cr_fb_mod       (cr_fb_mod),
      .fs_bar_valid    (fs_bar_valid),
      .fs_bar_car      (fs_bar_car),
      .fs_bar_gen      (fs_bar_gen),
      .fs_bar_seq      (fs_bar_seq),
      .rf_stat_car     (rf_stat_car),
      .eq_stat_main    (eq_stat_main),
      .eq_range_valid  (eq_range_valid),
      .eq_range_car    (eq_range_car),
      .eq_valid        (eq_valid),
      .eq_tag          (eq_tag),
      .eq_i            (eq_i),
      .eq_q            (eq_q)
  );

  sir_frame_sync u_frame_sync (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .acq_state       (acq_state),
      .mix_clr_valid   (mix_clr_valid),
      .mix_clr_car     (mix_clr_car),
      .eq_valid        (eq_valid),
      .eq_tag          (eq_tag),
      .eq_i            (eq_i),
      .eq_q            (eq_q),
      .cr_freq         (cr_freq),
      .fs_valid        (fs_valid),
      .fs_tag          (fs_tag),
      .fs_i            (fs_i),
      .fs_q            (fs_q),
      .fs_kind         (fs_kind),
      .fs_index        (fs_index),
      .fs_mod          (fs_mod),
      .fs_last         (fs_last),
      .fs_discard      (fs_discard),
      .fs_coast        (fs_coast),
      .fs_load_phase   (fs_load_phase),
      .fs_load_freq    (fs_load_freq),
      .hd_in_valid     (hd_in_valid),
      .hd_in_car       (hd_in_car),
      .hd_in_gen       (hd_in_gen),
      .hd_in_bits      (hd_in_bits),
      .hd_out_valid    (hd_out_valid),
      .hd_out_car      (hd_out_car),
      .hd_out_gen      (hd_out_gen),
      .hd_out_ok       (hd_out_ok),
      .hd_out_bits     (hd_out_bits),
      .hd_out_ncorr    (hd_out_ncorr),
      .hd_out_code     (hd_out_code),
      .fs_bar_valid    (fs_bar_valid),
      .fs_bar_car      (fs_bar_car),
      .fs_bar_gen      (fs_bar_gen),
      .fs_bar_seq      (fs_bar_seq),
      .fs_bar_free     (fs_bar_free),
      .fs_rel_valid    (fs_rel_valid),
      .fs_rel_car      (fs_rel_car),
      .fs_rel_gen      (fs_rel_gen),
      .acq_pass_valid  (acq_pass_valid),
      .acq_pass_car    (acq_pass_car),
      .acq_pass_gen    (acq_pass_gen),
      .acq_pass_seq    (acq_pass_seq),
      .fs_evt_valid    (fs_evt_valid),
      .fs_evt_car      (fs_evt_car),
      .fs_evt_gen      (fs_evt_gen),
      .fs_evt          (fs_evt),
      .fs_evt_seq      (fs_evt_seq),
      .fs_ret_valid    (fs_ret_valid),
      .fs_ret_car      (fs_ret_car),
      .fs_ret_gen      (fs_ret_gen),
      .fs_ret_delta    (fs_ret_delta),
      .fs_nv_valid     (fs_nv_valid),
      .fs_nv_car       (fs_nv_car),
      .fs_nv_gen       (fs_nv_gen),
      .fs_nv           (fs_nv),
      .fs_skip_valid   (fs_skip_valid),
      .fs_skip_car     (fs_skip_car)
  );

  sir_header_dec u_header_dec (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .hd_in_valid (hd_in_valid),
      .hd_in_car   (hd_in_car),
      .hd_in_gen   (hd_in_gen),
      .hd_in_bits  (hd_in_bits),
      .hd_out_valid(hd_out_valid),
      .hd_out_car  (hd_out_car),
      .hd_out_gen  (hd_out_gen),
      .hd_out_ok   (hd_out_ok),
      .hd_out_bits (hd_out_bits),
      .hd_out_ncorr(hd_out_ncorr),
      .hd_out_code (hd_out_code)
  );

  sir_carrier_rec u_carrier_rec (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .acq_mode_valid  (acq_mode_valid),
      .acq_mode_car    (acq_mode_car),
      .acq_mode_gen    (acq_mode_gen),
      .acq_mode_seq    (acq_mode_seq),
      .acq_mode        (acq_mode),
      .fs_valid        (fs_valid),
      .fs_tag          (fs_tag),
      .fs_i            (fs_i),
      .fs_q            (fs_q),
      .fs_kind         (fs_kind),
      .fs_index        (fs_index),
      .fs_mod          (fs_mod),
      .fs_last         (fs_last),
      .fs_discard      (fs_discard),
      .fs_coast        (fs_coast),
      .fs_load_phase   (fs_load_phase),
      .fs_load_freq    (fs_load_freq),
      .cr_valid        (cr_valid),
      .cr_tag          (cr_tag),
      .cr_i            (cr_i),
      .cr_q            (cr_q),
      .cr_kind         (cr_kind),
      .cr_index        (cr_index),
      .cr_mod          (cr_mod),
      .cr_last         (cr_last),
      .cr_discard      (cr_discard),
      .cr_slip         (cr_slip),
      .cr_lost         (cr_lost),
      .cr_fb_valid     (cr_fb_valid),
      .cr_fb_tag       (cr_fb_tag),
      .cr_fb_phase     (cr_fb_phase),
      .cr_fb_dd        (cr_fb_dd),
      .cr_fb_mod       (cr_fb_mod),
      .cr_freq         (cr_freq),
      .cr_lock         (cr_lock),
      .cr_lock_seq     (cr_lock_seq),
      .cr_off_valid    (cr_off_valid),
      .cr_off_car      (cr_off_car),
      .cr_off_gen      (cr_off_gen),
      .cr_off_delta    (cr_off_delta),
      .cr_slip_valid   (cr_slip_valid),
      .cr_slip_car     (cr_slip_car),
      .cr_skip_valid   (cr_skip_valid),
      .cr_skip_car     (cr_skip_car)
  );

  sir_demapper u_demapper (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .cr_valid        (cr_valid),
      .cr_tag          (cr_tag),
      .cr_i            (cr_i),
      .cr_q            (cr_q),
      .cr_kind         (cr_kind),
      .cr_index        (cr_index),
      .cr_mod          (cr_mod),
      .cr_last         (cr_last),
      .cr_discard      (cr_discard),
      .cr_slip         (cr_slip),
      .cr_lost         (cr_lost),
      .fs_nv_valid     (fs_nv_valid),
      .fs_nv_car       (fs_nv_car),
      .fs_nv_gen       (fs_nv_gen),
      .fs_nv           (fs_nv),
      .dm_valid        (dm_valid),
      .dm_tag          (dm_tag),
      .dm_llr          (dm_llr),
      .dm_nllr         (dm_nllr),
      .dm_last         (dm_last),
      .dm_slip         (dm_slip),
      .dm_lost         (dm_lost),
      .dm_skip_valid   (dm_skip_valid),
      .dm_skip_car     (dm_skip_car),
      .rf_stat_car     (rf_stat_car),
      .dm_stat_nv      (dm_stat_nv)
  );

  // ==========================================================================
  // Output buffer and AXI4-Stream
  // ==========================================================================
  sir_out_buf u_out_buf (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .dm_valid        (dm_valid),
      .dm_tag          (dm_tag),
      .dm_llr          (dm_llr),
      .dm_nllr         (dm_nllr),
      .dm_last         (dm_last),
      .dm_slip         (dm_slip),
      .dm_lost         (dm_lost),
      .hd_out_valid    (hd_out_valid),
      .hd_out_car      (hd_out_car),
      .hd_out_gen      (hd_out_gen),
      .hd_out_ok       (hd_out_ok),
      .hd_out_bits     (hd_out_bits),
      .hd_out_ncorr    (hd_out_ncorr),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tdest    (m_axis_tdest),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tlast    (m_axis_tlast),
      .ob_frame_valid  (ob_frame_valid),
      .ob_frame_car    (ob_frame_car),
      .ob_trunc_valid  (ob_trunc_valid),
      .ob_trunc_car    (ob_trunc_car)
  );

endmodule
