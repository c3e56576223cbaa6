// ============================================================================
// sir_cr_pipeline.v : carrier-recovery annotations, output and write-back
// ============================================================================

module sir_cr_pipeline (
    clk,
    rst_n,
    rf_restart_valid,
    rf_restart_car,
    valid_s1,
    ann_s1,
    car_s3,
    theta_next_s3,
    freq_next_s3,
    metric_next_s3,
    amp_next_s3,
    lock_next_s3,
    lost_next_s3,
    valid_s3,
    lost_s3,
    sof_start_s3,
    z_i_s6,
    z_q_s6,
    known_point_s6,
    point_s6,
    pd_s6,
    known_s6,
    acc_i_s6,
    acc_q_s6,
    err_s7,
    level_s7,
    acc_i_s7,
    acc_q_s7,
    block_valid_s7,
    car_s7,
    mod_next_s7,
    bsat_s7,
    ctx_we,
    ctx_wr_car,
    ctx_wr,
    freq_wr,
    lock_wr,
    seq_wr,
    cr_valid,
    cr_tag,
    cr_kind,
    cr_index,
    cr_mod,
    cr_last,
    cr_discard,
    cr_slip,
    cr_lost,
    cr_fb_phase,
    cr_fb_dd,
    cr_fb_mod
);

  `include "sir_defs.vh"
  `include "sir_functions.vh"
  `include "sir_cr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire valid_s1;
  input wire [SIR_CR_ANN_W-1:0] ann_s1;
  input wire [SIR_CAR_W-1:0] car_s3;
  input wire [SIR_CR_THETA_W-1:0] theta_next_s3;
  input wire [SIR_CR_FRQ_W-1:0] freq_next_s3;
  input wire [SIR_CR_MET_W-1:0] metric_next_s3;
  input wire [SIR_CR_MET_W-1:0] amp_next_s3;
  input wire lock_next_s3;
  input wire lost_next_s3;
  output wire valid_s3;
  output wire lost_s3;
  output wire sof_start_s3;
  input wire [SIR_SMP_W-1:0] z_i_s6;
  input wire [SIR_SMP_W-1:0] z_q_s6;
  output wire [2:0] known_point_s6;
  output wire [2:0] point_s6;
  output wire pd_s6;
  output wire known_s6;
  output wire [SIR_CR_ACC_W-1:0] acc_i_s6;
  output wire [SIR_CR_ACC_W-1:0] acc_q_s6;
  input wire [SIR_CR_ERR_W-1:0] err_s7;
  input wire [SIR_CR_ERR_W-1:0] level_s7;
  input wire [SIR_CR_ACC_W-1:0] acc_i_s7;
  input wire [SIR_CR_ACC_W-1:0] acc_q_s7;
  output wire block_valid_s7;
  output wire [SIR_CAR_W-1:0] car_s7;
  output wire [1:0] mod_next_s7;
  output wire bsat_s7;
  output wire ctx_we;
  output wire [SIR_CAR_W-1:0] ctx_wr_car;
  output wire [SIR_CR_CX_W-1:0] ctx_wr;
  output wire [SIR_FREQ_W-1:0] freq_wr;
  output wire lock_wr;
  output wire [SIR_SEQ_W-1:0] seq_wr;
  output reg cr_valid;
  output reg [SIR_TAG_W-1:0] cr_tag;
  output reg [SIR_KIND_W-1:0] cr_kind;
  output reg [SIR_INDEX_W-1:0] cr_index;
  output reg [1:0] cr_mod;
  output reg cr_last;
  output reg cr_discard;
  output reg cr_slip;
  output reg cr_lost;
  output reg [SIR_PHASE_W-1:0] cr_fb_phase;
  output reg cr_fb_dd;
  output reg [1:0] cr_fb_mod;

  // ==========================================================================
  // Pipeline of the symbol annotations, stages 2 to 7
  // ==========================================================================
  reg [7:2] valid_d;
  reg [SIR_CR_ANN_W-1:0] ann_d[2:7];
  reg [SIR_CAR_W-1:0] car_d[4:7];
  reg [SIR_CR_THETA_W-1:0] theta_d[4:7];
  reg [SIR_CR_FRQ_W-1:0] freq_d[4:7];
  reg [SIR_CR_MET_W-1:0] metric_d[4:7];
  reg [SIR_CR_MET_W-1:0] amp_d[4:7];
  reg lock_d[4:7];
  reg lost_d[4:7];

  wire [6:2] live_d;

  genvar g;

  generate
    for (g = 2; g <= 6; g = g + 1) begin : g_live
      wire [SIR_CAR_W-1:0] car = ann_d[g][SIR_CR_ANN_TAG+SIR_TAG_CAR_LSB+:SIR_CAR_W];

      assign live_d[g] = valid_d[g] && !restarted(rf_restart_valid, rf_restart_car, car);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= 6'd0;
    end else begin
      valid_d <= {live_d, valid_s1};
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
    amp_d[4]    <= amp_next_s3;
    lock_d[4]   <= lock_next_s3;
    lost_d[4]   <= lost_next_s3;
    for (j = 5; j <= 7; j = j + 1) begin
      car_d[j]    <= car_d[j-1];
      theta_d[j]  <= theta_d[j-1];
      freq_d[j]   <= freq_d[j-1];
      metric_d[j] <= metric_d[j-1];
      amp_d[j]    <= amp_d[j-1];
      lock_d[j]   <= lock_d[j-1];
      lost_d[j]   <= lost_d[j-1];
    end
  end

  assign valid_s3     = valid_d[3];
  assign lost_s3      = ann_d[3][SIR_CR_ANN_LOST];
  assign sof_start_s3 = ann_d[3][SIR_CR_ANN_SOF_START];

  // ==========================================================================
  // Stage 5, output
  // ==========================================================================
  wire [SIR_CR_ANN_W-1:0] ann_s5 = ann_d[5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_valid <= 1'b0;
    end else begin
      cr_valid <= live_d[5];
    end
  end

  always @(posedge clk) begin
    cr_tag      <= ann_s5[SIR_CR_ANN_TAG+:SIR_TAG_W];
    cr_kind     <= ann_s5[SIR_CR_ANN_KIND+:SIR_KIND_W];
    cr_index    <= ann_s5[SIR_CR_ANN_INDEX+:SIR_INDEX_W];
    cr_mod      <= ann_s5[SIR_CR_ANN_MOD+:2];
    cr_last     <= ann_s5[SIR_CR_ANN_LAST];
    cr_discard  <= ann_s5[SIR_CR_ANN_DISCARD];
    cr_slip     <= ann_s5[SIR_CR_ANN_SLIP];
    cr_lost     <= lost_d[5];
    cr_fb_phase <= ann_s5[SIR_CR_ANN_FB_PHASE+:SIR_PHASE_W];
    cr_fb_dd    <= ann_s5[SIR_CR_ANN_KNOWN] || ann_s5[SIR_CR_ANN_DECIDE];
    cr_fb_mod   <= ann_s5[SIR_CR_ANN_SYM_MOD+:2];
  end

  // ==========================================================================
  // Stage 6, decision, phase detector and block sum
  // ==========================================================================
  wire [SIR_CR_ANN_W-1:0] ann_s6 = ann_d[6];

  sir_cr_slicer u_slicer (
      .z_i   (z_i_s6),
      .z_q   (z_q_s6),
      .mode  (ann_s6[SIR_CR_ANN_SYM_MOD+:2]),
      .parity(ann_s6[SIR_CR_ANN_PARITY]),
      .point (point_s6)
  );

  assign known_point_s6 = ann_s6[SIR_CR_ANN_POINT+:3];
  assign pd_s6          = ann_s6[SIR_CR_ANN_PD];
  assign known_s6       = ann_s6[SIR_CR_ANN_KNOWN];
  assign acc_i_s6       = ann_s6[SIR_CR_ANN_ACC_I+:SIR_CR_ACC_W];
  assign acc_q_s6       = ann_s6[SIR_CR_ANN_ACC_Q+:SIR_CR_ACC_W];

  // --------------------------------------------------------------------------
  // Header error check, 256 * abs(E) < tan * L for each modulation
  // --------------------------------------------------------------------------
  localparam integer TAN_W = SIR_CR_HDR_TAN_W;
  localparam integer HCMP_W = SIR_CR_HACC_W + TAN_W;
  localparam [TAN_W-1:0] TAN_8PSK = SIR_CR_HDR_TAN_8PSK[TAN_W-1:0];
  localparam [TAN_W-1:0] TAN_QPSK = SIR_CR_HDR_TAN_QPSK[TAN_W-1:0];
  localparam [TAN_W-1:0] TAN_BPSK = SIR_CR_HDR_TAN_BPSK[TAN_W-1:0];

  wire [SIR_CR_HACC_W-1:0] hacc_e_s6 = ann_s6[SIR_CR_ANN_HACC_E+:SIR_CR_HACC_W];
  wire [SIR_CR_HACC_W-1:0] hacc_l_s6 = ann_s6[SIR_CR_ANN_HACC_L+:SIR_CR_HACC_W];
  wire [SIR_CR_HACC_W-1:0] hacc_e_mag_s6 = hacc_e_s6[SIR_CR_HACC_W-1] ? -hacc_e_s6 : hacc_e_s6;
  wire [HCMP_W-1:0] hdr_err_s6 = {1'b0, hacc_e_mag_s6, 8'd0};
  wire [HCMP_W-1:0] hdr_level_s6 = {{TAN_W{1'b0}}, hacc_l_s6};
  wire [HCMP_W-1:0] limit_8psk_s6 = hdr_level_s6 * TAN_8PSK;
  wire [HCMP_W-1:0] limit_qpsk_s6 = hdr_level_s6 * TAN_QPSK;
  wire [HCMP_W-1:0] limit_bpsk_s6 = hdr_level_s6 * TAN_BPSK;
  reg [2:0] hbad_s7;

  // the strict compares fail a header with no level at all
  always @(posedge clk) begin
    hbad_s7[2] <= !(hdr_err_s6 < limit_8psk_s6);
    hbad_s7[1] <= !(hdr_err_s6 < limit_qpsk_s6);
    hbad_s7[0] <= !(hdr_err_s6 < limit_bpsk_s6);
  end

  // ==========================================================================
  // Stage 7, write-back
  // ==========================================================================
  wire [SIR_CR_ANN_W-1:0] ann_s7 = ann_d[7];

  assign ctx_we = valid_d[7] && !restarted(rf_restart_valid, rf_restart_car, car_d[7]);
  assign ctx_wr_car = car_d[7];
  assign freq_wr = freq_d[7][SIR_CR_FRQ_W-1-:SIR_FREQ_W];
  assign lock_wr = lock_d[7];
  assign seq_wr = ann_s7[SIR_CR_ANN_TAG+SIR_TAG_SEQ_LSB+:SIR_SEQ_W];
  assign ctx_wr = {
    ann_s7[SIR_CR_ANN_ORDER+:SIR_INDEX_W],
    hbad_s7,
    ann_s7[SIR_CR_ANN_HACC_L+:SIR_CR_HACC_W],
    ann_s7[SIR_CR_ANN_HACC_E+:SIR_CR_HACC_W],
    ann_s7[SIR_CR_ANN_DROP],
    ann_s7[SIR_CR_ANN_COAST],
    ann_s7[SIR_CR_ANN_SLIP],
    lost_d[7],
    lock_d[7],
    amp_d[7],
    metric_d[7],
    ann_s7[SIR_CR_ANN_DUE+:2],
    ann_s7[SIR_CR_ANN_BSAT],
    acc_q_s7,
    acc_i_s7,
    ann_s7[SIR_CR_ANN_MOD_NEXT+:2],
    ann_s7[SIR_CR_ANN_HOLD],
    ann_s7[SIR_CR_ANN_ACTIVE],
    ann_s7[SIR_CR_ANN_SYM_MOD+:2],
    ann_s7[SIR_CR_ANN_PD],
    level_s7,
    err_s7,
    freq_d[7],
    theta_d[7]
  };

  // the block estimate drops a restarted carrier at its own input
  assign block_valid_s7 = valid_d[7] && ann_s7[SIR_CR_ANN_BLOCK_END];
  assign car_s7 = car_d[7];
  assign mod_next_s7 = ann_s7[SIR_CR_ANN_MOD_NEXT+:2];
  assign bsat_s7 = ann_s7[SIR_CR_ANN_BSAT];

endmodule
