// ============================================================================
// sir_fs_hdr_sva.sv : header wait and release checker
// ============================================================================

module sir_fs_hdr_sva (
    clk,
    rst_n,
    hd_out_valid,
    hd_out_ok,
    nv_req_valid,
    state_flat,
    sent_r,
    fs_evt_valid,
    fs_evt,
    fs_rel_valid,
    fs_rel_car,
    rel_pend_r,
    coast_lost_r,
    hdr_length,
    hdr_pilot
);

  `include "sir_defs.vh"
  `include "sir_fs_defs.vh"

  localparam integer NC = SIR_NCAR;

  input wire clk;
  input wire rst_n;
  input wire hd_out_valid;
  input wire hd_out_ok;
  input wire nv_req_valid;
  input wire [2*NC-1:0] state_flat;
  input wire [NC-1:0] sent_r;
  input wire fs_evt_valid;
  input wire [SIR_FSE_W-1:0] fs_evt;
  input wire fs_rel_valid;
  input wire [SIR_CAR_W-1:0] fs_rel_car;
  input wire [NC-1:0] rel_pend_r;
  input wire [NC-1:0] coast_lost_r;
  input wire [NC*SIR_LEN_FIELD_W-1:0] hdr_length;
  input wire [NC-1:0] hdr_pilot;

  // a header in flight belongs to a frame waiting for its result
  for (genvar k = 0; k < NC; k++) begin : g_car
    a_sent_in_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
                     sent_r[k] |-> state_flat[2*k+:2] == HST_WAIT);
    a_release_not_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rel_pend_r[k] |-> state_flat[2*k+:2] != HST_WAIT);
    // a header coasted after a lost header never changes the frame length
    a_coast_keeps_grid :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        state_flat[2*k+:2] == HST_WAIT && coast_lost_r[k]
    ) && (state_flat[2*k+:2] == HST_OK) |-> $stable(
        hdr_length[k*SIR_LEN_FIELD_W+:SIR_LEN_FIELD_W]
    ) && $stable(
        hdr_pilot[k]
    ));
  end

  // the noise job follows a successful result
  a_noise_after_ok :
  assert property (@(posedge clk) disable iff (!rst_n) nv_req_valid |-> $past(
      hd_out_valid && hd_out_ok
  ));

  a_event_bits :
  assert property (@(posedge clk) disable iff (!rst_n) fs_evt_valid |-> fs_evt != '0);

endmodule

bind sir_fs_hdr sir_fs_hdr_sva u_sir_fs_hdr_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .hd_out_valid(hd_out_valid),
    .hd_out_ok   (hd_out_ok),
    .nv_req_valid(nv_req_valid),
    .state_flat  (hdr_state),
    .sent_r      (sent_r),
    .fs_evt_valid(fs_evt_valid),
    .fs_evt      (fs_evt),
    .fs_rel_valid(fs_rel_valid),
    .fs_rel_car  (fs_rel_car),
    .rel_pend_r  (rel_pend_r),
    .coast_lost_r(coast_lost_r),
    .hdr_length  (hdr_length),
    .hdr_pilot   (hdr_pilot)
);
