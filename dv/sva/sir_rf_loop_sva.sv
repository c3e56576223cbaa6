// ============================================================================
// sir_rf_loop_sva.sv : header status and snapshot checker
// ============================================================================

module sir_rf_loop_sva #(
    parameter int NC = 16,
    parameter int HDR_W = 24
) (
    input wire                clk,
    input wire                rst_n,
    input wire                rf_restart_valid,
    input wire [         3:0] rf_restart_car,
    input wire [    NC*3-1:0] acq_state,
    input wire [NC*HDR_W-1:0] status_flat,
    input wire                snap_take,
    input wire [   HDR_W-1:0] read_hdr,
    input wire [         3:0] read_car
);

  localparam bit [2:0] ACQUIRE = 3'd1;
  localparam int RESULT_NONE = 0;
  localparam int RESULT_DECODED = 1;
  localparam int RESULT_FAILED = 2;
  localparam int RESULT_RESERVED = 3;

  // --------------------------------------------------------------------------
  // Fields of every carrier's status
  // --------------------------------------------------------------------------
  genvar c;
  generate
    for (c = 0; c < NC; c++) begin : g_car
      wire [HDR_W-1:0] word = status_flat[c*HDR_W+:HDR_W];
      wire [17:0] hdr = word[17:0];
      wire [1:0] ncorr = word[19:18];
      wire [1:0] result = word[21:20];
      wire pending = word[22];
      wire confirmed = word[23];

      a_none_is_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          result == RESULT_NONE |-> word == '0);
      a_failed_is_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
          result == RESULT_FAILED |-> hdr == '0 && ncorr == '0 && !pending && !confirmed);
      a_reserved_mod :
      assert property (@(posedge clk) disable iff (!rst_n)
          result == RESULT_RESERVED |-> hdr[17:16] == 2'd3 && !pending && !confirmed);
      a_pending_decoded :
      assert property (@(posedge clk) disable iff (!rst_n)
          pending |-> result == RESULT_DECODED && !confirmed);
      a_confirmed_decoded :
      assert property (@(posedge clk) disable iff (!rst_n)
          confirmed |-> result == RESULT_DECODED);
      a_pending_in_acquire :
      assert property (@(posedge clk) disable iff (!rst_n)
          pending |-> $past(acq_state[c*3+:3]) == ACQUIRE);
      a_restart_clears :
      assert property (@(posedge clk) disable iff (!rst_n)
          rf_restart_valid && rf_restart_car == c |=> word == '0);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Snapshot
  // --------------------------------------------------------------------------
  a_snapshot_only_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !snap_take ##1 $stable(read_car) |=> $stable(read_hdr));

endmodule

bind sir_rf_loop sir_rf_loop_sva u_sir_rf_loop_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .acq_state       (acq_state),
    .status_flat     (status_flat),
    .snap_take       (snap_take),
    .read_hdr        (read_hdr),
    .read_car        (read_car)
);
