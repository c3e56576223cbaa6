// ============================================================================
// sir_cic_bank_sva.sv : CIC bank arbiter and bus checker
// ============================================================================

module sir_cic_bank_sva #(
    parameter integer NC = 16,
    parameter integer TAG_W = 24,
    parameter integer GEN_W = 2,
    parameter integer COUNT_W = 4,
    parameter integer ORDER_DEPTH = 32,
    parameter integer ORDER_COUNT_W = 6
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [     NC*GEN_W-1:0] rf_gen,
    input wire                     rf_restart_valid,
    input wire [              3:0] rf_restart_car,
    input wire [           NC-1:0] grant,
    input wire [           NC-1:0] pair_empty,
    input wire [   NC*COUNT_W-1:0] pair_count,
    input wire                     order_push,
    input wire                     order_pop,
    input wire [ORDER_COUNT_W-1:0] order_count_q,
    input wire                     cic_valid,
    input wire [        TAG_W-1:0] cic_tag
);

  // Bound from the no-overflow argument: every pair leaves within 16 clocks,
  // so a carrier at R = 2 never holds more than four.
  localparam integer PAIR_BOUND = 4;

  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_count_q < ORDER_DEPTH);

  a_order_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_pop |-> order_count_q != {ORDER_COUNT_W{1'b0}});

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_has_pair :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & pair_empty) == {NC{1'b0}});

  generate
    genvar k;
    for (k = 0; k < NC; k = k + 1) begin : g_lane
      a_pair_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          pair_count[k*COUNT_W+:COUNT_W] <= PAIR_BOUND)
      else $error("pair FIFO levels %h", pair_count);
    end
  endgenerate

  // only car, gen, sat and retune are set
  a_tag_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cic_valid |-> cic_tag[TAG_W-1:8] == {(TAG_W - 8) {1'b0}});

  // A pair of the previous generation is on the bus only in the clock of its
  // carrier's restart.
  reg [NC*GEN_W-1:0] gen_q;

  always @(posedge clk) begin
    gen_q <= rf_gen;
  end

  wire bus_restart = rf_restart_valid && (cic_tag[3:0] == rf_restart_car);

  a_gen_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      cic_valid && !bus_restart |-> cic_tag[5:4] == rf_gen[cic_tag[3:0]*GEN_W+:GEN_W]);

  a_gen_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      cic_valid && bus_restart |-> cic_tag[5:4] == gen_q[cic_tag[3:0]*GEN_W+:GEN_W] &&
      cic_tag[5:4] != rf_gen[cic_tag[3:0]*GEN_W+:GEN_W]);

endmodule

bind sir_cic_bank sir_cic_bank_sva #(
    .NC           (NC),
    .TAG_W        (SIR_TAG_W),
    .GEN_W        (SIR_GEN_W),
    .COUNT_W      (FIFO_DEPTH_LOG2 + 1),
    .ORDER_DEPTH  (ORDER_DEPTH),
    .ORDER_COUNT_W(ORDER_DEPTH_LOG2 + 1)
) u_sir_cic_bank_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rf_gen(rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car(rf_restart_car),
    .grant(grant),
    .pair_empty(pair_empty),
    .pair_count({
      pair_count[15],
      pair_count[14],
      pair_count[13],
      pair_count[12],
      pair_count[11],
      pair_count[10],
      pair_count[9],
      pair_count[8],
      pair_count[7],
      pair_count[6],
      pair_count[5],
      pair_count[4],
      pair_count[3],
      pair_count[2],
      pair_count[1],
      pair_count[0]
    }),
    .order_push(order_push),
    .order_pop(order_pop),
    .order_count_q(order_count_q),
    .cic_valid(cic_valid),
    .cic_tag(cic_tag)
);
