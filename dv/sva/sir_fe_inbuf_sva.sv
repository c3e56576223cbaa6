// ============================================================================
// sir_fe_inbuf_sva.sv : input buffer pointer checker
// ============================================================================

module sir_fe_inbuf_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       cic_valid,
    input wire [3:0] cic_car,
    input wire       rf_restart_valid,
    input wire [3:0] rf_restart_car,
    input wire       accept,
    input wire       rd_go,
    input wire [3:0] rd_car,
    input wire [7:0] rd_fill,
    input wire [7:0] in_fill,
    input wire [7:0] rd_avail,
    input wire [7:0] wr_ptr          [0:15],
    input wire [7:0] rd_ptr          [0:15],
    input wire       wr_en_s1,
    input wire [10:0] wr_addr_s1,
    input wire [10:0] rd_addr
);

  `include "sir_defs.vh"

  localparam integer REGION = 128;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // never read an empty region, never write a full one
  a_no_underflow :
  assert property (rd_go |-> rd_fill != 8'd0);

  a_fill_bound :
  assert property (in_fill <= 8'd128);

  a_no_overwrite :
  assert property (accept |-> in_fill < 8'd128);

  // a pair on the bus in its carrier's restart clock is of the previous
  // generation and is never written
  a_restart_pair_dropped :
  assert property (cic_valid && rf_restart_valid && cic_car == rf_restart_car |=> !accept);

  // a read never targets the pair still in the write register
  a_read_after_write :
  assert property (rd_go && wr_en_s1 |-> rd_addr != wr_addr_s1);
  // reserved pairs never exceed stored pairs
  a_reserve_bound :
  assert property (rd_avail <= rd_fill);

  // ==========================================================================
  // Probe
  // ==========================================================================
  bit probe_on;
  int deepest  [SIR_NCAR];

  initial begin
    probe_on = $test$plusargs("sir_probe");
    for (int k = 0; k < SIR_NCAR; k++) deepest[k] = 0;
  end

  always_ff @(posedge clk) begin
    if (probe_on && rst_n) begin
      for (int k = 0; k < SIR_NCAR; k++) begin
        if (int'(8'(wr_ptr[k] - rd_ptr[k])) > deepest[k])
          deepest[k] <= int'(8'(wr_ptr[k] - rd_ptr[k]));
      end
    end
  end

  final begin
    if (probe_on) begin
      for (int k = 0; k < SIR_NCAR; k++) begin
        $display("SIR_PROBE inbuf carrier=%0d deepest=%0d size=%0d", k, deepest[k], REGION);
      end
    end
  end

endmodule

bind sir_fe_inbuf sir_fe_inbuf_sva u_sir_fe_inbuf_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .cic_valid       (cic_valid),
    .cic_car         (cic_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W]),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .accept          (accept),
    .rd_go           (rd_go),
    .rd_car          (rd_car),
    .rd_fill         (wr_ptr_q[rd_car] - rd_ptr_q[rd_car]),
    .in_fill         (in_fill),
    .rd_avail        (wr_ptr_q[rd_car] - res_ptr_q[rd_car]),
    .wr_ptr          (wr_ptr_q),
    .rd_ptr          (rd_ptr_q),
    .wr_en_s1        (wr_en_s1),
    .wr_addr_s1      (wr_addr_s1),
    .rd_addr         ({rd_car, rd_slot})
);
