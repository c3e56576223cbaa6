// ============================================================================
// sir_fe_coef.v : per-carrier RRC coefficient store and former
// ============================================================================

module sir_fe_coef (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    coef_ok,
    want_valid,
    want_car,
    want_gen,
    want_wide,
    commit,
    engine_ready,
    engine_valid,
    swap_sel,
    active,
    shadow,
    locked,
    pending
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"
  `include "sir_fe_tables.vh"

  localparam integer U = SIR_FE_RRC_UNIQUE;
  localparam integer CW = SIR_FE_COEF_W;
  localparam integer SET_W = U * CW;
  localparam integer LANES = U / 8;
  localparam integer GROUPS = U / LANES;
  localparam integer FB = 8 - SIR_FE_GRID_LOG2;
  localparam integer ROM_A_W = 8;
  localparam integer DIFF_W = CW + 1;
  localparam integer PROD_W = DIFF_W + FB + 1;
  localparam signed [PROD_W-1:0] ROUND = 1 <<< (FB - 1);

  // former steps within one set
  localparam [3:0] STEP_LO = 4'd0;
  localparam [3:0] STEP_HI = 4'd1;
  localparam [3:0] STEP_MUL0 = 4'd2;
  localparam [3:0] STEP_WRITE = STEP_MUL0 + GROUPS[3:0] + 4'd1;

  localparam [1:0] FM_IDLE = 2'd0;
  localparam [1:0] FM_LATCH = 2'd1;
  localparam [1:0] FM_RUN = 2'd2;

  localparam [1:0] SH_FREE = 2'd0;
  localparam [1:0] SH_LOAD = 2'd1;
  localparam [1:0] SH_FULL = 2'd2;
  localparam [1:0] SH_LOCK = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [SIR_NCAR*SIR_CFG_W-1:0] rf_cfg;
  input wire [SIR_NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  output wire [SIR_NCAR-1:0] coef_ok;
  input wire want_valid;
  input wire [SIR_CAR_W-1:0] want_car;
  input wire [SIR_GEN_W-1:0] want_gen;
  input wire want_wide;
  input wire commit;
  input wire engine_ready;
  input wire engine_valid;
  input wire swap_sel;
  output wire [SET_W-1:0] active;
  output wire [SET_W-1:0] shadow;
  output wire locked;
  output wire pending;

  // ==========================================================================
  // Former control
  // ==========================================================================
  reg     [        SIR_NCAR-1:0] pend_q;
  reg     [        SIR_NCAR-1:0] ok_q;
  reg     [                 1:0] fm_state_q;
  reg     [       SIR_CAR_W-1:0] fm_car_q;
  reg     [        SIR_NCAR-1:0] fm_sel_q;
  reg                            fm_cur_q;
  reg     [                 1:0] fm_roll_q;
  reg     [SIR_FE_GRID_LOG2-1:0] fm_point_q;
  reg     [              FB-1:0] fm_frac_q;
  reg                            fm_set_q;
  reg     [                 3:0] fm_step_q;

  reg     [       SIR_CAR_W-1:0] pick_car;
  integer                        k;
  always @(*) begin
    pick_car = {SIR_CAR_W{1'b0}};
    for (k = SIR_NCAR - 1; k >= 0; k = k - 1) begin
      if (pend_q[k]) begin
        pick_car = k[SIR_CAR_W-1:0];
      end
    end
  end

  wire [1:0] fm_rolloff = rf_cfg[fm_car_q*SIR_CFG_W+SIR_CFG_ROLLOFF_LSB+:2];
  wire [7:0] fm_spsfrac = rf_cfg[fm_car_q*SIR_CFG_W+SIR_CFG_SPSFRAC_LSB+:8];

  wire       fm_restart = rf_restart_valid && (rf_restart_car == fm_car_q);
  wire       fm_current = fm_cur_q && !fm_restart;
  wire       fm_write = (fm_state_q == FM_RUN) && (fm_step_q == STEP_WRITE);
  wire       fm_done = fm_write && fm_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q     <= {SIR_NCAR{1'b0}};
      fm_state_q <= FM_IDLE;
      fm_car_q   <= {SIR_CAR_W{1'b0}};
      fm_roll_q  <= 2'd0;
      fm_point_q <= {SIR_FE_GRID_LOG2{1'b0}};
      fm_frac_q  <= {FB{1'b0}};
      fm_set_q   <= 1'b0;
      fm_step_q  <= 4'd0;
    end else begin
      case (fm_state_q)
        FM_IDLE: begin
          if (|pend_q) begin
            fm_state_q       <= FM_LATCH;
            fm_car_q         <= pick_car;
            pend_q[pick_car] <= 1'b0;
          end
        end
        // settings are taken one clock after the pick
        FM_LATCH: begin
          fm_state_q <= FM_RUN;
          fm_roll_q  <= fm_rolloff;
          fm_point_q <= fm_spsfrac[7:FB];
          fm_frac_q  <= fm_spsfrac[FB-1:0];
          fm_set_q   <= 1'b0;
          fm_step_q  <= STEP_LO;
        end
        FM_RUN: begin
          if (fm_step_q == STEP_WRITE) begin
            fm_step_q <= STEP_LO;
            fm_set_q  <= 1'b1;
            if (fm_set_q) begin
              fm_state_q <= FM_IDLE;
            end
          end else begin
            fm_step_q <= fm_step_q + 4'd1;
          end
        end
        default: fm_state_q <= FM_IDLE;
      endcase

      if (rf_restart_valid) begin
        pend_q[rf_restart_car] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Valid bits
  // ==========================================================================
  // The carrier test of a set is taken in the latch clock and then cleared
  // by a restart of the carrier. The former keeps no generation, because a
  // generation changes only with a restart, and a restart since the pick has
  // set the pending bit again. The one-hot select sets the ok bit, so the
  // write needs no decode of the carrier. A restart in the write clock is
  // checked directly, and the restart clear below overrides the set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fm_cur_q <= 1'b0;
      fm_sel_q <= {SIR_NCAR{1'b0}};
      ok_q     <= {SIR_NCAR{1'b0}};
    end else begin
      if (fm_state_q == FM_LATCH) begin
        fm_cur_q <= !pend_q[fm_car_q] && !fm_restart;
        fm_sel_q <= {{(SIR_NCAR - 1) {1'b0}}, 1'b1} << fm_car_q;
      end else if (fm_restart) begin
        fm_cur_q <= 1'b0;
      end
      if (fm_done && fm_cur_q) begin
        ok_q <= ok_q | fm_sel_q;
      end
      if (rf_restart_valid) begin
        ok_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  assign coef_ok = ok_q;

  // ==========================================================================
  // Interpolation
  // ==========================================================================
  reg [SET_W-1:0] lo_q;
  reg [SET_W-1:0] hi_q;
  reg [SET_W-1:0] asm_q;
  reg [LANES*PROD_W-1:0] prod_q;
  reg [LANES*CW-1:0] base_q;
  reg [2:0] group_q;
  reg mul_valid_q;

  wire [ROM_A_W-1:0] rom_set = {5'd0, fm_roll_q, fm_set_q};
  wire [         ROM_A_W-1:0] rom_addr = rom_set * SIR_FE_GRID_PTS[ROM_A_W-1:0] +
      {{(ROM_A_W - SIR_FE_GRID_LOG2) {1'b0}}, fm_point_q} + {7'd0, (fm_step_q == STEP_HI)};
  wire [SET_W-1:0] rom_word = SIR_FE_RRC_ROM[rom_addr*SET_W+:SET_W];
  wire [3:0] mul_group = fm_step_q - STEP_MUL0;
  wire                      mul_now = (fm_state_q == FM_RUN) && (fm_step_q >= STEP_MUL0) &&
      (fm_step_q < STEP_MUL0 + GROUPS[3:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= mul_now;
    end
  end

  always @(posedge clk) begin
    if (fm_state_q == FM_RUN && fm_step_q == STEP_LO) begin
      lo_q <= rom_word;
    end
    if (fm_state_q == FM_RUN && fm_step_q == STEP_HI) begin
      hi_q <= rom_word;
    end
    group_q <= mul_group[2:0];
  end

  wire [LANES*PROD_W-1:0] prod_next;
  wire [LANES*CW-1:0] base_next;
  wire [LANES*CW-1:0] tap_next;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [    CW-1:0] lo = lo_q[(mul_group*LANES+lane)*CW+:CW];
      wire signed [    CW-1:0] hi = hi_q[(mul_group*LANES+lane)*CW+:CW];
      wire signed [DIFF_W-1:0] diff = {hi[CW-1], hi} - {lo[CW-1], lo};
      wire signed [  FB+1-1:0] frac = {1'b0, fm_frac_q};
      wire signed [PROD_W-1:0] prod = prod_q[lane*PROD_W+:PROD_W];
      wire signed [PROD_W-1:0] rounded = prod + ROUND;
      wire signed [PROD_W-1:0] scaled = rounded >>> FB;

      assign prod_next[lane*PROD_W+:PROD_W] = diff * frac;
      assign base_next[lane*CW+:CW] = lo;
      assign tap_next[lane*CW+:CW] = base_q[lane*CW+:CW] + scaled[CW-1:0];

      wire unused_scaled = ^scaled[PROD_W-1:CW];
    end
  endgenerate

  integer t;
  always @(posedge clk) begin
    prod_q <= prod_next;
    base_q <= base_next;
    if (mul_valid_q) begin
      for (t = 0; t < LANES; t = t + 1) begin
        asm_q[(group_q*LANES+t)*CW+:CW] <= tap_next[t*CW+:CW];
      end
    end
  end

  // ==========================================================================
  // Shadow
  // ==========================================================================
  reg [1:0] sh_state_q;
  reg [SIR_CAR_W-1:0] sh_car_q;
  reg [SIR_GEN_W-1:0] sh_gen_q;
  reg sh_wide_q;
  reg [SET_W-1:0] sh_q;
  reg sh_pend_q;
  reg [SIR_CAR_W-1:0] sh_pend_car_q;
  reg [SIR_GEN_W-1:0] sh_pend_gen_q;
  reg sh_pend_wide_q;
  wire [SET_W-1:0] rd_data;

  // the RRC filter marks the switch, which is taken when the engine steps
  wire swap = swap_sel && (engine_ready || !engine_valid);

  wire sh_match = want_valid && (want_car == sh_car_q) && (want_gen == sh_gen_q) &&
      (want_wide == sh_wide_q);
  wire sh_restart = rf_restart_valid && (rf_restart_car == sh_car_q);

  // a commit that finds no loaded set is kept as pending and loaded next
  wire commit_now = commit && (sh_state_q == SH_FULL) && sh_match;
  wire commit_keep = commit && !commit_now;
  wire load_pend = sh_pend_q || commit_keep;
  wire [SIR_CAR_W-1:0] load_car = sh_pend_q ? sh_pend_car_q : want_car;
  wire [SIR_GEN_W-1:0] load_gen = sh_pend_q ? sh_pend_gen_q : want_gen;
  wire load_wide = sh_pend_q ? sh_pend_wide_q : want_wide;
  wire load_match = (sh_car_q == load_car) && (sh_gen_q == load_gen) && (sh_wide_q == load_wide);

  assign locked  = (sh_state_q == SH_LOCK);
  assign pending = sh_pend_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_state_q     <= SH_FREE;
      sh_car_q       <= {SIR_CAR_W{1'b0}};
      sh_gen_q       <= {SIR_GEN_W{1'b0}};
      sh_wide_q      <= 1'b0;
      sh_pend_q      <= 1'b0;
      sh_pend_car_q  <= {SIR_CAR_W{1'b0}};
      sh_pend_gen_q  <= {SIR_GEN_W{1'b0}};
      sh_pend_wide_q <= 1'b0;
    end else begin
      if (commit_keep) begin
        sh_pend_q      <= 1'b1;
        sh_pend_car_q  <= want_car;
        sh_pend_gen_q  <= want_gen;
        sh_pend_wide_q <= want_wide;
      end
      if (swap) begin
        sh_state_q <= SH_FREE;
      end else begin
        case (sh_state_q)
          SH_FREE: begin
            if (sh_pend_q || (want_valid && !(rf_restart_valid && (rf_restart_car == want_car)))) begin
              sh_state_q <= SH_LOAD;
              sh_car_q   <= load_car;
              sh_gen_q   <= load_gen;
              sh_wide_q  <= load_wide;
            end
          end
          // a pending load ignores restarts, its samples are dropped anyway
          SH_LOAD: begin
            if (load_pend) begin
              sh_state_q <= load_match ? SH_LOCK : SH_FREE;
              sh_pend_q  <= !load_match;
            end else begin
              sh_state_q <= (sh_match && !sh_restart) ? SH_FULL : SH_FREE;
            end
          end
          SH_FULL: begin
            if (commit_now) begin
              sh_state_q <= SH_LOCK;
            end else if (load_pend || !sh_match || sh_restart) begin
              sh_state_q <= SH_FREE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // read data lands in the clock after SH_LOAD
  reg sh_land_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_land_q <= 1'b0;
    end else begin
      sh_land_q <= (sh_state_q == SH_LOAD);
    end
  end

  always @(posedge clk) begin
    if (sh_land_q && !swap) begin
      sh_q <= rd_data;
    end
  end

  assign shadow = sh_q;

  // The set in use by the RRC filter is held here, so that it loads from
  // the shadow inside the store and not through the filter's ports.
  reg [SET_W-1:0] active_q;
  always @(posedge clk) begin
    if (swap) begin
      active_q <= sh_q;
    end
  end

  assign active = active_q;

  // ==========================================================================
  // Coefficient store
  // ==========================================================================
  sir_ram_1r1w #(
      .DATA_W(SET_W),
      .ADDR_W(SIR_CAR_W + 1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (fm_write && fm_current),
      .wr_addr({fm_car_q, fm_set_q}),
      .wr_data(asm_q),
      .rd_en  (sh_state_q == SH_LOAD),
      .rd_addr({sh_car_q, sh_wide_q}),
      .rd_data(rd_data)
  );

endmodule
