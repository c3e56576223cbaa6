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
    acq_state,
    fs_valid,
    fs_tag,
    fs_i,
    fs_q,
    fs_kind,
    fs_index,
    fs_mod,
    fs_last,
    fs_discard,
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
    cr_off_valid,
    cr_off_car,
    cr_off_gen,
    cr_off_delta,
    cr_slip_valid,
    cr_slip_car,
    cr_skip_valid,
    cr_skip_car
);

  // verilator lint_off UNUSEDPARAM
  `include "sir_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NC = SIR_NCAR;
  localparam integer THETA_W = 32;  // unsigned, 2^32 is one cycle
  localparam integer FRQ_W = 32;  // signed, 2^-32 cycles per symbol
  localparam integer FRQ_SHIFT = FRQ_W - SIR_FREQ_W;
  localparam integer ERR_W = 16;  // signed, 4096 is one radian
  localparam integer ACC_W = 24;
  localparam integer MET_W = 16;
  localparam integer OFF_CNT_W = 10;  // offload every 1024 symbols
  localparam integer SCALE_W = 24;
  localparam integer SCALE_FRAC = 14;
  localparam integer OFF_PROD_W = SIR_FREQ_W + SCALE_W + 1;
  localparam integer CS_W = 16;
  localparam integer Z_W = SIR_SMP_W + CS_W + 1;
  localparam integer KP_BASE = 20;  // kp = 2^-KP cycles per radian
  localparam integer KI_BASE = 14;  // ki = 2^-(KI+6) cycles per radian
  localparam integer GAIN_W = ERR_W + KP_BASE + 1;

  // context word
  localparam integer CX_THETA = 0;
  localparam integer CX_FREQ = CX_THETA + THETA_W;
  localparam integer CX_ERR = CX_FREQ + FRQ_W;
  localparam integer CX_ERR_DD = CX_ERR + ERR_W;
  localparam integer CX_ERR_MOD = CX_ERR_DD + 1;
  localparam integer CX_ACTIVE = CX_ERR_MOD + 2;
  localparam integer CX_HOLD = CX_ACTIVE + 1;
  localparam integer CX_MOD = CX_HOLD + 1;
  localparam integer CX_ACC_I = CX_MOD + 2;
  localparam integer CX_ACC_Q = CX_ACC_I + ACC_W;
  localparam integer CX_BSAT = CX_ACC_Q + ACC_W;
  localparam integer CX_DUE = CX_BSAT + 1;
  localparam integer CX_METRIC = CX_DUE + 2;
  localparam integer CX_LOCK = CX_METRIC + MET_W;
  localparam integer CX_LOST = CX_LOCK + 1;
  localparam integer CX_SLIP = CX_LOST + 1;
  localparam integer CX_OFF = CX_SLIP + 1;
  localparam integer CX_W = CX_OFF + OFF_CNT_W;

  // lock detector, metric is 4096 when the decisions are random
  localparam [MET_W-1:0] METRIC_INIT = 16'd4096;
  localparam [MET_W-1:0] LOCK_ON = 16'd3277;
  localparam [MET_W-1:0] LOCK_OFF = 16'd3686;
  localparam integer METRIC_SHIFT = 7;
  localparam [7:0] NORM_BPSK = 8'd50;
  localparam [7:0] NORM_QPSK = 8'd86;
  localparam [7:0] NORM_8PSK = 8'd164;

  localparam integer BLOCK_LEN = SIR_SOF_LEN;
  localparam [SIR_INDEX_W-1:0] BLOCK_LAST = BLOCK_LEN[SIR_INDEX_W-1:0] - 1'b1;
  localparam [1:0] DUE_APPLY = 2'd1;
  localparam [1:0] DUE_START = 2'd2;
  localparam [SIR_PHASE_W-1:0] QUARTER = 16'h4000;

  input wire clk;
  input wire rst_n;
  // verilator lint_off UNUSEDSIGNAL
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  // verilator lint_on UNUSEDSIGNAL
  input wire [SIR_INDEX_W-1:0] fs_index;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire rf_steer_en;
  input wire [NC*SIR_ACQ_W-1:0] acq_state;
  input wire fs_valid;
  input wire [SIR_TAG_W-1:0] fs_tag;
  input wire [SIR_SMP_W-1:0] fs_i;
  input wire [SIR_SMP_W-1:0] fs_q;
  input wire [SIR_KIND_W-1:0] fs_kind;
  input wire [1:0] fs_mod;
  input wire fs_last;
  input wire fs_discard;
  input wire [SIR_PHASE_W-1:0] fs_load_phase;
  input wire [SIR_FREQ_W-1:0] fs_load_freq;
  output reg cr_valid;
  output reg [SIR_TAG_W-1:0] cr_tag;
  output reg [SIR_SMP_W-1:0] cr_i;
  output reg [SIR_SMP_W-1:0] cr_q;
  output reg [SIR_KIND_W-1:0] cr_kind;
  output reg [SIR_INDEX_W-1:0] cr_index;
  output reg [1:0] cr_mod;
  output reg cr_last;
  output reg cr_discard;
  output reg cr_slip;
  output reg cr_lost;
  output wire cr_fb_valid;
  output wire [SIR_TAG_W-1:0] cr_fb_tag;
  output reg [SIR_PHASE_W-1:0] cr_fb_phase;
  output reg cr_fb_dd;
  output reg [1:0] cr_fb_mod;
  output wire [NC*SIR_FREQ_W-1:0] cr_freq;
  output wire [NC-1:0] cr_lock;
  output reg cr_off_valid;
  output reg [SIR_CAR_W-1:0] cr_off_car;
  output reg [SIR_GEN_W-1:0] cr_off_gen;
  output reg [SIR_NCO_W-1:0] cr_off_delta;
  output wire cr_slip_valid;
  output wire [SIR_CAR_W-1:0] cr_slip_car;
  output wire cr_skip_valid;
  output wire [SIR_CAR_W-1:0] cr_skip_car;


  function automatic kill;
    input [SIR_CAR_W-1:0] car;
    begin
      kill = rf_restart_valid && (rf_restart_car == car);
    end
  endfunction

  // ==========================================================================
  // Input acceptance
  // ==========================================================================
  wire [SIR_CAR_W-1:0] in_car = fs_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] in_gen = fs_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire in_accept = fs_valid && (in_gen == rf_gen[in_car*SIR_GEN_W+:SIR_GEN_W]) && !kill(in_car);

  // --------------------------------------------------------------------------
  // Per-carrier flops
  // --------------------------------------------------------------------------
  reg [NC-1:0] ctx_valid_q;
  reg [NC*SIR_FREQ_W-1:0] freq_q;
  reg [NC-1:0] lock_q;
  reg [NC*THETA_W-1:0] corr_delta_q;
  reg [NC-1:0] corr_slip_q;

  wire block_valid;
  wire [SIR_CAR_W-1:0] block_car;
  wire [THETA_W-1:0] block_delta;
  wire block_slip;
  wire block_skip;

  wire ctx_we;
  wire [SIR_CAR_W-1:0] ctx_wr_car;
  wire [CX_W-1:0] ctx_wr;
  wire [SIR_FREQ_W-1:0] freq_wr;
  wire lock_wr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q  <= {NC{1'b0}};
      freq_q       <= {(NC * SIR_FREQ_W) {1'b0}};
      lock_q       <= {NC{1'b0}};
      corr_delta_q <= {(NC * THETA_W) {1'b0}};
      corr_slip_q  <= {NC{1'b0}};
    end else begin
      if (ctx_we) begin
        ctx_valid_q[ctx_wr_car] <= 1'b1;
        freq_q[ctx_wr_car*SIR_FREQ_W+:SIR_FREQ_W] <= freq_wr;
        lock_q[ctx_wr_car] <= lock_wr;
      end
      if (block_valid) begin
        corr_delta_q[block_car*THETA_W+:THETA_W] <= block_delta;
        corr_slip_q[block_car] <= block_slip;
      end
      // a restart wins over every write
      if (rf_restart_valid) begin
        ctx_valid_q[rf_restart_car] <= 1'b0;
        freq_q[rf_restart_car*SIR_FREQ_W+:SIR_FREQ_W] <= {SIR_FREQ_W{1'b0}};
        lock_q[rf_restart_car] <= 1'b0;
        corr_delta_q[rf_restart_car*THETA_W+:THETA_W] <= {THETA_W{1'b0}};
        corr_slip_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  assign cr_freq = freq_q;
  assign cr_lock = lock_q;

  // --------------------------------------------------------------------------
  // Context store
  // --------------------------------------------------------------------------
  wire [CX_W-1:0] ctx_rd;

  sir_ram_1r1w #(
      .DATA_W(CX_W),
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
  reg [SIR_PHASE_W-1:0] load_phase_s1;
  reg [ SIR_FREQ_W-1:0] load_freq_s1;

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
    load_phase_s1 <= fs_load_phase;
    load_freq_s1  <= fs_load_freq;
  end

  wire [CX_W-1:0] ctx_default = {
    {(CX_W - CX_METRIC - MET_W) {1'b0}}, METRIC_INIT, {CX_METRIC{1'b0}}
  };
  wire [CX_W-1:0] ctx = fresh_s1 ? ctx_default : ctx_rd;

  wire [THETA_W-1:0] cx_theta = ctx[CX_THETA+:THETA_W];
  wire [FRQ_W-1:0] cx_freq = ctx[CX_FREQ+:FRQ_W];
  wire signed [ERR_W-1:0] cx_err = ctx[CX_ERR+:ERR_W];
  wire cx_err_dd = ctx[CX_ERR_DD];
  wire [1:0] cx_err_mod = ctx[CX_ERR_MOD+:2];
  wire [1:0] cx_mod = ctx[CX_MOD+:2];
  wire [1:0] cx_due = ctx[CX_DUE+:2];
  wire [MET_W-1:0] cx_metric = ctx[CX_METRIC+:MET_W];
  wire [OFF_CNT_W-1:0] cx_off = ctx[CX_OFF+:OFF_CNT_W];

  wire kind_sof = (kind_s1 == SIR_KIND_SOF);
  wire kind_pilot = (kind_s1 == SIR_KIND_PILOT);
  wire kind_hdr = (kind_s1 == SIR_KIND_HDR);
  wire kind_data = (kind_s1 == SIR_KIND_DATA);
  wire sof_start = kind_sof && (index_s1 == {SIR_INDEX_W{1'b0}});
  wire sat_s1 = tag_s1[SIR_TAG_SAT];
  wire load_s1 = tag_s1[SIR_TAG_FIRST] && !discard_s1;
  wire active_s1 = ctx[CX_ACTIVE] || load_s1;
  wire hold_s1 = (ctx[CX_HOLD] && !sof_start && !load_s1) || discard_s1;
  wire run_s1 = active_s1 && !hold_s1;
  wire known_s1 = run_s1 && (kind_sof || kind_pilot);
  wire decide_s1 = run_s1 && (kind_hdr || kind_data);
  wire pd_s1 = decide_s1 && !sat_s1;
  wire block_end_s1 = known_s1 && (index_s1 == BLOCK_LAST);
  wire kill_s1 = kill(car_s1);

  // modulation and pi/2-BPSK parity of this symbol, the parity is the
  // index parity in every part of the frame as in the demapper
  wire [1:0] sym_mod_s1 = kind_data ? mod_s1 : SIR_MOD_BPSK;
  wire sym_parity_s1 = index_s1[0];
  wire [31:0] known_word = kind_sof ? SIR_SOF_WORD : SIR_PILOT_WORD;
  wire known_bit = known_word[5'd31-index_s1[4:0]];
  wire [2:0] known_point_s1 = {known_bit, sym_parity_s1, 1'b1};

  // --------------------------------------------------------------------------
  // Loop state used for this symbol
  // --------------------------------------------------------------------------
  wire [THETA_W-1:0] theta_use = load_s1 ? {load_phase_s1, {(THETA_W - SIR_PHASE_W) {1'b0}}} : cx_theta;
  wire [FRQ_W-1:0] freq_use = load_s1 ? {load_freq_s1, {FRQ_SHIFT{1'b0}}} : cx_freq;
  // verilator lint_off UNUSEDSIGNAL
  wire [THETA_W-1:0] theta_round = theta_use + (32'd1 << (THETA_W - 11));
  // verilator lint_on UNUSEDSIGNAL
  wire signed [ERR_W-1:0] err_apply = (load_s1 || sat_s1) ? {ERR_W{1'b0}} : cx_err;

  // verilator lint_off UNUSEDSIGNAL
  wire [SIR_CFG_W-1:0] cfg_s1 = rf_cfg[car_s1*SIR_CFG_W+:SIR_CFG_W];
  // verilator lint_on UNUSEDSIGNAL
  wire track_s1 = (acq_state[car_s1*SIR_ACQ_W+:SIR_ACQ_W] == SIR_ACQ_TRACK);
  wire [3:0] kp_s1 = track_s1 ? cfg_s1[SIR_CFG_PLL_KPT_LSB+:4] : cfg_s1[SIR_CFG_PLL_KPA_LSB+:4];
  wire [3:0] ki_s1 = track_s1 ? cfg_s1[SIR_CFG_PLL_KIT_LSB+:4] : cfg_s1[SIR_CFG_PLL_KIA_LSB+:4];
  wire [3:0] foff_s1 = cfg_s1[SIR_CFG_FOFF_LSB+:4];
  wire [SCALE_W-1:0] scale_s1 = cfg_s1[SIR_CFG_SCALE_LSB+:SCALE_W];

  wire signed [GAIN_W-1:0] err_wide = {{(GAIN_W - ERR_W) {err_apply[ERR_W-1]}}, err_apply};
  // verilator lint_off UNUSEDSIGNAL
  wire signed [GAIN_W-1:0] dtheta_wide = (err_wide <<< KP_BASE) >>> kp_s1;
  wire signed [GAIN_W-1:0] dfreq_wide = (err_wide <<< KI_BASE) >>> ki_s1;
  // verilator lint_on UNUSEDSIGNAL

  // block correction two symbols after the block end
  wire apply_s1 = (cx_due == DUE_APPLY);
  wire [THETA_W-1:0] corr_s1 = apply_s1 ? corr_delta_q[car_s1*THETA_W+:THETA_W] : {THETA_W{1'b0}};
  wire slip_set_s1 = apply_s1 && corr_slip_q[car_s1];
  wire [1:0] due_next_s1 = block_end_s1 ? DUE_START : ((cx_due != 2'd0) ? cx_due - 2'd1 : 2'd0);

  // offload once every 1024 running symbols
  wire off_tick_s1 = run_s1 && !sat_s1;
  wire offload_s1 = off_tick_s1 && rf_steer_en && (cx_off == {OFF_CNT_W{1'b1}});

  // lock metric input from the previous decision
  wire [ERR_W-1:0] err_mag = cx_err[ERR_W-1] ? -cx_err : cx_err;
  reg [7:0] norm_s1;

  always @(*) begin
    case (cx_err_mod)
      SIR_MOD_8PSK: norm_s1 = NORM_8PSK;
      SIR_MOD_QPSK: norm_s1 = NORM_QPSK;
      default:      norm_s1 = NORM_BPSK;
    endcase
  end

  wire metric_upd_s1 = cx_err_dd && !sat_s1;

  // ==========================================================================
  // Stage 2
  // ==========================================================================
  reg [SIR_CAR_W-1:0] car_s2;
  reg [THETA_W-1:0] theta_use_s2;
  reg [FRQ_W-1:0] freq_use_s2;
  reg [THETA_W-1:0] dtheta_s2;
  reg [FRQ_W-1:0] dfreq_s2;
  reg [THETA_W-1:0] corr_s2;
  reg [3:0] foff_s2;
  reg offload_s2;
  // verilator lint_off UNUSEDSIGNAL
  reg [ERR_W+7:0] metric_in_s2;
  // verilator lint_on UNUSEDSIGNAL
  reg [MET_W-1:0] metric_s2;
  reg metric_upd_s2;
  reg lock_s2;

  always @(posedge clk) begin
    car_s2        <= car_s1;
    theta_use_s2  <= theta_use;
    freq_use_s2   <= freq_use;
    dtheta_s2     <= dtheta_wide[THETA_W-1:0];
    dfreq_s2      <= dfreq_wide[FRQ_W-1:0];
    corr_s2       <= corr_s1;
    foff_s2       <= foff_s1;
    offload_s2    <= offload_s1;
    metric_in_s2  <= err_mag * norm_s1;
    metric_s2     <= cx_metric;
    metric_upd_s2 <= metric_upd_s1;
    lock_s2       <= ctx[CX_LOCK];
  end

  wire signed [FRQ_W-1:0] freq_use_signed = freq_use_s2;
  wire [4:0] off_shift = {1'b0, foff_s2} + FRQ_SHIFT[4:0];
  // verilator lint_off UNUSEDSIGNAL
  wire signed [FRQ_W-1:0] off_wide = freq_use_signed >>> off_shift;
  // verilator lint_on UNUSEDSIGNAL
  wire [ERR_W+2:0] metric_u_wide = metric_in_s2[ERR_W+7:5];
  wire [MET_W:0] metric_u = (metric_u_wide > 19'd65535) ? 17'd65535 : {1'b0, metric_u_wide[MET_W-1:0]};
  wire signed [MET_W+1:0] metric_diff = $signed({1'b0, metric_u}) - $signed({2'b00, metric_s2});
  wire signed [MET_W+1:0] metric_step = metric_diff >>> METRIC_SHIFT;
  // verilator lint_off UNUSEDSIGNAL
  wire [MET_W+1:0] metric_sum = {2'b00, metric_s2} + metric_step;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Stage 3
  // ==========================================================================
  reg valid_s3;
  reg [SIR_CAR_W-1:0] car_s3;
  reg [THETA_W-1:0] theta_a_s3;
  reg [THETA_W-1:0] theta_b_s3;
  reg [FRQ_W-1:0] freq_a_s3;
  reg [SIR_FREQ_W-1:0] off_s3;
  reg offload_s3;
  reg [MET_W-1:0] metric_next_s3;
  reg lock_s3;

  always @(posedge clk) begin
    car_s3         <= car_s2;
    theta_a_s3     <= theta_use_s2 + freq_use_s2;
    theta_b_s3     <= dtheta_s2 + corr_s2;
    freq_a_s3      <= freq_use_s2 + dfreq_s2;
    off_s3         <= offload_s2 ? off_wide[SIR_FREQ_W-1:0] : {SIR_FREQ_W{1'b0}};
    offload_s3     <= offload_s2;
    metric_next_s3 <= metric_upd_s2 ? metric_sum[MET_W-1:0] : metric_s2;
    lock_s3        <= lock_s2;
  end

  wire lock_next_s3 = (metric_next_s3 < LOCK_ON) ? 1'b1 : (metric_next_s3 > LOCK_OFF) ? 1'b0 : lock_s3;
  wire [THETA_W-1:0] theta_next_s3 = theta_a_s3 + theta_b_s3;
  wire [FRQ_W-1:0] freq_next_s3 = freq_a_s3 - {off_s3, {FRQ_SHIFT{1'b0}}};

  // --------------------------------------------------------------------------
  // Offload to the NCO steering
  // --------------------------------------------------------------------------
  reg off_valid_s4;
  reg [SIR_CAR_W-1:0] off_car_s4;
  reg [SIR_GEN_W-1:0] off_gen_s4;
  reg signed [OFF_PROD_W-1:0] off_prod_s4;
  reg [SIR_GEN_W-1:0] gen_d[2:3];
  reg [SCALE_W-1:0] scale_d[2:3];

  always @(posedge clk) begin
    gen_d[2] <= tag_s1[SIR_TAG_GEN_LSB+:SIR_GEN_W];
    gen_d[3] <= gen_d[2];
    scale_d[2] <= scale_s1;
    scale_d[3] <= scale_d[2];
    off_car_s4 <= car_s3;
    off_gen_s4 <= gen_d[3];
    off_prod_s4 <= $signed(off_s3) * $signed({1'b0, scale_d[3]});
  end

  // verilator lint_off UNUSEDSIGNAL
  wire signed [OFF_PROD_W-1:0] off_delta_wide = off_prod_s4 >>> SCALE_FRAC;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_valid_s4 <= 1'b0;
      cr_off_valid <= 1'b0;
    end else begin
      off_valid_s4 <= valid_s3 && offload_s3 && !kill(car_s3);
      cr_off_valid <= off_valid_s4 && !kill(off_car_s4);
    end
  end

  always @(posedge clk) begin
    cr_off_car   <= off_car_s4;
    cr_off_gen   <= off_gen_s4;
    cr_off_delta <= off_delta_wide[SIR_NCO_W-1:0];
  end

  // ==========================================================================
  // Derotation, z = y * exp(-j*theta)
  // ==========================================================================
  wire [SIR_SMP_W-1:0] z_i_s5;
  wire [SIR_SMP_W-1:0] z_q_s5;

  // the table outputs are used only by the equalizer
  // verilator lint_off PINCONNECTEMPTY
  sir_cr_derotate u_derotate (
      .clk  (clk),
      .phase(theta_round[THETA_W-1-:10]),
      .in_i (y_i_s1),
      .in_q (y_q_s1),
      .cos_q(),
      .sin_q(),
      .out_i(z_i_s5),
      .out_q(z_q_s5)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ==========================================================================
  // Pipeline of the symbol annotations, stages 2 to 7
  // ==========================================================================
  // fields that are final at stage 1
  localparam integer A_TAG = 0;
  localparam integer A_KIND = A_TAG + SIR_TAG_W;
  localparam integer A_INDEX = A_KIND + SIR_KIND_W;
  localparam integer A_MOD = A_INDEX + SIR_INDEX_W;
  localparam integer A_LAST = A_MOD + 2;
  localparam integer A_DISCARD = A_LAST + 1;
  localparam integer A_SYM_MOD = A_DISCARD + 1;
  localparam integer A_PARITY = A_SYM_MOD + 2;
  localparam integer A_KNOWN = A_PARITY + 1;
  localparam integer A_DECIDE = A_KNOWN + 1;
  localparam integer A_PD = A_DECIDE + 1;
  localparam integer A_POINT = A_PD + 1;
  localparam integer A_FB_PHASE = A_POINT + 3;
  localparam integer A_ACTIVE = A_FB_PHASE + SIR_PHASE_W;
  localparam integer A_HOLD = A_ACTIVE + 1;
  localparam integer A_MOD_NEXT = A_HOLD + 1;
  localparam integer A_ACC_I = A_MOD_NEXT + 2;
  localparam integer A_ACC_Q = A_ACC_I + ACC_W;
  localparam integer A_BSAT = A_ACC_Q + ACC_W;
  localparam integer A_DUE = A_BSAT + 1;
  localparam integer A_LOST = A_DUE + 2;
  localparam integer A_SLIP = A_LOST + 1;
  localparam integer A_OFF = A_SLIP + 1;
  localparam integer A_BLOCK_END = A_OFF + OFF_CNT_W;
  localparam integer A_SOF_START = A_BLOCK_END + 1;
  localparam integer A_W = A_SOF_START + 1;

  wire block_restart_s1 = (index_s1 == {SIR_INDEX_W{1'b0}});
  wire [SIR_PHASE_W-1:0] fb_phase_s1 = theta_use[THETA_W-1-:SIR_PHASE_W] +
      (((sym_mod_s1 == SIR_MOD_BPSK) && sym_parity_s1) ? QUARTER : {SIR_PHASE_W{1'b0}});
  wire [ACC_W-1:0] acc_i_base = block_restart_s1 ? {ACC_W{1'b0}} : ctx[CX_ACC_I+:ACC_W];
  wire [ACC_W-1:0] acc_q_base = block_restart_s1 ? {ACC_W{1'b0}} : ctx[CX_ACC_Q+:ACC_W];
  wire bsat_next_s1 = known_s1 ? ((ctx[CX_BSAT] && !block_restart_s1) || sat_s1) : ctx[CX_BSAT];
  wire slip_next_s1 = (ctx[CX_SLIP] && !sof_start) || slip_set_s1;
  wire [OFF_CNT_W-1:0] off_next_s1 = off_tick_s1 ? cx_off + 1'b1 : cx_off;

  wire [A_W-1:0] ann_s1 = {
    sof_start,
    block_end_s1,
    off_next_s1,
    slip_next_s1,
    ctx[CX_LOST],
    due_next_s1,
    bsat_next_s1,
    known_s1 ? acc_q_base : ctx[CX_ACC_Q+:ACC_W],
    known_s1 ? acc_i_base : ctx[CX_ACC_I+:ACC_W],
    load_s1 ? mod_s1 : cx_mod,
    hold_s1,
    active_s1,
    fb_phase_s1,
    known_point_s1,
    pd_s1,
    decide_s1,
    known_s1,
    sym_parity_s1,
    sym_mod_s1,
    discard_s1,
    last_s1,
    mod_s1,
    index_s1,
    kind_s1,
    tag_s1
  };

  reg [7:2] valid_d;
  reg [A_W-1:0] ann_d[2:7];
  reg [SIR_CAR_W-1:0] car_d[4:7];
  reg [THETA_W-1:0] theta_d[4:7];
  reg [FRQ_W-1:0] freq_d[4:7];
  reg [MET_W-1:0] metric_d[4:7];
  reg lock_d[4:7];
  reg lost_d[4:7];

  wire [6:2] live_d;

  genvar g;

  generate
    for (g = 2; g <= 6; g = g + 1) begin : g_live
      assign live_d[g] = valid_d[g] && !kill(ann_d[g][A_TAG+SIR_TAG_CAR_LSB+:SIR_CAR_W]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= 6'd0;
    end else begin
      valid_d <= {live_d, valid_s1 && !kill_s1};
    end
  end

  integer j;

  always @(posedge clk) begin
    ann_d[2] <= ann_s1;
    for (j = 3; j <= 7; j = j + 1) begin
      ann_d[j] <= ann_d[j-1];
    end
    car_d[4]    <= car_s3;
    theta_d[4]  <= theta_next_s3;
    freq_d[4]   <= freq_next_s3;
    metric_d[4] <= metric_next_s3;
    lock_d[4]   <= lock_next_s3;
    lost_d[4]   <= (ann_d[3][A_LOST] && !ann_d[3][A_SOF_START]) || (lock_s3 && !lock_next_s3);
    for (j = 5; j <= 7; j = j + 1) begin
      car_d[j]    <= car_d[j-1];
      theta_d[j]  <= theta_d[j-1];
      freq_d[j]   <= freq_d[j-1];
      metric_d[j] <= metric_d[j-1];
      lock_d[j]   <= lock_d[j-1];
      lost_d[j]   <= lost_d[j-1];
    end
  end

  always @(*) begin
    valid_s3 = valid_d[3];
  end


  // ==========================================================================
  // Stage 5, decision and output
  // ==========================================================================
  wire [A_W-1:0] ann_s5 = ann_d[5];
  wire [2:0] point_dd_s5;

  sir_cr_slicer u_slicer (
      .z_i   (z_i_s5),
      .z_q   (z_q_s5),
      .mode  (ann_s5[A_SYM_MOD+:2]),
      .parity(ann_s5[A_PARITY]),
      .point (point_dd_s5)
  );

  wire signed [SIR_SMP_W:0] z_sum = $signed(
      {z_i_s5[SIR_SMP_W-1], z_i_s5}
  ) + $signed(
      {z_q_s5[SIR_SMP_W-1], z_q_s5}
  );
  wire signed [SIR_SMP_W:0] z_diff = $signed(
      {z_q_s5[SIR_SMP_W-1], z_q_s5}
  ) - $signed(
      {z_i_s5[SIR_SMP_W-1], z_i_s5}
  );
  reg signed [SIR_SMP_W:0] known_i_s5;
  reg signed [SIR_SMP_W:0] known_q_s5;

  // sqrt(2) * z * conj(p) for the known point p
  always @(*) begin
    case (ann_s5[A_POINT+:3])
      3'd1: begin
        known_i_s5 = z_sum;
        known_q_s5 = z_diff;
      end
      3'd3: begin
        known_i_s5 = z_diff;
        known_q_s5 = -z_sum;
      end
      3'd5: begin
        known_i_s5 = -z_sum;
        known_q_s5 = -z_diff;
      end
      default: begin
        known_i_s5 = -z_diff;
        known_q_s5 = z_sum;
      end
    endcase
  end

  reg [2:0] point_s6;
  reg [SIR_SMP_W-1:0] z_i_s6;
  reg [SIR_SMP_W-1:0] z_q_s6;
  reg signed [SIR_SMP_W:0] known_i_s6;
  reg signed [SIR_SMP_W:0] known_q_s6;

  always @(posedge clk) begin
    point_s6   <= point_dd_s5;
    z_i_s6     <= z_i_s5;
    z_q_s6     <= z_q_s5;
    known_i_s6 <= known_i_s5;
    known_q_s6 <= known_q_s5;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_valid <= 1'b0;
    end else begin
      cr_valid <= live_d[5];
    end
  end

  always @(posedge clk) begin
    cr_tag      <= ann_s5[A_TAG+:SIR_TAG_W];
    cr_i        <= z_i_s5;
    cr_q        <= z_q_s5;
    cr_kind     <= ann_s5[A_KIND+:SIR_KIND_W];
    cr_index    <= ann_s5[A_INDEX+:SIR_INDEX_W];
    cr_mod      <= ann_s5[A_MOD+:2];
    cr_last     <= ann_s5[A_LAST];
    cr_discard  <= ann_s5[A_DISCARD];
    cr_slip     <= ann_s5[A_SLIP];
    cr_lost     <= lost_d[5];
    cr_fb_phase <= ann_s5[A_FB_PHASE+:SIR_PHASE_W];
    cr_fb_dd    <= ann_s5[A_KNOWN] || ann_s5[A_DECIDE];
    cr_fb_mod   <= ann_s5[A_SYM_MOD+:2];
  end

  assign cr_fb_valid = cr_valid;
  assign cr_fb_tag   = cr_tag;

  // ==========================================================================
  // Stage 6, phase detector and block sum
  // ==========================================================================
  wire [A_W-1:0] ann_s6 = ann_d[6];
  // verilator lint_off UNUSEDSIGNAL
  wire [SIR_SMP_W+1:0] rot_i_s6;
  // verilator lint_on UNUSEDSIGNAL
  wire [SIR_SMP_W+1:0] rot_q_s6;

  sir_cr_rotate #(
      .DATA_W(SIR_SMP_W)
  ) u_rotate (
      .in_i (z_i_s6),
      .in_q (z_q_s6),
      .point(point_s6),
      .out_i(rot_i_s6),
      .out_q(rot_q_s6)
  );

  wire [ERR_W-1:0] pd_err_s6 = sat16({{(Z_W - SIR_SMP_W - 2) {rot_q_s6[SIR_SMP_W+1]}}, rot_q_s6});

  reg  [ERR_W-1:0] err_s7;
  reg  [ACC_W-1:0] acc_i_s7;
  reg  [ACC_W-1:0] acc_q_s7;

  always @(posedge clk) begin
    err_s7 <= ann_s6[A_PD] ? pd_err_s6 : {ERR_W{1'b0}};
    acc_i_s7 <= ann_s6[A_ACC_I+:ACC_W] +
        (ann_s6[A_KNOWN] ? {{(ACC_W - SIR_SMP_W - 1) {known_i_s6[SIR_SMP_W]}}, known_i_s6} :
                           {ACC_W{1'b0}});
    acc_q_s7 <= ann_s6[A_ACC_Q+:ACC_W] +
        (ann_s6[A_KNOWN] ? {{(ACC_W - SIR_SMP_W - 1) {known_q_s6[SIR_SMP_W]}}, known_q_s6} :
                           {ACC_W{1'b0}});
  end

  // ==========================================================================
  // Stage 7, write-back
  // ==========================================================================
  wire [A_W-1:0] ann_s7 = ann_d[7];

  assign ctx_we = valid_d[7] && !kill(car_d[7]);
  assign ctx_wr_car = car_d[7];
  assign freq_wr = freq_d[7][FRQ_W-1-:SIR_FREQ_W];
  assign lock_wr = lock_d[7];
  assign ctx_wr = {
    ann_s7[A_OFF+:OFF_CNT_W],
    ann_s7[A_SLIP],
    lost_d[7],
    lock_d[7],
    metric_d[7],
    ann_s7[A_DUE+:2],
    ann_s7[A_BSAT],
    acc_q_s7,
    acc_i_s7,
    ann_s7[A_MOD_NEXT+:2],
    ann_s7[A_HOLD],
    ann_s7[A_ACTIVE],
    ann_s7[A_SYM_MOD+:2],
    ann_s7[A_PD],
    err_s7,
    freq_d[7],
    theta_d[7]
  };

  // --------------------------------------------------------------------------
  // Block estimate, applied two symbols later
  // --------------------------------------------------------------------------
  sir_cr_block u_block (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .in_valid        (ctx_we && ann_s7[A_BLOCK_END]),
      .in_car          (car_d[7]),
      .in_acc_i        (acc_i_s7),
      .in_acc_q        (acc_q_s7),
      .in_mod          (ann_s7[A_MOD_NEXT+:2]),
      .in_sat          (ann_s7[A_BSAT]),
      .out_valid       (block_valid),
      .out_car         (block_car),
      .out_delta       (block_delta),
      .out_slip        (block_slip),
      .out_skip        (block_skip)
  );

  assign cr_slip_valid = block_valid && block_slip;
  assign cr_slip_car   = block_car;
  assign cr_skip_valid = block_valid && block_skip;
  assign cr_skip_car   = block_car;

  // --------------------------------------------------------------------------
  // Saturation to 16 bits
  // --------------------------------------------------------------------------
  function automatic [SIR_SMP_W-1:0] sat16;
    input signed [Z_W-1:0] value;
    begin
      if (value > 32767) begin
        sat16 = 16'h7fff;
      end else if (value < -32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[SIR_SMP_W-1:0];
      end
    end
  endfunction

endmodule
