// ============================================================================
// sir_filter_engine.v : shared half-band, compensator and RRC engine
// ============================================================================

module sir_filter_engine (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    cic_valid,
    cic_tag,
    cic_data,
    acq_room,
    tim_mode_valid,
    tim_mode_car,
    tim_mode_gen,
    tim_mode_burst,
    tim_mode_wide,
    fe_valid,
    fe_ready,
    fe_tag,
    fe_i,
    fe_q,
    fe_last,
    fe_start_valid,
    fe_start_car,
    fe_start_gen,
    fe_ovf_valid,
    fe_ovf_car
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"
  `include "sir_fe_tables.vh"

  localparam integer HB_CTX_W = (SIR_FE_HB_TAPS - 2) * SIR_FE_CPX_W + SIR_FE_SAT_HIST +
      SIR_FE_SAT_CNT_W;
  localparam integer COMP_CTX_W = (SIR_FE_COMP_TAPS - 1) * SIR_FE_CPX_W;
  localparam integer RRC_CTX_W = (SIR_FE_RRC_TAPS - 1) * SIR_FE_CPX_W;
  localparam integer RRC_SET_W = SIR_FE_RRC_UNIQUE * SIR_FE_COEF_W;

  input wire clk;
  input wire rst_n;
  input wire [SIR_NCAR*SIR_CFG_W-1:0] rf_cfg;
  input wire [SIR_NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire cic_valid;
  input wire [SIR_TAG_W-1:0] cic_tag;
  input wire [4*SIR_CIC_W-1:0] cic_data;
  input wire [SIR_NCAR-1:0] acq_room;
  input wire tim_mode_valid;
  input wire [SIR_CAR_W-1:0] tim_mode_car;
  input wire [SIR_GEN_W-1:0] tim_mode_gen;
  input wire [SIR_BURST_CNT_W-1:0] tim_mode_burst;
  input wire tim_mode_wide;
  output wire fe_valid;
  input wire fe_ready;
  output wire [SIR_TAG_W-1:0] fe_tag;
  output wire [SIR_SMP_W-1:0] fe_i;
  output wire [SIR_SMP_W-1:0] fe_q;
  output wire fe_last;
  output wire fe_start_valid;
  output wire [SIR_CAR_W-1:0] fe_start_car;
  output wire [SIR_GEN_W-1:0] fe_start_gen;
  output wire fe_ovf_valid;
  output wire [SIR_CAR_W-1:0] fe_ovf_car;

  // ==========================================================================
  // Nets
  // ==========================================================================
  // The engine steps while its output register is empty or taken. Each
  // filter and store forms the step itself from fe_ready and out_valid_q,
  // so that the step never passes a laid-out unit from input to output.
  reg                              out_valid_q;
  wire                             adv = fe_ready || !out_valid_q;

  wire                             res_valid;
  wire [            SIR_CAR_W-1:0] res_car;
  wire                             rd_valid;
  wire [            SIR_CAR_W-1:0] rd_car;
  wire [         SIR_FE_BUF_W-1:0] rd_data;
  wire [SIR_NCAR*SIR_FE_PTR_W-1:0] avail;
  wire [             SIR_NCAR-1:0] coef_ok;

  wire                             iss_valid;
  wire [        SIR_FE_INFO_W-1:0] iss_info;
  wire [                      7:0] iss_satth;
  wire                             want_ctx;
  wire                             want_coef;
  wire [            SIR_CAR_W-1:0] want_car;
  wire [            SIR_GEN_W-1:0] want_gen;
  wire                             want_wide;
  wire                             commit_ctx;
  wire                             commit_coef;
  wire [                      2:0] ctx_ready;

  wire                             hb_valid;
  wire [        SIR_FE_INFO_W-1:0] hb_info;
  wire [         SIR_FE_CPX_W-1:0] hb_data;
  wire                             comp_valid;
  wire [        SIR_FE_INFO_W-1:0] comp_info;
  wire [         SIR_FE_CPX_W-1:0] comp_data;
  wire                             rrc_valid;
  wire [        SIR_FE_INFO_W-1:0] rrc_info;
  wire [         SIR_FE_CPX_W-1:0] rrc_data;

  wire                             hb_old_valid;
  wire [            SIR_CAR_W-1:0] hb_old_car;
  wire [            SIR_GEN_W-1:0] hb_old_gen;
  wire [             HB_CTX_W-1:0] hb_old;
  wire [             HB_CTX_W-1:0] hb_shadow;
  wire                             comp_old_valid;
  wire [            SIR_CAR_W-1:0] comp_old_car;
  wire [            SIR_GEN_W-1:0] comp_old_gen;
  wire [           COMP_CTX_W-1:0] comp_old;
  wire [           COMP_CTX_W-1:0] comp_shadow;
  wire                             rrc_old_valid;
  wire [            SIR_CAR_W-1:0] rrc_old_car;
  wire [            SIR_GEN_W-1:0] rrc_old_gen;
  wire [            RRC_CTX_W-1:0] rrc_old;
  wire [            RRC_CTX_W-1:0] rrc_shadow;
  wire                             coef_swap_sel;
  wire [            RRC_SET_W-1:0] coef_active;
  wire [            RRC_SET_W-1:0] coef_shadow;
  wire [                      2:0] ctx_locked;
  wire [                      2:0] ctx_pending;
  wire                             coef_locked;
  wire                             coef_pending;

  // ==========================================================================
  // Input buffer and scheduler
  // ==========================================================================
  sir_fe_inbuf u_inbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .cic_valid       (cic_valid),
      .cic_tag         (cic_tag),
      .cic_data        (cic_data),
      .res_valid       (res_valid),
      .res_car         (res_car),
      .rd_valid        (rd_valid),
      .rd_car          (rd_car),
      .rd_data         (rd_data),
      .avail           (avail),
      .ovf_valid       (fe_ovf_valid),
      .ovf_car         (fe_ovf_car)
  );

  sir_fe_sched u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .adv             (adv),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .acq_room        (acq_room),
      .tim_mode_valid  (tim_mode_valid),
      .tim_mode_car    (tim_mode_car),
      .tim_mode_gen    (tim_mode_gen),
      .tim_mode_burst  (tim_mode_burst),
      .tim_mode_wide   (tim_mode_wide),
      .avail           (avail),
      .coef_ok         (coef_ok),
      .ctx_ready       (ctx_ready[0] && !ctx_pending[1] && !ctx_pending[2]),
      .ctx_locked      (ctx_locked[1] || ctx_locked[2]),
      .coef_ready      (!coef_pending),
      .coef_locked     (coef_locked),
      .res_valid       (res_valid),
      .res_car         (res_car),
      .rd_valid        (rd_valid),
      .rd_car          (rd_car),
      .iss_valid       (iss_valid),
      .iss_info        (iss_info),
      .iss_satth       (iss_satth),
      .want_ctx        (want_ctx),
      .want_coef       (want_coef),
      .want_car        (want_car),
      .want_gen        (want_gen),
      .want_wide       (want_wide),
      .commit_ctx      (commit_ctx),
      .commit_coef     (commit_coef),
      .fe_start_valid  (fe_start_valid),
      .fe_start_car    (fe_start_car),
      .fe_start_gen    (fe_start_gen)
  );

  // ==========================================================================
  // Filters
  // ==========================================================================
  sir_fe_halfband u_halfband (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine_ready (fe_ready),
      .engine_valid (out_valid_q),
      .in_valid     (iss_valid),
      .in_info      (iss_info),
      .in_satth     (iss_satth),
      .in_pair      (rd_data),
      .ctx_old_valid(hb_old_valid),
      .ctx_old_car  (hb_old_car),
      .ctx_old_gen  (hb_old_gen),
      .ctx_old      (hb_old),
      .ctx_shadow   (hb_shadow),
      .out_valid    (hb_valid),
      .out_info     (hb_info),
      .out_data     (hb_data)
  );

  sir_fe_comp u_comp (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine_ready (fe_ready),
      .engine_valid (out_valid_q),
      .in_valid     (hb_valid),
      .in_info      (hb_info),
      .in_data      (hb_data),
      .ctx_old_valid(comp_old_valid),
      .ctx_old_car  (comp_old_car),
      .ctx_old_gen  (comp_old_gen),
      .ctx_old      (comp_old),
      .ctx_shadow   (comp_shadow),
      .out_valid    (comp_valid),
      .out_info     (comp_info),
      .out_data     (comp_data)
  );

  sir_fe_rrc u_rrc (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine_ready (fe_ready),
      .engine_valid (out_valid_q),
      .in_valid     (comp_valid),
      .in_info      (comp_info),
      .in_data      (comp_data),
      .ctx_old_valid(rrc_old_valid),
      .ctx_old_car  (rrc_old_car),
      .ctx_old_gen  (rrc_old_gen),
      .ctx_old      (rrc_old),
      .ctx_shadow   (rrc_shadow),
      .coef_swap_sel(coef_swap_sel),
      .coef_active  (coef_active),
      .coef_shadow  (coef_shadow),
      .out_valid    (rrc_valid),
      .out_info     (rrc_info),
      .out_data     (rrc_data)
  );

  // ==========================================================================
  // Context and coefficient stores
  // ==========================================================================
  sir_fe_ctx #(
      .CTX_W    (HB_CTX_W),
      .WORD_LOG2(0)
  ) u_ctx_hb (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .want_valid      (want_ctx),
      .want_car        (want_car),
      .want_gen        (want_gen),
      .commit          (commit_ctx),
      .ready           (ctx_ready[0]),
      .engine_ready    (fe_ready),
      .engine_valid    (out_valid_q),
      .in_valid        (iss_valid),
      .in_car          (iss_info[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W]),
      .in_gen          (iss_info[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W]),
      .old_valid       (hb_old_valid),
      .old_car         (hb_old_car),
      .old_gen         (hb_old_gen),
      .old_ctx         (hb_old),
      .shadow_ctx      (hb_shadow),
      .locked          (ctx_locked[0]),
      .pending         (ctx_pending[0])
  );

  sir_fe_ctx #(
      .CTX_W    (COMP_CTX_W),
      .WORD_LOG2(0)
  ) u_ctx_comp (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .want_valid      (want_ctx),
      .want_car        (want_car),
      .want_gen        (want_gen),
      .commit          (commit_ctx),
      .ready           (ctx_ready[1]),
      .engine_ready    (fe_ready),
      .engine_valid    (out_valid_q),
      .in_valid        (hb_valid),
      .in_car          (hb_info[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W]),
      .in_gen          (hb_info[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W]),
      .old_valid       (comp_old_valid),
      .old_car         (comp_old_car),
      .old_gen         (comp_old_gen),
      .old_ctx         (comp_old),
      .shadow_ctx      (comp_shadow),
      .locked          (ctx_locked[1]),
      .pending         (ctx_pending[1])
  );

  sir_fe_ctx #(
      .CTX_W    (RRC_CTX_W),
      .WORD_LOG2(2)
  ) u_ctx_rrc (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .want_valid      (want_ctx),
      .want_car        (want_car),
      .want_gen        (want_gen),
      .commit          (commit_ctx),
      .ready           (ctx_ready[2]),
      .engine_ready    (fe_ready),
      .engine_valid    (out_valid_q),
      .in_valid        (comp_valid),
      .in_car          (comp_info[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W]),
      .in_gen          (comp_info[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W]),
      .old_valid       (rrc_old_valid),
      .old_car         (rrc_old_car),
      .old_gen         (rrc_old_gen),
      .old_ctx         (rrc_old),
      .shadow_ctx      (rrc_shadow),
      .locked          (ctx_locked[2]),
      .pending         (ctx_pending[2])
  );

  sir_fe_coef u_coef (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .coef_ok         (coef_ok),
      .want_valid      (want_coef),
      .want_car        (want_car),
      .want_gen        (want_gen),
      .want_wide       (want_wide),
      .commit          (commit_coef),
      .engine_ready    (fe_ready),
      .engine_valid    (out_valid_q),
      .swap_sel        (coef_swap_sel),
      .active          (coef_active),
      .shadow          (coef_shadow),
      .locked          (coef_locked),
      .pending         (coef_pending)
  );

  // ==========================================================================
  // Output stage
  // ==========================================================================
  // Samples of a restarted carrier still in the filters are dropped here.
  reg [SIR_TAG_W-1:0] out_tag_q;
  reg [SIR_FE_CPX_W-1:0] out_data_q;
  reg out_last_q;

  wire [SIR_CAR_W-1:0] rrc_car = rrc_info[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] rrc_gen = rrc_info[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W];
  wire rrc_current = rrc_valid && (rf_gen[rrc_car*SIR_GEN_W+:SIR_GEN_W] == rrc_gen) &&
      !(rf_restart_valid && (rf_restart_car == rrc_car));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_tag_q   <= {SIR_TAG_W{1'b0}};
    end else if (adv) begin
      out_valid_q <= rrc_current;
      out_last_q <= rrc_current && rrc_info[SIR_FE_INFO_LAST];
      out_tag_q <= {SIR_TAG_W{1'b0}};
      out_tag_q[SIR_TAG_CAR_LSB+:SIR_CAR_W] <= rrc_car;
      out_tag_q[SIR_TAG_GEN_LSB+:SIR_GEN_W] <= rrc_gen;
      out_tag_q[SIR_TAG_SAT] <= rrc_info[SIR_FE_INFO_SAT];
      out_tag_q[SIR_TAG_RETUNE] <= rrc_info[SIR_FE_INFO_RETUNE];
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      out_data_q <= rrc_data;
    end
  end

  assign fe_valid = out_valid_q;
  assign fe_tag   = out_tag_q;
  assign fe_i     = out_data_q[SIR_SMP_W-1:0];
  assign fe_q     = out_data_q[SIR_FE_CPX_W-1:SIR_SMP_W];
  assign fe_last  = out_last_q;

  wire unused_info = ^{rrc_info[SIR_FE_INFO_WIDE], rrc_info[SIR_FE_INFO_CLS_LSB+:2], ctx_locked[0],
                      ctx_pending[0], ctx_ready[2:1]};

endmodule
