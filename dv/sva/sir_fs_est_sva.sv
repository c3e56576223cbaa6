// ============================================================================
// sir_fs_est_sva.sv : estimator engine sequencing checker
// ============================================================================

module sir_fs_est_sva (
    clk,
    rst_n,
    state_q,
    p1_valid,
    st_rd_en,
    hd_in_valid,
    nv_valid,
    skip_valid
);

  input wire clk;
  input wire rst_n;
  input wire [4:0] state_q;
  input wire p1_valid;
  input wire st_rd_en;
  input wire hd_in_valid;
  input wire nv_valid;
  input wire skip_valid;

  // state codes of sir_fs_seq
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_RUN = 5'd4;
  localparam [4:0] S_VEC_ACC = 5'd7;
  localparam [4:0] S_VEC_SUM = 5'd8;
  localparam [4:0] S_DONE = 5'd19;
  localparam integer JOB_LIMIT = 1024;

  logic [10:0] busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= (state_q == S_IDLE) ? '0 : busy_q + 1'b1;
    end
  end

  // the CORDIC has one source per clock
  a_cordic_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p1_valid |-> (state_q != S_VEC_ACC) && (state_q != S_VEC_SUM));

  // the store is read only while a pass runs
  a_read_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) st_rd_en |-> state_q == S_RUN);

  // one job result per clock
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {hd_in_valid, nv_valid, skip_valid}
  ));

  // every job ends
  a_job_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q < JOB_LIMIT);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_q <= S_DONE);

endmodule

bind sir_fs_est sir_fs_est_sva u_sir_fs_est_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .state_q    (state_q),
    .p1_valid   (p1_valid),
    .st_rd_en   (st_rd_en),
    .hd_in_valid(hd_in_valid),
    .nv_valid   (nv_valid),
    .skip_valid (skip_valid)
);
