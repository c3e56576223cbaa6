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
  output reg tim_mode_valid;
  output reg [SIR_CAR_W-1:0] tim_mode_car;
  output reg [SIR_GEN_W-1:0] tim_mode_gen;
  output reg [BW-1:0] tim_mode_burst;
  output reg tim_mode_wide;

  // ==========================================================================
  // Per-carrier state
  // ==========================================================================
  reg  [        NC*QW-1:0] count_q;
  reg  [           NC-1:0] pend_valid_q;
  reg  [        NC*QW-1:0] pend_seq_q;
  reg  [NC*SIR_MODE_W-1:0] pend_mode_q;
  reg  [           NC-1:0] track_q;
  reg  [           NC-1:0] wide_q;
  reg  [        NC*BW-1:0] burst_q;

  // ==========================================================================
  // Event due at this on-time sample
  // ==========================================================================
  // An index up to half the count range behind the count is due, so an
  // event that arrives late applies at the carrier's next on-time sample.
  wire                     ontime_s13 = out_valid_s13 && out_ontime_s13;
  wire [           QW-1:0] count_s13 = count_q[out_car_s13*QW+:QW];
  wire [           QW-1:0] ahead_s13 = count_s13 - pend_seq_q[out_car_s13*QW+:QW];
  wire                     due_s13 = pend_valid_q[out_car_s13] && !ahead_s13[QW-1];
  wire                     apply_s13 = ontime_s13 && due_s13;
  wire [   SIR_MODE_W-1:0] mode_s13 = pend_mode_q[out_car_s13*SIR_MODE_W+:SIR_MODE_W];
  wire                     wide_s13 = mode_s13[SIR_MODE_WIDE];
  wire                     relay_s13 = apply_s13 && (wide_s13 != wide_q[out_car_s13]);

  assign track_s13 = apply_s13 ? mode_s13[SIR_MODE_TRACK] : track_q[out_car_s13];

  // ==========================================================================
  // Incoming events and burst ends
  // ==========================================================================
  wire event_live = acq_mode_valid &&
                    (rf_gen[acq_mode_car*SIR_GEN_W+:SIR_GEN_W] == acq_mode_gen) &&
                    !(rf_restart_valid && rf_restart_car == acq_mode_car);
  wire bend_live = bend_valid_s13 &&
                   (rf_gen[bend_car_s13*SIR_GEN_W+:SIR_GEN_W] == bend_gen_s13) &&
                   !(rf_restart_valid && rf_restart_car == bend_car_s13);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= {NC * QW{1'b0}};
      pend_valid_q <= {NC{1'b0}};
      pend_seq_q   <= {NC * QW{1'b0}};
      pend_mode_q  <= {NC * SIR_MODE_W{1'b0}};
      track_q      <= {NC{1'b0}};
      wide_q       <= {NC{1'b0}};
      burst_q      <= {NC * BW{1'b0}};
    end else begin
      if (ontime_s13) begin
        count_q[out_car_s13*QW+:QW] <= count_s13 + 1'b1;
      end
      if (apply_s13) begin
        pend_valid_q[out_car_s13] <= 1'b0;
        track_q[out_car_s13]      <= mode_s13[SIR_MODE_TRACK];
        wide_q[out_car_s13]       <= wide_s13;
      end
      if (bend_live) begin
        burst_q[bend_car_s13*BW+:BW] <= burst_q[bend_car_s13*BW+:BW] + 1'b1;
      end

      // a newer event replaces the pending one
      if (event_live) begin
        pend_valid_q[acq_mode_car]                       <= 1'b1;
        pend_seq_q[acq_mode_car*QW+:QW]                  <= acq_mode_seq;
        pend_mode_q[acq_mode_car*SIR_MODE_W+:SIR_MODE_W] <= acq_mode;
      end

      if (rf_restart_valid) begin
        count_q[rf_restart_car*QW+:QW] <= {QW{1'b0}};
        pend_valid_q[rf_restart_car]   <= 1'b0;
        track_q[rf_restart_car]        <= 1'b0;
        wide_q[rf_restart_car]         <= 1'b0;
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
