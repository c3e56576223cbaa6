// ============================================================================
// sir_timing_mode.v : mode events, loop gear and filter relay
// ============================================================================

module sir_timing_mode (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    acq_mode_valid,
    acq_mode_car,
    acq_mode_gen,
    acq_mode_seq,
    acq_mode,
    out_valid_s13,
    out_car_s13,
    out_ontime_s13,
    bend_valid_s13,
    bend_car_s13,
    bend_gen_s13,
    track_s13,
    fresh_s13,
    lost_s13,
    tim_mode_valid,
    tim_mode_car,
    tim_mode_gen,
    tim_mode_burst,
    tim_mode_wide
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer QW = SIR_SEQ_W;
  localparam integer BW = SIR_BURST_CNT_W;

  // the mode bits of this unit, in this order
  localparam integer BIT_WIDE = 0;
  localparam integer BIT_TRACK = 1;
  localparam integer BIT_FOUND = 2;
  localparam integer BITS_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire acq_mode_valid;
  input wire [SIR_CAR_W-1:0] acq_mode_car;
  input wire [SIR_GEN_W-1:0] acq_mode_gen;
  input wire [QW-1:0] acq_mode_seq;
  input wire [SIR_MODE_W-1:0] acq_mode;
  input wire out_valid_s13;
  input wire [SIR_CAR_W-1:0] out_car_s13;
  input wire out_ontime_s13;
  input wire bend_valid_s13;
  input wire [SIR_CAR_W-1:0] bend_car_s13;
  input wire [SIR_GEN_W-1:0] bend_gen_s13;
  output wire track_s13;
  output wire fresh_s13;
  output wire lost_s13;
  output reg tim_mode_valid;
  output reg [SIR_CAR_W-1:0] tim_mode_car;
  output reg [SIR_GEN_W-1:0] tim_mode_gen;
  output reg [BW-1:0] tim_mode_burst;
  output reg tim_mode_wide;

  // ==========================================================================
  // Per-carrier counts
  // ==========================================================================
  reg [NC*QW-1:0] count_q;
  reg [NC*BW-1:0] burst_q;

  // ==========================================================================
  // Pending event, due at this on-time sample
  // ==========================================================================
  // The on-time count since the restart is the seq the issue logic gives.
  wire ontime_s13 = out_valid_s13 && out_ontime_s13;
  wire [QW-1:0] count_s13 = count_q[out_car_s13*QW+:QW];
  wire [BITS_W-1:0] event_bits = {
    acq_mode[SIR_MODE_FOUND], acq_mode[SIR_MODE_TRACK], acq_mode[SIR_MODE_WIDE]
  };
  wire due_s13;
  wire [BITS_W-1:0] next_s13;
  wire [BITS_W-1:0] bits_s13;

  sir_mode_pending #(
      .BITS_W   (BITS_W),
      .INDEX_W  (QW),
      .DROP_SAME(0)
  ) u_pending (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .event_valid     (acq_mode_valid),
      .event_car       (acq_mode_car),
      .event_gen       (acq_mode_gen),
      .event_index     (acq_mode_seq),
      .event_bits      (event_bits),
      .sym_accept      (ontime_s13),
      .sym_car         (out_car_s13),
      .sym_index       (count_s13),
      .sym_due         (due_s13),
      .sym_next_bits   (next_s13),
      .sym_bits        (bits_s13)
  );

  wire apply_s13 = ontime_s13 && due_s13;
  wire wide_s13 = next_s13[BIT_WIDE];
  wire relay_s13 = apply_s13 && (wide_s13 != bits_s13[BIT_WIDE]);

  assign track_s13  = apply_s13 ? next_s13[BIT_TRACK] : bits_s13[BIT_TRACK];

  // Return to search or entry to reacquire, which starts the fast start of
  // the loop again. Only reacquire leaves the tracking gear with the found
  // bit kept.
  assign fresh_s13  = apply_s13 && ((bits_s13[BIT_FOUND] && !next_s13[BIT_FOUND]) ||
                                    (bits_s13[BIT_TRACK] && !next_s13[BIT_TRACK]));

  // ==========================================================================
  // Reacquire after a lock
  // ==========================================================================
  // The carrier counts as lost from an entry to reacquire until frame lock
  // or a return to search. The carrier may be absent, so the loop integrator
  // is held and the level step is not raised, because either would follow
  // the noise and meet the returning carrier off its clock and level.
  reg  [NC-1:0] lost_q;

  wire enter_s13 = apply_s13 && bits_s13[BIT_TRACK] && !next_s13[BIT_TRACK] && next_s13[BIT_FOUND];
  wire leave_s13 = apply_s13 && (next_s13[BIT_TRACK] || !next_s13[BIT_FOUND]);
  wire lost_new_s13 = enter_s13 || (lost_q[out_car_s13] && !leave_s13);

  assign lost_s13 = lost_new_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= {NC{1'b0}};
    end else begin
      if (ontime_s13) begin
        lost_q[out_car_s13] <= lost_new_s13;
      end
      if (rf_restart_valid) begin
        lost_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Symbol count and burst ends
  // ==========================================================================
  wire bend_live = bend_valid_s13 &&
                   (rf_gen[bend_car_s13*SIR_GEN_W+:SIR_GEN_W] == bend_gen_s13) &&
                   !(rf_restart_valid && rf_restart_car == bend_car_s13);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {NC * QW{1'b0}};
      burst_q <= {NC * BW{1'b0}};
    end else begin
      if (ontime_s13) begin
        count_q[out_car_s13*QW+:QW] <= count_s13 + 1'b1;
      end
      if (bend_live) begin
        burst_q[bend_car_s13*BW+:BW] <= burst_q[bend_car_s13*BW+:BW] + 1'b1;
      end
      if (rf_restart_valid) begin
        count_q[rf_restart_car*QW+:QW] <= {QW{1'b0}};
        burst_q[rf_restart_car*BW+:BW] <= {BW{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Filter relay
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_mode_valid <= 1'b0;
    end else begin
      tim_mode_valid <= relay_s13;
    end
  end

  always @(posedge clk) begin
    tim_mode_car   <= out_car_s13;
    tim_mode_gen   <= rf_gen[out_car_s13*SIR_GEN_W+:SIR_GEN_W];
    tim_mode_burst <= burst_q[out_car_s13*BW+:BW] + SIR_MODE_BURSTS[BW-1:0];
    tim_mode_wide  <= wide_s13;
  end

endmodule
