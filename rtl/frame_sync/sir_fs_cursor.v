// ============================================================================
// sir_fs_cursor.v : flywheel cursor, settle wait and miss counting
// ============================================================================

module sir_fs_cursor (
    sym_car,
    sym_seq,
    sym_retune,
    sym_count,
    corr_above,
    corr_near,
    corr_score,
    acq,
    miss_limit,
    settle_limit,
    hst,
    hdr_mod,
    hdr_length,
    hdr_pilot,
    sn_fw,
    sn_act,
    sn_part,
    sn_idx,
    sn_blk,
    sn_pos,
    sn_miss,
    sn_flen,
    sn_fmod,
    sn_fpil,
    sn_fsearch,
    sn_crload,
    sn_anyfree,
    sn_started,
    sn_r1024,
    sn_q1024,
    sn_r1056,
    sn_q1056,
    sn_settle,
    sn_scount,
    sn_srun,
    sn_exp_act,
    sn_exp_own,
    sn_exp_left,
    sn_exp_score,
    sn_held_act,
    sn_held_left,
    sn_held_score,
    sn_score,
    n_fw,
    n_act,
    n_part,
    n_idx,
    n_blk,
    n_pos,
    n_fmod,
    n_flen,
    n_fpil,
    n_fsearch,
    n_crload,
    n_miss,
    n_anyfree,
    n_started,
    n_r1024,
    n_q1024,
    n_r1056,
    n_q1056,
    n_settle,
    n_scount,
    n_srun,
    n_exp_act,
    n_exp_own,
    n_exp_left,
    n_exp_score,
    n_held_act,
    n_held_left,
    n_held_score,
    o_kind,
    o_index,
    o_mod,
    o_first,
    o_last,
    o_discard,
    o_det,
    o_coast,
    o_base,
    o_bar_seq,
    o_hend,
    o_hend_base,
    o_evt,
    o_confirm,
    settled,
    settle_to
);

  `include "sir_defs.vh"
  `include "sir_fs_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer CNT_W = 16;
  localparam integer SCORE_W = 11;  // S6.4, log2 of the normalized metric

  input wire [SIR_CAR_W-1:0] sym_car;
  input wire [SIR_SEQ_W-1:0] sym_seq;
  input wire sym_retune;
  input wire [CNT_W-1:0] sym_count;
  input wire corr_above;
  input wire corr_near;
  input wire [SCORE_W-1:0] corr_score;
  input wire [SIR_ACQ_W-1:0] acq;
  input wire [3:0] miss_limit;
  input wire [15:0] settle_limit;
  input wire [1:0] hst;
  input wire [NC*2-1:0] hdr_mod;
  input wire [NC*SIR_LEN_FIELD_W-1:0] hdr_length;
  input wire [NC-1:0] hdr_pilot;
  input wire [1:0] sn_fw;
  input wire sn_act;
  input wire [2:0] sn_part;
  input wire [9:0] sn_idx;
  input wire [4:0] sn_blk;
  input wire [CNT_W-1:0] sn_pos;
  input wire [3:0] sn_miss;
  input wire [4:0] sn_flen;
  input wire [1:0] sn_fmod;
  input wire sn_fpil;
  input wire sn_fsearch;
  input wire sn_crload;
  input wire sn_anyfree;
  input wire sn_started;
  input wire [9:0] sn_r1024;
  input wire [5:0] sn_q1024;
  input wire [10:0] sn_r1056;
  input wire [5:0] sn_q1056;
  input wire [1:0] sn_settle;
  input wire [15:0] sn_scount;
  input wire [6:0] sn_srun;
  input wire sn_exp_act;
  input wire sn_exp_own;
  input wire [CNT_W-1:0] sn_exp_left;
  input wire [SCORE_W-1:0] sn_exp_score;
  input wire sn_held_act;
  input wire [CNT_W-1:0] sn_held_left;
  input wire [SCORE_W-1:0] sn_held_score;
  input wire [SCORE_W-1:0] sn_score;
  output reg [1:0] n_fw;
  output reg n_act;
  output reg [2:0] n_part;
  output reg [9:0] n_idx;
  output reg [4:0] n_blk;
  output reg [CNT_W-1:0] n_pos;
  output reg [1:0] n_fmod;
  output reg [4:0] n_flen;
  output reg n_fpil;
  output reg n_fsearch;
  output reg n_crload;
  output reg [3:0] n_miss;
  output reg n_anyfree;
  output reg n_started;
  output reg [9:0] n_r1024;
  output reg [5:0] n_q1024;
  output reg [10:0] n_r1056;
  output reg [5:0] n_q1056;
  output reg [1:0] n_settle;
  output reg [15:0] n_scount;
  output reg [6:0] n_srun;
  output reg n_exp_act;
  output reg n_exp_own;
  output reg [CNT_W-1:0] n_exp_left;
  output reg [SCORE_W-1:0] n_exp_score;
  output reg n_held_act;
  output reg [CNT_W-1:0] n_held_left;
  output reg [SCORE_W-1:0] n_held_score;
  output reg [SIR_KIND_W-1:0] o_kind;
  output reg [SIR_INDEX_W-1:0] o_index;
  output reg [1:0] o_mod;
  output reg o_first;
  output reg o_last;
  output reg o_discard;
  output reg o_det;
  output reg o_coast;
  output reg [CNT_W-1:0] o_base;
  output reg [SIR_SEQ_W-1:0] o_bar_seq;
  output reg o_hend;
  output reg [CNT_W-1:0] o_hend_base;
  output reg [SIR_FSE_W-1:0] o_evt;
  output reg o_confirm;
  output reg settled;
  output reg settle_to;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer SETTLE_SYMS = 64;
  localparam integer MIN_FRAME = SIR_SOF_LEN + SIR_HDR_LEN + SIR_BLOCK_LEN;
  localparam integer LEGAL_FIRST = MIN_FRAME + SIR_SOF_LEN - 1;  // detection of a peak at E - 1
  localparam integer MAX_FRAME = MIN_FRAME + 31 * (SIR_BLOCK_LEN + SIR_PILOT_LEN);
  localparam integer ANY_MISS = MAX_FRAME + SIR_SOF_LEN + 2;  // after the last legal detection
  localparam integer BAR_HDR0 = SIR_HDR_LEN + SIR_EQ_LOOKAHEAD;
  localparam integer BAR_SOF31 = SIR_HDR_LEN + 1 + SIR_EQ_LOOKAHEAD;
  localparam integer HDR_LAST = SIR_SOF_LEN + SIR_HDR_LEN - 1;  // last header symbol after SOF symbol 0
  localparam [CNT_W-1:0] ANY_MISS_POS = ANY_MISS[CNT_W-1:0];
  localparam [CNT_W-1:0] HEND_TO_BASE = HDR_LAST[CNT_W-1:0];
  localparam [CNT_W-1:0] EXP_AFTER_FIRST = 30;  // data length plus this is E after the first data symbol
  localparam [CNT_W-1:0] EXP_AFTER_LATE = 66;  // data length plus this is E after E + 1 of a window
  localparam [SCORE_W:0] HIT_MARGIN = 16;  // one octave in S6.4
  // counts from which a legal end comes before the first data symbol of a frame coasted now
  localparam integer SOON_R1024 = SIR_BLOCK_LEN - SIR_HDR_LEN;
  localparam integer SOON_R1056 = SIR_BLOCK_LEN + SIR_PILOT_LEN - SIR_HDR_LEN;
  localparam [9:0] SOON_1024 = SOON_R1024[9:0];
  localparam [10:0] SOON_1056 = SOON_R1056[10:0];
  localparam [SIR_SEQ_W-1:0] BAR_FROM_HDR0 = BAR_HDR0[SIR_SEQ_W-1:0];
  localparam [SIR_SEQ_W-1:0] BAR_FROM_SOF31 = BAR_SOF31[SIR_SEQ_W-1:0];

  // ==========================================================================
  // Symbol step
  // ==========================================================================
  wire [SIR_CAR_W-1:0] c = sym_car;

  // current context
  wire [1:0] fw = sn_fw;
  wire act = sn_act;
  wire [2:0] part = sn_part;
  wire [9:0] idx = sn_idx;
  wire [4:0] blk = sn_blk;
  wire [CNT_W-1:0] pos = sn_pos;
  wire [3:0] miss = sn_miss;
  wire [4:0] flen = sn_flen;
  wire confirming = (acq == SIR_ACQ_ACQUIRE);
  wire search = (acq == SIR_ACQ_SEARCH);
  reg [4:0] miss_next;
  reg exp_renew;

  // confirmation window around the expected last SOF symbol E
  wire win_early = (sn_exp_left == {{(CNT_W - 1) {1'b0}}, 1'b1});
  wire win_on = (sn_exp_left == {CNT_W{1'b0}});
  wire win_late = (sn_exp_left == {CNT_W{1'b1}});
  wire win_pass = (confirming ? corr_near : corr_above) && settled;

  // window of the held expectation
  wire held_early = (sn_held_left == {{(CNT_W - 1) {1'b0}}, 1'b1});
  wire held_on = (sn_held_left == {CNT_W{1'b0}});
  wire held_late = (sn_held_left == {CNT_W{1'b1}});
  wire exp_win = sn_exp_act && (win_early || win_on || win_late);
  wire held_win = sn_held_act && (held_early || held_on || held_late);

  // A hit in one window is not taken while the other expectation's detection
  // is more than an octave stronger than the hit. At a threshold near zero
  // every window passes on noise, and a false expectation whose window comes
  // first would otherwise drop the true one.
  wire [SCORE_W:0] hit_raised = {corr_score[SCORE_W-1], corr_score} + HIT_MARGIN;
  wire exp_outranks = sn_exp_act && ($signed({sn_exp_score[SCORE_W-1], sn_exp_score}) >
                                     $signed(hit_raised));
  wire held_outranks = sn_held_act && ($signed({sn_held_score[SCORE_W-1], sn_held_score}) >
                                       $signed(hit_raised));
  wire win_hit = ((exp_win && !held_outranks) || (held_win && !exp_outranks)) && win_pass;
  wire held_stays = sn_held_act && !held_late;
  wire latest_stronger = $signed(sn_exp_score) > $signed(sn_held_score);

  // length of the next frame, from the decoded header or the last decoded one
  wire hdr_ok = (hst == HST_OK);
  wire [4:0] exp_len = hdr_ok ? hdr_length[c*SIR_LEN_FIELD_W+:SIR_LEN_FIELD_W] : flen;
  wire exp_pilot = hdr_ok ? hdr_pilot[c] : sn_fpil;
  wire [5:0] exp_blocks = {1'b0, exp_len} + 6'd1;
  wire [CNT_W-1:0] exp_data = {exp_blocks, 10'd0} +
       (exp_pilot ? {6'd0, exp_len, 5'd0} : {CNT_W{1'b0}});

  // After a lost header the flywheel runs blind, with windows on the last
  // decoded length and detections at the legal ends of the lost frame. A
  // window miss coasts no frame when a legal end falls within the coasted
  // header, whose wait would hold that detection off.
  wire blind = (fw == FW_ANY) && !confirming && !search;
  wire [5:0] last_blocks = {1'b0, flen} + 6'd1;
  wire [CNT_W-1:0] last_data = {last_blocks, 10'd0} +
       (sn_fpil ? {6'd0, flen, 5'd0} : {CNT_W{1'b0}});
  wire legal_soon = sn_started &&
       ((!sn_q1024[5] && (sn_r1024 >= SOON_1024) && (sn_q1024 != 6'd31)) ||
        (!sn_q1056[5] && (sn_r1056 >= SOON_1056) && (sn_q1056 != 6'd31)));
  // the last legal end is that of the longest frame, in the 1056 series
  wire legal_left = !sn_started || (!sn_q1056[5] && !((sn_q1056 == 6'd31) && (sn_r1056 > 11'd2)));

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
    n_exp_act = sn_exp_act;
    n_exp_own = sn_exp_own;
    n_exp_left = sn_exp_left - 1'b1;
    n_exp_score = sn_exp_score;
    n_held_act = sn_held_act && confirming;
    n_held_left = sn_held_left - 1'b1;
    n_held_score = sn_held_score;
    o_confirm = 1'b0;
    o_kind    = SIR_KIND_NONE;
    o_index   = {SIR_INDEX_W{1'b0}};
    o_mod     = SIR_MOD_BPSK;
    o_first   = 1'b0;
    o_last    = 1'b0;
    o_discard = 1'b0;
    o_det     = 1'b0;
    o_coast   = 1'b0;
    o_base    = sym_count - 16'd32;
    o_bar_seq = sym_seq + BAR_FROM_HDR0;
    o_hend    = 1'b0;
    o_hend_base = sym_count - HEND_TO_BASE;
    o_evt     = {SIR_FSE_W{1'b0}};
    settle_to = 1'b0;
    miss_next = {1'b0, miss} + 5'd1;
    exp_renew = 1'b0;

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

    // Legal frame ends after a lost header, each three symbols wide. The
    // counts stop after the longest frame.
    if (sn_started) begin
      if (!sn_q1024[5]) begin
        if (sn_r1024 == 10'd1023) begin
          n_r1024 = 10'd0;
          n_q1024 = sn_q1024 + 6'd1;
        end else begin
          n_r1024 = sn_r1024 + 10'd1;
        end
      end
      if (!sn_q1056[5]) begin
        if (sn_r1056 == 11'd1055) begin
          n_r1056 = 11'd0;
          n_q1056 = sn_q1056 + 6'd1;
        end else begin
          n_r1056 = sn_r1056 + 11'd1;
        end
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
          // the SOF test itself is made in the window below
          if (idx == 10'd31) begin
            n_part = P_HDR;
            n_idx  = 10'd0;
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
          // Header outcome, taken at the first data symbol. A decoded header
          // sets the expected SOF. A lost one in lock sets a blind window on
          // the last decoded length. In search it clears the expectation, and
          // in acquire it leaves a pending header as it was.
          if (part == P_FIRST) begin
            if (hst == HST_OK) begin
              n_part     = P_DATA;
              n_fw       = FW_KNOWN;
              n_fmod     = hdr_mod[c*2+:2];
              n_flen     = hdr_length[c*SIR_LEN_FIELD_W+:SIR_LEN_FIELD_W];
              n_fpil     = hdr_pilot[c];
              n_blk      = 5'd0;
              n_exp_act  = 1'b1;
              n_exp_own  = 1'b1;
              n_exp_left = exp_data + EXP_AFTER_FIRST;
              n_exp_score = sn_score;
              exp_renew  = 1'b1;
            end else begin
              n_part    = P_LOST;
              n_fw      = (fw == FW_OFF) ? FW_OFF : FW_ANY;
              n_anyfree = 1'b0;
              n_exp_own = 1'b0;
              if (!confirming) begin
                n_exp_act = 1'b0;
              end
              if ((fw != FW_OFF) && !confirming && !search) begin
                n_exp_act   = 1'b1;
                n_exp_own   = 1'b1;
                n_exp_left  = exp_data + EXP_AFTER_FIRST;
                n_exp_score = sn_score;
                exp_renew   = 1'b1;
              end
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

    // Expected SOF, tested at E - 1, E and E + 1. The first symbol that passes
    // is the last SOF symbol. The SOF that confirms a header found in search
    // is tested at half the threshold and is never coasted. A miss is decided
    // at E + 1, which is then the first header symbol of a coasted frame. In
    // search a hit is an ordinary detection and a miss ends the frame. A
    // header that decodes on the late edge replaces the expectation, so the
    // window it leaves is not missed.
    if (win_hit) begin
      o_kind             = SIR_KIND_SOF;
      o_index            = 6'd31;
      o_evt              = {SIR_FSE_W{1'b0}};
      o_evt[SIR_FSE_SOF] = 1'b1;
      o_det              = 1'b1;
      o_confirm          = confirming;
      o_discard          = 1'b0;
      o_first            = 1'b0;
      o_last             = 1'b0;
      o_base             = sym_count - 16'd31;
      o_bar_seq          = sym_seq + BAR_FROM_SOF31;
      n_miss             = 4'd0;
      n_act              = 1'b1;
      n_part             = P_HDR;
      n_idx              = 10'd0;
      n_pos              = 16'd32;
      n_started          = 1'b0;
      n_fsearch          = confirming || search;
      n_exp_act          = 1'b0;
      n_exp_own          = 1'b0;
      n_held_act         = 1'b0;
    end else if (sn_exp_act && win_late && !exp_renew) begin
      n_exp_act = 1'b0;
      n_exp_own = 1'b0;
      if (confirming && held_stays) begin
        if (sn_exp_own) begin
          n_fw   = FW_OFF;
          n_act  = 1'b0;
          o_kind = SIR_KIND_NONE;
        end
      end else if (search) begin
        if (sn_exp_own) begin
          n_fw   = FW_OFF;
          n_act  = 1'b0;
          o_kind = SIR_KIND_NONE;
        end
      end else if (blind && ((miss_next > {1'b0, miss_limit}) || legal_soon)) begin
        // A miss past MISS is not counted while a legal end of the lost frame
        // can still come, so the windows go on without events.
        if ((miss_next > {1'b0, miss_limit}) && !legal_left) begin
          o_evt                    = {SIR_FSE_W{1'b0}};
          o_evt[SIR_FSE_SOF_MISS]  = 1'b1;
          o_evt[SIR_FSE_LOCK_LOST] = 1'b1;
          n_fw                     = FW_OFF;
          n_act                    = 1'b0;
          o_kind                   = SIR_KIND_NONE;
        end else begin
          n_exp_act  = 1'b1;
          n_exp_own  = 1'b1;
          n_exp_left = last_data + EXP_AFTER_LATE;
          if (miss_next <= {1'b0, miss_limit}) begin
            o_evt                   = {SIR_FSE_W{1'b0}};
            o_evt[SIR_FSE_SOF_MISS] = 1'b1;
            n_miss                  = miss_next[3:0];
          end
        end
      end else if (confirming || (miss_next > {1'b0, miss_limit})) begin
        o_evt                    = {SIR_FSE_W{1'b0}};
        o_evt[SIR_FSE_SOF_MISS]  = 1'b1;
        o_evt[SIR_FSE_LOCK_LOST] = 1'b1;
        if (sn_exp_own) begin
          n_fw   = FW_OFF;
          n_act  = 1'b0;
          o_kind = SIR_KIND_NONE;
        end
      end else begin
        o_kind                  = SIR_KIND_HDR;
        o_index                 = {SIR_INDEX_W{1'b0}};
        o_evt                   = {SIR_FSE_W{1'b0}};
        o_evt[SIR_FSE_SOF_MISS] = 1'b1;
        o_det                   = 1'b1;
        o_coast                 = 1'b1;
        o_discard               = 1'b0;
        n_miss                  = miss_next[3:0];
        n_act                   = 1'b1;
        n_part                  = P_HDR;
        n_idx                   = 10'd1;
        n_pos                   = 16'd33;
        n_started               = blind && sn_started;
        n_fsearch               = 1'b0;
      end
    end

    // A header that decodes in acquire becomes the latest expectation. The
    // one it replaces is held instead when it is stronger than the held one,
    // so a run of false headers cannot push out a strong pending header. A
    // held window that passes with no hit is dropped, with the miss events
    // only when no other expectation is left.
    if (!win_hit && sn_held_act && held_late) begin
      n_held_act = 1'b0;
      if (!(sn_exp_act && !win_late) && !exp_renew) begin
        o_evt                    = {SIR_FSE_W{1'b0}};
        o_evt[SIR_FSE_SOF_MISS]  = 1'b1;
        o_evt[SIR_FSE_LOCK_LOST] = 1'b1;
      end
    end
    if (!win_hit && exp_renew && confirming && sn_exp_act && !win_late &&
        (!held_stays || latest_stronger)) begin
      n_held_act   = 1'b1;
      n_held_left  = sn_exp_left - 1'b1;
      n_held_score = sn_exp_score;
    end

    // lost header without a window: count a miss once the longest frame has passed
    if ((fw == FW_ANY) && act && (part == P_LOST) && (pos == ANY_MISS_POS) &&
        !(blind && sn_exp_act)) begin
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
  end

endmodule
