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
    corr_peak,
    corr_score,
    corr_peak_score
);

  `include "sir_defs.vh"

  localparam integer SCORE_W = 11;  // S6.4, log2 of the normalized metric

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
  output wire corr_valid;
  output wire [SIR_CAR_W-1:0] corr_car;
  output wire corr_full;
  output wire corr_above;
  output wire corr_near;
  output wire corr_peak;
  output wire [SCORE_W-1:0] corr_score;
  output wire [SCORE_W-1:0] corr_peak_score;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer NC = SIR_NCAR;
  localparam integer PROD_W = 2 * SIR_SMP_W;
  localparam integer GROUPS = 4;
  localparam integer GRP_W = 7;
  localparam integer GRP_E_W = 10;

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
  // The first symbol after a restart has no predecessor, so its product is
  // cleared after the multipliers rather than at their inputs. The flag comes
  // from the detector's symbol count and is kept off the multiplier paths.
  wire [       NC-1:0] car_fresh;
  wire                 c1_fresh = car_fresh[c1_car];
  wire [SIR_SMP_W-1:0] c1_prev_i = prev_rd[2*SIR_SMP_W-1:SIR_SMP_W];
  wire [SIR_SMP_W-1:0] c1_prev_q = prev_rd[SIR_SMP_W-1:0];
  wire [   PROD_W-1:0] c1_ii = $signed(c1_i) * $signed(c1_prev_i);
  wire [   PROD_W-1:0] c1_qq = $signed(c1_q) * $signed(c1_prev_q);
  wire [   PROD_W-1:0] c1_qi = $signed(c1_q) * $signed(c1_prev_i);
  wire [   PROD_W-1:0] c1_iq = $signed(c1_i) * $signed(c1_prev_q);
  wire [     PROD_W:0] c1_re = {c1_ii[PROD_W-1], c1_ii} + {c1_qq[PROD_W-1], c1_qq};
  wire [     PROD_W:0] c1_im = {c1_qi[PROD_W-1], c1_qi} - {c1_iq[PROD_W-1], c1_iq};

  reg                  c2_valid;
  reg  [SIR_CAR_W-1:0] c2_car;
  reg  [SIR_GEN_W-1:0] c2_gen;
  reg                  c2_fresh;
  reg  [     PROD_W:0] c2_re;
  reg  [     PROD_W:0] c2_im;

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
    c2_re    <= c1_fresh ? {(PROD_W + 1) {1'b0}} : c1_re;
    c2_im    <= c1_fresh ? {(PROD_W + 1) {1'b0}} : c1_im;
  end

  // --------------------------------------------------------------------------
  // c2 to c4: history window and lag groups
  // --------------------------------------------------------------------------
  wire                      c4_valid;
  wire [     SIR_CAR_W-1:0] c4_car;
  wire [     SIR_GEN_W-1:0] c4_gen;
  wire                      c4_up;
  wire                      c4_down;
  wire [  GROUPS*GRP_W-1:0] c4_grp_re;
  wire [  GROUPS*GRP_W-1:0] c4_grp_im;
  wire [GROUPS*GRP_E_W-1:0] c4_grp_energy;

  sir_fs_corr_window u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .c1_car          (c1_car),
      .c2_valid        (c2_valid),
      .c2_car          (c2_car),
      .c2_gen          (c2_gen),
      .c2_fresh        (c2_fresh),
      .c2_re           (c2_re),
      .c2_im           (c2_im),
      .c4_valid        (c4_valid),
      .c4_car          (c4_car),
      .c4_gen          (c4_gen),
      .c4_up           (c4_up),
      .c4_down         (c4_down),
      .c4_grp_re       (c4_grp_re),
      .c4_grp_im       (c4_grp_im),
      .c4_grp_energy   (c4_grp_energy)
  );

  // --------------------------------------------------------------------------
  // c4 to c8: metric, noise estimate and decision
  // --------------------------------------------------------------------------
  sir_fs_corr_detect u_detect (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .c4_valid        (c4_valid),
      .c4_car          (c4_car),
      .c4_gen          (c4_gen),
      .c4_up           (c4_up),
      .c4_down         (c4_down),
      .c4_grp_re       (c4_grp_re),
      .c4_grp_im       (c4_grp_im),
      .c4_grp_energy   (c4_grp_energy),
      .car_fresh       (car_fresh),
      .corr_valid      (corr_valid),
      .corr_car        (corr_car),
      .corr_full       (corr_full),
      .corr_above      (corr_above),
      .corr_near       (corr_near),
      .corr_peak       (corr_peak),
      .corr_score      (corr_score),
      .corr_peak_score (corr_peak_score)
  );

endmodule
