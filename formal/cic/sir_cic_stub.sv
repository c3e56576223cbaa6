// ============================================================================
// sir_cic_stub.sv : free pair source in place of one sir_cic lane
// ============================================================================

module sir_cic (
    clk,
    rst_n,
    car,
    restart_valid,
    restart_car,
    enable,
    ratio,
    shift,
    gen,
    in_valid,
    in_i,
    in_q,
    in_sat,
    in_retune,
    in_gen,
    pair_push,
    pop_first,
    pop_second,
    pop_first_car,
    pair_empty,
    pair_head,
    pair_count
);

  `include "sir_defs.vh"

  localparam integer RATIO_W = 8;
  localparam integer SHIFT_W = 5;
  localparam integer FIFO_DEPTH_LOG2 = 3;
  localparam integer PAIR_DATA_W = 4 * SIR_CIC_W;
  localparam integer PAIR_W = PAIR_DATA_W + 2 + SIR_GEN_W;
  localparam integer SEQ_W = 6;
  localparam integer GAP_W = 3;
  // one pair every 2R clocks at the smallest ratio, R = 2
  localparam integer MIN_GAP = 4;

  input wire clk;
  input wire rst_n;
  input wire [SIR_CAR_W-1:0] car;
  input wire restart_valid;
  input wire [SIR_CAR_W-1:0] restart_car;
  input wire enable;
  input wire [RATIO_W-1:0] ratio;
  input wire [SHIFT_W-1:0] shift;
  input wire [SIR_GEN_W-1:0] gen;
  input wire in_valid;
  input wire [SIR_MIX_W-1:0] in_i;
  input wire [SIR_MIX_W-1:0] in_q;
  input wire in_sat;
  input wire in_retune;
  input wire [SIR_GEN_W-1:0] in_gen;
  output wire pair_push;
  input wire pop_first;
  input wire pop_second;
  input wire [SIR_CAR_W-1:0] pop_first_car;
  output wire pair_empty;
  output wire [PAIR_W-1:0] pair_head;
  output wire [FIFO_DEPTH_LOG2:0] pair_count;

  // restart and pop as in the lane
  wire clear = restart_valid && (restart_car == car);
  wire pair_pop = (pop_first && !clear) ||
      (pop_second && restart_valid && (restart_car == pop_first_car));

  // Left undriven, so the proof treats it as a free input
  wire free_push;

  // Every pair carries its number within the lane, so the harness can tell
  // pairs apart on the bus.
  reg [SEQ_W-1:0] push_count_q;
  reg [GAP_W-1:0] gap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count_q <= {SEQ_W{1'b0}};
      gap_q        <= MIN_GAP[GAP_W-1:0];
    end else if (clear) begin
      gap_q <= {GAP_W{1'b0}};
    end else if (pair_push) begin
      push_count_q <= push_count_q + 1'b1;
      gap_q        <= 1;
    end else if (gap_q != MIN_GAP[GAP_W-1:0]) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  assign pair_push = free_push && !clear && (gap_q == MIN_GAP[GAP_W-1:0]);

  wire pair_full;

  sir_fifo #(
      .DATA_W    (PAIR_W),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (clear),
      .wr_en  (pair_push),
      .wr_data({gen, 2'b00, {(PAIR_DATA_W - SEQ_W) {1'b0}}, push_count_q}),
      .rd_en  (pair_pop),
      .rd_data(pair_head),
      .empty  (pair_empty),
      .full   (pair_full),
      .count  (pair_count)
  );

endmodule
