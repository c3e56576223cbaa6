// ============================================================================
// sir_fs_lock.v : flywheel detection and lock decisions
// ============================================================================

module sir_fs_lock (
    corr_peak,
    corr_peak_score,
    sn_score,
    settled,
    settle_to,
    hst,
    acq,
    sn_fw,
    sn_act,
    sn_part,
    sn_anyfree,
    sn_free,
    sn_started,
    sn_r1024,
    sn_q1024,
    sn_r1056,
    sn_q1056,
    cur_fw,
    cur_act,
    cur_part,
    cur_idx,
    cur_pos,
    cur_miss,
    cur_fsearch,
    cur_started,
    cur_crload,
    cur_settle,
    cur_o_kind,
    cur_o_index,
    cur_o_mod,
    cur_o_first,
    cur_o_last,
    cur_o_discard,
    cur_o_det,
    cur_o_hend,
    cur_o_evt,
    cur_exp_act,
    cur_exp_own,
    cur_held_act,
    n_fw,
    n_act,
    n_part,
    n_idx,
    n_pos,
    n_miss,
    n_fsearch,
    n_started,
    n_crload,
    n_settle,
    o_kind,
    o_index,
    o_mod,
    o_first,
    o_last,
    o_discard,
    o_det,
    o_hend,
    o_evt,
    n_exp_act,
    n_exp_own,
    n_held_act,
    n_free,
    o_confirm
);

  `include "sir_defs.vh"
  `include "sir_fs_defs.vh"

  localparam integer CNT_W = 16;
  localparam integer SCORE_W = 11;  // S6.4, log2 of the normalized metric

  input wire corr_peak;
  input wire [SCORE_W-1:0] corr_peak_score;
  input wire [SCORE_W-1:0] sn_score;
  input wire settled;
  input wire settle_to;
  input wire [1:0] hst;
  input wire [SIR_ACQ_W-1:0] acq;
  input wire [1:0] sn_fw;
  input wire sn_act;
  input wire [2:0] sn_part;
  input wire sn_anyfree;
  input wire sn_free;
  input wire sn_started;
  input wire [9:0] sn_r1024;
  input wire [5:0] sn_q1024;
  input wire [10:0] sn_r1056;
  input wire [5:0] sn_q1056;
  input wire [1:0] cur_fw;
  input wire cur_act;
  input wire [2:0] cur_part;
  input wire [9:0] cur_idx;
  input wire [CNT_W-1:0] cur_pos;
  input wire [3:0] cur_miss;
  input wire cur_fsearch;
  input wire cur_started;
  input wire cur_crload;
  input wire [1:0] cur_settle;
  input wire [SIR_KIND_W-1:0] cur_o_kind;
  input wire [SIR_INDEX_W-1:0] cur_o_index;
  input wire [1:0] cur_o_mod;
  input wire cur_o_first;
  input wire cur_o_last;
  input wire cur_o_discard;
  input wire cur_o_det;
  input wire cur_o_hend;
  input wire [SIR_FSE_W-1:0] cur_o_evt;
  input wire cur_exp_act;
  input wire cur_exp_own;
  input wire cur_held_act;
  output reg [1:0] n_fw;
  output reg n_act;
  output reg [2:0] n_part;
  output reg [9:0] n_idx;
  output reg [CNT_W-1:0] n_pos;
  output reg [3:0] n_miss;
  output reg n_fsearch;
  output reg n_started;
  output reg n_crload;
  output reg [1:0] n_settle;
  output reg [SIR_KIND_W-1:0] o_kind;
  output reg [SIR_INDEX_W-1:0] o_index;
  output reg [1:0] o_mod;
  output reg o_first;
  output reg o_last;
  output reg o_discard;
  output reg o_det;
  output reg o_hend;
  output reg [SIR_FSE_W-1:0] o_evt;
  output reg n_exp_act;
  output reg n_exp_own;
  output reg n_held_act;
  output reg n_free;
  output reg o_confirm;

  // ==========================================================================
  // Constants
  // ==========================================================================
  // position after the first symbol whose SOF window lies wholly in the header
  localparam integer CLEAR_POS = 2 * SIR_SOF_LEN + 1;
  localparam [CNT_W-1:0] REPLACE_POS = CLEAR_POS[CNT_W-1:0];
  // position of a detection on the symbol after E + 1 of a window hit at E - 1
  localparam integer HIT_LAST = SIR_SOF_LEN + 3;
  localparam [CNT_W-1:0] HIT_LAST_POS = HIT_LAST[CNT_W-1:0];
  // one octave of the normalized metric in S6.4
  localparam [SCORE_W:0] REPLACE_MARGIN = 16;

  // ==========================================================================
  // Detection and lock
  // ==========================================================================
  wire [1:0] fw = sn_fw;
  wire act = sn_act;
  wire [2:0] part = sn_part;
  wire search = (acq == SIR_ACQ_SEARCH);
  wire acquire = (acq == SIR_ACQ_ACQUIRE);
  wire reacquire = (acq == SIR_ACQ_REACQ);
  wire unlocked = search || acquire || reacquire;
  // an SOF within one symbol of a legal frame end
  wire legal = sn_started && (((sn_r1024 <= 10'd2) && !sn_q1024[5]) ||
                                ((sn_r1056 <= 11'd2) && !sn_q1056[5]));
  reg free_ok;
  reg replace_ok;
  reg hit_replace;
  wire stronger = $signed(corr_peak_score) > $signed(sn_score);
  wire [SCORE_W:0] peak_raised = {corr_peak_score[SCORE_W-1], corr_peak_score} + REPLACE_MARGIN;
  wire comparable = $signed(peak_raised) > $signed({sn_score[SCORE_W-1], sn_score});

  wire unused_bits = &{1'b0, sn_q1024[4:0], sn_q1056[4:0]};

  always @(*) begin
    n_fw = cur_fw;
    n_act = cur_act;
    n_part = cur_part;
    n_idx = cur_idx;
    n_pos = cur_pos;
    n_miss = cur_miss;
    n_fsearch = cur_fsearch;
    n_started = cur_started;
    n_crload = cur_crload;
    n_settle = cur_settle;
    o_kind = cur_o_kind;
    o_index = cur_o_index;
    o_discard = cur_o_discard;
    o_det = cur_o_det;
    o_hend = cur_o_hend;
    o_evt = cur_o_evt;
    n_exp_act = cur_exp_act;
    n_exp_own = cur_exp_own;
    n_held_act = cur_held_act;
    n_free = sn_free && !cur_o_det;
    o_confirm = 1'b0;

    // Free detection, confirmed one symbol after the correlation peak. A
    // carrier in search is searched anywhere, also when the flywheel still
    // waits for a legal frame end after a lost header. In acquire the search
    // goes on beside a pending header, and its SOF is not reported because
    // SOF there means the confirming SOF. In search and acquire a free
    // detection inside the header of an earlier free detection replaces it
    // once its SOF window no longer overlaps the earlier SOF. A peak closer
    // than that is taken as a sidelobe of the earlier SOF and its header. A
    // peak more than an octave below the earlier one does not replace it at
    // any spacing, because at a low threshold the last symbols of a true
    // header nearly always hold a noise peak. The
    // header of a window hit is never replaced, because in acquire it is the
    // confirming header. In search, acquire and reacquire a peak with a
    // larger normalized metric replaces a detection in its header at any
    // spacing, and a window hit up to the last symbol of the window, whose
    // confirmation it then takes over.
    hit_replace = !sn_free && unlocked && (part == P_HDR) && stronger &&
        (cur_pos <= HIT_LAST_POS);
    replace_ok = (sn_free && (part == P_HDR) &&
                  (((search || acquire) && (cur_pos >= REPLACE_POS) && comparable) ||
                   (unlocked && stronger))) ||
        hit_replace;
    free_ok = corr_peak && settled && !cur_o_det && ((hst != HST_WAIT) || replace_ok) &&
        (((fw == FW_OFF) && (!act || (part == P_LOST))) ||
         ((fw == FW_ANY) && act && (part == P_LOST) && (sn_anyfree || legal || search)) ||
         search || acquire || (reacquire && replace_ok));
    if (free_ok && (n_act == act)) begin
      o_kind             = SIR_KIND_HDR;
      o_index            = {SIR_INDEX_W{1'b0}};
      o_discard          = 1'b0;
      o_det              = 1'b1;
      o_evt              = {SIR_FSE_W{1'b0}};
      o_evt[SIR_FSE_SOF] = !acquire;
      n_act              = 1'b1;
      n_part             = P_HDR;
      n_idx              = 10'd1;
      n_pos              = 16'd33;
      n_miss             = 4'd0;
      n_fsearch          = search || acquire;
      n_started          = 1'b0;
      n_exp_act          = cur_exp_act && acquire;
      n_exp_own          = 1'b0;
      n_held_act         = cur_held_act && acquire;
      n_free             = !hit_replace;
      o_confirm          = hit_replace && acquire;
      if ((fw == FW_OFF) || search || acquire) begin
        n_fw     = FW_OFF;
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
      n_exp_act                = 1'b0;
      n_exp_own                = 1'b0;
      n_held_act               = 1'b0;
      n_free                   = 1'b0;
    end

    if (!n_act) begin
      n_started = 1'b0;
      n_crload  = 1'b0;
    end

    // A detection, a window decision or a settle timeout can take the first
    // or last data symbol of a frame. The frame flags and the modulation are
    // then dropped with the data kind, so no load value goes out.
    o_mod   = (o_kind == SIR_KIND_DATA) ? cur_o_mod : SIR_MOD_BPSK;
    o_first = (o_kind == SIR_KIND_DATA) && cur_o_first;
    o_last  = (o_kind == SIR_KIND_DATA) && cur_o_last;

    // carrier recovery is loaded at a delivered first data symbol
    if (o_first && !o_discard) begin
      n_crload = 1'b1;
    end
  end


endmodule
