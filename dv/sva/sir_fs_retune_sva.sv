// ============================================================================
// sir_fs_retune_sva.sv : parked search retune checker
// ============================================================================

module sir_fs_retune_sva (
    clk,
    rst_n,
    rf_steer_en,
    rf_restart_valid,
    rf_restart_car,
    nv_req_valid,
    nv_req_car,
    ret_pend_r,
    ret_valid,
    ret_car
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;

  input wire clk;
  input wire rst_n;
  input wire rf_steer_en;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire nv_req_valid;
  input wire [SIR_CAR_W-1:0] nv_req_car;
  input wire [NC-1:0] ret_pend_r;
  input wire ret_valid;
  input wire [SIR_CAR_W-1:0] ret_car;

  logic restart_q;
  logic [SIR_CAR_W-1:0] restart_car_q;
  wire req_parked = ret_pend_r[nv_req_car];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q     <= 1'b0;
      restart_car_q <= '0;
    end else begin
      restart_q     <= rf_restart_valid;
      restart_car_q <= rf_restart_car;
    end
  end

  // a retune follows a decoded header of its own carrier
  a_retune_after_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ret_valid |-> $past(nv_req_valid) && ($past(nv_req_car) == ret_car));
  a_retune_steer :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> $past(rf_steer_en));
  a_retune_parked :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> $past(req_parked));

  // a restart drops a parked retune in the same clock
  a_retune_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   restart_q |-> !ret_pend_r[restart_car_q] &&
                   !(ret_valid && (ret_car == restart_car_q)));

endmodule

bind sir_fs_retune sir_fs_retune_sva u_sir_fs_retune_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_steer_en     (rf_steer_en),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .nv_req_valid    (nv_req_valid),
    .nv_req_car      (nv_req_car),
    .ret_pend_r      (ret_pend_r),
    .ret_valid       (ret_valid),
    .ret_car         (ret_car)
);
