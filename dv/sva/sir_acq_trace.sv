// ============================================================================
// sir_acq_trace.sv : event and state trace of the acquisition controller
// ============================================================================

module sir_acq_trace (
    input wire        clk,
    input wire        rst_n,
    input wire        fs_bar_valid,
    input wire [ 3:0] fs_bar_car,
    input wire [11:0] fs_bar_seq,
    input wire        fs_rel_valid,
    input wire [ 3:0] fs_rel_car,
    input wire        fs_evt_valid,
    input wire [ 3:0] fs_evt_car,
    input wire [ 5:0] fs_evt,
    input wire [11:0] fs_evt_seq,
    input wire [47:0] acq_state
);

  // The plusarg +sir_acq_trace=<carrier> prints every barrier, release, event
  // and state change of that carrier with the clock count since reset.
  int          carrier;
  bit          on;
  longint      clock;
  logic [ 2:0] state_q;

  initial begin
    on = $value$plusargs("sir_acq_trace=%d", carrier);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock   <= 0;
      state_q <= 3'd0;
    end else begin
      clock   <= clock + 1;
      state_q <= acq_state[carrier*3+:3];
      if (on) begin
        if (fs_bar_valid && fs_bar_car == carrier) begin
          $display("SIR_ACQ_TRACE %0d bar seq=%0d", clock, fs_bar_seq);
        end
        if (fs_rel_valid && fs_rel_car == carrier) begin
          $display("SIR_ACQ_TRACE %0d rel", clock);
        end
        if (fs_evt_valid && fs_evt_car == carrier) begin
          $display("SIR_ACQ_TRACE %0d evt %b seq=%0d", clock, fs_evt, fs_evt_seq);
        end
        if (acq_state[carrier*3+:3] != state_q) begin
          $display("SIR_ACQ_TRACE %0d state %0d", clock, acq_state[carrier*3+:3]);
        end
      end
    end
  end

endmodule

bind sir_acq_ctrl sir_acq_trace u_sir_acq_trace (
    .clk         (clk),
    .rst_n       (rst_n),
    .fs_bar_valid(fs_bar_valid),
    .fs_bar_car  (fs_bar_car),
    .fs_bar_seq  (fs_bar_seq),
    .fs_rel_valid(fs_rel_valid),
    .fs_rel_car  (fs_rel_car),
    .fs_evt_valid(fs_evt_valid),
    .fs_evt_car  (fs_evt_car),
    .fs_evt      (fs_evt),
    .fs_evt_seq  (fs_evt_seq),
    .acq_state   (acq_state)
);
