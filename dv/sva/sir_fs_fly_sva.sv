// ============================================================================
// sir_fs_fly_sva.sv : flywheel pending expectations checker
// ============================================================================

module sir_fs_fly_sva (
    clk,
    rst_n,
    rf_restart_valid,
    rf_restart_car,
    live,
    acq,
    o_confirm,
    sn_held_act,
    sn_held_left,
    n_exp_act,
    n_held_act,
    held_act_r
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer CNT_W = 16;

  input wire clk;
  input wire rst_n;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire live;
  input wire [SIR_ACQ_W-1:0] acq;
  input wire o_confirm;
  input wire sn_held_act;
  input wire [CNT_W-1:0] sn_held_left;
  input wire n_exp_act;
  input wire n_held_act;
  input wire [NC-1:0] held_act_r;

  logic restart_q;
  logic [SIR_CAR_W-1:0] restart_car_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q     <= 1'b0;
      restart_car_q <= '0;
    end else begin
      restart_q     <= rf_restart_valid;
      restart_car_q <= rf_restart_car;
    end
  end

  wire held_window = sn_held_act && ((sn_held_left == 16'd1) || (sn_held_left == 16'd0) ||
                                     (sn_held_left == 16'hFFFF));

  // an expectation is held only while the carrier is in acquire
  a_held_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
                   live && n_held_act |-> (acq == SIR_ACQ_ACQUIRE));

  // a confirmation drops every expectation of its carrier
  a_confirm_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
                   live && o_confirm |-> !n_exp_act && !n_held_act);

  // a restart drops the held expectation
  a_held_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   restart_q |-> !held_act_r[restart_car_q]);

  c_held_confirm :
  cover property (@(posedge clk) disable iff (!rst_n) live && o_confirm && held_window);

endmodule

bind sir_fs_fly sir_fs_fly_sva u_sir_fs_fly_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .live            (live),
    .acq             (acq),
    .o_confirm       (o_confirm),
    .sn_held_act     (sn_held_act),
    .sn_held_left    (sn_held_left),
    .n_exp_act       (n_exp_act),
    .n_held_act      (n_held_act),
    .held_act_r      (held_act_r)
);
