// ============================================================================
// sir_timing_gain_sva.sv : output level step checker
// ============================================================================

module sir_timing_gain_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        rf_restart_valid,
    input wire [ 3:0] rf_restart_car,
    input wire        apply_s13,
    input wire [ 3:0] out_car_s13,
    input wire [47:0] shift_q,
    input wire [15:0] raise_q,
    input wire [15:0] lower_q,
    input wire        decide_s17,
    input wire [ 3:0] car_s17,
    input wire        lost_s17
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // previous values held in flops, cleared by reset, so the clock after a
  // reset compares with the reset state
  reg [47:0] shift_prev;
  reg        applied_prev;
  reg [ 3:0] applied_car_prev;
  reg        restart_prev;
  reg [ 3:0] restart_car_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_prev       <= 48'd0;
      applied_prev     <= 1'b0;
      applied_car_prev <= 4'd0;
      restart_prev     <= 1'b0;
      restart_car_prev <= 4'd0;
    end else begin
      shift_prev       <= shift_q;
      applied_prev     <= apply_s13;
      applied_car_prev <= out_car_s13;
      restart_prev     <= rf_restart_valid;
      restart_car_prev <= rf_restart_car;
    end
  end

  genvar k;
  generate
    for (k = 0; k < 16; k = k + 1) begin : g_car
      wire [2:0] shift = shift_q[3*k+:3];
      wire [2:0] shift_old = shift_prev[3*k+:3];
      wire       applied = applied_prev && (applied_car_prev == k);
      wire       restarted = restart_prev && (restart_car_prev == k);

      // no raise is decided while the carrier is lost
      a_no_raise_lost :
      assert property (decide_s17 && lost_s17 && (car_s17 == k) |=> !raise_q[k]);

      // a pending decision is a raise or a lower, never both
      a_one_decision :
      assert property (!(raise_q[k] && lower_q[k]));

      // the step moves only where a decision is applied, and by one
      a_step_moves :
      assert property (!restarted && !applied |-> shift == shift_old);

      a_step_one :
      assert property (applied && !restarted |->
        (shift == shift_old) || (shift == shift_old + 3'd1) || (shift == shift_old - 3'd1));

      // the step stays within -3 to 3
      a_step_range :
      assert property (shift != 3'b100);

      // a restart sets the step to zero
      a_step_restart :
      assert property (restarted |-> shift == 3'd0);
    end
  endgenerate

endmodule

bind sir_timing_gain sir_timing_gain_sva u_sir_timing_gain_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .apply_s13       (apply_s13),
    .out_car_s13     (out_car_s13),
    .shift_q         (shift_q),
    .raise_q         (raise_q),
    .lower_q         (lower_q),
    .decide_s17      (decide_s17),
    .car_s17         (car_s17),
    .lost_s17        (lost_s17)
);
