// ============================================================================
// sir_cr_corr.v : pending block corrections and block bookkeeping
// ============================================================================

module sir_cr_corr (
    clk,
    rst_n,
    rf_restart_valid,
    rf_restart_car,
    block_valid,
    block_car,
    block_delta,
    block_slip,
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
    cr_slip_valid,
    cr_slip_car
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer THETA_W = 32;
  localparam integer ACC_W = 24;
  localparam [1:0] DUE_NONE = 2'd0;
  localparam [1:0] DUE_APPLY = 2'd1;
  localparam [1:0] DUE_START = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire block_valid;
  input wire [SIR_CAR_W-1:0] block_car;
  input wire [THETA_W-1:0] block_delta;
  input wire block_slip;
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
  output reg cr_slip_valid;
  output reg [SIR_CAR_W-1:0] cr_slip_car;

  // --------------------------------------------------------------------------
  // Pending block corrections
  // --------------------------------------------------------------------------
  reg [NC*THETA_W-1:0] corr_delta_q;
  reg [NC-1:0] corr_slip_q;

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

endmodule
