// ============================================================================
// sir_rf_loop.v : loop and header status with snapshot
// ============================================================================

module sir_rf_loop (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    acq_state,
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
    snap_start,
    snap_take,
    stat_car,
    tim_stat_corr,
    dm_stat_nv,
    eq_stat_main,
    read_word,
    read_corr,
    read_nv,
    read_main,
    read_hdr
);

  `include "sir_defs.vh"
  `include "sir_regmap.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer HDR_W = SIR_RF_HDR_STATUS_W;
  localparam integer LOOP_WORD_W = $clog2(SIR_RF_LOOP_STRIDE / 4);
  localparam integer READ_WORD_W = LOOP_WORD_W + SIR_CAR_W;
  localparam integer GI_LOOP = SIR_RF_LOOP_BASE / 4;

  input wire clk;
  input wire rst_n;

  // generation and restart
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;

  // header results, events and acquisition state
  input wire [NC*SIR_ACQ_W-1:0] acq_state;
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

  // snapshot request from the transfer sequencer
  input wire snap_start;
  output wire snap_take;
  output wire [SIR_CAR_W-1:0] stat_car;

  // values of the carrier on stat_car
  input wire [SIR_TIM_CORR_W-1:0] tim_stat_corr;
  input wire [SIR_NV_W-1:0] dm_stat_nv;
  input wire [SIR_EQ_TAP_W-1:0] eq_stat_main;

  // read data of the addressed carrier
  input wire [READ_WORD_W-1:0] read_word;
  output reg [SIR_TIM_CORR_W-1:0] read_corr;
  output reg [SIR_NV_W-1:0] read_nv;
  output reg [SIR_EQ_TAP_W-1:0] read_main;
  output reg [HDR_W-1:0] read_hdr;

  // ==========================================================================
  // Header event stage
  // ==========================================================================
  // Results and events of a stale generation are dropped here. The event
  // keeps the carrier's acquisition state of its own clock, and the state
  // machine shows the state that the event led to one clock later, when the
  // event leaves this stage.
  wire hd_live = hd_out_valid && (hd_out_gen == rf_gen[hd_out_car*SIR_GEN_W+:SIR_GEN_W]);
  wire evt_live = fs_evt_valid && (fs_evt_gen == rf_gen[fs_evt_car*SIR_GEN_W+:SIR_GEN_W]);

  reg hd_valid_e1;
  reg [SIR_CAR_W-1:0] hd_car_e1;
  reg hd_ok_e1;
  reg [SIR_HDR_K-1:0] hd_bits_e1;
  reg [1:0] hd_ncorr_e1;
  reg evt_valid_e1;
  reg [SIR_CAR_W-1:0] evt_car_e1;
  reg evt_sof_e1;
  reg evt_ok_e1;
  reg evt_fail_e1;
  reg [SIR_ACQ_W-1:0] evt_state_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_valid_e1  <= 1'b0;
      evt_valid_e1 <= 1'b0;
    end else begin
      hd_valid_e1  <= hd_live;
      evt_valid_e1 <= evt_live;
    end
  end

  always @(posedge clk) begin
    hd_car_e1    <= hd_out_car;
    hd_ok_e1     <= hd_out_ok;
    hd_bits_e1   <= hd_out_bits;
    hd_ncorr_e1  <= hd_out_ncorr;
    evt_car_e1   <= fs_evt_car;
    evt_sof_e1   <= fs_evt[SIR_FSE_SOF];
    evt_ok_e1    <= fs_evt[SIR_FSE_HDR_OK];
    evt_fail_e1  <= fs_evt[SIR_FSE_HDR_FAIL];
    evt_state_e1 <= acq_state[fs_evt_car*SIR_ACQ_W+:SIR_ACQ_W];
  end

  // ==========================================================================
  // Header status per carrier
  // ==========================================================================
  // A decoder result waits in the carrier's latch for its HDR_OK or HDR_FAIL,
  // which leaves the frame synchronizer within 17 clocks. A failure later
  // than AGE_MAX clocks after the last result has no result of its own (a
  // header-wait timeout or a header that could not be sliced).
  localparam integer AGE_W = 5;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  wire [NC*HDR_W-1:0] status_flat;

  genvar gc;
  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_car
      localparam [SIR_CAR_W-1:0] CAR = gc;

      reg [SIR_HDR_K-1:0] latch_bits_q;
      reg [1:0] latch_ncorr_q;
      reg latch_ok_q;
      reg [AGE_W-1:0] latch_age_q;
      reg [SIR_HDR_K-1:0] hdr_q;
      reg [1:0] ncorr_q;
      reg [1:0] result_q;
      reg pending_q;
      reg confirmed_q;

      wire [SIR_ACQ_W-1:0] state = acq_state[gc*SIR_ACQ_W+:SIR_ACQ_W];
      wire in_acquire = (state == SIR_ACQ_ACQUIRE);
      wire in_lock = (state == SIR_ACQ_FRAMELOCK) || (state == SIR_ACQ_TRACK) ||
           (state == SIR_ACQ_HOLD) || (state == SIR_ACQ_REACQ);

      wire restart = rf_restart_valid && (rf_restart_car == CAR);
      wire result_here = hd_valid_e1 && (hd_car_e1 == CAR);
      wire evt_here = evt_valid_e1 && (evt_car_e1 == CAR);
      wire take_ok = evt_here && evt_ok_e1;
      wire take_fail = evt_here && evt_fail_e1 && !evt_ok_e1;
      wire reserved = (latch_age_q != {AGE_W{1'b0}}) && latch_ok_q &&
           (latch_bits_q[SIR_HDR_MOD_LSB+:2] == SIR_MOD_RSVD);

      // An SOF in acquire is the confirming one. The state machine takes it
      // ahead of a header result merged into the same event.
      wire confirming = evt_here && evt_sof_e1 && (evt_state_e1 == SIR_ACQ_ACQUIRE);

      // result latch
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          latch_bits_q  <= {SIR_HDR_K{1'b0}};
          latch_ncorr_q <= 2'd0;
          latch_ok_q    <= 1'b0;
          latch_age_q   <= {AGE_W{1'b0}};
        end else if (restart) begin
          latch_age_q <= {AGE_W{1'b0}};
        end else if (result_here) begin
          latch_bits_q  <= hd_bits_e1;
          latch_ncorr_q <= hd_ncorr_e1;
          latch_ok_q    <= hd_ok_e1;
          latch_age_q   <= AGE_MAX;
        end else if (take_ok || take_fail) begin
          latch_age_q <= {AGE_W{1'b0}};
        end else if (latch_age_q != {AGE_W{1'b0}}) begin
          latch_age_q <= latch_age_q - 1'b1;
        end
      end

      // status
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hdr_q       <= {SIR_HDR_K{1'b0}};
          ncorr_q     <= 2'd0;
          result_q    <= SIR_RF_HDR_RESULT_NONE[1:0];
          pending_q   <= 1'b0;
          confirmed_q <= 1'b0;
        end else if (restart) begin
          hdr_q       <= {SIR_HDR_K{1'b0}};
          ncorr_q     <= 2'd0;
          result_q    <= SIR_RF_HDR_RESULT_NONE[1:0];
          pending_q   <= 1'b0;
          confirmed_q <= 1'b0;
        end else if (take_ok) begin
          hdr_q       <= latch_bits_q;
          ncorr_q     <= latch_ncorr_q;
          result_q    <= SIR_RF_HDR_RESULT_DECODED[1:0];
          pending_q   <= in_acquire && !confirming;
          confirmed_q <= in_lock;
        end else if (take_fail) begin
          hdr_q       <= reserved ? latch_bits_q : {SIR_HDR_K{1'b0}};
          ncorr_q     <= reserved ? latch_ncorr_q : 2'd0;
          result_q    <= reserved ? SIR_RF_HDR_RESULT_RESERVED[1:0] : SIR_RF_HDR_RESULT_FAILED[1:0];
          pending_q   <= 1'b0;
          confirmed_q <= 1'b0;
        end else if (confirming || !in_acquire) begin
          pending_q <= 1'b0;
        end
      end

      assign status_flat[gc*HDR_W+:HDR_W] = {confirmed_q, pending_q, result_q, ncorr_q, hdr_q};
    end
  endgenerate

  // ==========================================================================
  // Read address
  // ==========================================================================
  // read_word is the APB word address of every clock. The clock in which the
  // sequencer takes a transfer is the only one that matters, so the carrier
  // and the read data are sampled at every edge and hold that transfer's
  // values while it is decoded. No snapshot is taken in that clock.
  wire [READ_WORD_W-1:0] read_offset = read_word - GI_LOOP[READ_WORD_W-1:0];
  wire [SIR_CAR_W-1:0] read_car = read_offset[LOOP_WORD_W+:SIR_CAR_W];
  wire unused_read = ^read_offset[LOOP_WORD_W-1:0];
  reg [SIR_CAR_W-1:0] read_car_q;

  // ==========================================================================
  // Snapshot timing
  // ==========================================================================
  // The units sample the requested carrier SIR_STAT_LAT clocks after the
  // index changes, all at one edge, and the snapshot is taken one clock later.
  // The frequency offset goes straight to the read data, so only the other
  // values are held. The header status is sampled one clock after that edge,
  // so it holds every update made at the edge.
  localparam integer SNAP_WAIT_W = $clog2(SIR_STAT_LAT + 1);
  localparam [SNAP_WAIT_W-1:0] SNAP_TAKE = SIR_STAT_LAT[SNAP_WAIT_W-1:0];

  reg [SIR_CAR_W-1:0] stat_car_q;
  reg snap_busy_q;
  reg [SNAP_WAIT_W-1:0] snap_wait_q;
  reg snap_take_q;
  reg [HDR_W-1:0] hdr_sample_q;
  reg [SIR_TIM_CORR_W-1:0] snap_corr_q[0:NC-1];
  reg [SIR_NV_W-1:0] snap_nv_q[0:NC-1];
  reg [SIR_EQ_TAP_W-1:0] snap_main_q[0:NC-1];
  reg [HDR_W-1:0] snap_hdr_q[0:NC-1];

  wire snap_busy_next = snap_start || (snap_busy_q && !snap_take_q);
  wire [SNAP_WAIT_W-1:0] snap_wait_next = snap_start ? {SNAP_WAIT_W{1'b0}} :
      snap_busy_q ? (snap_wait_q + 1'b1) : snap_wait_q;

  assign snap_take = snap_take_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_car_q   <= {SIR_CAR_W{1'b0}};
      stat_car_q   <= {SIR_CAR_W{1'b0}};
      snap_busy_q  <= 1'b0;
      snap_wait_q  <= {SNAP_WAIT_W{1'b0}};
      snap_take_q  <= 1'b0;
      hdr_sample_q <= {HDR_W{1'b0}};
    end else begin
      read_car_q  <= read_car;
      snap_busy_q <= snap_busy_next;
      snap_wait_q <= snap_wait_next;
      snap_take_q <= snap_busy_next && (snap_wait_next == SNAP_TAKE);
      if (snap_start) begin
        stat_car_q <= read_car_q;
      end
      hdr_sample_q <= status_flat[stat_car_q*HDR_W+:HDR_W];
    end
  end

  // ==========================================================================
  // Snapshot registers
  // ==========================================================================
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NC; s = s + 1) begin
        snap_corr_q[s] <= {SIR_TIM_CORR_W{1'b0}};
        snap_nv_q[s]   <= SIR_RF_NOISE_VAR_RESET[SIR_NV_W-1:0];
        snap_main_q[s] <= SIR_RF_EQ_MAIN_RESET[SIR_EQ_TAP_W-1:0];
        snap_hdr_q[s]  <= {HDR_W{1'b0}};
      end
    end else if (snap_take) begin
      snap_corr_q[stat_car_q] <= tim_stat_corr;
      snap_nv_q[stat_car_q]   <= dm_stat_nv;
      snap_main_q[stat_car_q] <= eq_stat_main;
      snap_hdr_q[stat_car_q]  <= hdr_sample_q;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  always @(posedge clk) begin
    read_corr <= snap_corr_q[read_car];
    read_nv   <= snap_nv_q[read_car];
    read_main <= snap_main_q[read_car];
    read_hdr  <= snap_hdr_q[read_car];
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign stat_car = stat_car_q;

endmodule
