// ============================================================================
// sir_timing_cover.sv : skipped and doubled strobes reached
// ============================================================================

module sir_timing_cover (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    fe_valid,
    fe_ready,
    fe_tag,
    fe_last,
    tim_valid,
    tim_tag,
    tim_bend_valid,
    tim_bend_car
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire fe_valid;
  input wire fe_ready;
  input wire [SIR_TAG_W-1:0] fe_tag;
  input wire fe_last;
  input wire tim_valid;
  input wire [SIR_TAG_W-1:0] tim_tag;
  input wire tim_bend_valid;
  input wire [SIR_CAR_W-1:0] tim_bend_car;

  wire [SIR_CAR_W-1:0] in_car = fe_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire in_live = fe_valid && fe_ready &&
      fe_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] == rf_gen[in_car*SIR_GEN_W+:SIR_GEN_W];
  wire [SIR_CAR_W-1:0] out_car = tim_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];

  // fe_ready rises one clock after reset and is low after that only for the
  // clock after a doubled input
  logic [1:0] up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_q <= '0;
    else up_q <= {up_q[0], 1'b1};
  end

  c_tim_strobe_doubled :
  cover property (@(posedge clk) disable iff (!rst_n) up_q[1] && !fe_ready);

  // Inputs of each burst are counted into a queue at fe_last and compared
  // with the outputs seen up to the burst's tim_bend_valid. A burst with
  // fewer outputs than inputs skipped at least one strobe.
  int inputs_now[NC];
  int outputs_now[NC];
  int bursts[NC][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) begin
        inputs_now[c]  = 0;
        outputs_now[c] = 0;
        bursts[c].delete();
      end
    end else begin
      if (tim_valid) outputs_now[out_car]++;
      if (tim_bend_valid && bursts[tim_bend_car].size() != 0) begin
        if (outputs_now[tim_bend_car] < bursts[tim_bend_car][0]) begin
          c_tim_strobe_skipped : cover (1'b1);
        end
        void'(bursts[tim_bend_car].pop_front());
        outputs_now[tim_bend_car] = 0;
      end
      if (in_live) begin
        inputs_now[in_car]++;
        if (fe_last) begin
          bursts[in_car].push_back(inputs_now[in_car]);
          inputs_now[in_car] = 0;
        end
      end
      if (rf_restart_valid) begin
        inputs_now[rf_restart_car]  = 0;
        outputs_now[rf_restart_car] = 0;
        bursts[rf_restart_car].delete();
      end
    end
  end

endmodule

bind sir_timing sir_timing_cover u_sir_timing_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_gen          (rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .fe_valid        (fe_valid),
    .fe_ready        (fe_ready),
    .fe_tag          (fe_tag),
    .fe_last         (fe_last),
    .tim_valid       (tim_valid),
    .tim_tag         (tim_tag),
    .tim_bend_valid  (tim_bend_valid),
    .tim_bend_car    (tim_bend_car)
);
