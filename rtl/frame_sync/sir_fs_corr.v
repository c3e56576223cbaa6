// ============================================================================
// sir_fs_corr.v : differential SOF correlator with adaptive threshold
// ============================================================================

module sir_fs_corr (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    in_valid,
    in_car,
    in_gen,
    in_i,
    in_q,
    corr_valid,
    corr_car,
    corr_full,
    corr_above,
    corr_near,
    corr_peak
);

  `include "sir_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [SIR_NCAR*SIR_CFG_W-1:0] rf_cfg;
  input wire [SIR_NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire in_valid;
  input wire [SIR_CAR_W-1:0] in_car;
  input wire [SIR_GEN_W-1:0] in_gen;
  input wire [SIR_SMP_W-1:0] in_i;
  input wire [SIR_SMP_W-1:0] in_q;
  output reg corr_valid;
  output reg [SIR_CAR_W-1:0] corr_car;
  output reg corr_full;
  output reg corr_above;
  output reg corr_near;
  output reg corr_peak;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer NC = SIR_NCAR;
  localparam integer LAGS = SIR_SOF_LEN - 1;
  localparam integer DQ_W = 4;  // quantized differential product, per rail
  localparam integer ENT_W = 2 * DQ_W;
  localparam integer HIST_W = (LAGS - 1) * ENT_W;  // the newest entry is not stored
  localparam integer GRP_W = 7;
  localparam integer SUM_W = 9;
  localparam integer MET_W = 17;
  localparam integer NOISE_W = MET_W + 4;  // U17.4
  localparam integer THR_W = 8;  // U4.4
  localparam integer GRP_E_W = 10;  // energy of eight lags
  localparam integer ENERGY_W = 12;  // energy of the window, at most 31 x 98
  localparam integer EREF_W = ENERGY_W + 4;  // U12.4
  localparam integer TE_W = THR_W + ENERGY_W;
  localparam integer LIMIT_W = NOISE_W + TE_W;
  localparam integer WEIGHT_W = MET_W + EREF_W;
  localparam integer CNT_W = 7;
  localparam [CNT_W-1:0] CNT_FULL = 7'd31;
  localparam [CNT_W-1:0] CNT_AVG = 7'd63;  // end of the block average
  localparam [CNT_W-1:0] CNT_ARMED = 7'd127;
  localparam integer NOISE_SHIFT = 5;
  localparam integer CREEP_SHIFT = 7;
  localparam integer PROD_W = 2 * SIR_SMP_W;
  localparam integer DQ_SHIFT = 22;  // unit product is 2^24, step 1/4
  localparam signed [PROD_W:0] DQ_MAX = 7;

  // product gain, a left shift of 0 to 12 ahead of the quantizer
  localparam integer GAIN_W = 4;
  localparam [GAIN_W-1:0] GAIN_MAX = 4'd12;
  localparam integer LEVEL_W = 9;  // U4.5, mean of |re| + |im| in steps
  localparam integer LEVEL_SHIFT = 4;
  localparam [LEVEL_W-1:0] LEVEL_LOW = 9'd56;  // 1.75 steps
  localparam [LEVEL_W-1:0] LEVEL_HIGH = 9'd176;  // 5.5 steps
  localparam integer HOLD_W = 4;

  // pending rescale of the history and the noise estimate
  localparam [1:0] RS_NONE = 2'd0;
  localparam [1:0] RS_UP = 2'd1;
  localparam [1:0] RS_DOWN = 2'd2;

  // Sign of each lag: entry k holds the product of SOF symbols 31-k and 30-k.
  // The pi/2 turn alternates, so a product is j times the bit product for an
  // odd later symbol and -j times it for an even one (odd k).
  localparam [LAGS-1:0] EVEN_LATER = 31'h2AAA_AAAA;
  localparam [LAGS-1:0] PATTERN = SIR_SOF_WORD[LAGS-1:0] ^ SIR_SOF_WORD[SIR_SOF_LEN-1:1] ^ EVEN_LATER;

  function automatic [SIR_GEN_W-1:0] gen_of(input [SIR_CAR_W-1:0] car);
    gen_of = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
  endfunction

  function automatic [DQ_W-1:0] quantize(input [PROD_W:0] value, input [GAIN_W-1:0] gain);
    reg signed [PROD_W+1:0] rounded;
    reg signed [PROD_W+1:0] scaled;
    begin
      rounded = $signed({value[PROD_W], value}) +
          $signed({{(PROD_W + 2 - DQ_SHIFT) {1'b0}}, 1'b1, {(DQ_SHIFT - 1) {1'b0}}} >> gain);
      scaled = rounded >>> (DQ_SHIFT[5:0] - {2'b00, gain});
      if (scaled > $signed({1'b0, DQ_MAX})) begin
        quantize = DQ_MAX[DQ_W-1:0];
      end else if (scaled < -$signed({1'b0, DQ_MAX})) begin
        quantize = -DQ_MAX[DQ_W-1:0];
      end else begin
        quantize = scaled[DQ_W-1:0];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Per-carrier state
  // --------------------------------------------------------------------------
  reg  [      CNT_W-1:0] count_r      [0:NC-1];
  reg  [    NOISE_W-1:0] noise_r      [0:NC-1];
  reg  [     EREF_W-1:0] energy_r     [0:NC-1];
  reg  [      MET_W-1:0] prev_metric_r[0:NC-1];
  reg  [         NC-1:0] prev_above_r;
  reg  [     GAIN_W-1:0] gain_r       [0:NC-1];
  reg  [    LEVEL_W-1:0] level_r      [0:NC-1];
  reg  [     HOLD_W-1:0] hold_r       [0:NC-1];
  reg  [            1:0] rescale_r    [0:NC-1];

  // --------------------------------------------------------------------------
  // c0: previous symbol store, read and written in one clock
  // --------------------------------------------------------------------------
  wire [2*SIR_SMP_W-1:0] prev_rd;

  sir_ram_1r1w #(
      .DATA_W(2 * SIR_SMP_W),
      .ADDR_W(SIR_CAR_W)
  ) u_prev_ram (
      .clk    (clk),
      .wr_en  (in_valid),
      .wr_addr(in_car),
      .wr_data({in_i, in_q}),
      .rd_en  (in_valid),
      .rd_addr(in_car),
      .rd_data(prev_rd)
  );

  reg                 c1_valid;
  reg [SIR_CAR_W-1:0] c1_car;
  reg [SIR_GEN_W-1:0] c1_gen;
  reg [SIR_SMP_W-1:0] c1_i;
  reg [SIR_SMP_W-1:0] c1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
    end else begin
      c1_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    c1_car <= in_car;
    c1_gen <= in_gen;
    c1_i   <= in_i;
    c1_q   <= in_q;
  end

  // --------------------------------------------------------------------------
  // c1: differential product
  // --------------------------------------------------------------------------
  wire                 c1_fresh = (count_r[c1_car] == {CNT_W{1'b0}});
  wire [SIR_SMP_W-1:0] c1_prev_i = c1_fresh ? {SIR_SMP_W{1'b0}} : prev_rd[2*SIR_SMP_W-1:SIR_SMP_W];
  wire [SIR_SMP_W-1:0] c1_prev_q = c1_fresh ? {SIR_SMP_W{1'b0}} : prev_rd[SIR_SMP_W-1:0];

  reg                  c2_valid;
  reg  [SIR_CAR_W-1:0] c2_car;
  reg  [SIR_GEN_W-1:0] c2_gen;
  reg                  c2_fresh;
  reg  [   PROD_W-1:0] c2_ii;
  reg  [   PROD_W-1:0] c2_qq;
  reg  [   PROD_W-1:0] c2_qi;
  reg  [   PROD_W-1:0] c2_iq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid <= 1'b0;
    end else begin
      c2_valid <= c1_valid;
    end
  end

  always @(posedge clk) begin
    c2_car   <= c1_car;
    c2_gen   <= c1_gen;
    c2_fresh <= c1_fresh;
    c2_ii    <= $signed(c1_i) * $signed(c1_prev_i);
    c2_qq    <= $signed(c1_q) * $signed(c1_prev_q);
    c2_qi    <= $signed(c1_q) * $signed(c1_prev_i);
    c2_iq    <= $signed(c1_i) * $signed(c1_prev_q);
  end

  // --------------------------------------------------------------------------
  // c2: quantize, read history
  // --------------------------------------------------------------------------
  wire [     PROD_W:0] c2_re = {c2_ii[PROD_W-1], c2_ii} + {c2_qq[PROD_W-1], c2_qq};
  wire [     PROD_W:0] c2_im = {c2_qi[PROD_W-1], c2_qi} - {c2_iq[PROD_W-1], c2_iq};

  wire [ GAIN_W-1:0] c2_gain = gain_r[c2_car];

  reg                  c3_valid;
  reg  [SIR_CAR_W-1:0] c3_car;
  reg  [SIR_GEN_W-1:0] c3_gen;
  reg                  c3_fresh;
  reg  [    ENT_W-1:0] c3_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_valid <= 1'b0;
    end else begin
      c3_valid <= c2_valid;
    end
  end

  always @(posedge clk) begin
    c3_car   <= c2_car;
    c3_gen   <= c2_gen;
    c3_fresh <= c2_fresh;
    c3_entry <= {quantize(c2_im, c2_gain), quantize(c2_re, c2_gain)};
  end

  wire [HIST_W-1:0] hist_rd;
  // A gain change doubles or halves the stored products at the next symbol
  // of the carrier, and the noise estimate with them, so the metric never
  // mixes two gains.
  function automatic [DQ_W-1:0] rescale(input [DQ_W-1:0] value, input [1:0] step);
    reg [DQ_W-1:0] mag;
    reg [DQ_W-1:0] res;
    begin
      mag = value[DQ_W-1] ? -value : value;
      if (step == RS_UP) begin
        res = (mag > 4'd3) ? DQ_MAX[DQ_W-1:0] : {mag[DQ_W-2:0], 1'b0};
      end else if (step == RS_DOWN) begin
        res = (mag + 1'b1) >> 1;
      end else begin
        res = mag;
      end
      rescale = value[DQ_W-1] ? -res : res;
    end
  endfunction

  wire [1:0] c3_rescale = rescale_r[c3_car];
  reg [HIST_W-1:0] c3_hist;
  integer h;

  always @(*) begin
    for (h = 0; h < 2 * (LAGS - 1); h = h + 1) begin
      c3_hist[h*DQ_W+:DQ_W] = c3_fresh ? {DQ_W{1'b0}} : rescale(hist_rd[h*DQ_W+:DQ_W], c3_rescale);
    end
  end

  wire [HIST_W+ENT_W-1:0] c3_hist_new = {c3_hist, c3_entry};
  wire c3_write = c3_valid && (c3_gen == gen_of(
      c3_car
  )) && !(rf_restart_valid && (rf_restart_car == c3_car));

  sir_ram_1r1w #(
      .DATA_W(HIST_W),
      .ADDR_W(SIR_CAR_W)
  ) u_hist_ram (
      .clk    (clk),
      .wr_en  (c3_write),
      .wr_addr(c3_car),
      .wr_data(c3_hist_new[HIST_W-1:0]),
      .rd_en  (c2_valid),
      .rd_addr(c2_car),
      .rd_data(hist_rd)
  );

  // --------------------------------------------------------------------------
  // c3: product gain
  // --------------------------------------------------------------------------
  // The equalizer output of a carrier in search can be far below unit
  // amplitude, and its products would round to zero. The gain keeps the mean
  // quantized |re| + |im| between 1.75 and 5.5 steps, with at most one change
  // per 16 symbols.
  function automatic [DQ_W-1:0] magnitude(input [DQ_W-1:0] value);
    magnitude = value[DQ_W-1] ? -value : value;
  endfunction

  wire [DQ_W:0] c3_mag = {1'b0, magnitude(c3_entry[DQ_W-1:0])} +
       {1'b0, magnitude(c3_entry[ENT_W-1:DQ_W])};
  wire [LEVEL_W-1:0] c3_level = level_r[c3_car];
  wire [GAIN_W-1:0] c3_gain = gain_r[c3_car];
  wire signed [LEVEL_W+1:0] c3_level_delta = $signed({1'b0, c3_mag, 5'd0}) -
       $signed({2'b00, c3_level});
  wire signed [LEVEL_W+1:0] c3_level_step = c3_level_delta >>> LEVEL_SHIFT;
  wire [LEVEL_W+1:0] c3_level_sum = {2'b00, c3_level} + c3_level_step;
  wire [LEVEL_W-1:0] c3_level_new = c3_level_sum[LEVEL_W-1:0];
  wire unused_level = &{1'b0, c3_level_sum[LEVEL_W+1:LEVEL_W]};
  wire c3_gain_up = (hold_r[c3_car] == {HOLD_W{1'b0}}) && (c3_level_new < LEVEL_LOW) &&
       (c3_gain != GAIN_MAX);
  wire c3_gain_down = (hold_r[c3_car] == {HOLD_W{1'b0}}) && (c3_level_new > LEVEL_HIGH) &&
       (c3_gain != {GAIN_W{1'b0}});
  integer a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (a = 0; a < NC; a = a + 1) begin
        gain_r[a]    <= {GAIN_W{1'b0}};
        level_r[a]   <= {LEVEL_W{1'b0}};
        hold_r[a]    <= {HOLD_W{1'b0}};
        rescale_r[a] <= RS_NONE;
      end
    end else begin
      for (a = 0; a < NC; a = a + 1) begin
        if (rf_restart_valid && (rf_restart_car == a[SIR_CAR_W-1:0])) begin
          gain_r[a]    <= {GAIN_W{1'b0}};
          level_r[a]   <= {LEVEL_W{1'b0}};
          hold_r[a]    <= {HOLD_W{1'b0}};
          rescale_r[a] <= RS_NONE;
        end else if (c3_write && (c3_car == a[SIR_CAR_W-1:0])) begin
          rescale_r[a] <= RS_NONE;
          if (c3_fresh) begin
            // first symbol after a restart, no product yet
          end else if (c3_gain_up) begin
            gain_r[a]    <= c3_gain + 1'b1;
            level_r[a]   <= c3_level_new[LEVEL_W-1] ? {LEVEL_W{1'b1}} : {c3_level_new[LEVEL_W-2:0], 1'b0};
            hold_r[a]    <= {HOLD_W{1'b1}};
            rescale_r[a] <= RS_UP;
          end else if (c3_gain_down) begin
            gain_r[a]    <= c3_gain - 1'b1;
            level_r[a]   <= {1'b0, c3_level_new[LEVEL_W-1:1]};
            hold_r[a]    <= {HOLD_W{1'b1}};
            rescale_r[a] <= RS_DOWN;
          end else begin
            level_r[a] <= c3_level_new;
            if (hold_r[a] != {HOLD_W{1'b0}}) begin
              hold_r[a] <= hold_r[a] - 1'b1;
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // c3: correlation, groups of eight lags
  // --------------------------------------------------------------------------
  reg [GRP_W-1:0] c3_grp_re[0:3];
  reg [GRP_W-1:0] c3_grp_im[0:3];
  integer g;
  integer k;

  always @(*) begin
    for (g = 0; g < 4; g = g + 1) begin
      c3_grp_re[g] = {GRP_W{1'b0}};
      c3_grp_im[g] = {GRP_W{1'b0}};
      for (k = 8 * g; k < 8 * g + 8; k = k + 1) begin
        if (k < LAGS) begin
          if (PATTERN[k]) begin
            c3_grp_re[g] = c3_grp_re[g] - {{(GRP_W - DQ_W) {c3_hist_new[k*ENT_W+DQ_W-1]}},
                                            c3_hist_new[k*ENT_W+:DQ_W]};
            c3_grp_im[g] = c3_grp_im[g] - {{(GRP_W - DQ_W) {c3_hist_new[k*ENT_W+ENT_W-1]}},
                                            c3_hist_new[k*ENT_W+DQ_W+:DQ_W]};
          end else begin
            c3_grp_re[g] = c3_grp_re[g] + {{(GRP_W - DQ_W) {c3_hist_new[k*ENT_W+DQ_W-1]}},
                                            c3_hist_new[k*ENT_W+:DQ_W]};
            c3_grp_im[g] = c3_grp_im[g] + {{(GRP_W - DQ_W) {c3_hist_new[k*ENT_W+ENT_W-1]}},
                                            c3_hist_new[k*ENT_W+DQ_W+:DQ_W]};
          end
        end
      end
    end
  end

  // window energy, the sum of |d|^2 over the 31 lags
  function automatic [5:0] square(input [DQ_W-1:0] value);
    square = {2'd0, magnitude(value)} * {2'd0, magnitude(value)};
  endfunction

  reg [GRP_E_W-1:0] c3_grp_energy[0:3];
  integer e;
  integer j;

  always @(*) begin
    for (e = 0; e < 4; e = e + 1) begin
      c3_grp_energy[e] = {GRP_E_W{1'b0}};
      for (j = 8 * e; j < 8 * e + 8; j = j + 1) begin
        if (j < LAGS) begin
          c3_grp_energy[e] = c3_grp_energy[e] + {4'd0, square(c3_hist_new[j*ENT_W+:DQ_W])} +
              {4'd0, square(c3_hist_new[j*ENT_W+DQ_W+:DQ_W])};
        end
      end
    end
  end

  reg                     c4_valid;
  reg                     c4_up;
  reg                     c4_down;
  reg     [SIR_CAR_W-1:0] c4_car;
  reg     [SIR_GEN_W-1:0] c4_gen;
  reg     [    GRP_W-1:0] c4_grp_re[0:3];
  reg     [    GRP_W-1:0] c4_grp_im[0:3];
  reg     [  GRP_E_W-1:0] c4_grp_energy[0:3];
  integer                 gs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c4_valid <= 1'b0;
    end else begin
      c4_valid <= c3_valid;
    end
  end

  always @(posedge clk) begin
    c4_car <= c3_car;
    c4_gen <= c3_gen;
    c4_up  <= c3_rescale[0];
    c4_down <= c3_rescale[1];
    for (gs = 0; gs < 4; gs = gs + 1) begin
      c4_grp_re[gs] <= c3_grp_re[gs];
      c4_grp_im[gs] <= c3_grp_im[gs];
      c4_grp_energy[gs] <= c3_grp_energy[gs];
    end
  end

  // --------------------------------------------------------------------------
  // c4: correlation sum
  // --------------------------------------------------------------------------
  function automatic [SUM_W-1:0] widen(input [GRP_W-1:0] value);
    widen = {{(SUM_W - GRP_W) {value[GRP_W-1]}}, value};
  endfunction

  reg                 c5_valid;
  reg                 c5_up;
  reg                 c5_down;
  reg [SIR_CAR_W-1:0] c5_car;
  reg [SIR_GEN_W-1:0] c5_gen;
  reg [    SUM_W-1:0] c5_re;
  reg [    SUM_W-1:0] c5_im;
  reg [ ENERGY_W-1:0] c5_energy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c5_valid <= 1'b0;
    end else begin
      c5_valid <= c4_valid;
    end
  end

  always @(posedge clk) begin
    c5_car <= c4_car;
    c5_gen <= c4_gen;
    c5_up  <= c4_up;
    c5_down <= c4_down;
    c5_re  <= widen(c4_grp_re[0]) + widen(c4_grp_re[1]) + widen(c4_grp_re[2]) + widen(c4_grp_re[3]);
    c5_im  <= widen(c4_grp_im[0]) + widen(c4_grp_im[1]) + widen(c4_grp_im[2]) + widen(c4_grp_im[3]);
    c5_energy <= {2'b00, c4_grp_energy[0]} + {2'b00, c4_grp_energy[1]} +
        {2'b00, c4_grp_energy[2]} + {2'b00, c4_grp_energy[3]};
  end

  // --------------------------------------------------------------------------
  // c5: squared magnitude
  // --------------------------------------------------------------------------
  wire [    MET_W-1:0] c5_re_sq = $signed(c5_re) * $signed(c5_re);
  wire [    MET_W-1:0] c5_im_sq = $signed(c5_im) * $signed(c5_im);
  wire [    THR_W-1:0] c5_thr = rf_cfg[c5_car*SIR_CFG_W+SIR_CFG_THRESH_LSB+:THR_W];

  reg                  c6_valid;
  reg                  c6_down;
  reg                  c6_up;
  reg  [SIR_CAR_W-1:0] c6_car;
  reg  [SIR_GEN_W-1:0] c6_gen;
  reg  [    MET_W-1:0] c6_metric;
  reg  [ ENERGY_W-1:0] c6_energy;
  reg  [     TE_W-1:0] c6_thr_energy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c6_valid <= 1'b0;
    end else begin
      c6_valid <= c5_valid;
    end
  end

  always @(posedge clk) begin
    c6_car    <= c5_car;
    c6_gen    <= c5_gen;
    c6_up     <= c5_up;
    c6_down   <= c5_down;
    c6_metric <= c5_re_sq + c5_im_sq;
    c6_energy <= c5_energy;
    c6_thr_energy <= c5_thr * c5_energy;
  end

  // --------------------------------------------------------------------------
  // c6: threshold from the noise estimate
  // --------------------------------------------------------------------------
  // The noise estimate N and the energy reference R are learned together, and
  // the threshold is taken as THRESH x N x E / R with E the energy of the
  // current window. A level step of the input moves E with the metric, so the
  // threshold follows the step within the window and needs no step marker.
  wire [      NOISE_W-1:0] c6_noise_rd = noise_r[c6_car];
  wire [      NOISE_W+1:0] c6_noise_x4 = {c6_noise_rd, 2'b00};
  wire [       EREF_W-1:0] c6_ref_rd = energy_r[c6_car];
  wire [       EREF_W+1:0] c6_ref_x4 = {c6_ref_rd, 2'b00};
  reg  [      NOISE_W-1:0] c6_noise;
  reg  [       EREF_W-1:0] c6_ref;

  always @(*) begin
    if (c6_up) begin
      c6_noise = (c6_noise_x4[NOISE_W+1:NOISE_W] != 2'b00) ? {NOISE_W{1'b1}} : c6_noise_x4[NOISE_W-1:0];
      c6_ref   = (c6_ref_x4[EREF_W+1:EREF_W] != 2'b00) ? {EREF_W{1'b1}} : c6_ref_x4[EREF_W-1:0];
    end else if (c6_down) begin
      c6_noise = {2'b00, c6_noise_rd[NOISE_W-1:2]};
      c6_ref   = {2'b00, c6_ref_rd[EREF_W-1:2]};
    end else begin
      c6_noise = c6_noise_rd;
      c6_ref   = c6_ref_rd;
    end
  end

  reg                      c7_valid;
  reg  [      NOISE_W-1:0] c7_noise;
  reg  [       EREF_W-1:0] c7_ref;
  reg  [     ENERGY_W-1:0] c7_energy;
  reg  [    SIR_CAR_W-1:0] c7_car;
  reg  [    SIR_GEN_W-1:0] c7_gen;
  reg  [        MET_W-1:0] c7_metric;
  reg  [       WEIGHT_W-1:0] c7_weighted;
  reg  [      LIMIT_W-1:0] c7_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c7_valid <= 1'b0;
    end else begin
      c7_valid <= c6_valid;
    end
  end

  always @(posedge clk) begin
    c7_car    <= c6_car;
    c7_gen    <= c6_gen;
    c7_noise  <= c6_noise;
    c7_ref    <= c6_ref;
    c7_energy <= c6_energy;
    c7_metric <= c6_metric;
    c7_weighted <= c6_metric * c6_ref;
    c7_limit  <= c6_noise * c6_thr_energy;
  end

  // --------------------------------------------------------------------------
  // c7: decision and noise update
  // --------------------------------------------------------------------------
  wire [CNT_W-1:0] c7_count = count_r[c7_car];
  wire c7_armed = (c7_count == CNT_ARMED);
  wire c7_full = (c7_count >= CNT_FULL);
  // M x R x 16 > THRESH x N x E, with THRESH in U4.4 and N and R in U.4
  wire               c7_above = c7_armed && ({{(LIMIT_W - WEIGHT_W - 4) {1'b0}}, c7_weighted, 4'd0} > c7_limit);
  // half the threshold, for an SOF at a known position
  wire               c7_near = c7_armed && ({{(LIMIT_W - WEIGHT_W - 5) {1'b0}}, c7_weighted, 5'd0} > c7_limit);
  wire c7_peak = c7_armed && prev_above_r[c7_car] && (c7_metric <= prev_metric_r[c7_car]);
  wire [NOISE_W:0] c7_delta = {1'b0, c7_metric, 4'd0} - {1'b0, c7_noise};
  wire [NOISE_W-1:0] c7_step = {
    {(NOISE_SHIFT - 1) {c7_delta[NOISE_W]}}, c7_delta[NOISE_W:NOISE_SHIFT]
  };
  wire [NOISE_W-1:0] c7_share = {5'd0, c7_metric[MET_W-1:1]};  // metric / 32 in U17.4
  wire c7_block = c7_full && (c7_count < CNT_AVG);
  wire [EREF_W:0] c7_ref_delta = {1'b0, c7_energy, 4'd0} - {1'b0, c7_ref};
  wire [EREF_W-1:0] c7_ref_step = {
    {(NOISE_SHIFT - 1) {c7_ref_delta[EREF_W]}}, c7_ref_delta[EREF_W:NOISE_SHIFT]
  };
  wire [EREF_W-1:0] c7_ref_share = {5'd0, c7_energy[ENERGY_W-1:1]};  // energy / 32 in U12.4

  // While above the threshold the estimate creeps up by 1/128 plus one LSB per
  // symbol. An SOF moves it by a few percent, and an estimate taken while the
  // input was still silent can no longer hold every later symbol above.
  wire [NOISE_W:0] c7_creep = {1'b0, c7_noise} +
       {{(CREEP_SHIFT + 1) {1'b0}}, c7_noise[NOISE_W-1:CREEP_SHIFT]} + {{NOISE_W{1'b0}}, 1'b1};
  wire c7_write = c7_valid && (c7_gen == gen_of(c7_car));
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NC; c = c + 1) begin
        count_r[c]       <= {CNT_W{1'b0}};
        noise_r[c]       <= {NOISE_W{1'b0}};
        energy_r[c]      <= {EREF_W{1'b0}};
        prev_metric_r[c] <= {MET_W{1'b0}};
      end
      prev_above_r <= {NC{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (rf_restart_valid && (rf_restart_car == c[SIR_CAR_W-1:0])) begin
          count_r[c]       <= {CNT_W{1'b0}};
          noise_r[c]       <= {NOISE_W{1'b0}};
          energy_r[c]      <= {EREF_W{1'b0}};
          prev_metric_r[c] <= {MET_W{1'b0}};
          prev_above_r[c]  <= 1'b0;
        end else if (c7_write && (c7_car == c[SIR_CAR_W-1:0])) begin
          if (!c7_armed) begin
            count_r[c] <= c7_count + 1'b1;
          end
          // block average of the first 32 metrics, then a running average
          if (c7_count == CNT_FULL) begin
            noise_r[c]  <= c7_share;
            energy_r[c] <= c7_ref_share;
          end else if (c7_block) begin
            noise_r[c]  <= c7_noise + c7_share;
            energy_r[c] <= c7_ref + c7_ref_share;
          end else if (c7_full && !c7_above) begin
            noise_r[c]  <= c7_noise + c7_step;
            energy_r[c] <= c7_ref + c7_ref_step;
          end else if (c7_full) begin
            noise_r[c]  <= c7_creep[NOISE_W] ? {NOISE_W{1'b1}} : c7_creep[NOISE_W-1:0];
            energy_r[c] <= c7_ref;
          end
          prev_metric_r[c] <= c7_metric;
          prev_above_r[c]  <= c7_above;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid <= 1'b0;
      corr_car   <= {SIR_CAR_W{1'b0}};
      corr_full  <= 1'b0;
      corr_above <= 1'b0;
      corr_near  <= 1'b0;
      corr_peak  <= 1'b0;
    end else begin
      corr_valid <= c7_valid;
      corr_car   <= c7_car;
      corr_full  <= c7_full;
      corr_above <= c7_above;
      corr_near  <= c7_near;
      corr_peak  <= c7_peak;
    end
  end

endmodule
