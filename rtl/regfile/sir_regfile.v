// ============================================================================
// sir_regfile.v : APB4 register file and channel plan
// ============================================================================

module sir_regfile (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    rf_steer_en,
    acq_state,
    cr_lock,
    fs_evt_valid,
    fs_evt_car,
    fs_evt_gen,
    fs_evt,
    hd_out_valid,
    hd_out_car,
    hd_out_gen,
    hd_out_ok,
    hd_out_bits,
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
    rf_stat_car,
    mix_stat_offset,
    tim_stat_corr,
    dm_stat_nv,
    eq_stat_main,
    irq
);

  `include "sir_defs.vh"
  `include "sir_regmap.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer NEVT = SIR_RF_EVT_W;
  localparam integer NCNT = SIR_RF_CNT_ALL_NUM;
  localparam integer GUARD_W = $clog2(SIR_RESTART_GUARD);

  input wire clk;
  input wire rst_n;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [31:0] prdata;
  output wire pslverr;

  // settings and restart
  output wire [NC*SIR_CFG_W-1:0] rf_cfg;
  output wire [NC*SIR_GEN_W-1:0] rf_gen;
  output wire rf_restart_valid;
  output wire [SIR_CAR_W-1:0] rf_restart_car;
  output wire rf_steer_en;

  // status and events
  input wire [NC*SIR_ACQ_W-1:0] acq_state;
  input wire [NC-1:0] cr_lock;
  input wire fs_evt_valid;
  input wire [SIR_CAR_W-1:0] fs_evt_car;
  input wire [SIR_GEN_W-1:0] fs_evt_gen;
  input wire [SIR_FSE_W-1:0] fs_evt;
  input wire hd_out_valid;
  input wire [SIR_CAR_W-1:0] hd_out_car;
  input wire [SIR_GEN_W-1:0] hd_out_gen;
  input wire hd_out_ok;
  input wire [SIR_HDR_K-1:0] hd_out_bits;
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

  // loop status readout
  output wire [SIR_CAR_W-1:0] rf_stat_car;
  input wire [SIR_NCO_W-1:0] mix_stat_offset;
  input wire [SIR_TIM_CORR_W-1:0] tim_stat_corr;
  input wire [SIR_NV_W-1:0] dm_stat_nv;
  input wire [SIR_EQ_TAP_W-1:0] eq_stat_main;
  output wire irq;

  // ==========================================================================
  // APB transfer state
  // ==========================================================================
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DECODE = 3'd1;
  localparam [2:0] ST_GUARD = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_RESP = 3'd4;
  localparam [2:0] ST_SNAP = 3'd5;

  reg  [          2:0] state_q;
  reg  [         11:2] addr_q;
  reg                  write_q;
  reg  [         31:0] wdata_q;
  reg  [          3:0] strb_q;
  reg  [         31:0] prdata_q;
  reg                  slverr_q;

  wire                 unused_apb = ^{paddr[1:0], pprot};

  // byte enables
  wire [         31:0] byte_mask = {{8{strb_q[3]}}, {8{strb_q[2]}}, {8{strb_q[1]}}, {8{strb_q[0]}}};

  // ==========================================================================
  // Decode
  // ==========================================================================
  wire                 page_car = addr_q[11];
  wire [SIR_CAR_W-1:0] dec_car = addr_q[10:7];
  wire [          4:0] dec_word = addr_q[6:2];
  wire [          9:0] dec_gword = addr_q[11:2];

  localparam integer WI_ACT = SIR_RF_ACT / 4;
  localparam integer WI_ACT_END = WI_ACT + SIR_CFG_WORDS;
  localparam integer WI_CSTATUS = SIR_RF_CSTATUS / 4;
  localparam integer WI_STICKY = SIR_RF_STICKY / 4;
  localparam integer WI_CNT_CLR = SIR_RF_CNT_CLR / 4;
  localparam integer WI_EQ_RANGE = SIR_RF_EQ_RANGE / 4;
  localparam integer WI_CNT = SIR_RF_CNT / 4;
  localparam integer GI_ID = SIR_RF_ID / 4;
  localparam integer GI_CTRL = SIR_RF_CTRL / 4;
  localparam integer GI_STATUS = SIR_RF_STATUS / 4;
  localparam integer GI_GEN = SIR_RF_GEN / 4;
  localparam integer GI_INT_STATUS = SIR_RF_INT_STATUS / 4;
  localparam integer GI_INT_ENABLE = SIR_RF_INT_ENABLE / 4;
  localparam integer GI_RESTART = SIR_RF_RESTART / 4;
  localparam integer GI_LOOP = SIR_RF_LOOP_BASE / 4;
  localparam integer GI_LOOP_END = GI_LOOP + NC * SIR_RF_LOOP_STRIDE / 4;
  localparam integer LI_FREQ_OFFSET = SIR_RF_FREQ_OFFSET / 4;
  localparam integer LI_RATE_CORR = SIR_RF_RATE_CORR / 4;
  localparam integer LI_NOISE_VAR = SIR_RF_NOISE_VAR / 4;
  localparam integer LI_EQ_MAIN = SIR_RF_EQ_MAIN / 4;
  localparam integer LI_HDR_STATUS = SIR_RF_HDR_STATUS / 4;
  localparam integer LOOP_WORD_W = $clog2(SIR_RF_LOOP_STRIDE / 4);

  wire hit_id = !page_car && (dec_gword == GI_ID[9:0]);
  wire hit_ctrl = !page_car && (dec_gword == GI_CTRL[9:0]);
  wire hit_status = !page_car && (dec_gword == GI_STATUS[9:0]);
  wire hit_gen = !page_car && (dec_gword == GI_GEN[9:0]);
  wire hit_int_status = !page_car && (dec_gword == GI_INT_STATUS[9:0]);
  wire hit_int_enable = !page_car && (dec_gword == GI_INT_ENABLE[9:0]);
  wire hit_restart = !page_car && (dec_gword == GI_RESTART[9:0]);

  // loop status block, eight words per carrier
  // The block base is not aligned to the block size, so the offset is taken first.
  localparam integer LOOP_OFFSET_W = LOOP_WORD_W + SIR_CAR_W;
  wire [LOOP_WORD_W-1:0] loop_word = dec_gword[LOOP_WORD_W-1:0] - GI_LOOP[LOOP_WORD_W-1:0];
  wire hit_loop = !page_car && (dec_gword >= GI_LOOP[9:0]) && (dec_gword < GI_LOOP_END[9:0]);
  wire hit_freq_offset = hit_loop && (loop_word == LI_FREQ_OFFSET[LOOP_WORD_W-1:0]);
  wire hit_rate_corr = hit_loop && (loop_word == LI_RATE_CORR[LOOP_WORD_W-1:0]);
  wire hit_noise_var = hit_loop && (loop_word == LI_NOISE_VAR[LOOP_WORD_W-1:0]);
  wire hit_eq_main = hit_loop && (loop_word == LI_EQ_MAIN[LOOP_WORD_W-1:0]);
  wire hit_hdr_status = hit_loop && (loop_word == LI_HDR_STATUS[LOOP_WORD_W-1:0]);

  wire hit_cfg = page_car && (dec_word < SIR_CFG_WORDS[4:0]);
  wire hit_act = page_car && (dec_word >= WI_ACT[4:0]) && (dec_word < WI_ACT_END[4:0]);
  wire hit_cstatus = page_car && (dec_word == WI_CSTATUS[4:0]);
  wire hit_sticky = page_car && (dec_word == WI_STICKY[4:0]);
  wire hit_cnt_clr = page_car && (dec_word == WI_CNT_CLR[4:0]);
  wire hit_eq_range = page_car && (dec_word == WI_EQ_RANGE[4:0]);
  wire hit_cnt = page_car && (dec_word >= WI_CNT[4:0]);

  wire hit_ro = hit_id || hit_status || hit_gen || hit_act || hit_cstatus || hit_cnt ||
      hit_eq_range || hit_freq_offset || hit_rate_corr || hit_noise_var || hit_eq_main ||
      hit_hdr_status;
  wire hit_rw = hit_ctrl || hit_int_status || hit_int_enable || hit_restart || hit_cfg ||
      hit_sticky || hit_cnt_clr;
  wire dec_error = !(hit_ro || hit_rw) || (write_q && hit_ro);
  wire dec_write = (state_q == ST_DECODE) && write_q && !dec_error;

  wire [3:0] act_index = dec_word[3:0] - WI_ACT[3:0];
  wire [3:0] cnt_index = hit_eq_range ? SIR_RF_CNT_EQ_RANGE[3:0] : {1'b0, dec_word[2:0]};

  // ==========================================================================
  // Strobes decoded ahead
  // ==========================================================================
  // The strobes to the statistics and the snapshot are decoded from the APB
  // bus in the clock that takes the transfer, so that they leave registers in
  // the decode clock. Each of them is a write or read of one word that always
  // decodes without error.
  wire take = (state_q == ST_IDLE) && psel && penable;
  wire take_write = take && pwrite;
  wire next_page_car = paddr[11];
  wire [4:0] next_word = paddr[6:2];
  wire [9:0] next_gword = paddr[11:2];
  wire [LOOP_WORD_W-1:0] next_loop_word = next_gword[LOOP_WORD_W-1:0] - GI_LOOP[LOOP_WORD_W-1:0];
  wire next_hit_freq_offset = !next_page_car && (next_gword >= GI_LOOP[9:0]) &&
      (next_gword < GI_LOOP_END[9:0]) && (next_loop_word == LI_FREQ_OFFSET[LOOP_WORD_W-1:0]);

  reg [NCNT-1:0] next_cnt_mask;
  integer b;

  always @(*) begin
    for (b = 0; b < NCNT; b = b + 1) begin
      next_cnt_mask[b] = pwdata[b] && pstrb[b>>3];
    end
  end

  reg snap_start_q;
  reg cnt_clr_valid_q;
  reg sticky_clr_valid_q;
  reg [SIR_CAR_W-1:0] clr_car_q;
  reg [NCNT-1:0] cnt_clr_mask_q;
  reg [NEVT-1:0] sticky_clr_mask_q;
  reg [NEVT-1:0] int_clr_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_start_q       <= 1'b0;
      cnt_clr_valid_q    <= 1'b0;
      sticky_clr_valid_q <= 1'b0;
      clr_car_q          <= {SIR_CAR_W{1'b0}};
      cnt_clr_mask_q     <= {NCNT{1'b0}};
      sticky_clr_mask_q  <= {NEVT{1'b0}};
      int_clr_mask_q     <= {NEVT{1'b0}};
    end else begin
      snap_start_q       <= take && !pwrite && next_hit_freq_offset;
      cnt_clr_valid_q    <= take_write && next_page_car && (next_word == WI_CNT_CLR[4:0]);
      sticky_clr_valid_q <= take_write && pstrb[0] && next_page_car &&
          (next_word == WI_STICKY[4:0]);
      int_clr_mask_q     <= (take_write && pstrb[0] && (next_gword == GI_INT_STATUS[9:0])) ?
          pwdata[NEVT-1:0] : {NEVT{1'b0}};
      if (take_write) begin
        clr_car_q         <= paddr[10:7];
        cnt_clr_mask_q    <= next_cnt_mask;
        sticky_clr_mask_q <= pwdata[NEVT-1:0];
      end
    end
  end

  wire snap_start = snap_start_q;

  // ==========================================================================
  // Control registers
  // ==========================================================================
  reg steer_en_q;
  reg [NEVT-1:0] int_enable_q;
  reg [SIR_CAR_W-1:0] restart_car_q;
  reg [SIR_CAR_W-1:0] refused_car_q;
  reg refused_rate_q;
  reg refused_symrate_q;
  reg refused_credit_q;
  reg refused_range_q;

  wire [SIR_CAR_W-1:0] go_car = strb_q[0] ? wdata_q[SIR_RF_RESTART_CAR_LSB+:SIR_CAR_W] :
      restart_car_q;
  wire go = dec_write && hit_restart && strb_q[1] && wdata_q[SIR_RF_RESTART_GO];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steer_en_q    <= SIR_RF_CTRL_RESET[SIR_RF_CTRL_STEER_EN];
      int_enable_q  <= {NEVT{1'b0}};
      restart_car_q <= {SIR_CAR_W{1'b0}};
    end else if (dec_write) begin
      if (hit_ctrl && strb_q[0]) begin
        steer_en_q <= wdata_q[SIR_RF_CTRL_STEER_EN];
      end
      if (hit_int_enable && strb_q[0]) begin
        int_enable_q <= wdata_q[NEVT-1:0];
      end
      if (hit_restart && strb_q[0]) begin
        restart_car_q <= wdata_q[SIR_RF_RESTART_CAR_LSB+:SIR_CAR_W];
      end
    end
  end

  // ==========================================================================
  // Shadow settings
  // ==========================================================================
  localparam [SIR_CFG_W-1:0] CFG_MASK = {
    SIR_RF_CFG_MASK9,
    SIR_RF_CFG_MASK8,
    SIR_RF_CFG_MASK7,
    SIR_RF_CFG_MASK6,
    SIR_RF_CFG_MASK5,
    SIR_RF_CFG_MASK4,
    SIR_RF_CFG_MASK3,
    SIR_RF_CFG_MASK2,
    SIR_RF_CFG_MASK1,
    SIR_RF_CFG_MASK0
  };

  // THRESH is the only settings field with a reset value other than 0
  localparam [SIR_CFG_W-1:0] CFG_RESET = {{(SIR_CFG_W - 8) {1'b0}}, SIR_RF_THRESH_RESET} <<
      SIR_CFG_THRESH_LSB;

  reg  [NC*SIR_CFG_W-1:0] active_q;
  wire [            31:0] cfg_wmask = byte_mask & CFG_MASK[dec_word[3:0]*32+:32];

  // One RAM row per carrier. The row of the addressed carrier is read when a
  // transfer is taken and the row of the restarted carrier when a restart is
  // requested. A transfer that requests a restart reads the restarted row
  // already when it is taken, so the plan's word register holds that row in
  // the first clock of ST_GUARD. No other read is made until the transfer
  // ends, so the row stays on the RAM output for the decode, the plan check
  // and the commit.
  wire next_go = take_write && (next_gword == GI_RESTART[9:0]) && pstrb[1] &&
      pwdata[SIR_RF_RESTART_GO];
  wire [SIR_CAR_W-1:0] next_go_car = pstrb[0] ? pwdata[SIR_RF_RESTART_CAR_LSB+:SIR_CAR_W] :
      restart_car_q;

  wire                    shadow_rd_en = take || go;
  wire [   SIR_CAR_W-1:0] shadow_rd_car = go ? go_car : next_go ? next_go_car : paddr[10:7];
  reg  [   SIR_CAR_W-1:0] shadow_car_q;
  wire [   SIR_CFG_W-1:0] shadow_rd_row;

  // A row never written since reset reads as the reset value, because RAMs
  // have no reset. Its first write merges into that value.
  // row_valid_q is the valid bit of the row on the RAM output.
  reg  [          NC-1:0] shadow_valid_q;
  reg                     row_valid_q;
  wire [   SIR_CFG_W-1:0] shadow_row = row_valid_q ? (shadow_rd_row & CFG_MASK) : CFG_RESET;

  wire                    shadow_wr_en = dec_write && hit_cfg;
  reg  [   SIR_CFG_W-1:0] shadow_wr_row;

  always @(*) begin
    shadow_wr_row = shadow_row;
    shadow_wr_row[dec_word[3:0]*32+:32] = (shadow_row[dec_word[3:0]*32+:32] & ~cfg_wmask) |
        (wdata_q & cfg_wmask);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_car_q   <= {SIR_CAR_W{1'b0}};
      shadow_valid_q <= {NC{1'b0}};
      row_valid_q    <= 1'b0;
    end else begin
      if (shadow_rd_en) begin
        shadow_car_q <= shadow_rd_car;
        row_valid_q  <= shadow_valid_q[shadow_rd_car];
      end else if (shadow_wr_en && (dec_car == shadow_car_q)) begin
        row_valid_q <= 1'b1;
      end
      if (shadow_wr_en) begin
        shadow_valid_q[dec_car] <= 1'b1;
      end
    end
  end

  sir_ram_1r1w #(
      .DATA_W(SIR_CFG_W),
      .ADDR_W(SIR_CAR_W)
  ) u_shadow_ram (
      .clk    (clk),
      .wr_en  (shadow_wr_en),
      .wr_addr(dec_car),
      .wr_data(shadow_wr_row),
      .rd_en  (shadow_rd_en),
      .rd_addr(shadow_rd_car),
      .rd_data(shadow_rd_row)
  );

  // ==========================================================================
  // Restart: guard, plan check, commit
  // ==========================================================================
  reg [SIR_CAR_W-1:0] chk_car_q;
  reg [GUARD_W-1:0] guard_q[0:NC-1];
  reg [NC*SIR_GEN_W-1:0] gen_q;
  reg restart_valid_q;
  reg [SIR_CAR_W-1:0] restart_out_car_q;
  reg refuse_q;

  // guard_state_q is set in ST_GUARD and chk_free_q while the guard of
  // chk_car_q is zero, so that the plan starts from two flops.
  reg guard_state_q;
  reg chk_free_q;

  wire plan_start = guard_state_q && chk_free_q;

  // plan word and carrier
  // plan_car_q is loaded from the bus with the early read of the restarted
  // row. It equals chk_car_q from the decode clock on, and as a flop of its
  // own it drives only the plan.
  reg [31:0] plan_word_q;
  reg [SIR_CAR_W-1:0] plan_car_q;

  always @(posedge clk) begin
    plan_word_q <= shadow_row[31:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_car_q <= {SIR_CAR_W{1'b0}};
    end else if (next_go) begin
      plan_car_q <= next_go_car;
    end
  end

  wire plan_done;
  wire plan_ok;
  wire plan_rate;
  wire plan_symrate;
  wire plan_credit;
  wire plan_range;
  wire commit = (state_q == ST_CHECK) && plan_done && plan_ok;
  wire refuse = (state_q == ST_CHECK) && plan_done && !plan_ok;

  wire [SIR_CAR_W-1:0] chk_car_next = go ? go_car : chk_car_q;
  wire chk_free_next = !(commit && (chk_car_q == chk_car_next)) &&
      (guard_q[chk_car_next] <= {{(GUARD_W - 1) {1'b0}}, 1'b1});

  reg [NC*32-1:0] act_word0;
  integer c;

  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      act_word0[c*32+:32] = active_q[c*SIR_CFG_W+:32];
    end
  end

  // The plan stores the committed candidate one clock late, from
  // restart_valid_q. The candidate holds until the next start, which comes
  // after the response of the transfer at the earliest.
  sir_rf_plan u_plan (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (plan_start),
      .start_car      (plan_car_q),
      .start_word     (plan_word_q),
      .act_word       (act_word0),
      .commit         (restart_valid_q),
      .done           (plan_done),
      .ok             (plan_ok),
      .refused_rate   (plan_rate),
      .refused_symrate(plan_symrate),
      .refused_credit (plan_credit),
      .refused_range  (plan_range)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q          <= {NC{CFG_RESET}};
      gen_q             <= {(NC * SIR_GEN_W) {1'b0}};
      restart_valid_q   <= 1'b0;
      restart_out_car_q <= {SIR_CAR_W{1'b0}};
      refuse_q          <= 1'b0;
      guard_state_q     <= 1'b0;
      chk_free_q        <= 1'b1;
      chk_car_q         <= {SIR_CAR_W{1'b0}};
      refused_car_q     <= {SIR_CAR_W{1'b0}};
      refused_rate_q    <= 1'b0;
      refused_symrate_q <= 1'b0;
      refused_credit_q  <= 1'b0;
      refused_range_q   <= 1'b0;
    end else begin
      restart_valid_q <= commit;
      refuse_q        <= refuse;
      guard_state_q   <= go || (guard_state_q && !plan_start);
      chk_free_q      <= chk_free_next;
      chk_car_q       <= chk_car_next;
      if (commit) begin
        active_q[chk_car_q*SIR_CFG_W+:SIR_CFG_W] <= shadow_row;
        gen_q[chk_car_q*SIR_GEN_W+:SIR_GEN_W] <= gen_q[chk_car_q*SIR_GEN_W+:SIR_GEN_W] + 1'b1;
        restart_out_car_q <= chk_car_q;
      end
      if (refuse) begin
        refused_car_q     <= chk_car_q;
        refused_rate_q    <= plan_rate;
        refused_symrate_q <= plan_symrate;
        refused_credit_q  <= plan_credit;
        refused_range_q   <= plan_range;
      end
    end
  end

  // guard timers
  integer g;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < NC; g = g + 1) begin
        guard_q[g] <= {GUARD_W{1'b0}};
      end
    end else begin
      for (g = 0; g < NC; g = g + 1) begin
        if (commit && (chk_car_q == g[SIR_CAR_W-1:0])) begin
          guard_q[g] <= SIR_RESTART_GUARD[GUARD_W-1:0] - 1'b1;
        end else if (guard_q[g] != {GUARD_W{1'b0}}) begin
          guard_q[g] <= guard_q[g] - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Counters, sticky bits and interrupt
  // ==========================================================================
  wire [NC*NCNT*32-1:0] cnt_flat;
  wire [NC*NEVT-1:0] sticky_flat;
  wire [NEVT-1:0] stats_int_status;
  reg irq_q;

  // A refusal reaches the statistics from refuse_q, one clock late. Its
  // interrupt bit is merged here for that clock, so the interrupt status and
  // irq keep their timing.
  wire [NEVT-1:0] refuse_bit = {{(NEVT - 1) {1'b0}}, refuse_q} << SIR_RF_EVT_REFUSED;
  wire [NEVT-1:0] int_status = stats_int_status | refuse_bit;

  sir_rf_stats u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .fs_evt_valid    (fs_evt_valid),
      .fs_evt_car      (fs_evt_car),
      .fs_evt          (fs_evt),
      .hd_out_valid    (hd_out_valid),
      .hd_out_car      (hd_out_car),
      .hd_out_ok       (hd_out_ok),
      .hd_out_mod      (hd_out_bits[SIR_HDR_MOD_LSB+:2]),
      .hd_out_ncorr    (hd_out_ncorr),
      .ob_frame_valid  (ob_frame_valid),
      .ob_frame_car    (ob_frame_car),
      .ob_trunc_valid  (ob_trunc_valid),
      .ob_trunc_car    (ob_trunc_car),
      .cr_slip_valid   (cr_slip_valid),
      .cr_slip_car     (cr_slip_car),
      .fe_ovf_valid    (fe_ovf_valid),
      .fe_ovf_car      (fe_ovf_car),
      .acq_ovf_valid   (acq_ovf_valid),
      .acq_ovf_car     (acq_ovf_car),
      .acq_lol_valid   (acq_lol_valid),
      .acq_lol_car     (acq_lol_car),
      .fs_skip_valid   (fs_skip_valid),
      .fs_skip_car     (fs_skip_car),
      .cr_skip_valid   (cr_skip_valid),
      .cr_skip_car     (cr_skip_car),
      .dm_skip_valid   (dm_skip_valid),
      .dm_skip_car     (dm_skip_car),
      .eq_range_valid  (eq_range_valid),
      .eq_range_car    (eq_range_car),
      .refused_valid   (refuse_q),
      .refused_car     (refused_car_q),
      .cnt_clr_valid   (cnt_clr_valid_q),
      .cnt_clr_car     (clr_car_q),
      .cnt_clr_mask    (cnt_clr_mask_q),
      .sticky_clr_valid(sticky_clr_valid_q),
      .sticky_clr_car  (clr_car_q),
      .sticky_clr_mask (sticky_clr_mask_q),
      .int_clr_mask    (int_clr_mask_q),
      .cnt_flat        (cnt_flat),
      .sticky_flat     (sticky_flat),
      .int_status      (stats_int_status)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(int_status & int_enable_q);
    end
  end

  // ==========================================================================
  // Loop status snapshot
  // ==========================================================================
  // The loop status block takes the APB word address straight from the bus
  // and registers its read data in the clock that takes the transfer.
  wire snap_take;
  wire [SIR_TIM_CORR_W-1:0] snap_corr;
  wire [SIR_NV_W-1:0] snap_nv;
  wire [SIR_EQ_TAP_W-1:0] snap_main;
  wire [SIR_RF_HDR_STATUS_W-1:0] snap_hdr;

  sir_rf_loop u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (gen_q),
      .rf_restart_valid(restart_valid_q),
      .rf_restart_car  (restart_out_car_q),
      .acq_state       (acq_state),
      .fs_evt_valid    (fs_evt_valid),
      .fs_evt_car      (fs_evt_car),
      .fs_evt_gen      (fs_evt_gen),
      .fs_evt          (fs_evt),
      .hd_out_valid    (hd_out_valid),
      .hd_out_car      (hd_out_car),
      .hd_out_gen      (hd_out_gen),
      .hd_out_ok       (hd_out_ok),
      .hd_out_bits     (hd_out_bits),
      .hd_out_ncorr    (hd_out_ncorr),
      .snap_start      (snap_start),
      .snap_take       (snap_take),
      .stat_car        (rf_stat_car),
      .tim_stat_corr   (tim_stat_corr),
      .dm_stat_nv      (dm_stat_nv),
      .eq_stat_main    (eq_stat_main),
      .read_word       (paddr[LOOP_OFFSET_W+1:2]),
      .read_corr       (snap_corr),
      .read_nv         (snap_nv),
      .read_main       (snap_main),
      .read_hdr        (snap_hdr)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (hit_id) begin
      read_value = SIR_RF_ID_VALUE;
    end
    if (hit_ctrl) begin
      read_value[SIR_RF_CTRL_STEER_EN] = steer_en_q;
    end
    if (hit_status) begin
      read_value[SIR_RF_STATUS_LOCK_LSB+:SIR_RF_STATUS_LOCK_W] = cr_lock;
      read_value[SIR_RF_STATUS_REFUSED_CAR_LSB+:SIR_RF_STATUS_REFUSED_CAR_W] = refused_car_q;
      read_value[SIR_RF_STATUS_REFUSED_RATE] = refused_rate_q;
      read_value[SIR_RF_STATUS_REFUSED_CREDIT] = refused_credit_q;
      read_value[SIR_RF_STATUS_REFUSED_RANGE] = refused_range_q;
      read_value[SIR_RF_STATUS_REFUSED_SYMRATE] = refused_symrate_q;
    end
    if (hit_gen) begin
      read_value = gen_q;
    end
    if (hit_int_status) begin
      read_value[NEVT-1:0] = int_status;
    end
    if (hit_int_enable) begin
      read_value[NEVT-1:0] = int_enable_q;
    end
    if (hit_restart) begin
      read_value[SIR_RF_RESTART_CAR_LSB+:SIR_RF_RESTART_CAR_W] = restart_car_q;
    end
    if (hit_cfg) begin
      read_value = shadow_row[dec_word[3:0]*32+:32];
    end
    if (hit_act) begin
      read_value = active_q[dec_car*SIR_CFG_W+act_index*32+:32];
    end
    if (hit_cstatus) begin
      read_value[SIR_RF_CSTATUS_ACQ_LSB+:SIR_RF_CSTATUS_ACQ_W] = acq_state[dec_car*SIR_ACQ_W+:SIR_ACQ_W];
      read_value[SIR_RF_CSTATUS_LOCK] = cr_lock[dec_car];
      read_value[SIR_RF_CSTATUS_GEN_LSB+:SIR_RF_CSTATUS_GEN_W] = gen_q[dec_car*SIR_GEN_W+:SIR_GEN_W];
      read_value[SIR_RF_CSTATUS_GUARD] = guard_q[dec_car] != {GUARD_W{1'b0}};
    end
    if (hit_sticky) begin
      read_value[NEVT-1:0] = sticky_flat[dec_car*NEVT+:NEVT];
    end
    if (hit_cnt || hit_eq_range) begin
      read_value = cnt_flat[(dec_car*NCNT+{28'd0, cnt_index})*32+:32];
    end
    if (hit_rate_corr) begin
      read_value = {{(32 - SIR_TIM_CORR_W) {snap_corr[SIR_TIM_CORR_W-1]}}, snap_corr};
    end
    if (hit_noise_var) begin
      read_value[SIR_NV_W-1:0] = snap_nv;
    end
    if (hit_eq_main) begin
      read_value[SIR_EQ_TAP_W-1:0] = snap_main;
    end
    if (hit_hdr_status) begin
      read_value[SIR_RF_HDR_STATUS_W-1:0] = snap_hdr;
    end
  end

  // ==========================================================================
  // Transfer sequencing
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      addr_q   <= 10'd0;
      write_q  <= 1'b0;
      wdata_q  <= 32'd0;
      strb_q   <= 4'd0;
      prdata_q <= 32'd0;
      slverr_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (psel && penable) begin
            addr_q  <= paddr[11:2];
            write_q <= pwrite;
            wdata_q <= pwdata;
            strb_q  <= pwrite ? pstrb : 4'd0;
            state_q <= ST_DECODE;
          end
        end
        ST_DECODE: begin
          prdata_q <= write_q ? 32'd0 : read_value;
          slverr_q <= dec_error;
          state_q  <= go ? ST_GUARD : snap_start ? ST_SNAP : ST_RESP;
        end
        ST_SNAP: begin
          if (snap_take) begin
            prdata_q <= mix_stat_offset;
            state_q  <= ST_RESP;
          end
        end
        ST_GUARD: begin
          if (plan_start) begin
            state_q <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (plan_done) begin
            slverr_q <= !plan_ok;
            state_q  <= ST_RESP;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign pready           = (state_q == ST_RESP);
  assign prdata           = prdata_q;
  assign pslverr          = (state_q == ST_RESP) && slverr_q;
  assign rf_cfg           = active_q;
  assign rf_gen           = gen_q;
  assign rf_restart_valid = restart_valid_q;
  assign rf_restart_car   = restart_out_car_q;
  assign rf_steer_en      = steer_en_q;
  assign irq              = irq_q;

endmodule
