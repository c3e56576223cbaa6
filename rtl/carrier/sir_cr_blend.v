// ============================================================================
// sir_cr_blend.v : pilot and SOF block sums and block estimate
// ============================================================================

module sir_cr_blend (
    clk,
    rst_n,
    rf_restart_valid,
    rf_restart_car,
    z_i_s6,
    z_q_s6,
    point_s6,
    known_s6,
    acc_i_s6,
    acc_q_s6,
    acc_i_s7,
    acc_q_s7,
    block_valid_s7,
    car_s7,
    mod_s7,
    bsat_s7,
    block_valid,
    block_car,
    block_delta,
    block_slip,
    cr_skip_valid,
    cr_skip_car
);

  `include "sir_defs.vh"

  localparam integer THETA_W = 32;
  localparam integer ACC_W = 24;
  localparam integer SUM_W = SIR_SMP_W + 1;

  input wire clk;
  input wire rst_n;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [SIR_SMP_W-1:0] z_i_s6;
  input wire [SIR_SMP_W-1:0] z_q_s6;
  input wire [2:0] point_s6;
  input wire known_s6;
  input wire [ACC_W-1:0] acc_i_s6;
  input wire [ACC_W-1:0] acc_q_s6;
  output reg [ACC_W-1:0] acc_i_s7;
  output reg [ACC_W-1:0] acc_q_s7;
  input wire block_valid_s7;
  input wire [SIR_CAR_W-1:0] car_s7;
  input wire [1:0] mod_s7;
  input wire bsat_s7;
  output wire block_valid;
  output wire [SIR_CAR_W-1:0] block_car;
  output wire [THETA_W-1:0] block_delta;
  output wire block_slip;
  output wire cr_skip_valid;
  output wire [SIR_CAR_W-1:0] cr_skip_car;

  wire block_skip;

  // ==========================================================================
  // Stage 6, sqrt(2) * z * conj(p) for the known point p
  // ==========================================================================
  wire signed [SUM_W-1:0] z_sum = $signed(
      {z_i_s6[SIR_SMP_W-1], z_i_s6}
  ) + $signed(
      {z_q_s6[SIR_SMP_W-1], z_q_s6}
  );
  wire signed [SUM_W-1:0] z_diff = $signed(
      {z_q_s6[SIR_SMP_W-1], z_q_s6}
  ) - $signed(
      {z_i_s6[SIR_SMP_W-1], z_i_s6}
  );
  reg signed [SUM_W-1:0] known_i_s6;
  reg signed [SUM_W-1:0] known_q_s6;

  always @(*) begin
    case (point_s6)
      3'd1: begin
        known_i_s6 = z_sum;
        known_q_s6 = z_diff;
      end
      3'd3: begin
        known_i_s6 = z_diff;
        known_q_s6 = -z_sum;
      end
      3'd5: begin
        known_i_s6 = -z_sum;
        known_q_s6 = -z_diff;
      end
      default: begin
        known_i_s6 = -z_diff;
        known_q_s6 = z_sum;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Block sum
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    acc_i_s7 <= acc_i_s6 +
        (known_s6 ? {{(ACC_W - SUM_W) {known_i_s6[SUM_W-1]}}, known_i_s6} : {ACC_W{1'b0}});
    acc_q_s7 <= acc_q_s6 +
        (known_s6 ? {{(ACC_W - SUM_W) {known_q_s6[SUM_W-1]}}, known_q_s6} : {ACC_W{1'b0}});
  end

  // ==========================================================================
  // Stage 7, block estimate, applied two symbols later
  // ==========================================================================
  sir_cr_block u_block (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .in_valid        (block_valid_s7),
      .in_car          (car_s7),
      .in_acc_i        (acc_i_s7),
      .in_acc_q        (acc_q_s7),
      .in_mod          (mod_s7),
      .in_sat          (bsat_s7),
      .out_valid       (block_valid),
      .out_car         (block_car),
      .out_delta       (block_delta),
      .out_slip        (block_slip),
      .out_skip        (block_skip)
  );

  assign cr_skip_valid = block_valid && block_skip;
  assign cr_skip_car   = block_car;

endmodule
