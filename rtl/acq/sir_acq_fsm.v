// ============================================================================
// sir_acq_fsm.v : acquisition state machine of one carrier
// ============================================================================

module sir_acq_fsm (
    clk,
    rst_n,
    clear,
    enable,
    evt_valid,
    evt,
    evt_seq,
    sym_valid,
    sym_sat,
    sym_seq,
    cr_lock,
    cr_lock_seq,
    ovf,
    cfg_trkhdr,
    cfg_rolloff,
    cfg_settle,
    cfg_lol,
    cfg_hold,
    cfg_reacq,
    state,
    mode,
    mode_valid,
    mode_seq,
    clr_req,
    lol_req
);

  `include "sir_defs.vh"

  localparam integer TMR_W = 16;
  localparam integer GOOD_W = 4;
  // longest frame, its SOF and the late symbol of the confirmation window
  localparam integer PEND_MAX = 33828 + 32 + 2;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire enable;
  input wire evt_valid;
  input wire [SIR_FSE_W-1:0] evt;
  input wire [SIR_SEQ_W-1:0] evt_seq;
  input wire sym_valid;
  input wire sym_sat;
  input wire [SIR_SEQ_W-1:0] sym_seq;
  input wire cr_lock;
  input wire [SIR_SEQ_W-1:0] cr_lock_seq;
  input wire ovf;
  input wire [GOOD_W-1:0] cfg_trkhdr;
  input wire [1:0] cfg_rolloff;
  input wire [TMR_W-1:0] cfg_settle;
  input wire [TMR_W-1:0] cfg_lol;
  input wire [TMR_W-1:0] cfg_hold;
  input wire [TMR_W-1:0] cfg_reacq;
  output wire [SIR_ACQ_W-1:0] state;
  output wire [SIR_MODE_W-1:0] mode;
  output wire mode_valid;
  output wire [SIR_SEQ_W-1:0] mode_seq;
  output wire clr_req;
  output wire lol_req;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [SIR_ACQ_W-1:0] state_q;
  reg resume_track_q;
  reg [TMR_W-1:0] timer_q;
  reg [TMR_W-1:0] lol_q;
  reg [GOOD_W-1:0] good_q;
  reg wide_sel_q;
  reg first_dwell_q;
  reg [1:0] phase_q;
  reg clr_q;
  reg lol_req_q;
  reg [SIR_MODE_W-1:0] mode_q;
  reg mode_valid_q;
  reg [SIR_SEQ_W-1:0] mode_seq_q;
  reg [SIR_SEQ_W-1:0] last_seq_q;

  // acquire phases
  localparam [1:0] PH_AWAIT = 2'd0;
  localparam [1:0] PH_PENDING = 2'd1;
  localparam [1:0] PH_CONFIRM = 2'd2;

  // events
  wire ev_sof = evt_valid && evt[SIR_FSE_SOF];
  wire ev_hdr_ok = evt_valid && evt[SIR_FSE_HDR_OK];
  wire ev_hdr_fail = evt_valid && evt[SIR_FSE_HDR_FAIL];
  wire ev_lost = evt_valid && evt[SIR_FSE_LOCK_LOST];
  wire ev_settle = evt_valid && evt[SIR_FSE_SETTLE_TO];

  // first dwell
  // At roll-off 0.05 the matched filter cannot time a carrier offset by 5% of
  // its symbol rate or more, so the first dwell after a restart or an
  // overflow ends early enough for the search filter to take effect before
  // the SOF of frame 1 (the shortest frame less the mode delay and 32).
  localparam integer FIRST_DWELL_SYM = SIR_SOF_LEN + SIR_HDR_LEN + SIR_BLOCK_LEN -
      SIR_MODE_DELAY - 32;
  localparam [TMR_W-1:0] FIRST_DWELL = FIRST_DWELL_SYM[TMR_W-1:0];

  wire first_short = first_dwell_q && (cfg_rolloff == 2'd0) && (cfg_settle > FIRST_DWELL);
  wire [TMR_W-1:0] dwell = first_short ? FIRST_DWELL : cfg_settle;

  // symbol timers
  wire [TMR_W-1:0] timer_inc = timer_q + 1'b1;
  wire [TMR_W-1:0] lol_inc = lol_q + 1'b1;
  wire settle_hit = sym_valid && (cfg_settle != {TMR_W{1'b0}}) && (timer_inc >= dwell);
  wire hold_hit = sym_valid && (cfg_hold != {TMR_W{1'b0}}) && (timer_inc >= cfg_hold);
  wire reacq_hit = sym_valid && (cfg_reacq != {TMR_W{1'b0}}) && (timer_inc >= cfg_reacq);
  wire lol_hit = sym_valid && (cfg_lol != {TMR_W{1'b0}}) && (lol_inc >= cfg_lol);
  wire pend_hit = sym_valid && (lol_inc >= PEND_MAX[TMR_W-1:0]);

  wire [GOOD_W-1:0] good_inc = (good_q == {GOOD_W{1'b1}}) ? good_q : good_q + 1'b1;
  wire [GOOD_W-1:0] good_next = ev_hdr_fail ? {GOOD_W{1'b0}} : ev_hdr_ok ? good_inc : good_q;

  // ==========================================================================
  // Transitions
  // ==========================================================================
  reg [SIR_ACQ_W-1:0] state_d;
  reg resume_track_d;
  reg [TMR_W-1:0] timer_d;
  reg [TMR_W-1:0] lol_d;
  reg [GOOD_W-1:0] good_d;
  reg wide_sel_d;
  reg first_dwell_d;
  reg [1:0] phase_d;
  reg clr_d;
  reg lol_req_d;
  reg by_evt_d;
  reg by_last_d;
  reg by_track_d;

  always @(*) begin
    state_d        = state_q;
    resume_track_d = resume_track_q;
    timer_d        = timer_q;
    lol_d          = lol_q;
    good_d         = good_q;
    wide_sel_d     = wide_sel_q;
    first_dwell_d  = first_dwell_q;
    phase_d        = phase_q;
    clr_d          = 1'b0;
    lol_req_d      = 1'b0;
    by_evt_d       = 1'b0;
    by_last_d      = 1'b0;
    by_track_d     = 1'b0;

    case (state_q)
      SIR_ACQ_SEARCH: begin
        if (ev_hdr_ok) begin
          state_d  = SIR_ACQ_ACQUIRE;
          phase_d  = PH_PENDING;
          good_d   = {{(GOOD_W - 1) {1'b0}}, 1'b1};
          lol_d    = {TMR_W{1'b0}};
          by_evt_d = 1'b1;
        end else if (ev_sof) begin
          state_d  = SIR_ACQ_ACQUIRE;
          phase_d  = PH_AWAIT;
          by_evt_d = 1'b1;
        end else if (settle_hit) begin
          wide_sel_d    = !wide_sel_q;
          first_dwell_d = 1'b0;
          timer_d       = {TMR_W{1'b0}};
        end else if (sym_valid) begin
          timer_d = timer_inc;
        end
      end

      // A header found in search stays pending until the flywheel finds its
      // confirming SOF. No retune is made before the confirming header decodes.
      SIR_ACQ_ACQUIRE: begin
        by_evt_d = 1'b1;
        if (ev_settle) begin
          state_d       = SIR_ACQ_SEARCH;
          timer_d       = {TMR_W{1'b0}};
          wide_sel_d    = !wide_sel_q;
          first_dwell_d = 1'b0;
          clr_d         = 1'b1;
        end else if (phase_q == PH_AWAIT) begin
          if (ev_hdr_ok) begin
            phase_d = PH_PENDING;
            good_d  = {{(GOOD_W - 1) {1'b0}}, 1'b1};
            lol_d   = {TMR_W{1'b0}};
          end else if (ev_hdr_fail) begin
            state_d = SIR_ACQ_SEARCH;
          end
        end else if (phase_q == PH_PENDING) begin
          // the pending timer only backs up the flywheel's window
          if (ev_lost) begin
            state_d = SIR_ACQ_SEARCH;
          end else if (ev_sof) begin
            phase_d = PH_CONFIRM;
          end else if (ev_hdr_ok) begin
            good_d = {{(GOOD_W - 1) {1'b0}}, 1'b1};
            lol_d  = {TMR_W{1'b0}};
          end else if (pend_hit) begin
            state_d  = SIR_ACQ_SEARCH;
            by_evt_d = 1'b0;
          end else if (sym_valid) begin
            lol_d = lol_inc;
          end
        end else begin
          if (ev_hdr_ok) begin
            state_d       = SIR_ACQ_FRAMELOCK;
            good_d        = good_inc;
            wide_sel_d    = 1'b0;
            first_dwell_d = 1'b0;
          end else if (ev_hdr_fail || ev_lost) begin
            state_d = SIR_ACQ_SEARCH;
          end
        end
      end

      SIR_ACQ_FRAMELOCK: begin
        by_evt_d = evt_valid;
        if (ev_settle) begin
          state_d    = SIR_ACQ_SEARCH;
          timer_d    = {TMR_W{1'b0}};
          wide_sel_d = 1'b0;
          clr_d      = 1'b1;
        end else if (ev_lost) begin
          state_d   = SIR_ACQ_REACQ;
          timer_d   = {TMR_W{1'b0}};
          lol_req_d = 1'b1;
        end else if (sym_valid && sym_sat) begin
          state_d        = SIR_ACQ_HOLD;
          resume_track_d = 1'b0;
          timer_d        = {TMR_W{1'b0}};
        end else if ((good_next >= cfg_trkhdr) && cr_lock) begin
          state_d    = SIR_ACQ_TRACK;
          good_d     = good_next;
          by_track_d = 1'b1;
          lol_d      = {TMR_W{1'b0}};
        end else begin
          good_d = good_next;
        end
      end

      SIR_ACQ_TRACK: begin
        by_evt_d = ev_lost;
        if (ev_lost) begin
          state_d   = SIR_ACQ_REACQ;
          timer_d   = {TMR_W{1'b0}};
          lol_req_d = 1'b1;
        end else if (sym_valid && sym_sat) begin
          state_d        = SIR_ACQ_HOLD;
          resume_track_d = 1'b1;
          timer_d        = {TMR_W{1'b0}};
        end else if (ev_hdr_ok) begin
          lol_d = {TMR_W{1'b0}};
        end else if (lol_hit) begin
          state_d   = SIR_ACQ_REACQ;
          timer_d   = {TMR_W{1'b0}};
          lol_req_d = 1'b1;
        end else if (sym_valid) begin
          lol_d = lol_inc;
        end
      end

      SIR_ACQ_HOLD: begin
        if (sym_valid && !sym_sat) begin
          state_d = resume_track_q ? SIR_ACQ_TRACK : SIR_ACQ_FRAMELOCK;
        end else if (hold_hit) begin
          state_d   = SIR_ACQ_REACQ;
          timer_d   = {TMR_W{1'b0}};
          lol_req_d = 1'b1;
        end else if (sym_valid) begin
          timer_d = timer_inc;
        end
      end

      SIR_ACQ_REACQ: begin
        if (ev_hdr_ok) begin
          state_d    = SIR_ACQ_FRAMELOCK;
          good_d     = {{(GOOD_W - 1) {1'b0}}, 1'b1};
          wide_sel_d = 1'b0;
          by_evt_d   = 1'b1;
        end else if (reacq_hit) begin
          state_d    = SIR_ACQ_SEARCH;
          timer_d    = {TMR_W{1'b0}};
          wide_sel_d = 1'b0;
          clr_d      = 1'b1;
        end else if (sym_valid) begin
          timer_d = timer_inc;
        end
      end

      default: begin
        state_d = SIR_ACQ_SEARCH;
        timer_d = {TMR_W{1'b0}};
      end
    endcase

    // queue overflow restarts the search
    if (ovf) begin
      state_d   = SIR_ACQ_SEARCH;
      phase_d   = PH_AWAIT;
      timer_d   = {TMR_W{1'b0}};
      lol_req_d = 1'b0;
      clr_d     = 1'b1;
      by_last_d = 1'b1;
    end
  end

  // ==========================================================================
  // Restart and disable
  // ==========================================================================
  // one path for restart and disable
  wire restart_d = clear || !enable;

  wire [SIR_ACQ_W-1:0] state_n = restart_d ? SIR_ACQ_SEARCH : state_d;
  wire resume_track_n = !restart_d && resume_track_d;
  wire [TMR_W-1:0] timer_n = restart_d ? {TMR_W{1'b0}} : timer_d;
  wire [TMR_W-1:0] lol_n = restart_d ? {TMR_W{1'b0}} : lol_d;
  wire [GOOD_W-1:0] good_n = restart_d ? {GOOD_W{1'b0}} : good_d;
  wire wide_sel_n = !restart_d && wide_sel_d;
  wire first_dwell_n = restart_d || ovf || first_dwell_d;
  wire [1:0] phase_n = (!restart_d && (state_d == SIR_ACQ_ACQUIRE)) ? phase_d : PH_AWAIT;
  wire clr_n = !restart_d && clr_d;
  wire lol_req_n = !restart_d && lol_req_d;

  // ==========================================================================
  // Mode
  // ==========================================================================
  localparam [SIR_SEQ_W-1:0] MODE_DELAY = SIR_MODE_DELAY[SIR_SEQ_W-1:0];

  wire wide_n = ((state_n == SIR_ACQ_SEARCH) || (state_n == SIR_ACQ_ACQUIRE)) && wide_sel_n;
  wire track_n = (state_n == SIR_ACQ_FRAMELOCK) || (state_n == SIR_ACQ_TRACK) ||
       (state_n == SIR_ACQ_HOLD);
  wire cr_track_n = (state_n == SIR_ACQ_TRACK) || ((state_n == SIR_ACQ_HOLD) && resume_track_n);
  wire found_n = (state_n != SIR_ACQ_SEARCH);
  wire [SIR_MODE_W-1:0] mode_n = {found_n, cr_track_n, track_n, wide_n};

  // Track needs both the header count and the PLL lock, so its change is
  // stamped with whichever of the two came later in the carrier's stream,
  // never with the clock in which the controller saw them meet. At a header
  // result, issue is held at the frame's first data symbol plus the
  // equalizer's look-ahead, so a lock raised after that symbol is at most a
  // few symbols later, and an older lock is not.
  localparam [SIR_SEQ_W-1:0] LOCK_LATE_MAX = 64;
  wire [SIR_SEQ_W-1:0] lock_after = cr_lock_seq - evt_seq;
  wire lock_late = (lock_after != {SIR_SEQ_W{1'b0}}) && (lock_after < LOCK_LATE_MAX);
  wire count_done = (good_q >= cfg_trkhdr);
  wire track_by_hdr = ev_hdr_ok && !count_done && !lock_late;
  wire [SIR_SEQ_W-1:0] track_seq = track_by_hdr ? evt_seq : cr_lock_seq;
  wire [SIR_SEQ_W-1:0] cause_seq = (by_last_d || !enable) ? last_seq_q :
       by_track_d ? track_seq : by_evt_d ? evt_seq : sym_seq;

  // The receivers return to mode 0 at a restart by themselves, so a restart
  // sends no event.
  wire mode_valid_n = !clear && (mode_n != mode_q);
  wire [SIR_SEQ_W-1:0] mode_seq_n = clear ? {SIR_SEQ_W{1'b0}} : cause_seq + MODE_DELAY;

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= SIR_ACQ_SEARCH;
      resume_track_q <= 1'b0;
      timer_q        <= {TMR_W{1'b0}};
      lol_q          <= {TMR_W{1'b0}};
      good_q         <= {GOOD_W{1'b0}};
      wide_sel_q     <= 1'b0;
      first_dwell_q  <= 1'b1;
      phase_q        <= PH_AWAIT;
      clr_q          <= 1'b0;
      lol_req_q      <= 1'b0;
      mode_q         <= {SIR_MODE_W{1'b0}};
      mode_valid_q   <= 1'b0;
      mode_seq_q     <= {SIR_SEQ_W{1'b0}};
      last_seq_q     <= {SIR_SEQ_W{1'b0}};
    end else begin
      state_q        <= state_n;
      resume_track_q <= resume_track_n;
      timer_q        <= timer_n;
      lol_q          <= lol_n;
      good_q         <= good_n;
      wide_sel_q     <= wide_sel_n;
      first_dwell_q  <= first_dwell_n;
      phase_q        <= phase_n;
      clr_q          <= clr_n;
      lol_req_q      <= lol_req_n;
      mode_q         <= mode_n;
      mode_valid_q   <= mode_valid_n;
      mode_seq_q     <= mode_seq_n;
      if (clear) begin
        last_seq_q <= {SIR_SEQ_W{1'b0}};
      end else if (sym_valid && enable) begin
        last_seq_q <= sym_seq;
      end
    end
  end

  assign state      = state_q;
  assign mode       = mode_q;
  assign mode_valid = mode_valid_q;
  assign mode_seq   = mode_seq_q;
  assign clr_req    = clr_q;
  assign lol_req    = lol_req_q;

endmodule
