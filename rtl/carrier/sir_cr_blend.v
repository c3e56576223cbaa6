// ============================================================================
// sir_cr_blend.v : pilot and SOF block sums, blend and slip repair
// ============================================================================

module sir_cr_blend (
    clk,
    rst_n,
    rf_restart_valid,
    rf_restart_car,
    valid_s1,
    car_s1,
    known_s1,
    block_start_s1,
    sof_start_s1,
    block_end_s1,
    block_drop_s1,
    sat_s1,
    acc_i_s1,
    acc_q_s1,
    bsat_s1,
    due_s1,
    slip_s1,
    acc_i_next_s1,
    acc_q_next_s1,
    bsat_next_s1,
    due_next_s1,
    slip_next_s1,
    corr_s1,
    z_i_s5,
    z_q_s5,
    point_s5,
    known_s6,
    acc_i_s6,
    acc_q_s6,
    acc_i_s7,
    acc_q_s7,
    block_valid_s7,
    car_s7,
    mod_s7,
    bsat_s7,
    cr_slip_valid,
    cr_slip_car,
    cr_skip_valid,
    cr_skip_car
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer THETA_W = 32;
  localparam integer ACC_W = 24;
  localparam integer SUM_W = SIR_SMP_W + 1;
  localparam [1:0] DUE_NONE = 2'd0;
  localparam [1:0] DUE_APPLY = 2'd1;
  localparam [1:0] DUE_START = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire valid_s1;
  input wire [SIR_CAR_W-1:0] car_s1;
  input wire known_s1;
  input wire block_start_s1;
  input wire sof_start_s1;
  input wire block_end_s1;
  input wire block_drop_s1;
  input wire sat_s1;
  input wire [ACC_W-1:0] acc_i_s1;
  input wire [ACC_W-1:0] acc_q_s1;
  input wire bsat_s1;
  input wire [1:0] due_s1;
  input wire slip_s1;
  output wire [ACC_W-1:0] acc_i_next_s1;
  output wire [ACC_W-1:0] acc_q_next_s1;
  output wire bsat_next_s1;
  output wire [1:0] due_next_s1;
  output wire slip_next_s1;
  output wire [THETA_W-1:0] corr_s1;
  input wire [SIR_SMP_W-1:0] z_i_s5;
  input wire [SIR_SMP_W-1:0] z_q_s5;
  input wire [2:0] point_s5;
  input wire known_s6;
  input wire [ACC_W-1:0] acc_i_s6;
  input wire [ACC_W-1:0] acc_q_s6;
  output reg [ACC_W-1:0] acc_i_s7;
  output reg [ACC_W-1:0] acc_q_s7;
  input wire block_valid_s7;
  input wire [SIR_CAR_W-1:0] car_s7;
  input wire [1:0] mod_s7;
  input wire bsat_s7;
  output reg cr_slip_valid;
  output reg [SIR_CAR_W-1:0] cr_slip_car;
  output wire cr_skip_valid;
  output wire [SIR_CAR_W-1:0] cr_skip_car;

  // --------------------------------------------------------------------------
  // Pending block corrections
  // --------------------------------------------------------------------------
  reg [NC*THETA_W-1:0] corr_delta_q;
  reg [NC-1:0] corr_slip_q;

  wire block_valid;
  wire [SIR_CAR_W-1:0] block_car;
  wire [THETA_W-1:0] block_delta;
  wire block_slip;
  wire block_skip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_delta_q <= {(NC * THETA_W) {1'b0}};
      corr_slip_q  <= {NC{1'b0}};
    end else begin
      if (block_valid) begin
        corr_delta_q[block_car*THETA_W+:THETA_W] <= block_delta;
        corr_slip_q[block_car] <= block_slip;
      end
      // a restart wins over the estimate
      if (rf_restart_valid) begin
        corr_delta_q[rf_restart_car*THETA_W+:THETA_W] <= {THETA_W{1'b0}};
        corr_slip_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Stage 1, block bookkeeping
  // ==========================================================================
  wire apply_s1 = (due_s1 == DUE_APPLY);

  // Correction two symbols after the block end. An SOF moved one symbol
  // late ends a second time in the next symbol, and the first header symbol
  // of a coasted frame follows an SOF that was not found. Both drop the
  // correction of the block that ended just before.
  assign corr_s1 = apply_s1 ? corr_delta_q[car_s1*THETA_W+:THETA_W] : {THETA_W{1'b0}};
  assign due_next_s1 = block_end_s1 ? DUE_START :
                       block_drop_s1 ? DUE_NONE :
                       (due_s1 != DUE_NONE) ? due_s1 - 2'd1 : DUE_NONE;
  wire slip_apply_s1 = apply_s1 && corr_slip_q[car_s1];
  assign slip_next_s1 = (slip_s1 && !sof_start_s1) || slip_apply_s1;

  // a slip is counted when its repair is applied
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_slip_valid <= 1'b0;
    end else begin
      cr_slip_valid <= valid_s1 && slip_apply_s1;
    end
  end

  always @(posedge clk) begin
    cr_slip_car <= car_s1;
  end

  assign acc_i_next_s1 = known_s1 ? (block_start_s1 ? {ACC_W{1'b0}} : acc_i_s1) : acc_i_s1;
  assign acc_q_next_s1 = known_s1 ? (block_start_s1 ? {ACC_W{1'b0}} : acc_q_s1) : acc_q_s1;
  assign bsat_next_s1  = known_s1 ? ((bsat_s1 && !block_start_s1) || sat_s1) : bsat_s1;

  // ==========================================================================
  // Stage 5, sqrt(2) * z * conj(p) for the known point p
  // ==========================================================================
  wire signed [SUM_W-1:0] z_sum = $signed(
      {z_i_s5[SIR_SMP_W-1], z_i_s5}
  ) + $signed(
      {z_q_s5[SIR_SMP_W-1], z_q_s5}
  );
  wire signed [SUM_W-1:0] z_diff = $signed(
      {z_q_s5[SIR_SMP_W-1], z_q_s5}
  ) - $signed(
      {z_i_s5[SIR_SMP_W-1], z_i_s5}
  );
  reg signed [SUM_W-1:0] known_i_s5;
  reg signed [SUM_W-1:0] known_q_s5;

  always @(*) begin
    case (point_s5)
      3'd1: begin
        known_i_s5 = z_sum;
        known_q_s5 = z_diff;
      end
      3'd3: begin
        known_i_s5 = z_diff;
        known_q_s5 = -z_sum;
      end
      3'd5: begin
        known_i_s5 = -z_sum;
        known_q_s5 = -z_diff;
      end
      default: begin
        known_i_s5 = -z_diff;
        known_q_s5 = z_sum;
      end
    endcase
  end

  // ==========================================================================
  // Stage 6, block sum
  // ==========================================================================
  reg signed [SUM_W-1:0] known_i_s6;
  reg signed [SUM_W-1:0] known_q_s6;

  always @(posedge clk) begin
    known_i_s6 <= known_i_s5;
    known_q_s6 <= known_q_s5;
  end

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
