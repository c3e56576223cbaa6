// ============================================================================
// sir_demapper.v : SNR estimator and 6-bit max-log demapper
// ============================================================================

module sir_demapper (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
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
    fs_nv_valid,
    fs_nv_car,
    fs_nv_gen,
    fs_nv,
    dm_valid,
    dm_tag,
    dm_llr,
    dm_nllr,
    dm_last,
    dm_slip,
    dm_lost,
    dm_skip_valid,
    dm_skip_car,
    rf_stat_car,
    dm_stat_nv
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer NBIT = 3;
  localparam integer MAG_W = 16;
  localparam integer PT_W = 14;  // constellation coordinates
  localparam integer ERR_W = 14;  // clamped error, -4096 to 4096
  localparam integer SQ_W = 2 * ERR_W;
  localparam integer ENERGY_W = SQ_W + 1;
  localparam [SIR_LLR_W-1:0] HALF_SAT = 6'd63;  // rounds to 32
  localparam integer EXPO_W = 4;
  localparam integer GAIN_W = 8;
  localparam integer SCALE_W = SIR_NV_W + GAIN_W;
  localparam integer PROD_W = 32;
  localparam integer NV_DIF_W = SIR_NV_W + 1;

  localparam [SIR_NV_W-1:0] NV_INIT = 16'd16384;
  localparam integer SYM_SHIFT = 6;
  localparam integer HDR_SHIFT = 2;
  localparam integer SQ_SHIFT = 8;

  localparam integer EARLY = 7;  // input register to metric outputs
  localparam integer RECIP = 5;  // reciprocal pipeline
  localparam integer LATE = RECIP + 2;  // variance register to scale products

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire cr_valid;
  input wire [SIR_TAG_W-1:0] cr_tag;
  input wire [SIR_SMP_W-1:0] cr_i;
  input wire [SIR_SMP_W-1:0] cr_q;
  input wire [SIR_KIND_W-1:0] cr_kind;
  input wire [SIR_INDEX_W-1:0] cr_index;
  input wire [1:0] cr_mod;
  input wire cr_last;
  input wire cr_discard;
  input wire cr_slip;
  input wire cr_lost;
  input wire fs_nv_valid;
  input wire [SIR_CAR_W-1:0] fs_nv_car;
  input wire [SIR_GEN_W-1:0] fs_nv_gen;
  input wire [SIR_NV_W-1:0] fs_nv;
  output reg dm_valid;
  output reg [SIR_TAG_W-1:0] dm_tag;
  output reg [NBIT*SIR_LLR_W-1:0] dm_llr;
  output reg [1:0] dm_nllr;
  output reg dm_last;
  output reg dm_slip;
  output reg dm_lost;
  output reg dm_skip_valid;
  output reg [SIR_CAR_W-1:0] dm_skip_car;
  input wire [SIR_CAR_W-1:0] rf_stat_car;
  output reg [SIR_NV_W-1:0] dm_stat_nv;

  // ==========================================================================
  // Generation of a carrier
  // ==========================================================================
  function automatic [SIR_GEN_W-1:0] gen_of;
    input [NC*SIR_GEN_W-1:0] gens;
    input [SIR_CAR_W-1:0] car;
    begin
      gen_of = gens[car*SIR_GEN_W+:SIR_GEN_W];
    end
  endfunction

  // an item is live while its generation is current and no restart hits it
  function automatic live_of;
    input [SIR_CAR_W-1:0] car;
    input [SIR_GEN_W-1:0] gen;
    input [NC*SIR_GEN_W-1:0] gens;
    input restart_valid;
    input [SIR_CAR_W-1:0] restart_car;
    begin
      live_of = (gen == gen_of(gens, car)) && !(restart_valid && (restart_car == car));
    end
  endfunction

  // ==========================================================================
  // Stage 0: input register and symbol class
  // ==========================================================================
  wire in_ok = cr_valid && (cr_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] == gen_of(
      rf_gen, cr_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]
  ));

  reg valid_s0;
  reg [SIR_TAG_W-1:0] tag_s0;
  reg [SIR_SMP_W-1:0] i_s0;
  reg [SIR_SMP_W-1:0] q_s0;
  reg [SIR_KIND_W-1:0] kind_s0;
  reg [SIR_INDEX_W-1:0] index_s0;
  reg [1:0] mod_s0;
  reg last_s0;
  reg discard_s0;
  reg slip_s0;
  reg lost_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= in_ok;
    end
  end

  always @(posedge clk) begin
    tag_s0     <= cr_tag;
    i_s0       <= cr_i;
    q_s0       <= cr_q;
    kind_s0    <= cr_kind;
    index_s0   <= cr_index;
    mod_s0     <= cr_mod;
    last_s0    <= cr_last;
    discard_s0 <= cr_discard;
    slip_s0    <= cr_slip;
    lost_s0    <= cr_lost;
  end

  // SOF and pilot words are sent first symbol first, from bit 31 down
  wire [4:0] word_bit_s0 = ~index_s0[4:0];
  wire aided_s0 = ((kind_s0 == SIR_KIND_SOF) || (kind_s0 == SIR_KIND_PILOT)) && !index_s0[5];
  wire       known_s0 = (kind_s0 == SIR_KIND_SOF) ? SIR_SOF_WORD[word_bit_s0] :
                                                    SIR_PILOT_WORD[word_bit_s0];
  wire emit_s0 = (kind_s0 == SIR_KIND_DATA) && !discard_s0 && (mod_s0 != SIR_MOD_RSVD);
  wire update_s0 = aided_s0 || emit_s0;

  // ==========================================================================
  // Stages 1 to 7: metrics and hard decisions
  // ==========================================================================
  wire [NBIT-1:0] hard_s7;
  wire [NBIT*MAG_W-1:0] mag_s7;

  sir_demapper_metric u_metric (
      .clk       (clk),
      .sym_i     (i_s0),
      .sym_q     (q_s0),
      .sym_mod   (mod_s0),
      .sym_parity(index_s0[0]),
      .hard      (hard_s7),
      .mag       (mag_s7)
  );

  // early side band: i, q, tag, mod, parity, known, aided, update, emit, flags
  localparam integer EA_LOST = 0;
  localparam integer EA_SLIP = 1;
  localparam integer EA_LAST = 2;
  localparam integer EA_EMIT = 3;
  localparam integer EA_UPDATE = 4;
  localparam integer EA_AIDED = 5;
  localparam integer EA_KNOWN = 6;
  localparam integer EA_PAR = 7;
  localparam integer EA_MOD = 8;
  localparam integer EA_TAG = 10;
  localparam integer EA_Q = EA_TAG + SIR_TAG_W;
  localparam integer EA_I = EA_Q + SIR_SMP_W;
  localparam integer EA_W = EA_I + SIR_SMP_W;

  reg     [EARLY-1:0] valid_early;
  reg     [ EA_W-1:0] early       [0:EARLY-1];
  integer             e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_early <= {EARLY{1'b0}};
    end else begin
      valid_early <= {valid_early[EARLY-2:0], valid_s0};
    end
  end

  always @(posedge clk) begin
    early[0] <= {
      i_s0,
      q_s0,
      tag_s0,
      mod_s0,
      index_s0[0],
      known_s0,
      aided_s0,
      update_s0,
      emit_s0,
      last_s0,
      slip_s0,
      lost_s0
    };
    for (e = 1; e < EARLY; e = e + 1) begin
      early[e] <= early[e-1];
    end
  end

  wire                        valid_s7 = valid_early[EARLY-1];
  wire        [     EA_W-1:0] rec_s7 = early[EARLY-1];
  wire signed [SIR_SMP_W-1:0] i_s7 = rec_s7[EA_I+:SIR_SMP_W];
  wire signed [SIR_SMP_W-1:0] q_s7 = rec_s7[EA_Q+:SIR_SMP_W];
  wire        [          1:0] mod_s7 = rec_s7[EA_MOD+:2];

  // ==========================================================================
  // Stage 8: reference point and clamped error
  // ==========================================================================
  localparam signed [PT_W-1:0] P_D = 14'sd2896;  // 4096 / sqrt(2)
  localparam signed [PT_W-1:0] N_D = -14'sd2896;
  localparam signed [PT_W-1:0] P_A = 14'sd4096;
  localparam signed [PT_W-1:0] N_A = -14'sd4096;
  localparam signed [PT_W-1:0] ZERO = 14'sd0;
  localparam signed [SIR_SMP_W:0] LIM_P = 17'sd4096;
  localparam signed [SIR_SMP_W:0] LIM_N = -17'sd4096;

  reg signed [PT_W-1:0] ref_i;
  reg signed [PT_W-1:0] ref_q;
  reg                   bpsk_bit;

  always @* begin
    bpsk_bit = rec_s7[EA_AIDED] ? rec_s7[EA_KNOWN] : hard_s7[0];
    if (rec_s7[EA_AIDED] || (mod_s7 == SIR_MOD_BPSK)) begin
      case ({
        rec_s7[EA_PAR], bpsk_bit
      })
        2'b00:   {ref_i, ref_q} = {P_D, P_D};
        2'b01:   {ref_i, ref_q} = {N_D, N_D};
        2'b10:   {ref_i, ref_q} = {N_D, P_D};
        default: {ref_i, ref_q} = {P_D, N_D};
      endcase
    end else if (mod_s7 == SIR_MOD_QPSK) begin
      ref_i = hard_s7[0] ? N_D : P_D;
      ref_q = hard_s7[1] ? N_D : P_D;
    end else begin
      // 8PSK, bits b0 b1 b2
      case ({
        hard_s7[0], hard_s7[1], hard_s7[2]
      })
        3'b000:  {ref_i, ref_q} = {P_D, P_D};
        3'b001:  {ref_i, ref_q} = {P_A, ZERO};
        3'b010:  {ref_i, ref_q} = {N_A, ZERO};
        3'b011:  {ref_i, ref_q} = {N_D, N_D};
        3'b100:  {ref_i, ref_q} = {ZERO, P_A};
        3'b101:  {ref_i, ref_q} = {P_D, N_D};
        3'b110:  {ref_i, ref_q} = {N_D, P_D};
        default: {ref_i, ref_q} = {ZERO, N_A};
      endcase
    end
  end

  // only the square is used, so the magnitude is kept
  function automatic signed [ERR_W-1:0] clamp_err;
    input signed [SIR_SMP_W-1:0] v;
    input signed [PT_W-1:0] r;
    reg signed [SIR_SMP_W:0] d;
    begin
      d = {v[SIR_SMP_W-1], v} - {{(SIR_SMP_W + 1 - PT_W) {r[PT_W-1]}}, r};
      if (d > LIM_P) begin
        clamp_err = LIM_P[ERR_W-1:0];
      end else if (d < LIM_N) begin
        clamp_err = LIM_N[ERR_W-1:0];
      end else begin
        clamp_err = d[ERR_W-1:0];
      end
    end
  endfunction

  // late side band from here: tag, mod, hard, magnitudes, flags
  localparam integer LA_LOST = 0;
  localparam integer LA_SLIP = 1;
  localparam integer LA_LAST = 2;
  localparam integer LA_HARD = 3;
  localparam integer LA_MOD = LA_HARD + NBIT;
  localparam integer LA_MAG = LA_MOD + 2;
  localparam integer LA_TAG = LA_MAG + NBIT * MAG_W;
  localparam integer LA_W = LA_TAG + SIR_TAG_W;

  wire [LA_W-1:0] late_s7 = {
    rec_s7[EA_TAG+:SIR_TAG_W],
    mag_s7,
    mod_s7,
    hard_s7,
    rec_s7[EA_LAST],
    rec_s7[EA_SLIP],
    rec_s7[EA_LOST]
  };

  reg valid_s8;
  reg update_s8;
  reg emit_s8;
  reg [LA_W-1:0] late_s8;
  reg signed [ERR_W-1:0] err_i_s8;
  reg signed [ERR_W-1:0] err_q_s8;

  always @(posedge clk) begin
    update_s8 <= rec_s7[EA_UPDATE];
    emit_s8   <= rec_s7[EA_EMIT];
    late_s8   <= late_s7;
    err_i_s8  <= clamp_err(i_s7, ref_i);
    err_q_s8  <= clamp_err(q_s7, ref_q);
  end

  // ==========================================================================
  // Stage 9: squares
  // ==========================================================================
  reg                   valid_s9;
  reg                   update_s9;
  reg                   emit_s9;
  reg        [LA_W-1:0] late_s9;
  reg signed [SQ_W-1:0] sq_i_s9;
  reg signed [SQ_W-1:0] sq_q_s9;


  always @(posedge clk) begin
    update_s9 <= update_s8;
    emit_s9   <= emit_s8;
    late_s9   <= late_s8;
    sq_i_s9   <= err_i_s8 * err_i_s8;
    sq_q_s9   <= err_q_s8 * err_q_s8;
  end

  // ==========================================================================
  // Stage 10: error energy sample
  // ==========================================================================
  // squares are at most 2^24, so the sign bits are zero
  wire [ENERGY_W-1:0] energy_c = {1'b0, sq_i_s9} + {1'b0, sq_q_s9};
  wire [ENERGY_W-1:0] energy_sh = energy_c >> SQ_SHIFT;

  reg                 valid_s10;
  reg                 update_s10;
  reg                 emit_s10;
  reg  [    LA_W-1:0] late_s10;
  reg  [SIR_NV_W-1:0] x_s10;

  always @(posedge clk) begin
    update_s10 <= update_s9;
    emit_s10   <= emit_s9;
    late_s10   <= late_s9;
    x_s10      <= (|energy_sh[ENERGY_W-1:SIR_NV_W]) ? {SIR_NV_W{1'b1}} : energy_sh[SIR_NV_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8  <= 1'b0;
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
    end else begin
      valid_s8  <= valid_s7;
      valid_s9  <= valid_s8;
      valid_s10 <= valid_s9;
    end
  end

  // ==========================================================================
  // Noise variance recursion
  // ==========================================================================
  reg [SIR_NV_W-1:0] nv_q[0:NC-1];
  reg [SIR_NV_W-1:0] hnv_q[0:NC-1];
  reg [NC-1:0] hpend_q;

  wire [SIR_TAG_W-1:0] tag_s10 = late_s10[LA_TAG+:SIR_TAG_W];
  wire [SIR_CAR_W-1:0] car_s10 = tag_s10[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire live_s10 = valid_s10 && live_of(
      car_s10, tag_s10[SIR_TAG_GEN_LSB+:SIR_GEN_W], rf_gen, rf_restart_valid, rf_restart_car
  );
  wire use_hdr = live_s10 && tag_s10[SIR_TAG_FIRST] && hpend_q[car_s10];
  wire use_sym = live_s10 && !use_hdr && update_s10 && !tag_s10[SIR_TAG_SAT];
  wire skip = live_s10 && !use_hdr && update_s10 && tag_s10[SIR_TAG_SAT];

  wire [SIR_NV_W-1:0] nv_cur = nv_q[car_s10];
  wire [SIR_NV_W-1:0] nv_src = use_hdr ? hnv_q[car_s10] : x_s10;
  wire signed [NV_DIF_W-1:0] nv_dif = {1'b0, nv_src} - {1'b0, nv_cur};
  // bit 16 of the step only repeats its sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NV_DIF_W-1:0] nv_step = use_hdr ? (nv_dif >>> HDR_SHIFT) : (nv_dif >>> SYM_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SIR_NV_W-1:0] nv_new = nv_cur + nv_step[SIR_NV_W-1:0];
  wire [SIR_NV_W-1:0] nv_after = (use_hdr || use_sym) ? nv_new : nv_cur;

  wire fs_ok = fs_nv_valid && (fs_nv_gen == gen_of(rf_gen, fs_nv_car));

  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NC; c = c + 1) begin
        nv_q[c] <= NV_INIT;
      end
      hpend_q <= {NC{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (rf_restart_valid && (rf_restart_car == c[SIR_CAR_W-1:0])) begin
          nv_q[c]    <= NV_INIT;
          hpend_q[c] <= 1'b0;
        end else begin
          if ((use_hdr || use_sym) && (car_s10 == c[SIR_CAR_W-1:0])) begin
            nv_q[c] <= nv_new;
          end
          if (fs_ok && (fs_nv_car == c[SIR_CAR_W-1:0])) begin
            hpend_q[c] <= 1'b1;
          end else if (use_hdr && (car_s10 == c[SIR_CAR_W-1:0])) begin
            hpend_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fs_ok) begin
      hnv_q[fs_nv_car] <= fs_nv;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_skip_valid <= 1'b0;
    end else begin
      dm_skip_valid <= skip;
    end
  end

  always @(posedge clk) begin
    dm_skip_car <= car_s10;
  end

  // ==========================================================================
  // Stages 11 to 16: reciprocal
  // ==========================================================================
  reg                valid_s11;
  reg [SIR_NV_W-1:0] nv_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11 <= 1'b0;
    end else begin
      valid_s11 <= live_s10 && emit_s10;
    end
  end

  always @(posedge clk) begin
    nv_s11 <= nv_after;
  end

  wire [SIR_NV_W-1:0] recip_s16;
  wire [  EXPO_W-1:0] expo_s16;

  sir_demapper_recip u_recip (
      .clk  (clk),
      .nv   (nv_s11),
      .recip(recip_s16),
      .expo (expo_s16)
  );

  reg     [LATE-1:0] valid_late;
  reg     [LA_W-1:0] late       [0:LATE-1];
  integer            l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_late <= {LATE{1'b0}};
    end else begin
      valid_late <= {valid_late[LATE-2:0], valid_s11};
    end
  end

  // the record enters at stage 11, so late[k] holds stage 12 + k
  reg [LA_W-1:0] late_s11;

  always @(posedge clk) begin
    late_s11 <= late_s10;
    late[0]  <= late_s11;
    for (l = 1; l < LATE; l = l + 1) begin
      late[l] <= late[l-1];
    end
  end

  wire [SIR_CAR_W-1:0] car_s16 = late[RECIP-1][LA_TAG+SIR_TAG_CAR_LSB+:SIR_CAR_W];

  // ==========================================================================
  // Stage 17: gain times reciprocal
  // ==========================================================================
  wire [GAIN_W-1:0] gain_s16 = rf_cfg[car_s16*SIR_CFG_W+SIR_CFG_DGAIN_LSB+:GAIN_W];

  /* verilator lint_off UNUSEDSIGNAL */
  reg [SCALE_W-1:0] scale_s17;  // low byte dropped
  /* verilator lint_on UNUSEDSIGNAL */
  reg [EXPO_W-1:0] expo_s17;

  always @(posedge clk) begin
    scale_s17 <= gain_s16 * recip_s16;
    expo_s17  <= expo_s16;
  end

  // ==========================================================================
  // Stage 18: magnitude products
  // ==========================================================================
  wire    [    LA_W-1:0] late_s17 = late[RECIP];
  wire    [SIR_NV_W-1:0] scale_sh = scale_s17[SCALE_W-1-:SIR_NV_W];

  reg     [  PROD_W-1:0] prod_s18                                  [0:NBIT-1];
  reg     [  EXPO_W-1:0] expo_s18;
  integer                t;

  always @(posedge clk) begin
    for (t = 0; t < NBIT; t = t + 1) begin
      prod_s18[t] <= late_s17[LA_MAG+t*MAG_W+:MAG_W] * scale_sh;
    end
    expo_s18 <= expo_s17;
  end

  // ==========================================================================
  // Stage 19: rounding, saturation, sign
  // ==========================================================================
  wire [LA_W-1:0] late_s18 = late[RECIP+1];
  wire [SIR_TAG_W-1:0] tag_s18 = late_s18[LA_TAG+:SIR_TAG_W];
  wire [1:0] mod_s18 = late_s18[LA_MOD+:2];
  wire [NBIT-1:0] hard_s18 = late_s18[LA_HARD+:NBIT];
  wire out_live = valid_late[RECIP+1] && live_of(
      tag_s18[SIR_TAG_CAR_LSB+:SIR_CAR_W],
      tag_s18[SIR_TAG_GEN_LSB+:SIR_GEN_W],
      rf_gen,
      rf_restart_valid,
      rf_restart_car
  );

  // (P + 2^(k-1)) >> k is formed as ((P >> (k-1)) + 1) >> 1, which is the
  // same value, so only a 6-bit add follows the shift.
  function automatic [SIR_LLR_W-1:0] round_llr;
    input [PROD_W-1:0] prod;
    input [EXPO_W-1:0] expo;
    input hard;
    reg [PROD_W-1:0] half;
    reg [SIR_LLR_W-1:0] mag;
    reg [SIR_LLR_W-1:0] lim;
    begin
      half = prod >> ({1'b0, expo} + 5'd3);
      mag  = (half[SIR_LLR_W-1:0] + 6'd1) >> 1;
      if (|half[PROD_W-1:SIR_LLR_W] || (half[SIR_LLR_W-1:0] >= HALF_SAT)) begin
        lim = SIR_LLR_MAX[SIR_LLR_W-1:0];
      end else if (mag == {SIR_LLR_W{1'b0}}) begin
        lim = {{(SIR_LLR_W - 1) {1'b0}}, 1'b1};
      end else begin
        lim = mag;
      end
      round_llr = hard ? -lim : lim;
    end
  endfunction

  reg     [NBIT*SIR_LLR_W-1:0] llr_c;
  integer                      o;

  always @* begin
    for (o = 0; o < NBIT; o = o + 1) begin
      if (o <= mod_s18) begin
        llr_c[o*SIR_LLR_W+:SIR_LLR_W] = round_llr(prod_s18[o], expo_s18, hard_s18[o]);
      end else begin
        llr_c[o*SIR_LLR_W+:SIR_LLR_W] = {SIR_LLR_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_valid <= 1'b0;
    end else begin
      dm_valid <= out_live;
    end
  end

  always @(posedge clk) begin
    dm_tag  <= tag_s18;
    dm_llr  <= llr_c;
    dm_nllr <= mod_s18 + 2'd1;
    dm_last <= late_s18[LA_LAST];
    dm_slip <= late_s18[LA_SLIP];
    dm_lost <= late_s18[LA_LOST];
  end

  // ==========================================================================
  // Noise variance readout
  // ==========================================================================
  reg [SIR_CAR_W-1:0] stat_car_q;

  always @(posedge clk) begin
    stat_car_q <= rf_stat_car;
    dm_stat_nv <= nv_q[stat_car_q];
  end

endmodule
