// ============================================================================
// sir_acq_ctrl.v : symbol queue, issue and acquisition control
// ============================================================================

module sir_acq_ctrl (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    tim_valid,
    tim_tag,
    tim_i,
    tim_q,
    tim_bend_valid,
    tim_bend_car,
    tim_bend_gen,
    fe_start_valid,
    fe_start_car,
    fe_start_gen,
    acq_room,
    acq_state,
    acq_mode_valid,
    acq_mode_car,
    acq_mode_gen,
    acq_mode_seq,
    acq_mode,
    iss_valid,
    iss_tag,
    iss_mid_i,
    iss_mid_q,
    iss_on_i,
    iss_on_q,
    fs_bar_valid,
    fs_bar_car,
    fs_bar_gen,
    fs_bar_seq,
    fs_bar_free,
    fs_rel_valid,
    fs_rel_car,
    fs_rel_gen,
    acq_pass_valid,
    acq_pass_car,
    acq_pass_gen,
    acq_pass_seq,
    fs_evt_valid,
    fs_evt_car,
    fs_evt_gen,
    fs_evt,
    fs_evt_seq,
    cr_lock,
    cr_lock_seq,
    acq_clr_valid,
    acq_clr_car,
    acq_clr_gen,
    acq_ovf_valid,
    acq_ovf_car,
    acq_lol_valid,
    acq_lol_car
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer SW = SIR_SMP_W;
  localparam integer REGION_LOG2 = 7;
  localparam integer PTR_W = REGION_LOG2 + 1;
  localparam integer ADDR_W = SIR_CAR_W + REGION_LOG2;
  localparam integer ENTRY_W = 4 * SW + 2;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire tim_valid;
  input wire [SIR_TAG_W-1:0] tim_tag;
  input wire [SW-1:0] tim_i;
  input wire [SW-1:0] tim_q;
  input wire tim_bend_valid;
  input wire [SIR_CAR_W-1:0] tim_bend_car;
  input wire [SIR_GEN_W-1:0] tim_bend_gen;
  input wire fe_start_valid;
  input wire [SIR_CAR_W-1:0] fe_start_car;
  input wire [SIR_GEN_W-1:0] fe_start_gen;
  output wire [NC-1:0] acq_room;
  output wire [NC*SIR_ACQ_W-1:0] acq_state;
  output wire acq_mode_valid;
  output wire [SIR_CAR_W-1:0] acq_mode_car;
  output wire [SIR_GEN_W-1:0] acq_mode_gen;
  output wire [SIR_SEQ_W-1:0] acq_mode_seq;
  output wire [SIR_MODE_W-1:0] acq_mode;
  output wire iss_valid;
  output wire [SIR_TAG_W-1:0] iss_tag;
  output wire [SW-1:0] iss_mid_i;
  output wire [SW-1:0] iss_mid_q;
  output wire [SW-1:0] iss_on_i;
  output wire [SW-1:0] iss_on_q;
  input wire fs_bar_valid;
  input wire [SIR_CAR_W-1:0] fs_bar_car;
  input wire [SIR_GEN_W-1:0] fs_bar_gen;
  input wire [SIR_SEQ_W-1:0] fs_bar_seq;
  input wire fs_bar_free;
  input wire fs_rel_valid;
  input wire [SIR_CAR_W-1:0] fs_rel_car;
  input wire [SIR_GEN_W-1:0] fs_rel_gen;
  output wire acq_pass_valid;
  output wire [SIR_CAR_W-1:0] acq_pass_car;
  output wire [SIR_GEN_W-1:0] acq_pass_gen;
  output wire [SIR_SEQ_W-1:0] acq_pass_seq;
  input wire fs_evt_valid;
  input wire [SIR_CAR_W-1:0] fs_evt_car;
  input wire [SIR_GEN_W-1:0] fs_evt_gen;
  input wire [SIR_FSE_W-1:0] fs_evt;
  input wire [SIR_SEQ_W-1:0] fs_evt_seq;
  input wire [NC-1:0] cr_lock;
  input wire [NC*SIR_SEQ_W-1:0] cr_lock_seq;
  output wire acq_clr_valid;
  output wire [SIR_CAR_W-1:0] acq_clr_car;
  output wire [SIR_GEN_W-1:0] acq_clr_gen;
  output wire acq_ovf_valid;
  output wire [SIR_CAR_W-1:0] acq_ovf_car;
  output wire acq_lol_valid;
  output wire [SIR_CAR_W-1:0] acq_lol_car;

  // ==========================================================================
  // Symbol queue
  // ==========================================================================
  wire [NC*PTR_W-1:0] wr_ptr;
  wire [NC*PTR_W-1:0] rd_ptr;
  wire [      NC-1:0] rd_ahead;
  wire                rd_en;
  wire [  ADDR_W-1:0] rd_addr;
  wire [ ENTRY_W-1:0] rd_data;

  sir_acq_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .tim_valid       (tim_valid),
      .tim_tag         (tim_tag),
      .tim_i           (tim_i),
      .tim_q           (tim_q),
      .tim_bend_valid  (tim_bend_valid),
      .tim_bend_car    (tim_bend_car),
      .tim_bend_gen    (tim_bend_gen),
      .fe_start_valid  (fe_start_valid),
      .fe_start_car    (fe_start_car),
      .fe_start_gen    (fe_start_gen),
      .rd_ptr          (rd_ptr),
      .rd_ahead        (rd_ahead),
      .rd_en           (rd_en),
      .rd_addr         (rd_addr),
      .rd_data         (rd_data),
      .wr_ptr          (wr_ptr),
      .room            (acq_room),
      .ovf_valid       (acq_ovf_valid),
      .ovf_car         (acq_ovf_car)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================
  sir_acq_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .wr_ptr          (wr_ptr),
      .rd_ptr          (rd_ptr),
      .rd_ahead        (rd_ahead),
      .rd_en           (rd_en),
      .rd_addr         (rd_addr),
      .rd_data         (rd_data),
      .fs_bar_valid    (fs_bar_valid),
      .fs_bar_car      (fs_bar_car),
      .fs_bar_gen      (fs_bar_gen),
      .fs_bar_seq      (fs_bar_seq),
      .fs_bar_free     (fs_bar_free),
      .fs_rel_valid    (fs_rel_valid),
      .fs_rel_car      (fs_rel_car),
      .fs_rel_gen      (fs_rel_gen),
      .iss_valid       (iss_valid),
      .iss_tag         (iss_tag),
      .iss_mid_i       (iss_mid_i),
      .iss_mid_q       (iss_mid_q),
      .iss_on_i        (iss_on_i),
      .iss_on_q        (iss_on_q),
      .pass_valid      (acq_pass_valid),
      .pass_car        (acq_pass_car),
      .pass_gen        (acq_pass_gen),
      .pass_seq        (acq_pass_seq)
  );

  // ==========================================================================
  // State machines
  // ==========================================================================
  wire [SIR_CAR_W-1:0] iss_car = iss_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire evt_live = fs_evt_valid && (rf_gen[fs_evt_car*SIR_GEN_W+:SIR_GEN_W] == fs_evt_gen);
  wire [SIR_SEQ_W-1:0] iss_seq = iss_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W];
  wire [SIR_GEN_W-1:0] iss_gen = iss_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];

  // symbols counted by the state machines leave out a stale one
  wire iss_live = iss_valid && (rf_gen[iss_car*SIR_GEN_W+:SIR_GEN_W] == iss_gen) &&
                  !(rf_restart_valid && rf_restart_car == iss_car);

  wire [NC-1:0] clr_req;
  wire [NC-1:0] lol_req;
  wire [NC-1:0] mode_req;
  wire [NC*SIR_MODE_W-1:0] mode_all;
  wire [NC*SIR_SEQ_W-1:0] mode_seq_all;

  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_fsm
      wire [SIR_CFG_W-1:0] cfg = rf_cfg[g*SIR_CFG_W+:SIR_CFG_W];

      sir_acq_fsm u_fsm (
          .clk        (clk),
          .rst_n      (rst_n),
          .clear      (rf_restart_valid && rf_restart_car == g),
          .enable     (cfg[SIR_CFG_ENABLE]),
          .evt_valid  (evt_live && fs_evt_car == g),
          .evt        (fs_evt),
          .evt_seq    (fs_evt_seq),
          .sym_valid  (iss_live && iss_car == g),
          .sym_sat    (iss_tag[SIR_TAG_SAT]),
          .sym_seq    (iss_seq),
          .cr_lock    (cr_lock[g]),
          .cr_lock_seq(cr_lock_seq[g*SIR_SEQ_W+:SIR_SEQ_W]),
          .ovf        (acq_ovf_valid && acq_ovf_car == g),
          .cfg_trkhdr (cfg[SIR_CFG_TRKHDR_LSB+:4]),
          .cfg_rolloff(cfg[SIR_CFG_ROLLOFF_LSB+:2]),
          .cfg_settle (cfg[SIR_CFG_SETTLE_LSB+:16]),
          .cfg_lol    (cfg[SIR_CFG_LOL_LSB+:16]),
          .cfg_hold   (cfg[SIR_CFG_HOLD_LSB+:16]),
          .cfg_reacq  (cfg[SIR_CFG_REACQ_LSB+:16]),
          .state      (acq_state[g*SIR_ACQ_W+:SIR_ACQ_W]),
          .mode       (mode_all[g*SIR_MODE_W+:SIR_MODE_W]),
          .mode_valid (mode_req[g]),
          .mode_seq   (mode_seq_all[g*SIR_SEQ_W+:SIR_SEQ_W]),
          .clr_req    (clr_req[g]),
          .lol_req    (lol_req[g])
      );
    end
  endgenerate

  // ==========================================================================
  // Steering clear and loss-of-lock pulses
  // ==========================================================================
  // Several carriers can ask in one clock, so requests wait as pending bits
  // and leave one per clock, lowest carrier first.
  reg     [       NC-1:0] clr_pend_q;
  reg     [       NC-1:0] lol_pend_q;
  reg                     clr_valid_q;
  reg     [SIR_CAR_W-1:0] clr_car_q;
  reg     [SIR_GEN_W-1:0] clr_gen_q;
  reg                     lol_valid_q;
  reg     [SIR_CAR_W-1:0] lol_car_q;

  reg     [SIR_CAR_W-1:0] clr_pick;
  reg     [SIR_CAR_W-1:0] lol_pick;
  integer                 b;
  always @(*) begin
    clr_pick = {SIR_CAR_W{1'b0}};
    lol_pick = {SIR_CAR_W{1'b0}};
    for (b = NC - 1; b >= 0; b = b - 1) begin
      if (clr_pend_q[b]) begin
        clr_pick = b[SIR_CAR_W-1:0];
      end
      if (lol_pend_q[b]) begin
        lol_pick = b[SIR_CAR_W-1:0];
      end
    end
  end

  wire clr_any = (clr_pend_q != {NC{1'b0}});
  wire lol_any = (lol_pend_q != {NC{1'b0}});
  wire [NC-1:0] clr_take = clr_any ? ({{(NC - 1) {1'b0}}, 1'b1} << clr_pick) : {NC{1'b0}};
  wire [NC-1:0] lol_take = lol_any ? ({{(NC - 1) {1'b0}}, 1'b1} << lol_pick) : {NC{1'b0}};
  wire [NC-1:0] restart_mask = rf_restart_valid ? ({{(NC - 1) {1'b0}}, 1'b1} << rf_restart_car) :
                                                  {NC{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_pend_q  <= {NC{1'b0}};
      lol_pend_q  <= {NC{1'b0}};
      clr_valid_q <= 1'b0;
      clr_car_q   <= {SIR_CAR_W{1'b0}};
      clr_gen_q   <= {SIR_GEN_W{1'b0}};
      lol_valid_q <= 1'b0;
      lol_car_q   <= {SIR_CAR_W{1'b0}};
    end else begin
      clr_pend_q  <= ((clr_pend_q & ~clr_take) | clr_req) & ~restart_mask;
      lol_pend_q  <= ((lol_pend_q & ~lol_take) | lol_req) & ~restart_mask;
      clr_valid_q <= clr_any && !restart_mask[clr_pick];
      clr_car_q   <= clr_pick;
      clr_gen_q   <= rf_gen[clr_pick*SIR_GEN_W+:SIR_GEN_W];
      lol_valid_q <= lol_any && !restart_mask[lol_pick];
      lol_car_q   <= lol_pick;
    end
  end

  assign acq_clr_valid = clr_valid_q;
  assign acq_clr_car   = clr_car_q;
  assign acq_clr_gen   = clr_gen_q;
  assign acq_lol_valid = lol_valid_q;
  assign acq_lol_car   = lol_car_q;

  // ==========================================================================
  // Mode events
  // ==========================================================================
  // A newer change of a carrier replaces its pending one, which the receivers
  // would do anyway because both are far less than SIR_MODE_DELAY apart.
  reg     [           NC-1:0] mode_pend_q;
  reg     [NC*SIR_MODE_W-1:0] mode_hold_q;
  reg     [ NC*SIR_SEQ_W-1:0] mode_idx_q;
  reg                         mode_valid_q;
  reg     [    SIR_CAR_W-1:0] mode_car_q;
  reg     [    SIR_GEN_W-1:0] mode_gen_q;
  reg     [    SIR_SEQ_W-1:0] mode_seq_q;
  reg     [   SIR_MODE_W-1:0] mode_q;

  reg     [    SIR_CAR_W-1:0] mode_pick;
  integer                     mb;
  always @(*) begin
    mode_pick = {SIR_CAR_W{1'b0}};
    for (mb = NC - 1; mb >= 0; mb = mb - 1) begin
      if (mode_pend_q[mb]) begin
        mode_pick = mb[SIR_CAR_W-1:0];
      end
    end
  end

  wire mode_any = (mode_pend_q != {NC{1'b0}});
  wire [NC-1:0] mode_take = mode_any ? ({{(NC - 1) {1'b0}}, 1'b1} << mode_pick) : {NC{1'b0}};
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_pend_q  <= {NC{1'b0}};
      mode_valid_q <= 1'b0;
      mode_car_q   <= {SIR_CAR_W{1'b0}};
      mode_gen_q   <= {SIR_GEN_W{1'b0}};
      mode_seq_q   <= {SIR_SEQ_W{1'b0}};
      mode_q       <= {SIR_MODE_W{1'b0}};
    end else begin
      mode_pend_q  <= ((mode_pend_q & ~mode_take) | mode_req) & ~restart_mask;
      mode_valid_q <= mode_any && !restart_mask[mode_pick];
      mode_car_q   <= mode_pick;
      mode_gen_q   <= rf_gen[mode_pick*SIR_GEN_W+:SIR_GEN_W];
      mode_seq_q   <= mode_idx_q[mode_pick*SIR_SEQ_W+:SIR_SEQ_W];
      mode_q       <= mode_hold_q[mode_pick*SIR_MODE_W+:SIR_MODE_W];
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < NC; m = m + 1) begin
      if (mode_req[m]) begin
        mode_hold_q[m*SIR_MODE_W+:SIR_MODE_W] <= mode_all[m*SIR_MODE_W+:SIR_MODE_W];
        mode_idx_q[m*SIR_SEQ_W+:SIR_SEQ_W]    <= mode_seq_all[m*SIR_SEQ_W+:SIR_SEQ_W];
      end
    end
  end

  assign acq_mode_valid = mode_valid_q;
  assign acq_mode_car   = mode_car_q;
  assign acq_mode_gen   = mode_gen_q;
  assign acq_mode_seq   = mode_seq_q;
  assign acq_mode       = mode_q;

endmodule
