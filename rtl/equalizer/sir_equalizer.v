// ============================================================================
// sir_equalizer.v : T/2 complex equalizer with CMA and DD-LMS
// ============================================================================

module sir_equalizer (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    acq_state,
    iss_valid,
    iss_tag,
    iss_mid_i,
    iss_mid_q,
    iss_on_i,
    iss_on_q,
    cr_fb_valid,
    cr_fb_tag,
    cr_fb_phase,
    cr_fb_dd,
    cr_fb_mod,
    fs_bar_valid,
    fs_bar_car,
    fs_bar_gen,
    fs_bar_seq,
    rf_stat_car,
    eq_stat_main,
    eq_valid,
    eq_tag,
    eq_i,
    eq_q,
    eq_range_valid,
    eq_range_car
);

  `include "sir_defs.vh"
  `include "sir_functions.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer NTAP = 8;
  localparam integer NPAIR = 12;  // pairs n-12 to n-1 kept per carrier, n the input
  localparam integer NOUT = 4;  // past outputs s-4 to s-1
  localparam integer TAP_W = 24;  // signed, unit 2^20
  localparam integer COEF_W = 18;
  localparam integer SMP2_W = 2 * SIR_SMP_W;
  localparam integer PAIR_W = 4 * SIR_SMP_W;
  localparam integer CNT_W = 2;
  localparam integer NTAG = 3;  // tags of pairs n-3 to n-1

  // history word: pairs, tags of pairs n-3 to n-1, sat flags of the pairs,
  // input level
  localparam integer LEVEL_W = 22;
  localparam integer HIST_TAG_LSB = NPAIR * PAIR_W;
  localparam integer HIST_SAT_LSB = HIST_TAG_LSB + NTAG * SIR_TAG_W;
  localparam integer HIST_LEVEL_LSB = HIST_SAT_LSB + NPAIR;
  localparam integer HIST_W = HIST_LEVEL_LSB + LEVEL_W;
  // tap word: taps, count of updates still held after a shift, window
  // offset, count of outputs still flagged after a shift past the range
  localparam integer TAPS_W = NTAP * 2 * TAP_W;
  localparam integer SETTLE_W = 3;
  localparam integer OFFSET_W = 3;
  localparam integer FLAG_W = 7;
  localparam integer TAPR_SETTLE_LSB = TAPS_W;
  localparam integer TAPR_OFFSET_LSB = TAPR_SETTLE_LSB + SETTLE_W;
  localparam integer TAPR_FLAG_LSB = TAPR_OFFSET_LSB + OFFSET_W;
  localparam integer TAPR_W = TAPR_FLAG_LSB + FLAG_W;
  // error word: past outputs, pending error, its mode
  localparam integer ERRW_ERR_LSB = NOUT * SMP2_W;
  localparam integer ERRW_DD = ERRW_ERR_LSB + SMP2_W;
  localparam integer ERRW_W = ERRW_DD + 1;
  // feedback record: seq, phase, dd, modulation
  localparam integer FB_SLOTS_LOG2 = 3;
  localparam integer FB_SLOTS = 1 << FB_SLOTS_LOG2;
  localparam integer FB_ADDR_W = SIR_CAR_W + FB_SLOTS_LOG2;
  localparam integer FB_PHASE_LSB = SIR_SEQ_W;
  localparam integer FB_DD = FB_PHASE_LSB + SIR_PHASE_W;
  localparam integer FB_MOD_LSB = FB_DD + 1;
  localparam integer FB_W = FB_MOD_LSB + 2;

  localparam [CNT_W-1:0] CNT_STEADY = 2'd3;
  localparam integer CENTRE = 3;
  localparam [SIR_EQ_TAP_W-1:0] MAIN_RESET = CENTRE[SIR_EQ_TAP_W-1:0];
  // A shift by one symbol leaves the errors of the five outputs made with
  // the old taps in the update pipeline, so those five updates are skipped.
  localparam [SETTLE_W-1:0] SETTLE_LEN = 3'd5;
  localparam integer SHIFT_TAPS = 2;
  // outer-tap leakage 2^-11, on taps PULL_DIST or more from w3
  localparam integer PULL_DIST = 2;
  localparam integer PULL_SHIFT = 11;
  localparam integer SHIFT_W = SHIFT_TAPS * 2 * TAP_W;
  // the centre takes tap bits 23 to 10
  localparam integer CENTRE_TOP_W = 14;
  localparam integer CENTRE_TOP_LSB = TAP_W - CENTRE_TOP_W;
  // window offset range in symbols, signed
  localparam [OFFSET_W-1:0] OFFSET_MAX = 3'sd1;
  localparam [OFFSET_W-1:0] OFFSET_MIN = -3'sd3;
  // A shift past the range flags 69 outputs, so that at least one data
  // symbol of the frame carries the flag whatever part of the frame the
  // shift lands in (an SOF and header are 68 symbols), while the data of
  // two frames is never reached.
  localparam [FLAG_W-1:0] FLAG_LEN = 7'd69;
  // the record of output s-4 is read with input s+3
  localparam integer FB_BACK = SIR_FB_DELAY + SIR_EQ_LOOKAHEAD;
  localparam [SIR_SEQ_W-1:0] FB_DELAY = FB_BACK[SIR_SEQ_W-1:0];
  // Shifts are deferred from pair B - 34 to pair B - 1, B the barrier pair.
  // The barrier arrives 10 clocks after the first header symbol, the output
  // of pair B - 36, so pair B - 35 can reach its write-back before it and is
  // never deferred, which keeps the rule independent of other carriers.
  localparam integer DEFER_LEAD = 34;
  localparam [SIR_SEQ_W-1:0] DEFER_FIRST = DEFER_LEAD[SIR_SEQ_W-1:0];
  localparam [SIR_SEQ_W-1:0] DEFER_EARLY = DEFER_FIRST + 1'b1;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_ACQ_W-1:0] acq_state;
  input wire [SIR_TAG_W-1:0] cr_fb_tag;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [SIR_CAR_W-1:0] rf_stat_car;
  output wire [SIR_EQ_TAP_W-1:0] eq_stat_main;
  input wire iss_valid;
  input wire [SIR_TAG_W-1:0] iss_tag;
  input wire [SIR_SMP_W-1:0] iss_mid_i;
  input wire [SIR_SMP_W-1:0] iss_mid_q;
  input wire [SIR_SMP_W-1:0] iss_on_i;
  input wire [SIR_SMP_W-1:0] iss_on_q;
  input wire cr_fb_valid;
  input wire [SIR_PHASE_W-1:0] cr_fb_phase;
  input wire cr_fb_dd;
  input wire [1:0] cr_fb_mod;
  input wire fs_bar_valid;
  input wire [SIR_CAR_W-1:0] fs_bar_car;
  input wire [SIR_GEN_W-1:0] fs_bar_gen;
  input wire [SIR_SEQ_W-1:0] fs_bar_seq;
  output wire eq_valid;
  output wire [SIR_TAG_W-1:0] eq_tag;
  output wire [SIR_SMP_W-1:0] eq_i;
  output wire [SIR_SMP_W-1:0] eq_q;
  output reg eq_range_valid;
  output reg [SIR_CAR_W-1:0] eq_range_car;

  integer j;

  // ==========================================================================
  // Port register
  // ==========================================================================
  // Every input but the readout index, the step fields and the address of
  // the context reads is registered before use, so the whole unit runs one
  // clock behind its ports.
  reg                    iss_valid_s0;
  reg [   SIR_TAG_W-1:0] iss_tag_s0;
  reg [   SIR_SMP_W-1:0] iss_mid_i_s0;
  reg [   SIR_SMP_W-1:0] iss_mid_q_s0;
  reg [   SIR_SMP_W-1:0] iss_on_i_s0;
  reg [   SIR_SMP_W-1:0] iss_on_q_s0;
  reg                    fb_valid_s0;
  reg [   SIR_CAR_W-1:0] fb_car_s0;
  reg [   SIR_GEN_W-1:0] fb_gen_s0;
  reg [   SIR_SEQ_W-1:0] fb_seq_s0;
  reg [ SIR_PHASE_W-1:0] fb_phase_s0;
  reg                    fb_dd_s0;
  reg [             1:0] fb_mod_s0;
  reg                    bar_valid_s0;
  reg [   SIR_CAR_W-1:0] bar_car_s0;
  reg [   SIR_GEN_W-1:0] bar_gen_s0;
  reg [   SIR_SEQ_W-1:0] bar_seq_s0;
  reg                    restart_valid_s0;
  reg [   SIR_CAR_W-1:0] restart_car_s0;
  reg [NC*SIR_GEN_W-1:0] gen_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid_s0     <= 1'b0;
      fb_valid_s0      <= 1'b0;
      bar_valid_s0     <= 1'b0;
      restart_valid_s0 <= 1'b0;
      restart_car_s0   <= {SIR_CAR_W{1'b0}};
      gen_s0           <= {(NC * SIR_GEN_W) {1'b0}};
    end else begin
      iss_valid_s0     <= iss_valid;
      fb_valid_s0      <= cr_fb_valid;
      bar_valid_s0     <= fs_bar_valid;
      restart_valid_s0 <= rf_restart_valid;
      restart_car_s0   <= rf_restart_car;
      gen_s0           <= rf_gen;
    end
  end

  always @(posedge clk) begin
    iss_tag_s0   <= iss_tag;
    iss_mid_i_s0 <= iss_mid_i;
    iss_mid_q_s0 <= iss_mid_q;
    iss_on_i_s0  <= iss_on_i;
    iss_on_q_s0  <= iss_on_q;
    fb_car_s0    <= cr_fb_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
    fb_gen_s0    <= cr_fb_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];
    fb_seq_s0    <= cr_fb_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W];
    fb_phase_s0  <= cr_fb_phase;
    fb_dd_s0     <= cr_fb_dd;
    fb_mod_s0    <= cr_fb_mod;
    bar_car_s0   <= fs_bar_car;
    bar_gen_s0   <= fs_bar_gen;
    bar_seq_s0   <= fs_bar_seq;
  end

  // ==========================================================================
  // Input acceptance
  // ==========================================================================
  wire [SIR_CAR_W-1:0] in_car = iss_tag_s0[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] in_gen = iss_tag_s0[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire [SIR_SEQ_W-1:0] in_seq = iss_tag_s0[SIR_TAG_SEQ_LSB+:SIR_SEQ_W];
  wire [SIR_SEQ_W-1:0] in_seq_fb = in_seq - FB_DELAY;
  wire in_gen_ok = (in_gen == gen_s0[in_car*SIR_GEN_W+:SIR_GEN_W]);
  wire in_accept = iss_valid_s0 && in_gen_ok && !restarted(restart_valid_s0, restart_car_s0, in_car);
  wire [FB_ADDR_W-1:0] in_fb_addr = {in_car, in_seq_fb[FB_SLOTS_LOG2-1:0]};

  // inputs since restart, saturating at two
  reg [NC*CNT_W-1:0] count_q;
  reg [NC*FB_SLOTS-1:0] fb_present_q;

  wire [CNT_W-1:0] in_count = count_q[in_car*CNT_W+:CNT_W];

  wire fb_write = fb_valid_s0 && (fb_gen_s0 == gen_s0[fb_car_s0*SIR_GEN_W+:SIR_GEN_W]) &&
      !restarted(restart_valid_s0, restart_car_s0, fb_car_s0);
  wire [SIR_SEQ_W-1:0] fb_seq = fb_seq_s0;
  wire [FB_ADDR_W-1:0] fb_addr = {fb_car_s0, fb_seq[FB_SLOTS_LOG2-1:0]};

  // --------------------------------------------------------------------------
  // Per-carrier control state
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= {(NC * CNT_W) {1'b0}};
      fb_present_q <= {(NC * FB_SLOTS) {1'b0}};
    end else begin
      if (in_accept && (in_count != CNT_STEADY)) begin
        count_q[in_car*CNT_W+:CNT_W] <= in_count + 1'b1;
      end
      if (fb_write) begin
        fb_present_q[fb_addr] <= 1'b1;
      end
      // a restart wins over both updates
      if (restart_valid_s0) begin
        count_q[restart_car_s0*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        fb_present_q[restart_car_s0*FB_SLOTS+:FB_SLOTS] <= {FB_SLOTS{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Context and feedback stores
  // ==========================================================================
  wire [HIST_W-1:0] hist_rd;
  wire [TAPR_W-1:0] taps_rd;
  wire [ERRW_W-1:0] errw_rd;
  wire [FB_W-1:0] fb_rd;

  wire hist_we;
  wire taps_we;
  wire errw_we;
  wire [HIST_W-1:0] hist_wr;
  wire [TAPR_W-1:0] taps_wr;
  wire [ERRW_W-1:0] errw_wr;

  reg [SIR_CAR_W-1:0] car_s1;
  reg [SIR_CAR_W-1:0] car_s6;
  reg [SIR_CAR_W-1:0] car_s7;

  // The context words are read from the port, a clock ahead of the feedback
  // store, so that the filter and the update take them from registers. A
  // carrier's taps are written back at least one clock before its next pair
  // is read. The history word holds through stage 1, where it is written
  // back, because the next pair comes two clocks later at the earliest.
  wire [SIR_CAR_W-1:0] port_car = iss_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];

  sir_ram_1r1w #(
      .DATA_W(HIST_W),
      .ADDR_W(SIR_CAR_W)
  ) u_hist_ram (
      .clk    (clk),
      .wr_en  (hist_we),
      .wr_addr(car_s1),
      .wr_data(hist_wr),
      .rd_en  (iss_valid),
      .rd_addr(port_car),
      .rd_data(hist_rd)
  );

  sir_ram_1r1w #(
      .DATA_W(TAPR_W),
      .ADDR_W(SIR_CAR_W)
  ) u_taps_ram (
      .clk    (clk),
      .wr_en  (taps_we),
      .wr_addr(car_s6),
      .wr_data(taps_wr),
      .rd_en  (iss_valid),
      .rd_addr(port_car),
      .rd_data(taps_rd)
  );

  sir_ram_1r1w #(
      .DATA_W(ERRW_W),
      .ADDR_W(SIR_CAR_W)
  ) u_errw_ram (
      .clk    (clk),
      .wr_en  (errw_we),
      .wr_addr(car_s7),
      .wr_data(errw_wr),
      .rd_en  (iss_valid),
      .rd_addr(port_car),
      .rd_data(errw_rd)
  );

  // The error word of a carrier's previous pair can be written in the clock
  // of the read, which then returns the old word, so the written word is
  // kept for a clock and taken instead.
  reg errw_hit_s0;
  reg [ERRW_W-1:0] errw_last_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errw_hit_s0 <= 1'b0;
    end else begin
      errw_hit_s0 <= errw_we && (car_s7 == port_car);
    end
  end

  always @(posedge clk) begin
    errw_last_s0 <= errw_wr;
  end

  sir_ram_1r1w #(
      .DATA_W(FB_W),
      .ADDR_W(FB_ADDR_W)
  ) u_fb_ram (
      .clk    (clk),
      .wr_en  (fb_write),
      .wr_addr(fb_addr),
      .wr_data({fb_mod_s0, fb_dd_s0, fb_phase_s0, fb_seq}),
      .rd_en  (in_accept),
      .rd_addr(in_fb_addr),
      .rd_data(fb_rd)
  );

  // ==========================================================================
  // Stage 0, context of the accepted pair
  // ==========================================================================
  wire [PAIR_W-1:0] pair_s0 = {iss_on_q_s0, iss_on_i_s0, iss_mid_q_s0, iss_mid_i_s0};
  wire [ERRW_W-1:0] errw_s0 = errw_hit_s0 ? errw_last_s0 : errw_rd;

  wire [TAPS_W-1:0] taps_s1;
  wire [SETTLE_W-1:0] settle_s1;
  wire [OFFSET_W-1:0] offset_s1;
  wire [FLAG_W-1:0] flag_s1;
  wire [4*PAIR_W-1:0] window_s1;
  wire [4*PAIR_W-1:0] regressor_s1;
  wire update_s1;
  wire [LEVEL_W-1:0] level_new_s1;
  wire [SIR_TAG_EQLAT-1:0] out_tag_s1;
  wire [ERRW_W-1:0] errw_s1;
  wire [3:0] step_s1;
  wire [4:0] leak_s1;

  sir_eq_read u_read (
      .clk          (clk),
      .load         (in_accept),
      .count        (in_count),
      .pair         (pair_s0),
      .sat          (iss_tag_s0[SIR_TAG_SAT]),
      .hist_pairs_rd(hist_rd[HIST_TAG_LSB-1:0]),
      .hist_sat_rd  (hist_rd[HIST_SAT_LSB+:NPAIR]),
      .level_rd     (hist_rd[HIST_LEVEL_LSB+:LEVEL_W]),
      .out_tag_rd   (hist_rd[HIST_TAG_LSB+:SIR_TAG_EQLAT]),
      .taps_rd      (taps_rd[TAPS_W-1:0]),
      .settle_rd    (taps_rd[TAPR_SETTLE_LSB+:SETTLE_W]),
      .offset_rd    (taps_rd[TAPR_OFFSET_LSB+:OFFSET_W]),
      .flag_rd      (taps_rd[TAPR_FLAG_LSB+:FLAG_W]),
      .errw_rd      (errw_s0),
      .cma_step     (rf_cfg[in_car*SIR_CFG_W+SIR_CFG_EQ_CMA_LSB+:4]),
      .lms_step     (rf_cfg[in_car*SIR_CFG_W+SIR_CFG_EQ_LMS_LSB+:4]),
      .leak_cfg     (rf_cfg[in_car*SIR_CFG_W+SIR_CFG_EQ_LEAK_LSB+:4]),
      .taps         (taps_s1),
      .settle       (settle_s1),
      .offset       (offset_s1),
      .flag         (flag_s1),
      .window       (window_s1),
      .regressor    (regressor_s1),
      .update       (update_s1),
      .level_new    (level_new_s1),
      .out_tag      (out_tag_s1),
      .errw         (errw_s1),
      .step         (step_s1),
      .leak         (leak_s1)
  );

  // ==========================================================================
  // Stage 1, context read
  // ==========================================================================
  reg                 valid_s1;
  reg                 fresh_s1;
  reg                 emit_s1;
  reg                 fb_slot_s1;
  reg [SIR_SEQ_W-1:0] seq_fb_s1;
  reg [SIR_TAG_W-1:0] tag_s1;
  reg [   PAIR_W-1:0] pair_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_accept;
    end
  end

  // held until the next input, the shared multipliers use it for two clocks
  always @(posedge clk) begin
    if (in_accept) begin
      car_s1     <= in_car;
      fresh_s1   <= (in_count == {CNT_W{1'b0}});
      emit_s1    <= (in_count == CNT_STEADY);
      fb_slot_s1 <= fb_present_q[in_fb_addr];
      seq_fb_s1  <= in_seq_fb;
      tag_s1     <= iss_tag_s0;
      pair_s1    <= pair_s0;
    end
  end

  wire [HIST_W-1:0] hist_s1 = fresh_s1 ? {HIST_W{1'b0}} : hist_rd;
  wire [SETTLE_W-1:0] settle_next_s1 = (settle_s1 == {SETTLE_W{1'b0}}) ? settle_s1 : settle_s1 - 1'b1;
  wire flag_on_s1 = (flag_s1 != {FLAG_W{1'b0}});
  wire [FLAG_W-1:0] flag_next_s1 = flag_on_s1 ? flag_s1 - 1'b1 : flag_s1;

  wire in_sat_s1 = tag_s1[SIR_TAG_SAT];
  wire kill_s1 = restarted(restart_valid_s0, restart_car_s0, car_s1);

  // --------------------------------------------------------------------------
  // History shift, written back at once
  // --------------------------------------------------------------------------
  assign hist_we = valid_s1 && !kill_s1;
  assign hist_wr = {
    level_new_s1,
    in_sat_s1,
    hist_s1[HIST_SAT_LSB+1+:NPAIR-1],
    tag_s1,
    hist_s1[HIST_TAG_LSB+SIR_TAG_W+:(NTAG-1)*SIR_TAG_W],
    pair_s1,
    hist_s1[HIST_TAG_LSB-1:PAIR_W]
  };

  wire [NTAP*2*COEF_W-1:0] coefs_s1;

  genvar g;

  generate
    for (g = 0; g < NTAP; g = g + 1) begin : g_coef
      assign coefs_s1[g*2*COEF_W+:2*COEF_W] = {
        taps_s1[g*2*TAP_W+TAP_W+TAP_W-COEF_W+:COEF_W], taps_s1[g*2*TAP_W+TAP_W-COEF_W+:COEF_W]
      };
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Feedback record of symbol s-4
  // --------------------------------------------------------------------------
  wire fb_hit_s1 = fb_slot_s1 && (fb_rd[SIR_SEQ_W-1:0] == seq_fb_s1);
  wire fb_dd_s1 = fb_hit_s1 && fb_rd[FB_DD];

  // mode of the pending error, LMS when set
  wire pending_dd_s1 = errw_s1[ERRW_DD];

  // ==========================================================================
  // Datapath
  // ==========================================================================
  wire [SIR_SMP_W-1:0] y_i_s6;
  wire [SIR_SMP_W-1:0] y_q_s6;
  wire [SMP2_W-1:0] err_s7;
  wire err_dd_s7;
  wire [TAPS_W-1:0] taps_new_s6;

  sir_eq_fir u_fir (
      .clk     (clk),
      .in_first(valid_s1),
      .coefs   (coefs_s1),
      .window  (window_s1),
      .y_i     (y_i_s6),
      .y_q     (y_q_s6)
  );

  sir_eq_tapupd u_tapupd (
      .clk       (clk),
      .in_first  (valid_s1),
      .taps      (taps_s1),
      .regressor (regressor_s1),
      .err       (errw_s1[ERRW_ERR_LSB+:SMP2_W]),
      .step_shift(step_s1),
      .leak_shift(leak_s1),
      .enable    (update_s1),
      .taps_new  (taps_new_s6)
  );

  sir_eq_error u_error (
      .clk   (clk),
      .y_old (errw_s1[SMP2_W-1:0]),
      .phase (fb_rd[FB_PHASE_LSB+:SIR_PHASE_W]),
      .mode  (fb_rd[FB_MOD_LSB+:2]),
      .dd    (fb_dd_s1),
      .err   (err_s7),
      .err_dd(err_dd_s7)
  );

  // ==========================================================================
  // Pipeline control, stages 2 to 7
  // ==========================================================================
  reg [7:2] valid_d;
  reg [SIR_CAR_W-1:0] car_d[2:7];
  reg emit_d[2:7];
  reg update_d[2:6];
  reg lms_d[2:6];
  reg [SETTLE_W-1:0] settle_d[2:6];
  reg [OFFSET_W-1:0] offset_d[2:6];
  reg [FLAG_W-1:0] flag_d[2:6];
  reg [SIR_TAG_W-1:0] tag_d[2:6];
  reg [(NOUT-1)*SMP2_W-1:0] outs_d[2:7];
  reg [SMP2_W-1:0] y_s7;
  reg [SIR_SEQ_W-1:0] seq_d[2:4];
  reg defer_d[5:6];
  reg framed_d[5:6];
  wire defer_s4;
  wire framed_s4;

  wire [6:2] live_d;

  generate
    for (g = 2; g <= 6; g = g + 1) begin : g_live
      assign live_d[g] = valid_d[g] && !restarted(restart_valid_s0, restart_car_s0, car_d[g]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= 6'd0;
    end else begin
      valid_d <= {live_d, valid_s1 && !kill_s1};
    end
  end

  always @(posedge clk) begin
    car_d[2] <= car_s1;
    emit_d[2] <= emit_s1;
    update_d[2] <= update_s1;
    lms_d[2] <= pending_dd_s1;
    settle_d[2] <= settle_next_s1;
    offset_d[2] <= offset_s1;
    flag_d[2] <= flag_next_s1;
    seq_d[2] <= tag_s1[SIR_TAG_SEQ_LSB+:SIR_SEQ_W];
    seq_d[3] <= seq_d[2];
    seq_d[4] <= seq_d[3];
    defer_d[5] <= defer_s4;
    defer_d[6] <= defer_d[5];
    framed_d[5] <= framed_s4;
    framed_d[6] <= framed_d[5];
    for (j = 3; j <= 6; j = j + 1) begin
      update_d[j] <= update_d[j-1];
      lms_d[j] <= lms_d[j-1];
      settle_d[j] <= settle_d[j-1];
      offset_d[j] <= offset_d[j-1];
      flag_d[j] <= flag_d[j-1];
    end
    // every output leaves at the longer latency
    tag_d[2]  <= {flag_on_s1, 1'b1, out_tag_s1};
    outs_d[2] <= errw_s1[NOUT*SMP2_W-1:SMP2_W];
    for (j = 3; j <= 7; j = j + 1) begin
      car_d[j]  <= car_d[j-1];
      emit_d[j] <= emit_d[j-1];
      outs_d[j] <= outs_d[j-1];
    end
    for (j = 3; j <= 6; j = j + 1) begin
      tag_d[j] <= tag_d[j-1];
    end
    y_s7 <= emit_d[6] ? {y_q_s6, y_i_s6} : {SMP2_W{1'b0}};
  end

  always @(*) begin
    car_s6 = car_d[6];
    car_s7 = car_d[7];
  end

  // ==========================================================================
  // Barrier deferral
  // ==========================================================================
  // Each carrier keeps one window of pairs whose shift is deferred. A
  // barrier that comes while the window still holds its pair B - 35 extends
  // that window, so the pair is deferred whichever comes first.
  reg [NC-1:0] defer_on_q;
  reg [NC-1:0] framed_q;
  reg [NC*SIR_SEQ_W-1:0] defer_start_q;
  reg [NC*SIR_SEQ_W-1:0] defer_end_q;

  wire bar_live = bar_valid_s0 &&
      (bar_gen_s0 == gen_s0[bar_car_s0*SIR_GEN_W+:SIR_GEN_W]) &&
      !restarted(restart_valid_s0, restart_car_s0, bar_car_s0);
  wire [SIR_SEQ_W-1:0] bar_start = defer_start_q[bar_car_s0*SIR_SEQ_W+:SIR_SEQ_W];
  wire [SIR_SEQ_W-1:0] bar_end = defer_end_q[bar_car_s0*SIR_SEQ_W+:SIR_SEQ_W];
  wire [SIR_SEQ_W-1:0] bar_early = bar_seq_s0 - DEFER_EARLY;
  wire bar_extend = defer_on_q[bar_car_s0] && ((bar_early - bar_start) <= (bar_end - bar_start));

  // stage 4, the pair against the window of its carrier
  wire [SIR_SEQ_W-1:0] defer_start_s4 = defer_start_q[car_d[4]*SIR_SEQ_W+:SIR_SEQ_W];
  wire [SIR_SEQ_W-1:0] defer_end_s4 = defer_end_q[car_d[4]*SIR_SEQ_W+:SIR_SEQ_W];
  assign defer_s4 = defer_on_q[car_d[4]] &&
      ((seq_d[4] - defer_start_s4) <= (defer_end_s4 - defer_start_s4));
  wire defer_close_s4 = live_d[4] && defer_on_q[car_d[4]] && (seq_d[4] == defer_end_s4 + 1'b1);

  // Until the first deferred pair since restart the outputs have no frame
  // alignment, so a shift moves the taps and keeps the window. Offsets made
  // by shifts in search would otherwise use up the range before lock.
  assign framed_s4 = framed_q[car_d[4]] || defer_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_on_q    <= {NC{1'b0}};
      framed_q      <= {NC{1'b0}};
      defer_start_q <= {(NC * SIR_SEQ_W) {1'b0}};
      defer_end_q   <= {(NC * SIR_SEQ_W) {1'b0}};
    end else begin
      if (defer_close_s4) begin
        defer_on_q[car_d[4]] <= 1'b0;
      end
      if (live_d[4] && defer_s4) begin
        framed_q[car_d[4]] <= 1'b1;
      end
      if (bar_live) begin
        defer_on_q[bar_car_s0] <= 1'b1;
        defer_end_q[bar_car_s0*SIR_SEQ_W+:SIR_SEQ_W] <= bar_seq_s0 - 1'b1;
        if (!bar_extend) begin
          defer_start_q[bar_car_s0*SIR_SEQ_W+:SIR_SEQ_W] <= bar_seq_s0 - DEFER_FIRST;
        end
      end
      if (restart_valid_s0) begin
        defer_on_q[restart_car_s0] <= 1'b0;
        framed_q[restart_car_s0]   <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Write-back and output
  // ==========================================================================
  assign taps_we = live_d[6];
  assign errw_we = valid_d[7] && !restarted(restart_valid_s0, restart_car_s0, car_d[7]);
  assign errw_wr = {err_dd_s7, err_s7, y_s7, outs_d[7]};

  assign eq_valid = valid_d[6] && emit_d[6];
  assign eq_tag = tag_d[6];
  assign eq_i = y_i_s6;
  assign eq_q = y_q_s6;

  // ==========================================================================
  // Centre of the taps
  // ==========================================================================
  // The centre decided after the previous update of the carrier moves the
  // new taps by one symbol, towards tap 3, in the write-back of an update.
  // An LMS update leaks the outer taps on the side of the centre once it is
  // past 1.0625 taps, which holds a small drift short of the shift.
  reg [NC-1:0] late_q;
  reg [NC-1:0] early_q;
  reg [NC-1:0] pull_q;
  reg [NC-1:0] pull_late_q;
  reg [SIR_EQ_TAP_W*NC-1:0] main_q;

  wire shift_late_s6 = update_d[6] && !defer_d[6] && late_q[car_d[6]];
  wire shift_early_s6 = update_d[6] && !defer_d[6] && early_q[car_d[6]];
  wire pull_s6 = update_d[6] && lms_d[6] && pull_q[car_d[6]];
  wire pull_late_s6 = pull_late_q[car_d[6]];

  // outer-tap leakage
  wire [TAPS_W-1:0] taps_pulled_s6;

  generate
    for (g = 0; g < NTAP; g = g + 1) begin : g_pull
      localparam integer DIST_LATE = g - CENTRE;
      localparam integer DIST_EARLY = CENTRE - g;
      wire outer = pull_late_s6 ? (DIST_LATE >= PULL_DIST) : (DIST_EARLY >= PULL_DIST);
      wire signed [TAP_W-1:0] w_i = taps_new_s6[g*2*TAP_W+:TAP_W];
      wire signed [TAP_W-1:0] w_q = taps_new_s6[g*2*TAP_W+TAP_W+:TAP_W];
      wire signed [TAP_W-1:0] part_i = w_i >>> PULL_SHIFT;
      wire signed [TAP_W-1:0] part_q = w_q >>> PULL_SHIFT;
      wire signed [TAP_W-1:0] leak_i = (pull_s6 && outer) ? part_i : {TAP_W{1'b0}};
      wire signed [TAP_W-1:0] leak_q = (pull_s6 && outer) ? part_q : {TAP_W{1'b0}};
      assign taps_pulled_s6[g*2*TAP_W+:2*TAP_W] = {w_q - leak_q, w_i - leak_i};
    end
  endgenerate

  wire [TAPS_W-1:0] taps_late_s6 = {{SHIFT_W{1'b0}}, taps_new_s6[TAPS_W-1:SHIFT_W]};
  wire [TAPS_W-1:0] taps_early_s6 = {taps_new_s6[TAPS_W-SHIFT_W-1:0], {SHIFT_W{1'b0}}};
  wire [TAPS_W-1:0] taps_out_s6 = shift_late_s6 ? taps_late_s6 :
      shift_early_s6 ? taps_early_s6 : taps_pulled_s6;
  wire [SETTLE_W-1:0] settle_out_s6 = (shift_late_s6 || shift_early_s6) ? SETTLE_LEN : settle_d[6];

  // window follows the taps, within the offset range
  wire late_room_s6 = (offset_d[6] != OFFSET_MAX);
  wire early_room_s6 = (offset_d[6] != OFFSET_MIN);
  wire move_late_s6 = shift_late_s6 && framed_d[6];
  wire move_early_s6 = shift_early_s6 && framed_d[6];
  wire past_range_s6 = (move_late_s6 && !late_room_s6) || (move_early_s6 && !early_room_s6);
  wire [OFFSET_W-1:0] offset_out_s6 = (move_late_s6 && late_room_s6) ? offset_d[6] + 1'b1 :
      (move_early_s6 && early_room_s6) ? offset_d[6] - 1'b1 : offset_d[6];
  wire [FLAG_W-1:0] flag_out_s6 = past_range_s6 ? FLAG_LEN : flag_d[6];

  assign taps_wr = {flag_out_s6, offset_out_s6, settle_out_s6, taps_out_s6};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_range_valid <= 1'b0;
      eq_range_car   <= {SIR_CAR_W{1'b0}};
    end else begin
      eq_range_valid <= live_d[6] && past_range_s6;
      eq_range_car   <= car_d[6];
    end
  end

  // top bits of the written taps, the centre needs no more
  reg [NTAP*2*CENTRE_TOP_W-1:0] taps_top_s7;

  always @(posedge clk) begin
    for (j = 0; j < 2 * NTAP; j = j + 1) begin
      taps_top_s7[j*CENTRE_TOP_W+:CENTRE_TOP_W] <= taps_out_s6[j*TAP_W+CENTRE_TOP_LSB+:CENTRE_TOP_W];
    end
  end

  wire [SIR_EQ_TAP_W-1:0] main_s12;
  wire late_s12;
  wire early_s12;
  wire pull_s12;
  wire pull_late_s12;

  sir_eq_centre u_centre (
      .clk      (clk),
      .taps_top (taps_top_s7),
      .main     (main_s12),
      .late     (late_s12),
      .early    (early_s12),
      .pull     (pull_s12),
      .pull_late(pull_late_s12)
  );

  // stages 8 to 12 of the centre, beside the next item of the carrier
  reg [12:8] centre_valid_d;
  reg [SIR_CAR_W-1:0] centre_car_d[8:12];

  wire [12:7] centre_live;

  assign centre_live[7] = valid_d[7] && !restarted(restart_valid_s0, restart_car_s0, car_d[7]);

  generate
    for (g = 8; g <= 12; g = g + 1) begin : g_centre_live
      assign centre_live[g] = centre_valid_d[g] && !restarted(restart_valid_s0, restart_car_s0, centre_car_d[g]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_valid_d <= 5'd0;
    end else begin
      centre_valid_d <= centre_live[11:7];
    end
  end

  always @(posedge clk) begin
    centre_car_d[8] <= car_d[7];
    for (j = 9; j <= 12; j = j + 1) begin
      centre_car_d[j] <= centre_car_d[j-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q      <= {NC{1'b0}};
      early_q     <= {NC{1'b0}};
      pull_q      <= {NC{1'b0}};
      pull_late_q <= {NC{1'b0}};
      main_q      <= {NC{MAIN_RESET}};
    end else begin
      if (centre_live[12]) begin
        late_q[centre_car_d[12]] <= late_s12;
        early_q[centre_car_d[12]] <= early_s12;
        pull_q[centre_car_d[12]] <= pull_s12;
        pull_late_q[centre_car_d[12]] <= pull_late_s12;
        main_q[centre_car_d[12]*SIR_EQ_TAP_W+:SIR_EQ_TAP_W] <= main_s12;
      end
      if (restart_valid_s0) begin
        late_q[restart_car_s0] <= 1'b0;
        early_q[restart_car_s0] <= 1'b0;
        pull_q[restart_car_s0] <= 1'b0;
        pull_late_q[restart_car_s0] <= 1'b0;
        main_q[restart_car_s0*SIR_EQ_TAP_W+:SIR_EQ_TAP_W] <= MAIN_RESET;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Main tap readout
  // --------------------------------------------------------------------------
  reg [SIR_CAR_W-1:0] stat_car_q;
  reg [SIR_EQ_TAP_W-1:0] stat_main_q;

  always @(posedge clk) begin
    stat_car_q  <= rf_stat_car;
    stat_main_q <= main_q[stat_car_q*SIR_EQ_TAP_W+:SIR_EQ_TAP_W];
  end

  assign eq_stat_main = stat_main_q;

endmodule
