// ============================================================================
// sir_cr_loop.v : carrier phase detector and loop filter
// ============================================================================

module sir_cr_loop (
    clk,
    load_s1,
    load_phase_s1,
    load_freq_s1,
    theta_s1,
    freq_s1,
    err_s1,
    sat_s1,
    kp_s1,
    ki_s1,
    corr_s1,
    derotate_phase_s1,
    phase_use_s1,
    freq_upper_s2,
    off_s3,
    theta_next_s3,
    freq_next_s3,
    z_i_s6,
    z_q_s6,
    point_s6,
    pd_s6,
    err_s7,
    level_s7
);

  `include "sir_defs.vh"
  `include "sir_functions.vh"
  `include "sir_cr_defs.vh"

  localparam integer THETA_W = 32;  // unsigned, 2^32 is one cycle
  localparam integer FRQ_W = 32;  // signed, 2^-32 cycles per symbol
  localparam integer FRQ_SHIFT = FRQ_W - SIR_FREQ_W;
  localparam integer ERR_W = 16;  // signed, 4096 is one radian
  localparam integer KP_BASE = 20;  // kp = 2^-KP cycles per radian
  localparam integer KI_BASE = 14;  // ki = 2^-(KI+6) cycles per radian
  localparam integer DFREQ_W = ERR_W + KI_BASE;
  localparam integer TABLE_W = 10;
  localparam integer ROT_W = SIR_SMP_W + 2;

  input wire clk;
  input wire load_s1;
  input wire [SIR_PHASE_W-1:0] load_phase_s1;
  input wire [SIR_FREQ_W-1:0] load_freq_s1;
  input wire [THETA_W-1:0] theta_s1;
  input wire [FRQ_W-1:0] freq_s1;
  input wire [ERR_W-1:0] err_s1;
  input wire sat_s1;
  input wire [3:0] kp_s1;
  input wire [3:0] ki_s1;
  input wire [THETA_W-1:0] corr_s1;
  output wire [TABLE_W-1:0] derotate_phase_s1;
  output wire [SIR_PHASE_W-1:0] phase_use_s1;
  output wire [SIR_CR_SHARE_W-1:0] freq_upper_s2;
  input wire [FRQ_W-1:0] off_s3;
  output wire [THETA_W-1:0] theta_next_s3;
  output wire [FRQ_W-1:0] freq_next_s3;
  input wire [SIR_SMP_W-1:0] z_i_s6;
  input wire [SIR_SMP_W-1:0] z_q_s6;
  input wire [2:0] point_s6;
  input wire pd_s6;
  output reg [ERR_W-1:0] err_s7;
  output reg [ERR_W-1:0] level_s7;

  // ==========================================================================
  // Loop state used for this symbol
  // ==========================================================================
  wire [THETA_W-1:0] theta_use = load_s1 ? {load_phase_s1, {(THETA_W - SIR_PHASE_W) {1'b0}}} : theta_s1;
  wire [FRQ_W-1:0] freq_use = load_s1 ? {load_freq_s1, {FRQ_SHIFT{1'b0}}} : freq_s1;
  wire signed [ERR_W-1:0] err_apply = (load_s1 || sat_s1) ? {ERR_W{1'b0}} : err_s1;

  // table address rounded to ten bits
  assign derotate_phase_s1 = theta_use[THETA_W-1-:TABLE_W] + {{(TABLE_W - 1) {1'b0}}, theta_use[THETA_W-1-TABLE_W]};
  assign phase_use_s1 = theta_use[THETA_W-1-:SIR_PHASE_W];

  // --------------------------------------------------------------------------
  // Proportional and integral terms
  // --------------------------------------------------------------------------
  // (e << 20) >> KP never drops a bit because KP is at most 15, so the
  // proportional term is a plain left shift wrapped to the phase width.
  wire signed [THETA_W-1:0] err_theta = {{(THETA_W - ERR_W) {err_apply[ERR_W-1]}}, err_apply};
  wire [4:0] kp_shift = KP_BASE[4:0] - {1'b0, kp_s1};
  wire [THETA_W-1:0] dtheta_s1 = err_theta <<< kp_shift;
  wire signed [DFREQ_W-1:0] err_freq = {err_apply, {KI_BASE{1'b0}}};
  wire signed [DFREQ_W-1:0] dfreq_s1 = err_freq >>> ki_s1;

  // ==========================================================================
  // Stage 2
  // ==========================================================================
  reg [THETA_W-1:0] theta_use_s2;
  reg [FRQ_W-1:0] freq_use_s2;
  reg [THETA_W-1:0] dtheta_s2;
  reg [FRQ_W-1:0] dfreq_s2;
  reg [THETA_W-1:0] corr_s2;

  always @(posedge clk) begin
    theta_use_s2 <= theta_use;
    freq_use_s2  <= freq_use;
    dtheta_s2    <= dtheta_s1;
    dfreq_s2     <= {{(FRQ_W - DFREQ_W) {dfreq_s1[DFREQ_W-1]}}, dfreq_s1};
    corr_s2      <= corr_s1;
  end

  assign freq_upper_s2 = freq_use_s2[FRQ_W-1:SIR_CR_OFF_BASE];

  // ==========================================================================
  // Stage 3
  // ==========================================================================
  reg [THETA_W-1:0] theta_a_s3;
  reg [THETA_W-1:0] theta_b_s3;
  reg [FRQ_W-1:0] freq_a_s3;

  always @(posedge clk) begin
    theta_a_s3     <= theta_use_s2 + freq_use_s2;
    theta_b_s3     <= dtheta_s2 + corr_s2;
    freq_a_s3      <= freq_use_s2 + dfreq_s2;
  end

  assign theta_next_s3 = theta_a_s3 + theta_b_s3;
  assign freq_next_s3  = freq_a_s3 - off_s3;

  // ==========================================================================
  // Stage 6, phase detector
  // ==========================================================================
  wire signed [ROT_W-1:0] rot_i_s6;
  wire signed [ROT_W-1:0] rot_q_s6;

  sir_cr_rotate #(
      .DATA_W(SIR_SMP_W)
  ) u_rotate (
      .in_i (z_i_s6),
      .in_q (z_q_s6),
      .point(point_s6),
      .out_i(rot_i_s6),
      .out_q(rot_q_s6)
  );

  // the in-phase part is the signal level seen by the lock detector, and it
  // is never negative because the decision is the nearest point
  always @(posedge clk) begin
    err_s7   <= pd_s6 ? sat16(rot_q_s6) : {ERR_W{1'b0}};
    level_s7 <= (pd_s6 && !rot_i_s6[ROT_W-1]) ? sat16(rot_i_s6) : {ERR_W{1'b0}};
  end

endmodule
