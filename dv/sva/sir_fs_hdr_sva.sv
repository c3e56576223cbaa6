// ============================================================================
// sir_fs_hdr_sva.sv : header wait and release checker
// ============================================================================

module sir_fs_hdr_sva (
    clk,
    rst_n,
    det_valid,
    det_coast,
    det_car,
    evt_req_valid,
    evt_req_car,
    evt_req,
    hd_out_valid,
    hd_out_car,
    hd_out_ok,
    hd_out_ncorr,
    nv_req_valid,
    state_flat,
    sent_r,
    fs_evt_valid,
    fs_evt,
    fs_rel_valid,
    fs_rel_car,
    rel_pend_r,
    coast_r,
    hdr_length,
    hdr_pilot
);

  `include "sir_defs.vh"
  `include "sir_fs_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam [1:0] COAST_NCORR_MAX = 2'd1;

  input wire clk;
  input wire rst_n;
  input wire det_valid;
  input wire det_coast;
  input wire [SIR_CAR_W-1:0] det_car;
  input wire evt_req_valid;
  input wire [SIR_CAR_W-1:0] evt_req_car;
  input wire [SIR_FSE_W-1:0] evt_req;
  input wire hd_out_valid;
  input wire [SIR_CAR_W-1:0] hd_out_car;
  input wire hd_out_ok;
  input wire [1:0] hd_out_ncorr;
  input wire nv_req_valid;
  input wire [2*NC-1:0] state_flat;
  input wire [NC-1:0] sent_r;
  input wire fs_evt_valid;
  input wire [SIR_FSE_W-1:0] fs_evt;
  input wire fs_rel_valid;
  input wire [SIR_CAR_W-1:0] fs_rel_car;
  input wire [NC-1:0] rel_pend_r;
  input wire [NC-1:0] coast_r;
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
    // a coasted header keeps the frame length and pilot flag, with one correction at most
    a_coast_keeps_grid :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        state_flat[2*k+:2] == HST_WAIT && coast_r[k]
    ) && (state_flat[2*k+:2] == HST_OK) |-> $stable(
        hdr_length[k*SIR_LEN_FIELD_W+:SIR_LEN_FIELD_W]
    ) && $stable(
        hdr_pilot[k]
    ) && $past(
        hd_out_valid && hd_out_ok && (hd_out_car == k) && (hd_out_ncorr <= COAST_NCORR_MAX)
    ));
  end

  // a detection raised with SOF_MISS is a coasted frame, and no other one is
  a_coast_on_miss :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid |-> det_coast == (
      evt_req_valid && (evt_req_car == det_car) && evt_req[SIR_FSE_SOF_MISS] && !evt_req[SIR_FSE_SOF]
  ));

  // the noise job follows a successful result
  a_noise_after_ok :
  assert property (@(posedge clk) disable iff (!rst_n) nv_req_valid |-> $past(
      hd_out_valid && hd_out_ok
  ));

  a_event_bits :
  assert property (@(posedge clk) disable iff (!rst_n) fs_evt_valid |-> fs_evt != '0);

endmodule

bind sir_fs_hdr sir_fs_hdr_sva u_sir_fs_hdr_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .det_valid    (det_valid),
    .det_coast    (det_coast),
    .det_car      (det_car),
    .evt_req_valid(evt_req_valid),
    .evt_req_car  (evt_req_car),
    .evt_req      (evt_req),
    .hd_out_valid (hd_out_valid),
    .hd_out_car   (hd_out_car),
    .hd_out_ok    (hd_out_ok),
    .hd_out_ncorr (hd_out_ncorr),
    .nv_req_valid (nv_req_valid),
    .state_flat   (hdr_state),
    .sent_r       (sent_r),
    .fs_evt_valid (fs_evt_valid),
    .fs_evt       (fs_evt),
    .fs_rel_valid (fs_rel_valid),
    .fs_rel_car   (fs_rel_car),
    .rel_pend_r   (rel_pend_r),
    .coast_r      (coast_r),
    .hdr_length   (hdr_length),
    .hdr_pilot    (hdr_pilot)
);
