// ============================================================================
// sir_carrier_rec.v : decision-directed carrier PLL with pilot blending
// ============================================================================

module sir_carrier_rec (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    rf_steer_en,
    acq_mode_valid,
    acq_mode_car,
    acq_mode_gen,
    acq_mode_seq,
    acq_mode,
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
    cr_valid,
    cr_tag,
    cr_i,
    cr_q,
    cr_kind,
    cr_index,
    cr_mod,
    cr_last,
    cr_discard,
    cr_slip,
    cr_lost,
    cr_fb_valid,
    cr_fb_tag,
    cr_fb_phase,
    cr_fb_dd,
    cr_fb_mod,
    cr_freq,
    cr_lock,
    cr_lock_seq,
    cr_off_valid,
    cr_off_car,
    cr_off_gen,
    cr_off_delta,
    cr_slip_valid,
    cr_slip_car,
    cr_skip_valid,
    cr_skip_car
);

  `include "sir_defs.vh"
  `include "sir_functions.vh"
  `include "sir_cr_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer SCALE_W = 24;
  localparam integer TABLE_W = 10;

  // lock detector starts at the metric of random decisions at unit level
  localparam [SIR_CR_MET_W-1:0] METRIC_INIT = 16'd4096;
  localparam [SIR_CR_MET_W-1:0] AMP_INIT = 16'd4096;

  localparam integer BLOCK_LEN = SIR_SOF_LEN;
  localparam [SIR_INDEX_W-1:0] BLOCK_LAST = BLOCK_LEN[SIR_INDEX_W-1:0] - 1'b1;
  localparam [SIR_PHASE_W-1:0] QUARTER = 16'h4000;
  localparam [SIR_INDEX_W-1:0] ORDER_NONE = {SIR_INDEX_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [SIR_INDEX_W-1:0] fs_index;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire rf_steer_en;
  input wire acq_mode_valid;
  input wire [SIR_CAR_W-1:0] acq_mode_car;
  input wire [SIR_GEN_W-1:0] acq_mode_gen;
  input wire [SIR_SEQ_W-1:0] acq_mode_seq;
  input wire [SIR_MODE_W-1:0] acq_mode;
  input wire fs_valid;
  input wire [SIR_TAG_W-1:0] fs_tag;
  input wire [SIR_SMP_W-1:0] fs_i;
  input wire [SIR_SMP_W-1:0] fs_q;
  input wire [SIR_KIND_W-1:0] fs_kind;
  input wire [1:0] fs_mod;
  input wire fs_last;
  input wire fs_discard;
  input wire fs_coast;
  input wire [SIR_PHASE_W-1:0] fs_load_phase;
  input wire [SIR_FREQ_W-1:0] fs_load_freq;
  output wire cr_valid;
  output wire [SIR_TAG_W-1:0] cr_tag;
  output wire [SIR_SMP_W-1:0] cr_i;
  output wire [SIR_SMP_W-1:0] cr_q;
  output wire [SIR_KIND_W-1:0] cr_kind;
  output wire [SIR_INDEX_W-1:0] cr_index;
  output wire [1:0] cr_mod;
  output wire cr_last;
  output wire cr_discard;
  output wire cr_slip;
  output wire cr_lost;
  output wire cr_fb_valid;
  output wire [SIR_TAG_W-1:0] cr_fb_tag;
  output wire [SIR_PHASE_W-1:0] cr_fb_phase;
  output wire cr_fb_dd;
  output wire [1:0] cr_fb_mod;
  output wire [NC*SIR_FREQ_W-1:0] cr_freq;
  output wire [NC-1:0] cr_lock;
  output wire [NC*SIR_SEQ_W-1:0] cr_lock_seq;
  output wire cr_off_valid;
  output wire [SIR_CAR_W-1:0] cr_off_car;
  output wire [SIR_GEN_W-1:0] cr_off_gen;
  output wire [SIR_NCO_W-1:0] cr_off_delta;
  output wire cr_slip_valid;
  output wire [SIR_CAR_W-1:0] cr_slip_car;
  output wire cr_skip_valid;
  output wire [SIR_CAR_W-1:0] cr_skip_car;

  // ==========================================================================
  // Input acceptance
  // ==========================================================================
  wire [SIR_CAR_W-1:0] in_car = fs_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] in_gen = fs_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire in_restart = restarted(rf_restart_valid, rf_restart_car, in_car);
  wire in_accept = fs_valid && (in_gen == rf_gen[in_car*SIR_GEN_W+:SIR_GEN_W]) && !in_restart;

  // --------------------------------------------------------------------------
  // Mode bits at the symbol index
  // --------------------------------------------------------------------------
  wire mode_track;
  wire mode_found;

  sir_cr_mode u_mode (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .acq_mode_valid  (acq_mode_valid),
      .acq_mode_car    (acq_mode_car),
      .acq_mode_gen    (acq_mode_gen),
      .acq_mode_seq    (acq_mode_seq),
      .acq_mode        (acq_mode),
      .in_accept       (in_accept),
      .in_car          (in_car),
      .in_seq          (fs_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W]),
      .in_track        (mode_track),
      .in_found        (mode_found)
  );

  // --------------------------------------------------------------------------
  // Per-carrier flops
  // --------------------------------------------------------------------------
  reg [NC-1:0] ctx_valid_q;
  reg [NC*SIR_FREQ_W-1:0] freq_q;
  reg [NC-1:0] lock_q;
  reg [NC*SIR_SEQ_W-1:0] lock_seq_q;

  wire ctx_we;
  wire [SIR_CAR_W-1:0] ctx_wr_car;
  wire [SIR_CR_CX_W-1:0] ctx_wr;
  wire [SIR_FREQ_W-1:0] freq_wr;
  wire lock_wr;
  wire [SIR_SEQ_W-1:0] seq_wr;

  // The seq of the symbol that raised the lock goes with it, so that the
  // acquisition controller stamps the change to track by the stream.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= {NC{1'b0}};
      freq_q      <= {(NC * SIR_FREQ_W) {1'b0}};
      lock_q      <= {NC{1'b0}};
      lock_seq_q  <= {(NC * SIR_SEQ_W) {1'b0}};
    end else begin
      if (ctx_we) begin
        ctx_valid_q[ctx_wr_car] <= 1'b1;
        freq_q[ctx_wr_car*SIR_FREQ_W+:SIR_FREQ_W] <= freq_wr;
        lock_q[ctx_wr_car] <= lock_wr;
        if (lock_wr && !lock_q[ctx_wr_car]) begin
          lock_seq_q[ctx_wr_car*SIR_SEQ_W+:SIR_SEQ_W] <= seq_wr;
        end
      end
      // a restart wins over every write
      if (rf_restart_valid) begin
        ctx_valid_q[rf_restart_car] <= 1'b0;
        freq_q[rf_restart_car*SIR_FREQ_W+:SIR_FREQ_W] <= {SIR_FREQ_W{1'b0}};
        lock_q[rf_restart_car] <= 1'b0;
        lock_seq_q[rf_restart_car*SIR_SEQ_W+:SIR_SEQ_W] <= {SIR_SEQ_W{1'b0}};
      end
    end
  end

  assign cr_freq     = freq_q;
  assign cr_lock     = lock_q;
  assign cr_lock_seq = lock_seq_q;

  // --------------------------------------------------------------------------
  // Context store
  // --------------------------------------------------------------------------
  wire [SIR_CR_CX_W-1:0] ctx_rd;

  sir_ram_1r1w #(
      .DATA_W(SIR_CR_CX_W),
      .ADDR_W(SIR_CAR_W)
  ) u_ctx_ram (
      .clk    (clk),
      .wr_en  (ctx_we),
      .wr_addr(ctx_wr_car),
      .wr_data(ctx_wr),
      .rd_en  (in_accept),
      .rd_addr(in_car),
      .rd_data(ctx_rd)
  );

  // ==========================================================================
  // Stage 1, context and symbol class
  // ==========================================================================
  reg                   valid_s1;
  reg                   fresh_s1;
  reg [  SIR_CAR_W-1:0] car_s1;
  reg [  SIR_TAG_W-1:0] tag_s1;
  reg [  SIR_SMP_W-1:0] y_i_s1;
  reg [  SIR_SMP_W-1:0] y_q_s1;
  reg [ SIR_KIND_W-1:0] kind_s1;
  reg [SIR_INDEX_W-1:0] index_s1;
  reg [            1:0] mod_s1;
  reg                   last_s1;
  reg                   discard_s1;
  reg                   coast_s1;
  reg [SIR_PHASE_W-1:0] load_phase_s1;
  reg [ SIR_FREQ_W-1:0] load_freq_s1;
  reg                   track_s1;
  reg                   search_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_accept;
    end
  end

  always @(posedge clk) begin
    fresh_s1      <= !ctx_valid_q[in_car];
    car_s1        <= in_car;
    tag_s1        <= fs_tag;
    y_i_s1        <= fs_i;
    y_q_s1        <= fs_q;
    kind_s1       <= fs_kind;
    index_s1      <= fs_index;
    mod_s1        <= fs_mod;
    last_s1       <= fs_last;
    discard_s1    <= fs_discard;
    coast_s1      <= fs_coast;
    load_phase_s1 <= fs_load_phase;
    load_freq_s1  <= fs_load_freq;
    track_s1      <= mode_track;
    search_s1     <= !mode_found;
  end

  wire [SIR_CR_CX_W-1:0] ctx_default = {
    ORDER_NONE,
    {(SIR_CR_CX_ORDER - SIR_CR_CX_AMP - SIR_CR_MET_W) {1'b0}},
    AMP_INIT,
    METRIC_INIT,
    {SIR_CR_CX_METRIC{1'b0}}
  };
  wire [SIR_CR_CX_W-1:0] ctx = fresh_s1 ? ctx_default : ctx_rd;

  wire kind_sof = (kind_s1 == SIR_KIND_SOF);
  wire kind_pilot = (kind_s1 == SIR_KIND_PILOT);
  wire kind_hdr = (kind_s1 == SIR_KIND_HDR);
  wire kind_data = (kind_s1 == SIR_KIND_DATA);
  wire block_start_s1 = (index_s1 == {SIR_INDEX_W{1'b0}});
  wire sof_start_s1 = kind_sof && block_start_s1;
  wire sat_s1 = tag_s1[SIR_TAG_SAT];
  wire first_s1 = tag_s1[SIR_TAG_FIRST] && !discard_s1;

  // A carrier in search has lost its signal, so it stays inactive until its
  // next load. Its first SOF after the return is then not read against the
  // phase it held before.
  wire was_active_s1 = ctx[SIR_CR_CX_ACTIVE] && !search_s1;

  // The SOF of a coasted frame was not found, so its estimate is mostly
  // noise. The frame keeps the loop's own phase and frequency only when the
  // loop was active and locked at every symbol from header symbol 0, which
  // carries the flag, to the first data symbol, the header error of that
  // phase is within the limit of the frame's modulation and the estimate
  // lies within 90 degrees of it. Otherwise it is marked discard up to the next SOF or first data
  // symbol rather than delivered with an unknown phase. The lock detector
  // alone is not enough, because a carrier that returns with a new phase
  // before the lock falls keeps it set.
  wire hdr_start_s1 = kind_hdr && block_start_s1;
  wire untrusted_s1 = !was_active_s1 || !ctx[SIR_CR_CX_LOCK];
  wire coasted_s1 = ctx[SIR_CR_CX_COAST] && !hdr_start_s1;
  wire pending_s1 = coasted_s1 && !tag_s1[SIR_TAG_FIRST] && !discard_s1;
  wire drop_pend_s1 = ctx[SIR_CR_CX_DROP] || untrusted_s1;
  wire load_s1 = first_s1 && !coasted_s1;

  // Header error sums of a coasted frame. The context holds the error and
  // level of the previous symbol, so header symbols 0 to 34 are summed and
  // the check on the sums is written back with them.
  wire [SIR_CR_HACC_W-1:0] hacc_e_s1 = ctx[SIR_CR_CX_HACC_E+:SIR_CR_HACC_W];
  wire [SIR_CR_HACC_W-1:0] hacc_l_s1 = ctx[SIR_CR_CX_HACC_L+:SIR_CR_HACC_W];
  wire [SIR_CR_ERR_W-1:0] prev_err_s1 = ctx[SIR_CR_CX_ERR+:SIR_CR_ERR_W];
  wire [SIR_CR_ERR_W-1:0] prev_level_s1 = ctx[SIR_CR_CX_LEVEL+:SIR_CR_ERR_W];
  wire [SIR_CR_HACC_W-1:0] prev_err_ext_s1 = {
    {(SIR_CR_HACC_W - SIR_CR_ERR_W) {prev_err_s1[SIR_CR_ERR_W-1]}}, prev_err_s1
  };
  wire [SIR_CR_HACC_W-1:0] prev_level_ext_s1 = {
    {(SIR_CR_HACC_W - SIR_CR_ERR_W) {1'b0}}, prev_level_s1
  };
  wire [SIR_CR_HACC_W-1:0] hacc_e_next_s1 = hdr_start_s1 ? {SIR_CR_HACC_W{1'b0}} :
       pending_s1 ? hacc_e_s1 + prev_err_ext_s1 : hacc_e_s1;
  wire [SIR_CR_HACC_W-1:0] hacc_l_next_s1 = hdr_start_s1 ? {SIR_CR_HACC_W{1'b0}} :
       pending_s1 ? hacc_l_s1 + prev_level_ext_s1 : hacc_l_s1;

  // estimate of the missed SOF against the loop phase, modulo pi
  wire [SIR_PHASE_W-1:0] est_diff_s1 = load_phase_s1 -
       ctx[SIR_CR_CX_THETA+SIR_CR_THETA_W-1-:SIR_PHASE_W];
  wire est_near_s1 = (est_diff_s1[SIR_PHASE_W-1] == est_diff_s1[SIR_PHASE_W-2]);
  wire [2:0] hbad_s1 = ctx[SIR_CR_CX_HBAD+:3];
  reg hdr_over_s1;

  always @(*) begin
    case (mod_s1)
      SIR_MOD_8PSK: hdr_over_s1 = hbad_s1[2];
      SIR_MOD_QPSK: hdr_over_s1 = hbad_s1[1];
      default:      hdr_over_s1 = hbad_s1[0];
    endcase
  end

  wire hdr_bad_s1 = hdr_over_s1 || !est_near_s1;
  wire drop_s1 = first_s1 && coasted_s1 && (drop_pend_s1 || hdr_bad_s1);
  wire coast_next_s1 = hdr_start_s1 ? coast_s1 : pending_s1;
  wire drop_next_s1 = hdr_start_s1 ? (coast_s1 && untrusted_s1) :
       pending_s1 ? drop_pend_s1 :
       drop_s1 || (ctx[SIR_CR_CX_DROP] && !coasted_s1 && !sof_start_s1 && !first_s1);

  wire active_s1 = was_active_s1 || load_s1;
  // Header symbol 0 of a coasted frame ends a hold, so that its header is
  // decision-directed and its error summed.
  wire coast_start_s1 = coast_s1 && hdr_start_s1;
  wire hold_s1 = (ctx[SIR_CR_CX_HOLD] && !sof_start_s1 && !first_s1 && !coast_start_s1) ||
       discard_s1 || drop_s1;
  wire run_s1 = active_s1 && !hold_s1;
  wire known_s1 = run_s1 && (kind_sof || kind_pilot);
  wire decide_s1 = run_s1 && (kind_hdr || kind_data);
  wire pd_s1 = decide_s1 && !sat_s1;

  // A block is used only when its 32 symbols arrive as consecutive known
  // symbols with index 0 to 31. The flywheel can move an SOF by one symbol
  // after its first symbols have left with the predicted index, which shows
  // as index 30 skipped (early) or index 31 twice (late).
  wire [SIR_INDEX_W-1:0] order_s1 = ctx[SIR_CR_CX_ORDER+:SIR_INDEX_W];
  wire in_order_s1 = known_s1 &&
       (block_start_s1 || ((order_s1 != ORDER_NONE) && (index_s1 == order_s1 + 1'b1)));
  wire [SIR_INDEX_W-1:0] order_next_s1 = in_order_s1 ? index_s1 : ORDER_NONE;
  wire block_end_s1 = in_order_s1 && (index_s1 == BLOCK_LAST);
  wire sof_moved_s1 = known_s1 && kind_sof && (index_s1 == BLOCK_LAST) && !in_order_s1;
  wire kill_s1 = restarted(rf_restart_valid, rf_restart_car, car_s1);

  // modulation and pi/2-BPSK parity of this symbol, the parity is the
  // index parity in every part of the frame as in the demapper
  wire [1:0] sym_mod_s1 = kind_data ? mod_s1 : SIR_MOD_BPSK;
  wire sym_parity_s1 = index_s1[0];
  wire [31:0] known_word = kind_sof ? SIR_SOF_WORD : SIR_PILOT_WORD;
  wire known_bit = known_word[5'd31-index_s1[4:0]];
  wire [2:0] known_point_s1 = {known_bit, sym_parity_s1, 1'b1};

  // --------------------------------------------------------------------------
  // Settings of this carrier
  // --------------------------------------------------------------------------
  wire [3:0] kpa_s1 = rf_cfg[car_s1*SIR_CFG_W+SIR_CFG_PLL_KPA_LSB+:4];
  wire [3:0] kia_s1 = rf_cfg[car_s1*SIR_CFG_W+SIR_CFG_PLL_KIA_LSB+:4];
  wire [3:0] kpt_s1 = rf_cfg[car_s1*SIR_CFG_W+SIR_CFG_PLL_KPT_LSB+:4];
  wire [3:0] kit_s1 = rf_cfg[car_s1*SIR_CFG_W+SIR_CFG_PLL_KIT_LSB+:4];
  wire [3:0] foff_s1 = rf_cfg[car_s1*SIR_CFG_W+SIR_CFG_FOFF_LSB+:4];
  wire [SCALE_W-1:0] scale_s1 = rf_cfg[car_s1*SIR_CFG_W+SIR_CFG_SCALE_LSB+:SCALE_W];

  // ==========================================================================
  // Loop, lock detector, blocks and offload
  // ==========================================================================
  wire valid_s3;
  reg [SIR_CAR_W-1:0] car_s2;
  reg [SIR_CAR_W-1:0] car_s3;

  always @(posedge clk) begin
    car_s2 <= car_s1;
    car_s3 <= car_s2;
  end

  wire [3:0] kp_s1;
  wire [3:0] ki_s1;
  wire [SIR_CR_THETA_W-1:0] corr_s1;
  wire [TABLE_W-1:0] derotate_phase_s1;
  wire [SIR_PHASE_W-1:0] phase_use_s1;
  wire [SIR_CR_SHARE_W-1:0] freq_upper_s2;
  wire [SIR_CR_FRQ_W-1:0] off_s3;
  wire [SIR_CR_THETA_W-1:0] theta_next_s3;
  wire [SIR_CR_FRQ_W-1:0] freq_next_s3;
  wire [SIR_CR_MET_W-1:0] metric_next_s3;
  wire [SIR_CR_MET_W-1:0] amp_next_s3;
  wire lock_next_s3;
  wire lost_next_s3;
  wire [SIR_CR_ACC_W-1:0] acc_i_next_s1;
  wire [SIR_CR_ACC_W-1:0] acc_q_next_s1;
  wire bsat_next_s1;
  wire [1:0] due_next_s1;
  wire slip_next_s1;
  wire [SIR_SMP_W-1:0] z_i_s6;
  wire [SIR_SMP_W-1:0] z_q_s6;
  wire [2:0] point_s6;
  wire [SIR_CR_ERR_W-1:0] err_s7;
  wire [SIR_CR_ERR_W-1:0] level_s7;
  wire [SIR_CR_ACC_W-1:0] acc_i_s7;
  wire [SIR_CR_ACC_W-1:0] acc_q_s7;

  // annotation fields from the pipeline
  wire ann3_lost;
  wire ann3_sof_start;
  wire [2:0] ann6_point;
  wire ann6_pd;
  wire ann6_known;
  wire [SIR_CR_ACC_W-1:0] ann6_acc_i;
  wire [SIR_CR_ACC_W-1:0] ann6_acc_q;
  wire block_valid_s7;
  wire [SIR_CAR_W-1:0] car_s7;
  wire [1:0] ann7_mod_next;
  wire ann7_bsat;
  wire block_valid;
  wire [SIR_CAR_W-1:0] block_car;
  wire [SIR_CR_THETA_W-1:0] block_delta;
  wire block_slip;

  sir_cr_loop u_loop (
      .clk              (clk),
      .load_s1          (load_s1),
      .load_phase_s1    (load_phase_s1),
      .load_freq_s1     (load_freq_s1),
      .theta_s1         (ctx[SIR_CR_CX_THETA+:SIR_CR_THETA_W]),
      .freq_s1          (ctx[SIR_CR_CX_FREQ+:SIR_CR_FRQ_W]),
      .err_s1           (ctx[SIR_CR_CX_ERR+:SIR_CR_ERR_W]),
      .sat_s1           (sat_s1),
      .kp_s1            (kp_s1),
      .ki_s1            (ki_s1),
      .corr_s1          (corr_s1),
      .derotate_phase_s1(derotate_phase_s1),
      .phase_use_s1     (phase_use_s1),
      .freq_upper_s2    (freq_upper_s2),
      .off_s3           (off_s3),
      .theta_next_s3    (theta_next_s3),
      .freq_next_s3     (freq_next_s3),
      .z_i_s6           (z_i_s6),
      .z_q_s6           (z_q_s6),
      .point_s6         (point_s6),
      .pd_s6            (ann6_pd),
      .err_s7           (err_s7),
      .level_s7         (level_s7)
  );

  sir_cr_lock u_lock (
      .clk           (clk),
      .track_s1      (track_s1),
      .kpa_s1        (kpa_s1),
      .kia_s1        (kia_s1),
      .kpt_s1        (kpt_s1),
      .kit_s1        (kit_s1),
      .kp_s1         (kp_s1),
      .ki_s1         (ki_s1),
      .err_s1        (ctx[SIR_CR_CX_ERR+:SIR_CR_ERR_W]),
      .err_dd_s1     (ctx[SIR_CR_CX_ERR_DD]),
      .err_mod_s1    (ctx[SIR_CR_CX_ERR_MOD+:2]),
      .level_s1      (ctx[SIR_CR_CX_LEVEL+:SIR_CR_ERR_W]),
      .sat_s1        (sat_s1),
      .metric_s1     (ctx[SIR_CR_CX_METRIC+:SIR_CR_MET_W]),
      .amp_s1        (ctx[SIR_CR_CX_AMP+:SIR_CR_MET_W]),
      .lock_s1       (ctx[SIR_CR_CX_LOCK]),
      .lost_s3       (ann3_lost),
      .sof_start_s3  (ann3_sof_start),
      .metric_next_s3(metric_next_s3),
      .amp_next_s3   (amp_next_s3),
      .lock_next_s3  (lock_next_s3),
      .lost_next_s3  (lost_next_s3)
  );

  sir_cr_corr u_corr (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .block_valid     (block_valid),
      .block_car       (block_car),
      .block_delta     (block_delta),
      .block_slip      (block_slip),
      .valid_s1        (valid_s1 && !kill_s1),
      .car_s1          (car_s1),
      .known_s1        (known_s1),
      .block_start_s1  (block_start_s1),
      .sof_start_s1    (sof_start_s1),
      .block_end_s1    (block_end_s1),
      .block_drop_s1   (sof_moved_s1 || coast_start_s1),
      .sat_s1          (sat_s1),
      .acc_i_s1        (ctx[SIR_CR_CX_ACC_I+:SIR_CR_ACC_W]),
      .acc_q_s1        (ctx[SIR_CR_CX_ACC_Q+:SIR_CR_ACC_W]),
      .bsat_s1         (ctx[SIR_CR_CX_BSAT]),
      .due_s1          (ctx[SIR_CR_CX_DUE+:2]),
      .slip_s1         (ctx[SIR_CR_CX_SLIP]),
      .acc_i_next_s1   (acc_i_next_s1),
      .acc_q_next_s1   (acc_q_next_s1),
      .bsat_next_s1    (bsat_next_s1),
      .due_next_s1     (due_next_s1),
      .slip_next_s1    (slip_next_s1),
      .corr_s1         (corr_s1),
      .cr_slip_valid   (cr_slip_valid),
      .cr_slip_car     (cr_slip_car)
  );

  sir_cr_blend u_blend (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .z_i_s6          (z_i_s6),
      .z_q_s6          (z_q_s6),
      .point_s6        (ann6_point),
      .known_s6        (ann6_known),
      .acc_i_s6        (ann6_acc_i),
      .acc_q_s6        (ann6_acc_q),
      .acc_i_s7        (acc_i_s7),
      .acc_q_s7        (acc_q_s7),
      .block_valid_s7  (block_valid_s7),
      .car_s7          (car_s7),
      .mod_s7          (ann7_mod_next),
      .bsat_s7         (ann7_bsat),
      .block_valid     (block_valid),
      .block_car       (block_car),
      .block_delta     (block_delta),
      .block_slip      (block_slip),
      .cr_skip_valid   (cr_skip_valid),
      .cr_skip_car     (cr_skip_car)
  );

  sir_cr_offload u_offload (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .run_s1          (run_s1),
      .sat_s1          (sat_s1),
      .gen_s1          (tag_s1[SIR_TAG_GEN_LSB+:SIR_GEN_W]),
      .foff_s1         (foff_s1),
      .scale_s1        (scale_s1),
      .freq_upper_s2   (freq_upper_s2),
      .valid_s3        (valid_s3),
      .car_s3          (car_s3),
      .off_s3          (off_s3),
      .cr_off_valid    (cr_off_valid),
      .cr_off_car      (cr_off_car),
      .cr_off_gen      (cr_off_gen),
      .cr_off_delta    (cr_off_delta)
  );

  // ==========================================================================
  // Derotation, z = y * exp(-j*theta)
  // ==========================================================================
  // The phase and the sample go to the derotator one stage late, so that
  // its phase input comes from a flop. Its output flop then stands in for
  // the stage 6 flop of the output sample, and the decision moves to stage 6.
  reg [  TABLE_W-1:0] derotate_phase_s2;
  reg [SIR_SMP_W-1:0] y_i_s2;
  reg [SIR_SMP_W-1:0] y_q_s2;

  always @(posedge clk) begin
    derotate_phase_s2 <= derotate_phase_s1;
    y_i_s2            <= y_i_s1;
    y_q_s2            <= y_q_s1;
  end

  // the table outputs are used only by the equalizer
  sir_cr_derotate u_derotate (
      .clk  (clk),
      .phase(derotate_phase_s2),
      .in_i (y_i_s2),
      .in_q (y_q_s2),
      .cos_q(),
      .sin_q(),
      .out_i(z_i_s6),
      .out_q(z_q_s6)
  );

  // ==========================================================================
  // Annotations, output and write-back, stages 2 to 7
  // ==========================================================================
  wire [SIR_PHASE_W-1:0] fb_phase_s1 = phase_use_s1 +
      (((sym_mod_s1 == SIR_MOD_BPSK) && sym_parity_s1) ? QUARTER : {SIR_PHASE_W{1'b0}});

  // packed highest field first, in the order of sir_cr_defs.vh
  wire [SIR_CR_ANN_W-1:0] ann_s1 = {
    order_next_s1,
    hacc_l_next_s1,
    hacc_e_next_s1,
    drop_next_s1,
    coast_next_s1,
    sof_start_s1,
    block_end_s1,
    slip_next_s1,
    ctx[SIR_CR_CX_LOST],
    due_next_s1,
    bsat_next_s1,
    acc_q_next_s1,
    acc_i_next_s1,
    first_s1 ? mod_s1 : ctx[SIR_CR_CX_MOD+:2],
    hold_s1,
    active_s1,
    fb_phase_s1,
    known_point_s1,
    pd_s1,
    decide_s1,
    known_s1,
    sym_parity_s1,
    sym_mod_s1,
    discard_s1 || (drop_next_s1 && !coast_next_s1),
    last_s1,
    mod_s1,
    index_s1,
    kind_s1,
    tag_s1
  };

  sir_cr_pipeline u_pipeline (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .valid_s1        (valid_s1 && !kill_s1),
      .ann_s1          (ann_s1),
      .car_s3          (car_s3),
      .theta_next_s3   (theta_next_s3),
      .freq_next_s3    (freq_next_s3),
      .metric_next_s3  (metric_next_s3),
      .amp_next_s3     (amp_next_s3),
      .lock_next_s3    (lock_next_s3),
      .lost_next_s3    (lost_next_s3),
      .valid_s3        (valid_s3),
      .lost_s3         (ann3_lost),
      .sof_start_s3    (ann3_sof_start),
      .z_i_s6          (z_i_s6),
      .z_q_s6          (z_q_s6),
      .known_point_s6  (ann6_point),
      .point_s6        (point_s6),
      .pd_s6           (ann6_pd),
      .known_s6        (ann6_known),
      .acc_i_s6        (ann6_acc_i),
      .acc_q_s6        (ann6_acc_q),
      .err_s7          (err_s7),
      .level_s7        (level_s7),
      .acc_i_s7        (acc_i_s7),
      .acc_q_s7        (acc_q_s7),
      .block_valid_s7  (block_valid_s7),
      .car_s7          (car_s7),
      .mod_next_s7     (ann7_mod_next),
      .bsat_s7         (ann7_bsat),
      .ctx_we          (ctx_we),
      .ctx_wr_car      (ctx_wr_car),
      .ctx_wr          (ctx_wr),
      .freq_wr         (freq_wr),
      .lock_wr         (lock_wr),
      .seq_wr          (seq_wr),
      .cr_valid        (cr_valid),
      .cr_tag          (cr_tag),
      .cr_kind         (cr_kind),
      .cr_index        (cr_index),
      .cr_mod          (cr_mod),
      .cr_last         (cr_last),
      .cr_discard      (cr_discard),
      .cr_slip         (cr_slip),
      .cr_lost         (cr_lost),
      .cr_fb_phase     (cr_fb_phase),
      .cr_fb_dd        (cr_fb_dd),
      .cr_fb_mod       (cr_fb_mod)
  );

  assign cr_i        = z_i_s6;
  assign cr_q        = z_q_s6;
  assign cr_fb_valid = cr_valid;
  assign cr_fb_tag   = cr_tag;

endmodule
