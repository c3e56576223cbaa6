// ============================================================================
// sir_fs_slot_sva.sv : estimator job slot checker
// ============================================================================

module sir_fs_slot_sva (
    clk,
    rst_n,
    restart,
    det,
    hend,
    nvreq,
    start_job,
    est_pend_q,
    hdr_pend_q,
    hend_seen_q,
    nv_pend_q,
    state_q,
    iss_req,
    fin_req,
    iss_now,
    ramp_gnt,
    tail_gnt,
    upd_ack,
    fin_gnt,
    fin_kind,
    sat_q
);

  input wire clk;
  input wire rst_n;
  input wire restart;
  input wire det;
  input wire hend;
  input wire nvreq;
  input wire start_job;
  input wire est_pend_q;
  input wire hdr_pend_q;
  input wire hend_seen_q;
  input wire nv_pend_q;
  input wire [3:0] state_q;
  input wire iss_req;
  input wire fin_req;
  input wire iss_now;
  input wire ramp_gnt;
  input wire tail_gnt;
  input wire upd_ack;
  input wire fin_gnt;
  input wire [5:0] fin_kind;
  input wire sat_q;

  // slot states of sir_fs_slot
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_RAMP = 4'd3;
  localparam [3:0] S_RAMPW = 4'd4;
  localparam [3:0] S_RUN = 4'd5;
  localparam [3:0] S_TAIL = 4'd7;
  localparam [3:0] S_VWAIT = 4'd8;
  localparam [3:0] S_FIN = 4'd10;

  localparam integer FIN_HDR = 0;

  // A job of the slowest carrier waits behind the jobs of all faster carriers
  // of its lane, about 2,200 issue clocks in the worst plan. Clocks in which
  // the job waits for a symbol or for the end of the header are not counted,
  // because they depend on the carrier's rate.
  localparam integer WAIT_LIMIT = 8192;
  localparam integer JOB_LIMIT = 8192;

  logic [13:0] wait_q;
  logic [13:0] busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      busy_q <= '0;
    end else begin
      wait_q <= ((est_pend_q || hdr_pend_q || nv_pend_q) && !start_job) ? wait_q + 1'b1 : '0;
      if (state_q == S_IDLE) begin
        busy_q <= '0;
      end else if (!(((state_q == S_RUN) && !iss_req) || ((state_q == S_FIN) && !fin_req))) begin
        busy_q <= busy_q + 1'b1;
      end
    end
  end

  // a request never finds the same request still queued
  a_hdr_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (hend && !restart) |-> !hend_seen_q);

  // a header end that comes with a detection is the replaced detection's own
  a_hdr_end_not_inherited :
  assert property (@(posedge clk) disable iff (!rst_n) (det && hend && !restart) |=> !hend_seen_q);

  a_nv_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (nvreq && !restart) |-> !nv_pend_q);

  // every request starts and every job ends within its bound
  a_request_served :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < WAIT_LIMIT);

  a_job_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q < JOB_LIMIT);

  // grants and results reach the slot only in the state that waits for them
  a_issue_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) iss_now |-> state_q == S_RUN);

  a_ramp_granted :
  assert property (@(posedge clk) disable iff (!rst_n) ramp_gnt |-> state_q == S_RAMP);

  a_ramp_result :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(state_q == S_RUN) |-> $past(state_q == S_RAMPW));

  a_tail_granted :
  assert property (@(posedge clk) disable iff (!rst_n) tail_gnt |-> state_q == S_TAIL);

  a_update_expected :
  assert property (@(posedge clk) disable iff (!rst_n) upd_ack |-> state_q == S_VWAIT);

  // each job is committed exactly once
  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) fin_gnt |-> state_q == S_FIN ##1 state_q == S_IDLE);

  // a header with a saturated symbol never reaches the decoder
  a_sat_header_lost :
  assert property (@(posedge clk) disable iff (!rst_n) (fin_gnt && fin_kind[FIN_HDR]) |-> !sat_q);

endmodule

bind sir_fs_slot sir_fs_slot_sva u_sir_fs_slot_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .restart   (restart),
    .det       (det),
    .hend      (hend),
    .nvreq     (nvreq),
    .start_job (start_job),
    .est_pend_q(est_pend_q),
    .hdr_pend_q(hdr_pend_q),
    .hend_seen_q(hend_seen_q),
    .nv_pend_q (nv_pend_q),
    .state_q   (state_q),
    .iss_req   (iss_req),
    .fin_req   (fin_req),
    .iss_now   (iss_now),
    .ramp_gnt  (ramp_gnt),
    .tail_gnt  (tail_gnt),
    .upd_ack   (upd_ack),
    .fin_gnt   (fin_gnt),
    .fin_kind  (fin_kind),
    .sat_q     (sat_q)
);
