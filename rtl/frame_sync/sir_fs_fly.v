// ============================================================================
// sir_fs_fly.v : frame cursor, flywheel, settle and annotation
// ============================================================================

module sir_fs_fly (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    acq_state,
    cr_freq,
    pre_car,
    sym_valid,
    sym_car,
    sym_gen,
    sym_seq,
    sym_retune,
    sym_count,
    corr_above,
    corr_peak,
    hdr_state,
    hdr_mod,
    hdr_length,
    hdr_pilot,
    ret_valid,
    ret_car,
    load_phase,
    load_freq,
    ann_valid,
    ann_kind,
    ann_index,
    ann_mod,
    ann_first,
    ann_last,
    ann_discard,
    ann_load_phase,
    ann_load_freq,
    det_valid,
    det_car,
    det_base,
    det_refine,
    det_search,
    det_cr_freq,
    hend_valid,
    hend_car,
    evt_req_valid,
    evt_req_car,
    evt_req,
    fs_bar_valid,
    fs_bar_car,
    fs_bar_gen,
    fs_bar_seq
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer CNT_W = 16;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [NC*SIR_ACQ_W-1:0] acq_state;
  input wire [NC*SIR_FREQ_W-1:0] cr_freq;
  input wire [SIR_CAR_W-1:0] pre_car;
  input wire sym_valid;
  input wire [SIR_CAR_W-1:0] sym_car;
  input wire [SIR_GEN_W-1:0] sym_gen;
  input wire [SIR_SEQ_W-1:0] sym_seq;
  input wire sym_retune;
  input wire [CNT_W-1:0] sym_count;
  input wire corr_above;
  input wire corr_peak;
  input wire [NC*2-1:0] hdr_state;
  input wire [NC*2-1:0] hdr_mod;
  input wire [NC*SIR_LEN_FIELD_W-1:0] hdr_length;
  input wire [NC-1:0] hdr_pilot;
  input wire ret_valid;
  input wire [SIR_CAR_W-1:0] ret_car;
  input wire [NC*SIR_PHASE_W-1:0] load_phase;
  input wire [NC*SIR_FREQ_W-1:0] load_freq;
  output reg ann_valid;
  output reg [SIR_KIND_W-1:0] ann_kind;
  output reg [SIR_INDEX_W-1:0] ann_index;
  output reg [1:0] ann_mod;
  output reg ann_first;
  output reg ann_last;
  output reg ann_discard;
  output reg [SIR_PHASE_W-1:0] ann_load_phase;
  output reg [SIR_FREQ_W-1:0] ann_load_freq;
  output reg det_valid;
  output reg [SIR_CAR_W-1:0] det_car;
  output reg [CNT_W-1:0] det_base;
  output reg det_refine;
  output reg det_search;
  output reg [SIR_FREQ_W-1:0] det_cr_freq;
  output reg hend_valid;
  output reg [SIR_CAR_W-1:0] hend_car;
  output reg evt_req_valid;
  output reg [SIR_CAR_W-1:0] evt_req_car;
  output reg [SIR_FSE_W-1:0] evt_req;
  output reg fs_bar_valid;
  output reg [SIR_CAR_W-1:0] fs_bar_car;
  output reg [SIR_GEN_W-1:0] fs_bar_gen;
  output reg [SIR_SEQ_W-1:0] fs_bar_seq;

  // ==========================================================================
  // Constants
  // ==========================================================================
  // flywheel modes
  localparam [1:0] FW_OFF = 2'd0;
  localparam [1:0] FW_KNOWN = 2'd1;
  localparam [1:0] FW_ANY = 2'd2;

  // cursor parts
  localparam [2:0] P_SOF = 3'd0;
  localparam [2:0] P_HDR = 3'd1;
  localparam [2:0] P_FIRST = 3'd2;
  localparam [2:0] P_DATA = 3'd3;
  localparam [2:0] P_PILOT = 3'd4;
  localparam [2:0] P_LOST = 3'd5;

  // settle states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_MARK = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;

  localparam [1:0] HST_WAIT = 2'd1;
  localparam [1:0] HST_OK = 2'd2;

  localparam integer SETTLE_SYMS = 64;
  localparam integer MIN_FRAME = SIR_SOF_LEN + SIR_HDR_LEN + SIR_BLOCK_LEN;
  localparam integer LEGAL_FIRST = MIN_FRAME + SIR_SOF_LEN;  // position of the confirming symbol
  localparam integer MAX_FRAME = MIN_FRAME + 31 * (SIR_BLOCK_LEN + SIR_PILOT_LEN);
  localparam integer ANY_MISS = MAX_FRAME + SIR_SOF_LEN + 1;
  localparam integer BAR_HDR0 = SIR_HDR_LEN + SIR_EQ_LOOKAHEAD;
  localparam integer BAR_SOF31 = SIR_HDR_LEN + 1 + SIR_EQ_LOOKAHEAD;
  localparam [CNT_W-1:0] ANY_MISS_POS = ANY_MISS[CNT_W-1:0];
  localparam [SIR_SEQ_W-1:0] BAR_FROM_HDR0 = BAR_HDR0[SIR_SEQ_W-1:0];
  localparam [SIR_SEQ_W-1:0] BAR_FROM_SOF31 = BAR_SOF31[SIR_SEQ_W-1:0];

  // ==========================================================================
  // Per-carrier context
  // ==========================================================================
  reg  [      1:0] fw_r                                        [0:NC-1];
  reg  [   NC-1:0] act_r;
  reg  [      2:0] part_r                                      [0:NC-1];
  reg  [      9:0] idx_r                                       [0:NC-1];
  reg  [      4:0] blk_r                                       [0:NC-1];
  reg  [CNT_W-1:0] pos_r                                       [0:NC-1];
  reg  [      1:0] fmod_r                                      [0:NC-1];
  reg  [      4:0] flen_r                                      [0:NC-1];
  reg  [   NC-1:0] fpil_r;
  reg  [   NC-1:0] fsearch_r;
  reg  [   NC-1:0] crload_r;
  reg  [      3:0] miss_r                                      [0:NC-1];
  reg  [   NC-1:0] anyfree_r;
  reg  [   NC-1:0] started_r;
  reg  [      9:0] r1024_r                                     [0:NC-1];
  reg  [      5:0] q1024_r                                     [0:NC-1];
  reg  [     10:0] r1056_r                                     [0:NC-1];
  reg  [      5:0] q1056_r                                     [0:NC-1];
  reg  [      1:0] settle_r                                    [0:NC-1];
  reg  [     15:0] scount_r                                    [0:NC-1];
  reg  [      6:0] srun_r                                      [0:NC-1];

  // ==========================================================================
  // Context read, one clock ahead of the symbol step
  // ==========================================================================
  // A symbol of the same carrier is at least 8 clocks away, so the snapshot
  // only has to follow a retune or restart that lands in the same clock.
  reg  [      1:0] sn_fw;
  reg              sn_act;
  reg  [      2:0] sn_part;
  reg  [      9:0] sn_idx;
  reg  [      4:0] sn_blk;
  reg  [CNT_W-1:0] sn_pos;
  reg  [      3:0] sn_miss;
  reg  [      4:0] sn_flen;
  reg  [      1:0] sn_fmod;
  reg              sn_fpil;
  reg              sn_fsearch;
  reg              sn_crload;
  reg              sn_anyfree;
  reg              sn_started;
  reg  [      9:0] sn_r1024;
  reg  [      5:0] sn_q1024;
  reg  [     10:0] sn_r1056;
  reg  [      5:0] sn_q1056;
  reg  [      1:0] sn_settle;
  reg  [     15:0] sn_scount;
  reg  [      6:0] sn_srun;
  reg              sn_kill;

  wire             pre_ret = ret_valid && (ret_car == pre_car);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_fw      <= FW_OFF;
      sn_act     <= 1'b0;
      sn_part    <= P_SOF;
      sn_idx     <= 10'd0;
      sn_blk     <= 5'd0;
      sn_pos     <= {CNT_W{1'b0}};
      sn_miss    <= 4'd0;
      sn_flen    <= 5'd0;
      sn_fmod    <= 2'd0;
      sn_fpil    <= 1'b0;
      sn_fsearch <= 1'b0;
      sn_crload  <= 1'b0;
      sn_anyfree <= 1'b0;
      sn_started <= 1'b0;
      sn_r1024   <= 10'd0;
      sn_q1024   <= 6'd0;
      sn_r1056   <= 11'd0;
      sn_q1056   <= 6'd0;
      sn_settle  <= ST_IDLE;
      sn_scount  <= 16'd0;
      sn_srun    <= 7'd0;
      sn_kill    <= 1'b0;
    end else begin
      sn_fw      <= fw_r[pre_car];
      sn_act     <= act_r[pre_car];
      sn_part    <= part_r[pre_car];
      sn_idx     <= idx_r[pre_car];
      sn_blk     <= blk_r[pre_car];
      sn_pos     <= pos_r[pre_car];
      sn_miss    <= miss_r[pre_car];
      sn_flen    <= flen_r[pre_car];
      sn_fmod    <= fmod_r[pre_car];
      sn_fpil    <= fpil_r[pre_car];
      sn_fsearch <= fsearch_r[pre_car];
      sn_crload  <= crload_r[pre_car];
      sn_anyfree <= anyfree_r[pre_car];
      sn_started <= started_r[pre_car];
      sn_r1024   <= r1024_r[pre_car];
      sn_q1024   <= q1024_r[pre_car];
      sn_r1056   <= r1056_r[pre_car];
      sn_q1056   <= q1056_r[pre_car];
      sn_settle  <= pre_ret ? ST_MARK : settle_r[pre_car];
      sn_scount  <= pre_ret ? 16'd0 : scount_r[pre_car];
      sn_srun    <= srun_r[pre_car];
      sn_kill    <= rf_restart_valid && (rf_restart_car == pre_car);
    end
  end

  // ==========================================================================
  // Symbol step
  // ==========================================================================
  wire [SIR_CAR_W-1:0] c = sym_car;
  wire live = sym_valid && (sym_gen == rf_gen[c*SIR_GEN_W+:SIR_GEN_W]) && !sn_kill &&
       !(rf_restart_valid && (rf_restart_car == c));
  wire [SIR_ACQ_W-1:0] acq = acq_state[c*SIR_ACQ_W+:SIR_ACQ_W];
  wire acq_locked = (acq == SIR_ACQ_FRAMELOCK) || (acq == SIR_ACQ_TRACK) || (acq == SIR_ACQ_HOLD);
  wire [3:0] miss_limit = rf_cfg[c*SIR_CFG_W+SIR_CFG_MISS_LSB+:4];
  wire [15:0] settle_limit = rf_cfg[c*SIR_CFG_W+SIR_CFG_SETTLE_LSB+:16];
  wire [1:0] hst = hdr_state[c*2+:2];

  // current context
  wire [1:0] fw = sn_fw;
  wire act = sn_act;
  wire [2:0] part = sn_part;
  wire [9:0] idx = sn_idx;
  wire [4:0] blk = sn_blk;
  wire [CNT_W-1:0] pos = sn_pos;
  wire [3:0] miss = sn_miss;
  wire [4:0] flen = sn_flen;
  wire legal = sn_started && (((sn_r1024 == 10'd0) && !sn_q1024[5]) ||
                                ((sn_r1056 == 11'd0) && !sn_q1056[5]));

  // next context
  reg [1:0] n_fw;
  reg n_act;
  reg [2:0] n_part;
  reg [9:0] n_idx;
  reg [4:0] n_blk;
  reg [CNT_W-1:0] n_pos;
  reg [1:0] n_fmod;
  reg [4:0] n_flen;
  reg n_fpil;
  reg n_fsearch;
  reg n_crload;
  reg [3:0] n_miss;
  reg n_anyfree;
  reg n_started;
  reg [9:0] n_r1024;
  reg [5:0] n_q1024;
  reg [10:0] n_r1056;
  reg [5:0] n_q1056;
  reg [1:0] n_settle;
  reg [15:0] n_scount;
  reg [6:0] n_srun;

  // step outputs
  reg [SIR_KIND_W-1:0] o_kind;
  reg [SIR_INDEX_W-1:0] o_index;
  reg [1:0] o_mod;
  reg o_first;
  reg o_last;
  reg o_discard;
  reg o_det;
  reg [CNT_W-1:0] o_base;
  reg [SIR_SEQ_W-1:0] o_bar_seq;
  reg o_hend;
  reg [SIR_FSE_W-1:0] o_evt;
  reg settled;
  reg settle_to;
  reg free_ok;
  reg [4:0] miss_next;

  always @(*) begin
    n_fw      = fw;
    n_act     = act;
    n_part    = part;
    n_idx     = idx;
    n_blk     = blk;
    n_pos     = pos + 1'b1;
    n_fmod    = sn_fmod;
    n_flen    = flen;
    n_fpil    = sn_fpil;
    n_fsearch = sn_fsearch;
    n_crload  = sn_crload;
    n_miss    = miss;
    n_anyfree = sn_anyfree;
    n_started = sn_started;
    n_r1024   = sn_r1024;
    n_q1024   = sn_q1024;
    n_r1056   = sn_r1056;
    n_q1056   = sn_q1056;
    n_settle  = sn_settle;
    n_scount  = sn_scount;
    n_srun    = sn_srun;
    o_kind    = SIR_KIND_NONE;
    o_index   = {SIR_INDEX_W{1'b0}};
    o_mod     = SIR_MOD_BPSK;
    o_first   = 1'b0;
    o_last    = 1'b0;
    o_discard = 1'b0;
    o_det     = 1'b0;
    o_base    = sym_count - 16'd32;
    o_bar_seq = sym_seq + BAR_FROM_HDR0;
    o_hend    = 1'b0;
    o_evt     = {SIR_FSE_W{1'b0}};
    settle_to = 1'b0;
    miss_next = {1'b0, miss} + 5'd1;

    // settle after a retune
    settled   = (sn_settle == ST_IDLE);
    if (!settled) begin
      n_scount = sn_scount + 16'd1;
      if ((sn_settle == ST_MARK) && sym_retune) begin
        n_settle = ST_RUN;
        n_srun   = 7'd0;
      end else if (sn_settle == ST_RUN) begin
        n_srun = sn_srun + 7'd1;
        if (n_srun == SETTLE_SYMS[6:0]) begin
          n_settle = ST_IDLE;
        end
      end
      if ((n_settle != ST_IDLE) && (n_scount >= settle_limit)) begin
        settle_to = 1'b1;
      end
    end

    // legal frame ends after a lost header
    if (sn_started) begin
      if (sn_r1024 == 10'd1023) begin
        n_r1024 = 10'd0;
        n_q1024 = sn_q1024 + 6'd1;
      end else begin
        n_r1024 = sn_r1024 + 10'd1;
      end
      if (sn_r1056 == 11'd1055) begin
        n_r1056 = 11'd0;
        n_q1056 = sn_q1056 + 6'd1;
      end else begin
        n_r1056 = sn_r1056 + 11'd1;
      end
    end else if (pos + 1'b1 == LEGAL_FIRST[CNT_W-1:0]) begin
      n_started = 1'b1;
      n_r1024   = 10'd0;
      n_q1024   = 6'd0;
      n_r1056   = 11'd0;
      n_q1056   = 6'd0;
    end

    // cursor
    if (act) begin
      case (part)
        P_SOF: begin
          o_kind  = SIR_KIND_SOF;
          o_index = idx[SIR_INDEX_W-1:0];
          n_idx   = idx + 10'd1;
          if (idx == 10'd31) begin
            n_part    = P_HDR;
            n_idx     = 10'd0;
            n_fsearch = (acq == SIR_ACQ_SEARCH);
            if (corr_above && settled) begin
              o_evt[SIR_FSE_SOF] = 1'b1;
              n_miss             = 4'd0;
              o_det              = 1'b1;
            end else if (miss_next > {1'b0, miss_limit}) begin
              o_evt[SIR_FSE_SOF_MISS]  = 1'b1;
              o_evt[SIR_FSE_LOCK_LOST] = 1'b1;
              n_fw                     = FW_OFF;
              n_act                    = 1'b0;
            end else begin
              o_evt[SIR_FSE_SOF_MISS] = 1'b1;
              n_miss                  = miss_next[3:0];
              o_det                   = 1'b1;
            end
            o_base    = sym_count - 16'd31;
            o_bar_seq = sym_seq + BAR_FROM_SOF31;
          end
        end
        P_HDR: begin
          o_kind  = SIR_KIND_HDR;
          o_index = idx[SIR_INDEX_W-1:0];
          n_idx   = idx + 10'd1;
          if (idx == 10'd35) begin
            o_hend = 1'b1;
            n_part = P_FIRST;
            n_idx  = 10'd0;
          end
        end
        default: begin
          // header outcome is taken at the first data symbol
          if (part == P_FIRST) begin
            if (hst == HST_OK) begin
              n_part = P_DATA;
              n_fw   = FW_KNOWN;
              n_fmod = hdr_mod[c*2+:2];
              n_flen = hdr_length[c*SIR_LEN_FIELD_W+:SIR_LEN_FIELD_W];
              n_fpil = hdr_pilot[c];
              n_blk  = 5'd0;
            end else begin
              n_part    = P_LOST;
              n_fw      = (fw == FW_OFF) ? FW_OFF : FW_ANY;
              n_anyfree = 1'b0;
            end
          end
          if (n_part == P_DATA) begin
            o_kind    = SIR_KIND_DATA;
            o_index   = idx[SIR_INDEX_W-1:0];
            o_mod     = n_fmod;
            o_discard = n_fsearch;
            o_first   = (part == P_FIRST);
            o_last    = (n_blk == n_flen) && (idx == 10'd1023);
            n_idx     = idx + 10'd1;
            if (idx == 10'd1023) begin
              n_idx = 10'd0;
              if (n_blk == n_flen) begin
                n_part    = P_SOF;
                n_pos     = {CNT_W{1'b0}};
                n_started = 1'b0;
              end else if (n_fpil) begin
                n_part = P_PILOT;
              end else begin
                n_blk = n_blk + 5'd1;
              end
            end
          end else if (part == P_PILOT) begin
            o_kind    = SIR_KIND_PILOT;
            o_index   = idx[SIR_INDEX_W-1:0];
            o_discard = n_fsearch;
            n_idx     = idx + 10'd1;
            if (idx == 10'd31) begin
              n_part = P_DATA;
              n_idx  = 10'd0;
              n_blk  = blk + 5'd1;
            end
          end else begin
            o_discard = 1'b1;
          end
        end
      endcase
    end

    // coasting after a lost header: count a miss once the longest frame has passed
    if ((fw == FW_ANY) && act && (part == P_LOST) && (pos == ANY_MISS_POS)) begin
      if (miss_next > {1'b0, miss_limit}) begin
        o_evt[SIR_FSE_SOF_MISS]  = 1'b1;
        o_evt[SIR_FSE_LOCK_LOST] = 1'b1;
        n_fw                     = FW_OFF;
        n_act                    = 1'b0;
      end else begin
        o_evt[SIR_FSE_SOF_MISS] = 1'b1;
        n_miss                  = miss_next[3:0];
        n_anyfree               = 1'b1;
        n_pos                   = 16'd33;
        n_started               = 1'b0;
      end
    end

    // free detection, confirmed one symbol after the correlation peak
    free_ok = corr_peak && settled && (hst != HST_WAIT) &&
        (((fw == FW_OFF) && (!act || (part == P_LOST))) ||
         ((fw == FW_ANY) && act && (part == P_LOST) && (sn_anyfree || legal)));
    if (free_ok && (n_act == act)) begin
      o_kind             = SIR_KIND_HDR;
      o_index            = {SIR_INDEX_W{1'b0}};
      o_discard          = 1'b0;
      o_det              = 1'b1;
      o_evt              = {SIR_FSE_W{1'b0}};
      o_evt[SIR_FSE_SOF] = 1'b1;
      n_act              = 1'b1;
      n_part             = P_HDR;
      n_idx              = 10'd1;
      n_pos              = 16'd33;
      n_miss             = 4'd0;
      n_fsearch          = (acq == SIR_ACQ_SEARCH);
      n_started          = 1'b0;
      if (fw == FW_OFF) begin
        n_crload = 1'b0;
      end
    end

    // settle timeout returns the carrier to search
    if (settle_to) begin
      o_evt                    = {SIR_FSE_W{1'b0}};
      o_evt[SIR_FSE_SETTLE_TO] = 1'b1;
      o_det                    = 1'b0;
      o_hend                   = 1'b0;
      o_kind                   = SIR_KIND_NONE;
      o_discard                = 1'b1;
      n_fw                     = FW_OFF;
      n_act                    = 1'b0;
      n_settle                 = ST_IDLE;
    end

    if (!n_act) begin
      n_started = 1'b0;
      n_crload  = 1'b0;
    end

    // carrier recovery is loaded at a delivered first data symbol
    if (o_first && !o_discard) begin
      n_crload = 1'b1;
    end
  end

  // ==========================================================================
  // Context update
  // ==========================================================================
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NC; k = k + 1) begin
        fw_r[k]     <= FW_OFF;
        part_r[k]   <= P_SOF;
        idx_r[k]    <= 10'd0;
        blk_r[k]    <= 5'd0;
        pos_r[k]    <= {CNT_W{1'b0}};
        fmod_r[k]   <= 2'd0;
        flen_r[k]   <= 5'd0;
        miss_r[k]   <= 4'd0;
        r1024_r[k]  <= 10'd0;
        q1024_r[k]  <= 6'd0;
        r1056_r[k]  <= 11'd0;
        q1056_r[k]  <= 6'd0;
        settle_r[k] <= ST_IDLE;
        scount_r[k] <= 16'd0;
        srun_r[k]   <= 7'd0;
      end
      act_r     <= {NC{1'b0}};
      fpil_r    <= {NC{1'b0}};
      fsearch_r <= {NC{1'b0}};
      crload_r  <= {NC{1'b0}};
      anyfree_r <= {NC{1'b0}};
      started_r <= {NC{1'b0}};
    end else begin
      for (k = 0; k < NC; k = k + 1) begin
        if (rf_restart_valid && (rf_restart_car == k[SIR_CAR_W-1:0])) begin
          fw_r[k]      <= FW_OFF;
          act_r[k]     <= 1'b0;
          part_r[k]    <= P_SOF;
          miss_r[k]    <= 4'd0;
          settle_r[k]  <= ST_IDLE;
          anyfree_r[k] <= 1'b0;
          started_r[k] <= 1'b0;
          crload_r[k]  <= 1'b0;
        end else begin
          if (live && (c == k[SIR_CAR_W-1:0])) begin
            fw_r[k]      <= n_fw;
            act_r[k]     <= n_act;
            part_r[k]    <= n_part;
            idx_r[k]     <= n_idx;
            blk_r[k]     <= n_blk;
            pos_r[k]     <= n_pos;
            fmod_r[k]    <= n_fmod;
            flen_r[k]    <= n_flen;
            fpil_r[k]    <= n_fpil;
            fsearch_r[k] <= n_fsearch;
            crload_r[k]  <= n_crload;
            miss_r[k]    <= n_miss;
            anyfree_r[k] <= n_anyfree;
            started_r[k] <= n_started;
            r1024_r[k]   <= n_r1024;
            q1024_r[k]   <= n_q1024;
            r1056_r[k]   <= n_r1056;
            q1056_r[k]   <= n_q1056;
            settle_r[k]  <= n_settle;
            scount_r[k]  <= n_scount;
            srun_r[k]    <= n_srun;
          end
          // a retune restarts the settle wait
          if (ret_valid && (ret_car == k[SIR_CAR_W-1:0])) begin
            settle_r[k] <= ST_MARK;
            scount_r[k] <= 16'd0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ann_valid      <= 1'b0;
      ann_kind       <= SIR_KIND_NONE;
      ann_index      <= {SIR_INDEX_W{1'b0}};
      ann_mod        <= 2'd0;
      ann_first      <= 1'b0;
      ann_last       <= 1'b0;
      ann_discard    <= 1'b0;
      ann_load_phase <= {SIR_PHASE_W{1'b0}};
      ann_load_freq  <= {SIR_FREQ_W{1'b0}};
      det_valid      <= 1'b0;
      det_car        <= {SIR_CAR_W{1'b0}};
      det_base       <= {CNT_W{1'b0}};
      det_refine     <= 1'b0;
      det_search     <= 1'b0;
      det_cr_freq    <= {SIR_FREQ_W{1'b0}};
      hend_valid     <= 1'b0;
      hend_car       <= {SIR_CAR_W{1'b0}};
      evt_req_valid  <= 1'b0;
      evt_req_car    <= {SIR_CAR_W{1'b0}};
      evt_req        <= {SIR_FSE_W{1'b0}};
      fs_bar_valid   <= 1'b0;
      fs_bar_car     <= {SIR_CAR_W{1'b0}};
      fs_bar_gen     <= {SIR_GEN_W{1'b0}};
      fs_bar_seq     <= {SIR_SEQ_W{1'b0}};
    end else begin
      ann_valid      <= live;
      ann_kind       <= o_kind;
      ann_index      <= o_index;
      ann_mod        <= o_mod;
      ann_first      <= o_first;
      ann_last       <= o_last;
      ann_discard    <= o_discard;
      ann_load_phase <= o_first ? load_phase[c*SIR_PHASE_W+:SIR_PHASE_W] : {SIR_PHASE_W{1'b0}};
      ann_load_freq  <= o_first ? load_freq[c*SIR_FREQ_W+:SIR_FREQ_W] : {SIR_FREQ_W{1'b0}};
      det_valid      <= live && o_det;
      det_car        <= c;
      det_base       <= o_base;
      det_refine     <= !acq_locked || ((acq == SIR_ACQ_FRAMELOCK) && !n_crload);
      det_search     <= (acq == SIR_ACQ_SEARCH);
      det_cr_freq    <= cr_freq[c*SIR_FREQ_W+:SIR_FREQ_W];
      hend_valid     <= live && o_hend;
      hend_car       <= c;
      evt_req_valid  <= live && (o_evt != {SIR_FSE_W{1'b0}});
      evt_req_car    <= c;
      evt_req        <= o_evt;
      fs_bar_valid   <= live && o_det;
      fs_bar_car     <= c;
      fs_bar_gen     <= sym_gen;
      fs_bar_seq     <= o_bar_seq;
    end
  end

endmodule
