// ============================================================================
// sir_acq_ctrl_cover.sv : acquisition states and transitions reached
// ============================================================================

module sir_acq_ctrl_cover (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    acq_state,
    acq_mode_valid,
    acq_mode_car,
    iss_valid,
    iss_tag,
    fs_evt_valid,
    fs_evt_car,
    fs_evt_gen,
    fs_evt,
    acq_ovf_valid,
    acq_ovf_car
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;

  // acquire phases, followed from the events at the ports
  localparam [1:0] PHASE_NONE = 2'd0;
  localparam [1:0] PHASE_AWAITED = 2'd1;
  localparam [1:0] PHASE_PENDING = 2'd2;
  localparam [1:0] PHASE_CONFIRMING = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [NC*SIR_ACQ_W-1:0] acq_state;
  input wire acq_mode_valid;
  input wire [SIR_CAR_W-1:0] acq_mode_car;
  input wire iss_valid;
  input wire [SIR_TAG_W-1:0] iss_tag;
  input wire fs_evt_valid;
  input wire [SIR_CAR_W-1:0] fs_evt_car;
  input wire [SIR_GEN_W-1:0] fs_evt_gen;
  input wire [SIR_FSE_W-1:0] fs_evt;
  input wire acq_ovf_valid;
  input wire [SIR_CAR_W-1:0] acq_ovf_car;

  // --------------------------------------------------------------------------
  // Events of this clock per carrier
  // --------------------------------------------------------------------------
  logic [SIR_FSE_W-1:0] event_now[NC];
  logic [NC-1:0] restart_now;
  logic [NC-1:0] overflow_now;
  logic [NC-1:0] off_now;
  logic [NC-1:0] forced_now;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      event_now[c] = (fs_evt_valid && fs_evt_car == c &&
                      fs_evt_gen == rf_gen[c*SIR_GEN_W+:SIR_GEN_W]) ? fs_evt : '0;
      restart_now[c] = rf_restart_valid && rf_restart_car == c;
      overflow_now[c] = acq_ovf_valid && acq_ovf_car == c;
      off_now[c] = !rf_cfg[c*SIR_CFG_W+SIR_CFG_ENABLE];
      forced_now[c] = restart_now[c] || overflow_now[c] || off_now[c];
    end
  end

  // --------------------------------------------------------------------------
  // History: state, events and phase of the last two clocks
  // --------------------------------------------------------------------------
  logic [SIR_ACQ_W-1:0] state_q[NC];
  logic [SIR_FSE_W-1:0] event_q[NC];
  logic [SIR_FSE_W-1:0] event_d2_q[NC];
  logic [NC-1:0] restart_q, restart_d2_q;
  logic [NC-1:0] overflow_q, overflow_d2_q;
  logic [NC-1:0] forced_q, forced_d2_q;
  logic [1:0] phase_q[NC];
  logic [1:0] phase_was_q[NC];

  function automatic [1:0] next_phase(input [SIR_ACQ_W-1:0] state, input [1:0] phase,
                                      input [SIR_FSE_W-1:0] event_bits, input forced);
    next_phase = phase;
    if (forced) begin
      next_phase = PHASE_NONE;
    end else if (state == SIR_ACQ_SEARCH) begin
      if (event_bits[SIR_FSE_HDR_OK]) next_phase = PHASE_PENDING;
      else if (event_bits[SIR_FSE_SOF]) next_phase = PHASE_AWAITED;
      else next_phase = PHASE_NONE;
    end else if (state == SIR_ACQ_ACQUIRE) begin
      if (event_bits[SIR_FSE_SETTLE_TO]) next_phase = PHASE_NONE;
      else if (phase == PHASE_AWAITED && event_bits[SIR_FSE_HDR_OK]) next_phase = PHASE_PENDING;
      else if (phase == PHASE_AWAITED && event_bits[SIR_FSE_HDR_FAIL]) next_phase = PHASE_NONE;
      else if (phase == PHASE_PENDING && event_bits[SIR_FSE_LOCK_LOST]) next_phase = PHASE_NONE;
      else if (phase == PHASE_PENDING && event_bits[SIR_FSE_SOF]) next_phase = PHASE_CONFIRMING;
      else if (phase == PHASE_CONFIRMING && (event_bits[SIR_FSE_HDR_OK] ||
               event_bits[SIR_FSE_HDR_FAIL] || event_bits[SIR_FSE_LOCK_LOST])) begin
        next_phase = PHASE_NONE;
      end
    end else begin
      next_phase = PHASE_NONE;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q     <= '0;
      restart_d2_q  <= '0;
      overflow_q    <= '0;
      overflow_d2_q <= '0;
      forced_q      <= '0;
      forced_d2_q   <= '0;
      for (int c = 0; c < NC; c++) begin
        state_q[c]     <= SIR_ACQ_SEARCH;
        event_q[c]     <= '0;
        event_d2_q[c]  <= '0;
        phase_q[c]     <= PHASE_NONE;
        phase_was_q[c] <= PHASE_NONE;
      end
    end else begin
      restart_q     <= restart_now;
      restart_d2_q  <= restart_q;
      overflow_q    <= overflow_now;
      overflow_d2_q <= overflow_q;
      forced_q      <= forced_now;
      forced_d2_q   <= forced_q;
      for (int c = 0; c < NC; c++) begin
        state_q[c]     <= acq_state[c*SIR_ACQ_W+:SIR_ACQ_W];
        event_q[c]     <= event_now[c];
        event_d2_q[c]  <= event_q[c];
        phase_q[c]     <= next_phase(acq_state[c*SIR_ACQ_W+:SIR_ACQ_W], phase_q[c], event_now[c],
                                     forced_now[c]);
        phase_was_q[c] <= phase_q[c];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Hits per carrier
  // --------------------------------------------------------------------------
  // A state change is seen one clock after the event that caused it, so a
  // change is credited to the events and forcing inputs of the two clocks
  // before it.
  logic [NC-1:0] in_state[6];
  logic [NC-1:0] h_restart, h_disable, h_overflow;
  logic [NC-1:0] h_search_hdr_ok, h_search_sof, h_search_dwell;
  logic [NC-1:0] h_acquire_settle, h_awaited_hdr_ok, h_awaited_hdr_fail;
  logic [NC-1:0] h_pending_sof, h_pending_replaced, h_pending_window, h_pending_confirmed;
  logic [NC-1:0] h_confirming_fail;
  logic [NC-1:0] h_framelock_settle, h_framelock_lost, h_framelock_hold, h_framelock_track;
  logic [NC-1:0] h_track_lost, h_track_hold, h_track_hdr_ok, h_track_lol_timer;
  logic [NC-1:0] h_hold_framelock, h_hold_track, h_hold_timer;
  logic [NC-1:0] h_reacq_framelock, h_reacq_search;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      logic [SIR_ACQ_W-1:0] now, was;
      logic [SIR_FSE_W-1:0] cause, ev;
      logic forced, restarted, overflowed, moved, sym_sat;
      now     = acq_state[c*SIR_ACQ_W+:SIR_ACQ_W];
      was     = state_q[c];
      cause   = event_q[c] | event_d2_q[c];
      ev      = event_now[c];
      forced  = forced_q[c] || forced_d2_q[c];
      restarted = restart_q[c] || restart_d2_q[c];
      overflowed = overflow_q[c] || overflow_d2_q[c];
      moved   = now != was;
      sym_sat = iss_valid && iss_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] == c && iss_tag[SIR_TAG_SAT];

      for (int s = 0; s < 6; s++) in_state[s][c] = now == s;

      // any state
      h_restart[c] = moved && now == SIR_ACQ_SEARCH && restarted;
      h_overflow[c] = moved && now == SIR_ACQ_SEARCH && !restarted && overflowed;
      h_disable[c] = moved && now == SIR_ACQ_SEARCH && off_now[c];

      // search
      h_search_hdr_ok[c] = was == SIR_ACQ_SEARCH && now == SIR_ACQ_ACQUIRE &&
          cause[SIR_FSE_HDR_OK];
      h_search_sof[c] = was == SIR_ACQ_SEARCH && now == SIR_ACQ_ACQUIRE &&
          !cause[SIR_FSE_HDR_OK] && cause[SIR_FSE_SOF];
      h_search_dwell[c] = was == SIR_ACQ_SEARCH && now == SIR_ACQ_SEARCH && !forced &&
          acq_mode_valid && acq_mode_car == c;

      // acquire and its phases
      h_acquire_settle[c] = was == SIR_ACQ_ACQUIRE && now == SIR_ACQ_SEARCH && !forced &&
          cause[SIR_FSE_SETTLE_TO];
      h_awaited_hdr_ok[c] = now == SIR_ACQ_ACQUIRE && phase_q[c] == PHASE_AWAITED &&
          ev[SIR_FSE_HDR_OK];
      h_awaited_hdr_fail[c] = was == SIR_ACQ_ACQUIRE && now == SIR_ACQ_SEARCH && !forced &&
          phase_was_q[c] == PHASE_AWAITED && cause[SIR_FSE_HDR_FAIL];
      h_pending_sof[c] = now == SIR_ACQ_ACQUIRE && phase_q[c] == PHASE_PENDING &&
          ev[SIR_FSE_SOF];
      h_pending_replaced[c] = now == SIR_ACQ_ACQUIRE && phase_q[c] == PHASE_PENDING &&
          ev[SIR_FSE_HDR_OK];
      h_pending_window[c] = was == SIR_ACQ_ACQUIRE && now == SIR_ACQ_SEARCH && !forced &&
          phase_was_q[c] == PHASE_PENDING && !cause[SIR_FSE_SETTLE_TO];
      h_pending_confirmed[c] = was == SIR_ACQ_ACQUIRE && now == SIR_ACQ_FRAMELOCK &&
          phase_was_q[c] == PHASE_CONFIRMING && cause[SIR_FSE_HDR_OK];
      h_confirming_fail[c] = was == SIR_ACQ_ACQUIRE && now == SIR_ACQ_SEARCH && !forced &&
          phase_was_q[c] == PHASE_CONFIRMING &&
          (cause[SIR_FSE_HDR_FAIL] || cause[SIR_FSE_LOCK_LOST]);

      // frame lock
      h_framelock_settle[c] = was == SIR_ACQ_FRAMELOCK && now == SIR_ACQ_SEARCH && !forced &&
          cause[SIR_FSE_SETTLE_TO];
      h_framelock_lost[c] = was == SIR_ACQ_FRAMELOCK && now == SIR_ACQ_REACQ;
      h_framelock_hold[c] = was == SIR_ACQ_FRAMELOCK && now == SIR_ACQ_HOLD;
      h_framelock_track[c] = was == SIR_ACQ_FRAMELOCK && now == SIR_ACQ_TRACK;

      // track
      h_track_lost[c] = was == SIR_ACQ_TRACK && now == SIR_ACQ_REACQ && cause[SIR_FSE_LOCK_LOST];
      h_track_lol_timer[c] = was == SIR_ACQ_TRACK && now == SIR_ACQ_REACQ &&
          !cause[SIR_FSE_LOCK_LOST];
      h_track_hold[c] = was == SIR_ACQ_TRACK && now == SIR_ACQ_HOLD;
      h_track_hdr_ok[c] = now == SIR_ACQ_TRACK && ev[SIR_FSE_HDR_OK] && !sym_sat;

      // hold and reacquire
      h_hold_framelock[c] = was == SIR_ACQ_HOLD && now == SIR_ACQ_FRAMELOCK;
      h_hold_track[c] = was == SIR_ACQ_HOLD && now == SIR_ACQ_TRACK;
      h_hold_timer[c] = was == SIR_ACQ_HOLD && now == SIR_ACQ_REACQ;
      h_reacq_framelock[c] = was == SIR_ACQ_REACQ && now == SIR_ACQ_FRAMELOCK;
      h_reacq_search[c] = was == SIR_ACQ_REACQ && now == SIR_ACQ_SEARCH && !forced;
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_acq_in_search :
  cover property (@(posedge clk) disable iff (!rst_n) |in_state[SIR_ACQ_SEARCH]);
  c_acq_in_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) |in_state[SIR_ACQ_ACQUIRE]);
  c_acq_in_framelock :
  cover property (@(posedge clk) disable iff (!rst_n) |in_state[SIR_ACQ_FRAMELOCK]);
  c_acq_in_track :
  cover property (@(posedge clk) disable iff (!rst_n) |in_state[SIR_ACQ_TRACK]);
  c_acq_in_hold :
  cover property (@(posedge clk) disable iff (!rst_n) |in_state[SIR_ACQ_HOLD]);
  c_acq_in_reacquire :
  cover property (@(posedge clk) disable iff (!rst_n) |in_state[SIR_ACQ_REACQ]);

  c_acq_restart_to_search :
  cover property (@(posedge clk) disable iff (!rst_n) |h_restart);
  c_acq_disable_to_search :
  cover property (@(posedge clk) disable iff (!rst_n) |h_disable);
  c_acq_overflow_to_search :
  cover property (@(posedge clk) disable iff (!rst_n) |h_overflow);

  c_acq_search_hdr_ok :
  cover property (@(posedge clk) disable iff (!rst_n) |h_search_hdr_ok);
  c_acq_search_sof :
  cover property (@(posedge clk) disable iff (!rst_n) |h_search_sof);
  c_acq_search_dwell :
  cover property (@(posedge clk) disable iff (!rst_n) |h_search_dwell);

  c_acq_acquire_settle_to :
  cover property (@(posedge clk) disable iff (!rst_n) |h_acquire_settle);
  c_acq_awaited_hdr_ok :
  cover property (@(posedge clk) disable iff (!rst_n) |h_awaited_hdr_ok);
  c_acq_awaited_hdr_fail :
  cover property (@(posedge clk) disable iff (!rst_n) |h_awaited_hdr_fail);
  c_acq_pending_sof :
  cover property (@(posedge clk) disable iff (!rst_n) |h_pending_sof);
  c_acq_pending_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) |h_pending_replaced);
  c_acq_pending_window_passed :
  cover property (@(posedge clk) disable iff (!rst_n) |h_pending_window);
  c_acq_pending_confirmed :
  cover property (@(posedge clk) disable iff (!rst_n) |h_pending_confirmed);
  c_acq_confirming_fail :
  cover property (@(posedge clk) disable iff (!rst_n) |h_confirming_fail);

  c_acq_framelock_settle_to :
  cover property (@(posedge clk) disable iff (!rst_n) |h_framelock_settle);
  c_acq_framelock_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) |h_framelock_lost);
  c_acq_framelock_to_hold :
  cover property (@(posedge clk) disable iff (!rst_n) |h_framelock_hold);
  c_acq_framelock_to_track :
  cover property (@(posedge clk) disable iff (!rst_n) |h_framelock_track);

  c_acq_track_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) |h_track_lost);
  c_acq_track_lol_timer :
  cover property (@(posedge clk) disable iff (!rst_n) |h_track_lol_timer);
  c_acq_track_to_hold :
  cover property (@(posedge clk) disable iff (!rst_n) |h_track_hold);
  c_acq_track_hdr_ok :
  cover property (@(posedge clk) disable iff (!rst_n) |h_track_hdr_ok);

  c_acq_hold_to_framelock :
  cover property (@(posedge clk) disable iff (!rst_n) |h_hold_framelock);
  c_acq_hold_to_track :
  cover property (@(posedge clk) disable iff (!rst_n) |h_hold_track);
  c_acq_hold_timer :
  cover property (@(posedge clk) disable iff (!rst_n) |h_hold_timer);
  c_acq_reacquire_to_framelock :
  cover property (@(posedge clk) disable iff (!rst_n) |h_reacq_framelock);
  c_acq_reacquire_to_search :
  cover property (@(posedge clk) disable iff (!rst_n) |h_reacq_search);

endmodule

bind sir_acq_ctrl sir_acq_ctrl_cover u_sir_acq_ctrl_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_cfg          (rf_cfg),
    .rf_gen          (rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .acq_state       (acq_state),
    .acq_mode_valid  (acq_mode_valid),
    .acq_mode_car    (acq_mode_car),
    .iss_valid       (iss_live),
    .iss_tag         (iss_tag),
    .fs_evt_valid    (fs_evt_valid),
    .fs_evt_car      (fs_evt_car),
    .fs_evt_gen      (fs_evt_gen),
    .fs_evt          (fs_evt),
    .acq_ovf_valid   (acq_ovf_valid),
    .acq_ovf_car     (acq_ovf_car)
);
