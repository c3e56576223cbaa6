// ============================================================================
// sir_fs_corr_detect.v : SOF correlator noise estimate and threshold
// ============================================================================

module sir_fs_corr_detect (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    c4_valid,
    c4_car,
    c4_gen,
    c4_up,
    c4_down,
    c4_grp_re,
    c4_grp_im,
    c4_grp_energy,
    car_fresh,
    corr_valid,
    corr_car,
    corr_full,
    corr_above,
    corr_near,
    corr_peak,
    corr_score,
    corr_peak_score
);

  `include "sir_defs.vh"

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer NC = SIR_NCAR;
  localparam integer GROUPS = 4;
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
  localparam integer LOG_W = 9;  // U5.4
  localparam integer SCORE_W = 11;  // S6.4, log2 of M R / (N E)

  input wire clk;
  input wire rst_n;
  input wire [SIR_NCAR*SIR_CFG_W-1:0] rf_cfg;
  input wire [SIR_NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire c4_valid;
  input wire [SIR_CAR_W-1:0] c4_car;
  input wire [SIR_GEN_W-1:0] c4_gen;
  input wire c4_up;
  input wire c4_down;
  input wire [GROUPS*GRP_W-1:0] c4_grp_re;
  input wire [GROUPS*GRP_W-1:0] c4_grp_im;
  input wire [GROUPS*GRP_E_W-1:0] c4_grp_energy;
  output wire [NC-1:0] car_fresh;
  output reg corr_valid;
  output reg [SIR_CAR_W-1:0] corr_car;
  output reg corr_full;
  output reg corr_above;
  output reg corr_near;
  output reg corr_peak;
  output reg [SCORE_W-1:0] corr_score;
  output reg [SCORE_W-1:0] corr_peak_score;

  function automatic [SIR_GEN_W-1:0] gen_of(input [SIR_CAR_W-1:0] car);
    gen_of = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
  endfunction

  // Base-2 logarithm by Mitchell's approximation, the leading one's position
  // and the next four bits. Zero gives zero.
  function automatic [LOG_W-1:0] log2_approx(input [31:0] value);
    integer b;
    reg [35:0] ext;
    begin
      ext = {value, 4'd0};
      log2_approx = {LOG_W{1'b0}};
      for (b = 0; b < 32; b = b + 1) begin
        if (ext[b+4]) log2_approx = {b[4:0], ext[b+3-:4]};
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Per-carrier state
  // --------------------------------------------------------------------------
  reg [  CNT_W-1:0] count_r      [0:NC-1];
  reg [NOISE_W-1:0] noise_r      [0:NC-1];
  reg [ EREF_W-1:0] energy_r     [0:NC-1];
  reg [  MET_W-1:0] prev_metric_r[0:NC-1];
  reg [     NC-1:0] prev_above_r;
  reg [SCORE_W-1:0] prev_score_r [0:NC-1];

  // no product before the first symbol after a restart
  genvar f;
  generate
    for (f = 0; f < NC; f = f + 1) begin : g_fresh
      assign car_fresh[f] = (count_r[f] == {CNT_W{1'b0}});
    end
  endgenerate

  // --------------------------------------------------------------------------
  // c4: correlation sum
  // --------------------------------------------------------------------------
  function automatic [SUM_W-1:0] widen(input [GRP_W-1:0] value);
    widen = {{(SUM_W - GRP_W) {value[GRP_W-1]}}, value};
  endfunction

  wire [   GRP_W-1:0] c4_re    [0:GROUPS-1];
  wire [   GRP_W-1:0] c4_im    [0:GROUPS-1];
  wire [ENERGY_W-1:0] c4_energy[0:GROUPS-1];
  genvar u;
  generate
    for (u = 0; u < GROUPS; u = u + 1) begin : g_group
      assign c4_re[u]     = c4_grp_re[u*GRP_W+:GRP_W];
      assign c4_im[u]     = c4_grp_im[u*GRP_W+:GRP_W];
      assign c4_energy[u] = {2'b00, c4_grp_energy[u*GRP_E_W+:GRP_E_W]};
    end
  endgenerate

  reg c5_valid;
  reg c5_up;
  reg c5_down;
  reg [SIR_CAR_W-1:0] c5_car;
  reg [SIR_GEN_W-1:0] c5_gen;
  reg [SUM_W-1:0] c5_re;
  reg [SUM_W-1:0] c5_im;
  reg [ENERGY_W-1:0] c5_energy;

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
    c5_up <= c4_up;
    c5_down <= c4_down;
    c5_re <= widen(c4_re[0]) + widen(c4_re[1]) + widen(c4_re[2]) + widen(c4_re[3]);
    c5_im <= widen(c4_im[0]) + widen(c4_im[1]) + widen(c4_im[2]) + widen(c4_im[3]);
    c5_energy <= c4_energy[0] + c4_energy[1] + c4_energy[2] + c4_energy[3];
  end

  // --------------------------------------------------------------------------
  // c5: squared magnitude
  // --------------------------------------------------------------------------
  wire [MET_W-1:0] c5_re_sq = $signed(c5_re) * $signed(c5_re);
  wire [MET_W-1:0] c5_im_sq = $signed(c5_im) * $signed(c5_im);
  wire [THR_W-1:0] c5_thr = rf_cfg[c5_car*SIR_CFG_W+SIR_CFG_THRESH_LSB+:THR_W];

  reg c6_valid;
  reg c6_down;
  reg c6_up;
  reg [SIR_CAR_W-1:0] c6_car;
  reg [SIR_GEN_W-1:0] c6_gen;
  reg [MET_W-1:0] c6_metric;
  reg [ENERGY_W-1:0] c6_energy;
  reg [TE_W-1:0] c6_thr_energy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c6_valid <= 1'b0;
    end else begin
      c6_valid <= c5_valid;
    end
  end

  always @(posedge clk) begin
    c6_car        <= c5_car;
    c6_gen        <= c5_gen;
    c6_up         <= c5_up;
    c6_down       <= c5_down;
    c6_metric     <= c5_re_sq + c5_im_sq;
    c6_energy     <= c5_energy;
    c6_thr_energy <= c5_thr * c5_energy;
  end

  // --------------------------------------------------------------------------
  // c6: threshold from the noise estimate
  // --------------------------------------------------------------------------
  // The noise estimate N and the energy reference R are learned together, and
  // the threshold is taken as THRESH x N x E / R with E the energy of the
  // current window. A level step of the input moves E with the metric, so the
  // threshold follows the step within the window and needs no step marker.
  wire [NOISE_W-1:0] c6_noise_rd = noise_r[c6_car];
  wire [NOISE_W+1:0] c6_noise_x4 = {c6_noise_rd, 2'b00};
  wire [ EREF_W-1:0] c6_ref_rd = energy_r[c6_car];
  wire [ EREF_W+1:0] c6_ref_x4 = {c6_ref_rd, 2'b00};
  reg  [NOISE_W-1:0] c6_noise;
  reg  [ EREF_W-1:0] c6_ref;

  always @(*) begin
    if (c6_up) begin
      c6_noise = (c6_noise_x4[NOISE_W+1:NOISE_W] != 2'b00) ? {NOISE_W{1'b1}} : c6_noise_x4[NOISE_W-1:0];
      c6_ref = (c6_ref_x4[EREF_W+1:EREF_W] != 2'b00) ? {EREF_W{1'b1}} : c6_ref_x4[EREF_W-1:0];
    end else if (c6_down) begin
      c6_noise = {2'b00, c6_noise_rd[NOISE_W-1:2]};
      c6_ref   = {2'b00, c6_ref_rd[EREF_W-1:2]};
    end else begin
      c6_noise = c6_noise_rd;
      c6_ref   = c6_ref_rd;
    end
  end

  reg c7_valid;
  reg [NOISE_W-1:0] c7_noise;
  reg [EREF_W-1:0] c7_ref;
  reg [ENERGY_W-1:0] c7_energy;
  reg [SIR_CAR_W-1:0] c7_car;
  reg [SIR_GEN_W-1:0] c7_gen;
  reg [MET_W-1:0] c7_metric;
  reg [WEIGHT_W-1:0] c7_weighted;
  reg [LIMIT_W-1:0] c7_limit;
  reg [LOG_W-1:0] c7_log_metric;
  reg [LOG_W-1:0] c7_log_ref;
  reg [LOG_W-1:0] c7_log_noise;
  reg [LOG_W-1:0] c7_log_energy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c7_valid <= 1'b0;
    end else begin
      c7_valid <= c6_valid;
    end
  end

  always @(posedge clk) begin
    c7_car      <= c6_car;
    c7_gen      <= c6_gen;
    c7_noise    <= c6_noise;
    c7_ref      <= c6_ref;
    c7_energy   <= c6_energy;
    c7_metric   <= c6_metric;
    c7_weighted <= c6_metric * c6_ref;
    c7_limit    <= c6_noise * c6_thr_energy;
    c7_log_metric <= log2_approx({{(32 - MET_W) {1'b0}}, c6_metric});
    c7_log_ref    <= log2_approx({{(32 - EREF_W) {1'b0}}, c6_ref});
    c7_log_noise  <= log2_approx({{(32 - NOISE_W) {1'b0}}, c6_noise});
    c7_log_energy <= log2_approx({{(32 - ENERGY_W) {1'b0}}, c6_energy});
  end

  // --------------------------------------------------------------------------
  // c7: decision and noise update
  // --------------------------------------------------------------------------
  wire [CNT_W-1:0] c7_count = count_r[c7_car];
  wire c7_armed = (c7_count == CNT_ARMED);
  wire c7_full = (c7_count >= CNT_FULL);
  // M x R x 16 > THRESH x N x E, with THRESH in U4.4 and N and R in U.4
  wire c7_above = c7_armed && ({{(LIMIT_W - WEIGHT_W - 4) {1'b0}}, c7_weighted, 4'd0} > c7_limit);
  // half the threshold, for an SOF at a known position
  wire c7_near = c7_armed && ({{(LIMIT_W - WEIGHT_W - 5) {1'b0}}, c7_weighted, 5'd0} > c7_limit);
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

  // normalized metric for replacement, the fractional bits of N and R cancel
  wire [SCORE_W-1:0] c7_score = {2'b00, c7_log_metric} + {2'b00, c7_log_ref} -
       {2'b00, c7_log_noise} - {2'b00, c7_log_energy};
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NC; c = c + 1) begin
        count_r[c]       <= {CNT_W{1'b0}};
        noise_r[c]       <= {NOISE_W{1'b0}};
        energy_r[c]      <= {EREF_W{1'b0}};
        prev_metric_r[c] <= {MET_W{1'b0}};
        prev_score_r[c]  <= {SCORE_W{1'b0}};
      end
      prev_above_r <= {NC{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (rf_restart_valid && (rf_restart_car == c[SIR_CAR_W-1:0])) begin
          count_r[c]       <= {CNT_W{1'b0}};
          noise_r[c]       <= {NOISE_W{1'b0}};
          energy_r[c]      <= {EREF_W{1'b0}};
          prev_metric_r[c] <= {MET_W{1'b0}};
          prev_score_r[c]  <= {SCORE_W{1'b0}};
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
          prev_score_r[c]  <= c7_score;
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
      corr_score <= {SCORE_W{1'b0}};
      corr_peak_score <= {SCORE_W{1'b0}};
    end else begin
      corr_valid <= c7_valid;
      corr_car   <= c7_car;
      corr_full  <= c7_full;
      corr_above <= c7_above;
      corr_near  <= c7_near;
      corr_peak  <= c7_peak;
      corr_score <= c7_score;
      corr_peak_score <= prev_score_r[c7_car];
    end
  end

endmodule
