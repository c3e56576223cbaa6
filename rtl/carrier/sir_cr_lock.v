// ============================================================================
// sir_cr_lock.v : carrier lock detector and loop gear select
// ============================================================================

module sir_cr_lock (
    clk,
    track_s1,
    kpa_s1,
    kia_s1,
    kpt_s1,
    kit_s1,
    kp_s1,
    ki_s1,
    err_s1,
    err_dd_s1,
    err_mod_s1,
    level_s1,
    sat_s1,
    metric_s1,
    amp_s1,
    lock_s1,
    lost_s3,
    sof_start_s3,
    metric_next_s3,
    amp_next_s3,
    lock_next_s3,
    lost_next_s3
);

  `include "sir_defs.vh"

  localparam integer ERR_W = 16;
  localparam integer MET_W = 16;
  localparam integer NORM_W = 8;
  localparam integer MET_IN_W = ERR_W + NORM_W;
  localparam integer NORM_SHIFT = 5;
  localparam integer METRIC_SHIFT = 7;
  localparam integer CMP_W = MET_W + 4;
  localparam signed [MET_W+1:0] SMOOTH_HALF = 1 <<< (METRIC_SHIFT - 1);

  // the metric equals the smoothed level when the decisions are random
  localparam [MET_W-1:0] METRIC_MAX = 16'hffff;
  localparam [NORM_W-1:0] NORM_BPSK = 8'd32;
  localparam [NORM_W-1:0] NORM_QPSK = 8'd77;
  localparam [NORM_W-1:0] NORM_8PSK = 8'd160;

  input wire clk;
  input wire track_s1;
  input wire [3:0] kpa_s1;
  input wire [3:0] kia_s1;
  input wire [3:0] kpt_s1;
  input wire [3:0] kit_s1;
  output wire [3:0] kp_s1;
  output wire [3:0] ki_s1;
  input wire [ERR_W-1:0] err_s1;
  input wire err_dd_s1;
  input wire [1:0] err_mod_s1;
  input wire [ERR_W-1:0] level_s1;
  input wire sat_s1;
  input wire [MET_W-1:0] metric_s1;
  input wire [MET_W-1:0] amp_s1;
  input wire lock_s1;
  input wire lost_s3;
  input wire sof_start_s3;
  output reg [MET_W-1:0] metric_next_s3;
  output reg [MET_W-1:0] amp_next_s3;
  output wire lock_next_s3;
  output wire lost_next_s3;

  // --------------------------------------------------------------------------
  // Gears
  // --------------------------------------------------------------------------
  assign kp_s1 = track_s1 ? kpt_s1 : kpa_s1;
  assign ki_s1 = track_s1 ? kit_s1 : kia_s1;

  // --------------------------------------------------------------------------
  // Detector input from the previous decision
  // --------------------------------------------------------------------------
  wire [ ERR_W-1:0] err_mag = err_s1[ERR_W-1] ? -err_s1 : err_s1;
  reg  [NORM_W-1:0] norm_s1;

  always @(*) begin
    case (err_mod_s1)
      SIR_MOD_8PSK: norm_s1 = NORM_8PSK;
      SIR_MOD_QPSK: norm_s1 = NORM_QPSK;
      default:      norm_s1 = NORM_BPSK;
    endcase
  end

  reg [MET_IN_W-1:0] metric_in_s2;
  reg [MET_W-1:0] metric_s2;
  reg [MET_W-1:0] level_s2;
  reg [MET_W-1:0] amp_s2;
  reg metric_upd_s2;
  reg lock_s2;

  always @(posedge clk) begin
    metric_in_s2  <= err_mag * norm_s1;
    metric_s2     <= metric_s1;
    level_s2      <= level_s1;
    amp_s2        <= amp_s1;
    metric_upd_s2 <= err_dd_s1 && !sat_s1;
    lock_s2       <= lock_s1;
  end

  // --------------------------------------------------------------------------
  // Smoothing, L = L + ((u - L + 64) >> 7) and A = A + ((r - A + 64) >> 7)
  // --------------------------------------------------------------------------
  wire [MET_IN_W-NORM_SHIFT-1:0] metric_u_wide = metric_in_s2[MET_IN_W-1:NORM_SHIFT];
  wire metric_u_big = (metric_u_wide[MET_IN_W-NORM_SHIFT-1:MET_W] != 0);
  wire [MET_W-1:0] metric_u = metric_u_big ? METRIC_MAX : metric_u_wide[MET_W-1:0];
  // rounded steps, because a floor would bias both values by half a step and
  // shift their ratio at small levels
  wire signed [MET_W+1:0] metric_diff = $signed(
      {2'b00, metric_u}
  ) - $signed(
      {2'b00, metric_s2}
  ) + SMOOTH_HALF;
  wire signed [MET_W-METRIC_SHIFT+1:0] metric_step = metric_diff[MET_W+1:METRIC_SHIFT];

  // the smoothed value stays within 0 to 65535, so 16 bits carry the sum
  wire [MET_W-1:0] metric_sum = metric_s2 + {{(METRIC_SHIFT - 2) {metric_step[MET_W-METRIC_SHIFT+1]}}, metric_step};

  wire signed [MET_W+1:0] amp_diff = $signed(
      {2'b00, level_s2}
  ) - $signed(
      {2'b00, amp_s2}
  ) + SMOOTH_HALF;
  wire signed [MET_W-METRIC_SHIFT+1:0] amp_step = amp_diff[MET_W+1:METRIC_SHIFT];
  wire [MET_W-1:0] amp_sum = amp_s2 + {{(METRIC_SHIFT - 2) {amp_step[MET_W-METRIC_SHIFT+1]}}, amp_step};

  reg lock_s3;

  always @(posedge clk) begin
    metric_next_s3 <= metric_upd_s2 ? metric_sum : metric_s2;
    amp_next_s3    <= metric_upd_s2 ? amp_sum : amp_s2;
    lock_s3        <= lock_s2;
  end

  // --------------------------------------------------------------------------
  // Hysteresis and lost flag
  // --------------------------------------------------------------------------
  // lock below 0.8 and loss above 0.9 of the level, as 5 L < 4 A and 10 L > 9 A
  wire [CMP_W-1:0] metric_5 = {2'b00, metric_next_s3, 2'b00} + {4'd0, metric_next_s3};
  wire [CMP_W-1:0] metric_10 = {1'b0, metric_next_s3, 3'b000} + {3'd0, metric_next_s3, 1'b0};
  wire [CMP_W-1:0] amp_4 = {2'b00, amp_next_s3, 2'b00};
  wire [CMP_W-1:0] amp_9 = {1'b0, amp_next_s3, 3'b000} + {4'd0, amp_next_s3};

  assign lock_next_s3 = (metric_5 < amp_4) ? 1'b1 : (metric_10 > amp_9) ? 1'b0 : lock_s3;
  assign lost_next_s3 = (lost_s3 && !sof_start_s3) || (lock_s3 && !lock_next_s3);

endmodule
