// ============================================================================
// sir_fe_sched.v : burst scheduler of the filter engine
// ============================================================================

module sir_fe_sched (
    clk,
    rst_n,
    adv,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    acq_room,
    tim_mode_valid,
    tim_mode_car,
    tim_mode_gen,
    tim_mode_burst,
    tim_mode_wide,
    avail,
    coef_ok,
    ctx_ready,
    ctx_locked,
    coef_ready,
    coef_locked,
    res_valid,
    res_car,
    rd_valid,
    rd_car,
    iss_valid,
    iss_info,
    iss_satth,
    want_ctx,
    want_coef,
    want_car,
    want_gen,
    want_wide,
    commit_ctx,
    commit_coef,
    fe_start_valid,
    fe_start_car,
    fe_start_gen
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"

  localparam integer CNT_W = 5;
  localparam integer LAST_OUT_I = SIR_FE_BURST - 1;
  localparam [CNT_W-1:0] LAST_OUT = LAST_OUT_I[CNT_W-1:0];
  localparam [SIR_FE_PTR_W-1:0] BURST = SIR_FE_BURST[SIR_FE_PTR_W-1:0];
  localparam integer GROUP = 4;
  localparam integer SPACE_W = 4;
  // Pipeline steps between the first samples of two bursts before a shadow
  // that is still committed may be committed again. The RRC shadow needs 11
  // clocks to store one line and load the next.
  localparam [SPACE_W-1:0] SPACE = 4'd12;
  localparam integer START_SPAN = 4;
  localparam integer DECIDE_SPAN = 3;
  localparam integer CAND_W = 1 + SIR_CAR_W + SIR_FE_PTR_W;

  input wire clk;
  input wire rst_n;
  input wire adv;
  input wire [SIR_NCAR*SIR_CFG_W-1:0] rf_cfg;
  input wire [SIR_NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [SIR_NCAR-1:0] acq_room;
  input wire tim_mode_valid;
  input wire [SIR_CAR_W-1:0] tim_mode_car;
  input wire [SIR_GEN_W-1:0] tim_mode_gen;
  input wire [SIR_BURST_CNT_W-1:0] tim_mode_burst;
  input wire tim_mode_wide;
  input wire [SIR_NCAR*SIR_FE_PTR_W-1:0] avail;
  input wire [SIR_NCAR-1:0] coef_ok;
  input wire ctx_ready;
  input wire ctx_locked;
  input wire coef_ready;
  input wire coef_locked;
  output wire res_valid;
  output wire [SIR_CAR_W-1:0] res_car;
  output wire rd_valid;
  output wire [SIR_CAR_W-1:0] rd_car;
  output wire iss_valid;
  output wire [SIR_FE_INFO_W-1:0] iss_info;
  output wire [7:0] iss_satth;
  output wire want_ctx;
  output wire want_coef;
  output wire [SIR_CAR_W-1:0] want_car;
  output wire [SIR_GEN_W-1:0] want_gen;
  output wire want_wide;
  output wire commit_ctx;
  output wire commit_coef;
  output wire fe_start_valid;
  output wire [SIR_CAR_W-1:0] fe_start_car;
  output wire [SIR_GEN_W-1:0] fe_start_gen;

  // ==========================================================================
  // Fullest ready carrier
  // ==========================================================================
  // candidate word: {eligible, carrier, fill}, ties go to the lower carrier
  function [CAND_W-1:0] better;
    input [CAND_W-1:0] a;
    input [CAND_W-1:0] b;
    begin
      if (a[CAND_W-1] && (!b[CAND_W-1] || (a[SIR_FE_PTR_W-1:0] >= b[SIR_FE_PTR_W-1:0]))) begin
        better = a;
      end else begin
        better = b;
      end
    end
  endfunction

  reg                           prep_valid_q;
  reg     [      SIR_CAR_W-1:0] prep_car_q;
  reg     [     START_SPAN-1:0] start_hist_valid_q;
  reg     [      SIR_CAR_W-1:0] start_hist_car_q    [ 0:START_SPAN-1];
  reg     [    DECIDE_SPAN-1:0] decide_hist_valid_q;
  reg     [      SIR_CAR_W-1:0] decide_hist_car_q   [0:DECIDE_SPAN-1];

  reg     [SIR_NCAR*CAND_W-1:0] cand1_q;
  reg     [   GROUP*CAND_W-1:0] cand2_q;
  reg     [         CAND_W-1:0] cand3_q;

  // A carrier is left out while its burst is prepared and for START_SPAN
  // clocks after the start, until its reservation and acq_room show the burst.
  reg     [       SIR_NCAR-1:0] recent;
  reg     [SIR_NCAR*CAND_W-1:0] cand0;
  integer                       k;
  integer                       h;
  always @(*) begin
    for (k = 0; k < SIR_NCAR; k = k + 1) begin
      recent[k] = prep_valid_q && (prep_car_q == k[SIR_CAR_W-1:0]);
      for (h = 0; h < START_SPAN; h = h + 1) begin
        if (start_hist_valid_q[h] && (start_hist_car_q[h] == k[SIR_CAR_W-1:0])) begin
          recent[k] = 1'b1;
        end
      end
      cand0[k*CAND_W+:CAND_W] = {
        (avail[k*SIR_FE_PTR_W+:SIR_FE_PTR_W] >= BURST) && acq_room[k] && coef_ok[k] && !recent[k],
        k[SIR_CAR_W-1:0],
        avail[k*SIR_FE_PTR_W+:SIR_FE_PTR_W]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand1_q <= {(SIR_NCAR * CAND_W) {1'b0}};
      cand2_q <= {(GROUP * CAND_W) {1'b0}};
      cand3_q <= {CAND_W{1'b0}};
    end else begin
      cand1_q <= cand0;
      for (k = 0; k < GROUP; k = k + 1) begin
        cand2_q[k*CAND_W+:CAND_W] <= better(
            better(
                cand1_q[(4*k)*CAND_W+:CAND_W], cand1_q[(4*k+1)*CAND_W+:CAND_W]
            ),
            better(
                cand1_q[(4*k+2)*CAND_W+:CAND_W], cand1_q[(4*k+3)*CAND_W+:CAND_W])
        );
      end
      cand3_q <= better(
          better(
              cand2_q[0*CAND_W+:CAND_W], cand2_q[1*CAND_W+:CAND_W]
          ),
          better(
              cand2_q[2*CAND_W+:CAND_W], cand2_q[3*CAND_W+:CAND_W])
      );
    end
  end

  wire                 cand_valid = cand3_q[CAND_W-1];
  wire [SIR_CAR_W-1:0] cand_car = cand3_q[SIR_FE_PTR_W+:SIR_CAR_W];

  // restarts and decisions seen while the candidate was in flight
  reg  [          3:0] rst_hist_valid_q;
  reg  [SIR_CAR_W-1:0] rst_hist_car_q                              [0:3];
  reg                  cand_stale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_hist_valid_q <= 4'd0;
      for (k = 0; k < 4; k = k + 1) begin
        rst_hist_car_q[k] <= {SIR_CAR_W{1'b0}};
      end
    end else begin
      rst_hist_valid_q  <= {rst_hist_valid_q[2:0], rf_restart_valid};
      rst_hist_car_q[0] <= rf_restart_car;
      for (k = 1; k < 4; k = k + 1) begin
        rst_hist_car_q[k] <= rst_hist_car_q[k-1];
      end
    end
  end

  always @(*) begin
    cand_stale = rf_restart_valid && (rf_restart_car == cand_car);
    for (k = 0; k < 4; k = k + 1) begin
      if (rst_hist_valid_q[k] && (rst_hist_car_q[k] == cand_car)) begin
        cand_stale = 1'b1;
      end
    end
    for (k = 0; k < DECIDE_SPAN; k = k + 1) begin
      if (decide_hist_valid_q[k] && (decide_hist_car_q[k] == cand_car)) begin
        cand_stale = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Next burst
  // ==========================================================================
  reg  [SIR_GEN_W-1:0] prep_gen_q;
  reg                  prep_wide_q;
  reg  [          1:0] prep_cls_q;
  reg  [          7:0] prep_satth_q;
  reg                  prep_ctx_q;
  reg                  prep_coef_q;
  reg  [  SPACE_W-1:0] space_q;

  reg                  last_valid_q;
  reg  [SIR_CAR_W-1:0] last_car_q;
  reg  [SIR_GEN_W-1:0] last_gen_q;
  reg                  last_wide_q;

  reg                  run_q;
  reg  [SIR_CAR_W-1:0] run_car_q;
  reg  [SIR_GEN_W-1:0] run_gen_q;
  reg                  run_wide_q;
  reg  [          1:0] run_cls_q;
  reg  [          7:0] run_satth_q;
  reg  [    CNT_W-1:0] run_cnt_q;
  reg                  run_issued_q;
  reg                  run_dead_q;

  wire [SIR_GEN_W-1:0] cand_gen = rf_gen[cand_car*SIR_GEN_W+:SIR_GEN_W];
  wire [          7:0] cand_ratio = rf_cfg[cand_car*SIR_CFG_W+SIR_CFG_RATIO_LSB+:8];
  wire [          7:0] cand_satth = rf_cfg[cand_car*SIR_CFG_W+SIR_CFG_SATTH_LSB+:8];
  wire [ SIR_NCAR-1:0] mode_wide;
  wire                 cand_wide = mode_wide[cand_car];
  reg  [          1:0] cand_cls;

  // compensator class of R: 2, 3, 4 to 7, 8 or more
  always @(*) begin
    if (cand_ratio[7:3] != 5'd0) begin
      cand_cls = 2'd3;
    end else if (cand_ratio[2]) begin
      cand_cls = 2'd2;
    end else if (cand_ratio[1:0] == 2'd3) begin
      cand_cls = 2'd1;
    end else begin
      cand_cls = 2'd0;
    end
  end

  wire decide = !prep_valid_q && cand_valid && !cand_stale;
  wire cand_ctx = !last_valid_q || (cand_car != last_car_q) || (cand_gen != last_gen_q);
  wire cand_coef = cand_ctx || (cand_wide != last_wide_q);

  wire prep_restart = rf_restart_valid && (rf_restart_car == prep_car_q);
  wire run_kill = run_q && rf_restart_valid && (rf_restart_car == run_car_q);
  wire run_dead = run_dead_q || run_kill;

  // A burst killed before its first issue still sends one sample down the
  // filters, so every shadow committed at its start is taken. The sample reads
  // no pair and is dropped at the output as stale.
  wire issue = run_q && adv && (!run_dead || !run_issued_q);
  wire run_end = (issue && ((run_cnt_q == LAST_OUT) || run_dead)) ||
      (run_q && run_dead && run_issued_q);
  // A shadow may be committed while it still loads or stores, or while it
  // waits for the previous burst, when the two bursts are SPACE steps apart.
  wire spaced = (space_q >= SPACE);
  wire units_ready = (!prep_ctx_q || (ctx_ready && (!ctx_locked || spaced))) &&
      (!prep_coef_q || (coef_ready && (!coef_locked || spaced)));
  wire start = prep_valid_q && !prep_restart && units_ready && (!run_q || run_end);

  // filter choice per carrier, taken at the decision
  sir_fe_mode u_mode (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .tim_mode_valid  (tim_mode_valid),
      .tim_mode_car    (tim_mode_car),
      .tim_mode_gen    (tim_mode_gen),
      .tim_mode_burst  (tim_mode_burst),
      .tim_mode_wide   (tim_mode_wide),
      .start_valid     (start),
      .start_car       (prep_car_q),
      .take_valid      (decide),
      .take_car        (cand_car),
      .mode_wide       (mode_wide)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid_q <= 1'b0;
      prep_car_q   <= {SIR_CAR_W{1'b0}};
      prep_gen_q   <= {SIR_GEN_W{1'b0}};
      prep_wide_q  <= 1'b0;
      prep_cls_q   <= 2'd0;
      prep_satth_q <= 8'd0;
      prep_ctx_q   <= 1'b0;
      prep_coef_q  <= 1'b0;
      space_q      <= {SPACE_W{1'b0}};
      last_valid_q <= 1'b0;
      last_car_q   <= {SIR_CAR_W{1'b0}};
      last_gen_q   <= {SIR_GEN_W{1'b0}};
      last_wide_q  <= 1'b0;
      run_q        <= 1'b0;
      run_car_q    <= {SIR_CAR_W{1'b0}};
      run_gen_q    <= {SIR_GEN_W{1'b0}};
      run_wide_q   <= 1'b0;
      run_cls_q    <= 2'd0;
      run_satth_q  <= 8'd0;
      run_cnt_q    <= {CNT_W{1'b0}};
      run_issued_q <= 1'b0;
      run_dead_q   <= 1'b0;
    end else begin
      if (adv && !spaced) begin
        space_q <= space_q + 1'b1;
      end

      if (decide) begin
        prep_valid_q <= 1'b1;
        prep_car_q   <= cand_car;
        prep_gen_q   <= cand_gen;
        prep_wide_q  <= cand_wide;
        prep_cls_q   <= cand_cls;
        prep_satth_q <= cand_satth;
        prep_ctx_q   <= cand_ctx;
        prep_coef_q  <= cand_coef;
      end else if (start || prep_restart) begin
        prep_valid_q <= 1'b0;
      end

      if (start) begin
        space_q      <= {SPACE_W{1'b0}};
        last_valid_q <= 1'b1;
        last_car_q   <= prep_car_q;
        last_gen_q   <= prep_gen_q;
        last_wide_q  <= prep_wide_q;
        run_q        <= 1'b1;
        run_car_q    <= prep_car_q;
        run_gen_q    <= prep_gen_q;
        run_wide_q   <= prep_wide_q;
        run_cls_q    <= prep_cls_q;
        run_satth_q  <= prep_satth_q;
        run_cnt_q    <= {CNT_W{1'b0}};
        run_issued_q <= 1'b0;
        run_dead_q   <= 1'b0;
      end else if (run_end) begin
        run_q <= 1'b0;
      end else begin
        if (issue) begin
          run_cnt_q    <= run_cnt_q + 1'b1;
          run_issued_q <= 1'b1;
        end
        if (run_kill) begin
          run_dead_q <= 1'b1;
        end
      end
    end
  end

  // recent starts and decisions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_hist_valid_q  <= {START_SPAN{1'b0}};
      decide_hist_valid_q <= {DECIDE_SPAN{1'b0}};
      for (h = 0; h < START_SPAN; h = h + 1) begin
        start_hist_car_q[h] <= {SIR_CAR_W{1'b0}};
      end
      for (h = 0; h < DECIDE_SPAN; h = h + 1) begin
        decide_hist_car_q[h] <= {SIR_CAR_W{1'b0}};
      end
    end else begin
      start_hist_valid_q  <= {start_hist_valid_q[START_SPAN-2:0], start};
      start_hist_car_q[0] <= prep_car_q;
      for (h = 1; h < START_SPAN; h = h + 1) begin
        start_hist_car_q[h] <= start_hist_car_q[h-1];
      end
      decide_hist_valid_q  <= {decide_hist_valid_q[DECIDE_SPAN-2:0], decide};
      decide_hist_car_q[0] <= cand_car;
      for (h = 1; h < DECIDE_SPAN; h = h + 1) begin
        decide_hist_car_q[h] <= decide_hist_car_q[h-1];
      end
    end
  end

  assign res_valid   = decide;
  assign res_car     = cand_car;
  assign rd_valid    = issue && !run_dead;
  assign rd_car      = run_car_q;
  assign want_ctx    = prep_valid_q && prep_ctx_q;
  assign want_coef   = prep_valid_q && prep_coef_q;
  assign want_car    = prep_car_q;
  assign want_gen    = prep_gen_q;
  assign want_wide   = prep_wide_q;
  assign commit_ctx  = start && prep_ctx_q;
  assign commit_coef = start && prep_coef_q;

  // ==========================================================================
  // Issue register, aligned with the buffer read data
  // ==========================================================================
  reg                     iss_valid_q;
  reg [SIR_FE_INFO_W-1:0] iss_info_q;
  reg [              7:0] iss_satth_q;
  reg                     start_valid_q;
  reg [    SIR_CAR_W-1:0] start_car_q;
  reg [    SIR_GEN_W-1:0] start_gen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid_q   <= 1'b0;
      start_valid_q <= 1'b0;
      start_car_q   <= {SIR_CAR_W{1'b0}};
      start_gen_q   <= {SIR_GEN_W{1'b0}};
    end else begin
      if (adv) begin
        iss_valid_q <= issue;
      end
      start_valid_q <= start;
      start_car_q   <= prep_car_q;
      start_gen_q   <= prep_gen_q;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      iss_info_q <= {SIR_FE_INFO_W{1'b0}};
      iss_info_q[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W] <= run_car_q;
      iss_info_q[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W] <= run_gen_q;
      iss_info_q[SIR_FE_INFO_WIDE] <= run_wide_q;
      iss_info_q[SIR_FE_INFO_CLS_LSB+:2] <= run_cls_q;
      iss_info_q[SIR_FE_INFO_LAST] <= (run_cnt_q == LAST_OUT);
      iss_satth_q <= run_satth_q;
    end
  end

  assign iss_valid      = iss_valid_q;
  assign iss_info       = iss_info_q;
  assign iss_satth      = iss_satth_q;
  assign fe_start_valid = start_valid_q;
  assign fe_start_car   = start_car_q;
  assign fe_start_gen   = start_gen_q;

endmodule
