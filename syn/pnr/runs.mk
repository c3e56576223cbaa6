# ============================================================================
# runs.mk : layout runs of make pnr, most critical first
# ============================================================================
PNR_RUNS := fe_ctx_hb fe_top tim_top fs_corr fs_corr_window fs_corr_detect acq_ctrl out_buf eq_top \
            fe_ctx_rrc fe_ctx_comp fe_sched fe_comp fe_halfband fe_rrc fe_rrc_fold fe_rrc_window fe_rrc_pre fe_rrc_mac fe_mac_part fe_coef fe_inbuf \
            tim_loop tim_farrow tim_gain tim_mu \
            fs_top fs_lane fs_lane1 fs_jobs fs_jobs1 fs_derot fs_est \
            eq_fir eq_fir_tap eq_tapupd eq_tapupd_slot eq_error eq_centre \
            cr_top cr_blend cr_derotate \
            rf_top rf_stats rf_plan rf_loop \
            demapper cic_top cic_lane mix_top mix_nco mix_cmul \
            header_dec reset_sync
