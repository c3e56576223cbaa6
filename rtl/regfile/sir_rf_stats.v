// ============================================================================
// sir_rf_stats.v : per-carrier counters, sticky bits, interrupt status
// ============================================================================

module sir_rf_stats (
    clk,
    rst_n,
    fs_evt_valid,
    fs_evt_car,
    fs_evt,
    hd_out_valid,
    hd_out_car,
    hd_out_ok,
    hd_out_mod,
    hd_out_ncorr,
    ob_frame_valid,
    ob_frame_car,
    ob_trunc_valid,
    ob_trunc_car,
    cr_slip_valid,
    cr_slip_car,
    fe_ovf_valid,
    fe_ovf_car,
    acq_ovf_valid,
    acq_ovf_car,
    acq_lol_valid,
    acq_lol_car,
    fs_skip_valid,
    fs_skip_car,
    cr_skip_valid,
    cr_skip_car,
    dm_skip_valid,
    dm_skip_car,
    eq_range_valid,
    eq_range_car,
    refused_valid,
    refused_car,
    cnt_clr_valid,
    cnt_clr_car,
    cnt_clr_mask,
    sticky_clr_valid,
    sticky_clr_car,
    sticky_clr_mask,
    int_clr_mask,
    cnt_flat,
    sticky_flat,
    int_status
);

  `include "sir_defs.vh"
  `include "sir_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire fs_evt_valid;
  input wire [SIR_CAR_W-1:0] fs_evt_car;
  input wire [SIR_FSE_W-1:0] fs_evt;
  input wire hd_out_valid;
  input wire [SIR_CAR_W-1:0] hd_out_car;
  input wire hd_out_ok;
  input wire [1:0] hd_out_mod;
  input wire [1:0] hd_out_ncorr;
  input wire ob_frame_valid;
  input wire [SIR_CAR_W-1:0] ob_frame_car;
  input wire ob_trunc_valid;
  input wire [SIR_CAR_W-1:0] ob_trunc_car;
  input wire cr_slip_valid;
  input wire [SIR_CAR_W-1:0] cr_slip_car;
  input wire fe_ovf_valid;
  input wire [SIR_CAR_W-1:0] fe_ovf_car;
  input wire acq_ovf_valid;
  input wire [SIR_CAR_W-1:0] acq_ovf_car;
  input wire acq_lol_valid;
  input wire [SIR_CAR_W-1:0] acq_lol_car;
  input wire fs_skip_valid;
  input wire [SIR_CAR_W-1:0] fs_skip_car;
  input wire cr_skip_valid;
  input wire [SIR_CAR_W-1:0] cr_skip_car;
  input wire dm_skip_valid;
  input wire [SIR_CAR_W-1:0] dm_skip_car;
  input wire eq_range_valid;
  input wire [SIR_CAR_W-1:0] eq_range_car;
  input wire refused_valid;
  input wire [SIR_CAR_W-1:0] refused_car;
  input wire cnt_clr_valid;
  input wire [SIR_CAR_W-1:0] cnt_clr_car;
  input wire [SIR_RF_CNT_ALL_NUM-1:0] cnt_clr_mask;
  input wire sticky_clr_valid;
  input wire [SIR_CAR_W-1:0] sticky_clr_car;
  input wire [6:0] sticky_clr_mask;
  input wire [6:0] int_clr_mask;
  output wire [SIR_NCAR*SIR_RF_CNT_ALL_NUM*32-1:0] cnt_flat;
  output wire [SIR_NCAR * 7-1:0] sticky_flat;
  output wire [6:0] int_status;

  localparam integer NC = SIR_NCAR;
  localparam integer NCNT = SIR_RF_CNT_ALL_NUM;
  localparam integer NEVT = SIR_RF_EVT_W;
  localparam integer CNT_W = 32;

  // --------------------------------------------------------------------------
  // Event register stage
  // --------------------------------------------------------------------------
  reg                 hdr_fail_e1;
  reg                 sof_miss_e1;
  reg [SIR_CAR_W-1:0] fs_evt_car_e1;
  reg                 corr_e1;
  reg [          1:0] ncorr_e1;
  reg [SIR_CAR_W-1:0] hd_car_e1;
  reg                 frame_e1;
  reg [SIR_CAR_W-1:0] frame_car_e1;
  reg                 trunc_e1;
  reg [SIR_CAR_W-1:0] trunc_car_e1;
  reg                 slip_e1;
  reg [SIR_CAR_W-1:0] slip_car_e1;
  reg                 fe_ovf_e1;
  reg [SIR_CAR_W-1:0] fe_ovf_car_e1;
  reg                 acq_ovf_e1;
  reg [SIR_CAR_W-1:0] acq_ovf_car_e1;
  reg                 lol_e1;
  reg [SIR_CAR_W-1:0] lol_car_e1;
  reg                 fs_skip_e1;
  reg [SIR_CAR_W-1:0] fs_skip_car_e1;
  reg                 cr_skip_e1;
  reg [SIR_CAR_W-1:0] cr_skip_car_e1;
  reg                 dm_skip_e1;
  reg [SIR_CAR_W-1:0] dm_skip_car_e1;
  reg                 eq_range_e1;
  reg [SIR_CAR_W-1:0] eq_range_car_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_fail_e1 <= 1'b0;
      sof_miss_e1 <= 1'b0;
      corr_e1     <= 1'b0;
      frame_e1    <= 1'b0;
      trunc_e1    <= 1'b0;
      slip_e1     <= 1'b0;
      fe_ovf_e1   <= 1'b0;
      acq_ovf_e1  <= 1'b0;
      lol_e1      <= 1'b0;
      fs_skip_e1  <= 1'b0;
      cr_skip_e1  <= 1'b0;
      dm_skip_e1  <= 1'b0;
      eq_range_e1 <= 1'b0;
    end else begin
      hdr_fail_e1 <= fs_evt_valid && fs_evt[SIR_FSE_HDR_FAIL];
      sof_miss_e1 <= fs_evt_valid && fs_evt[SIR_FSE_SOF_MISS];
      corr_e1     <= hd_out_valid && hd_out_ok && (hd_out_mod != SIR_MOD_RSVD);
      frame_e1    <= ob_frame_valid;
      trunc_e1    <= ob_trunc_valid;
      slip_e1     <= cr_slip_valid;
      fe_ovf_e1   <= fe_ovf_valid;
      acq_ovf_e1  <= acq_ovf_valid;
      lol_e1      <= acq_lol_valid;
      fs_skip_e1  <= fs_skip_valid;
      cr_skip_e1  <= cr_skip_valid;
      dm_skip_e1  <= dm_skip_valid;
      eq_range_e1 <= eq_range_valid;
    end
  end

  always @(posedge clk) begin
    fs_evt_car_e1   <= fs_evt_car;
    ncorr_e1        <= hd_out_ncorr;
    hd_car_e1       <= hd_out_car;
    frame_car_e1    <= ob_frame_car;
    trunc_car_e1    <= ob_trunc_car;
    slip_car_e1     <= cr_slip_car;
    fe_ovf_car_e1   <= fe_ovf_car;
    acq_ovf_car_e1  <= acq_ovf_car;
    lol_car_e1      <= acq_lol_car;
    fs_skip_car_e1  <= fs_skip_car;
    cr_skip_car_e1  <= cr_skip_car;
    dm_skip_car_e1  <= dm_skip_car;
    eq_range_car_e1 <= eq_range_car;
  end

  // --------------------------------------------------------------------------
  // Per-carrier increments and sets
  // --------------------------------------------------------------------------
  reg     [   2*NCNT-1:0] inc     [0:NC-1];
  reg     [     NEVT-1:0] set     [0:NC-1];
  reg     [     NEVT-1:0] set_any;
  integer                 k;
  reg     [SIR_CAR_W-1:0] kc;

  always @(*) begin
    set_any = {NEVT{1'b0}};
    for (k = 0; k < NC; k = k + 1) begin
      kc = k[SIR_CAR_W-1:0];
      inc[k] = {(2 * NCNT) {1'b0}};
      set[k] = {NEVT{1'b0}};

      inc[k][2*SIR_RF_CNT_FRAMES+:2] = {1'b0, frame_e1 && (frame_car_e1 == kc)};
      inc[k][2*SIR_RF_CNT_HDR_FAIL+:2] = {1'b0, hdr_fail_e1 && (fs_evt_car_e1 == kc)};
      inc[k][2*SIR_RF_CNT_HDR_CORR+:2] = (corr_e1 && (hd_car_e1 == kc)) ? ncorr_e1 : 2'd0;
      inc[k][2*SIR_RF_CNT_TRUNC+:2] = {1'b0, trunc_e1 && (trunc_car_e1 == kc)};
      inc[k][2*SIR_RF_CNT_SLIP+:2] = {1'b0, slip_e1 && (slip_car_e1 == kc)};
      inc[k][2*SIR_RF_CNT_SOF_MISS+:2] = {1'b0, sof_miss_e1 && (fs_evt_car_e1 == kc)};
      inc[k][2*SIR_RF_CNT_OVF+:2] = {1'b0, fe_ovf_e1 && (fe_ovf_car_e1 == kc)} +
          {1'b0, acq_ovf_e1 && (acq_ovf_car_e1 == kc)};
      inc[k][2*SIR_RF_CNT_SKIP+:2] = {1'b0, fs_skip_e1 && (fs_skip_car_e1 == kc)} +
          {1'b0, cr_skip_e1 && (cr_skip_car_e1 == kc)} +
          {1'b0, dm_skip_e1 && (dm_skip_car_e1 == kc)};
      inc[k][2*SIR_RF_CNT_EQ_RANGE+:2] = {1'b0, eq_range_e1 && (eq_range_car_e1 == kc)};

      set[k][SIR_RF_EVT_REFUSED] = refused_valid && (refused_car == kc);
      set[k][SIR_RF_EVT_OVF] = inc[k][2*SIR_RF_CNT_OVF+:2] != 2'd0;
      set[k][SIR_RF_EVT_TRUNC] = inc[k][2*SIR_RF_CNT_TRUNC];
      set[k][SIR_RF_EVT_LOL] = lol_e1 && (lol_car_e1 == kc);
      set[k][SIR_RF_EVT_HDR_FAIL] = inc[k][2*SIR_RF_CNT_HDR_FAIL];
      set[k][SIR_RF_EVT_SLIP] = inc[k][2*SIR_RF_CNT_SLIP];
      set[k][SIR_RF_EVT_SOF_MISS] = inc[k][2*SIR_RF_CNT_SOF_MISS];

      set_any = set_any | set[k];
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // A clear and an increment in one clock leave the counter at the increment.
  genvar gc;
  genvar gi;
  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_car
      localparam [SIR_CAR_W-1:0] CAR = gc;

      for (gi = 0; gi < NCNT; gi = gi + 1) begin : g_cnt
        reg  [CNT_W-1:0] count_q;
        wire [  CNT_W:0] count_sum = {1'b0, count_q} + {{(CNT_W - 1) {1'b0}}, inc[gc][2*gi+:2]};
        wire             clear = cnt_clr_valid && (cnt_clr_car == CAR) && cnt_clr_mask[gi];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= {CNT_W{1'b0}};
          end else if (clear) begin
            count_q <= {{(CNT_W - 2) {1'b0}}, inc[gc][2*gi+:2]};
          end else if (count_sum[CNT_W]) begin
            count_q <= {CNT_W{1'b1}};
          end else begin
            count_q <= count_sum[CNT_W-1:0];
          end
        end

        assign cnt_flat[(gc*NCNT+gi)*CNT_W+:CNT_W] = count_q;
      end

      // sticky bits, a set wins over a clear
      reg [NEVT-1:0] sticky_q;
      wire [NEVT-1:0] sticky_clr =
          (sticky_clr_valid && (sticky_clr_car == CAR)) ? sticky_clr_mask : {NEVT{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sticky_q <= {NEVT{1'b0}};
        end else begin
          sticky_q <= (sticky_q & ~sticky_clr) | set[gc];
        end
      end

      assign sticky_flat[gc*NEVT+:NEVT] = sticky_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Interrupt status
  // --------------------------------------------------------------------------
  reg [NEVT-1:0] int_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= {NEVT{1'b0}};
    end else begin
      int_status_q <= (int_status_q & ~int_clr_mask) | set_any;
    end
  end

  assign int_status = int_status_q;

endmodule
