// ============================================================================
// sir_cic_bank.v : sixteen CIC decimators and pair arbiter
// ============================================================================

module sir_cic_bank (
    clk,
    rst_n,
    rf_enable,
    rf_ratio,
    rf_shift,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    mix_valid,
    mix_i,
    mix_q,
    mix_sat,
    mix_retune,
    mix_gen,
    cic_valid,
    cic_tag,
    cic_data
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer RATIO_W = SIR_CFG_RATIO_W;
  localparam integer SHIFT_W = SIR_CFG_SHIFT_W;
  localparam integer FIFO_DEPTH_LOG2 = 3;
  localparam integer PAIR_DATA_W = 4 * SIR_CIC_W;
  localparam integer PAIR_W = PAIR_DATA_W + 2 + SIR_GEN_W;
  localparam integer PAIR_SAT = PAIR_DATA_W;
  localparam integer PAIR_RETUNE = PAIR_DATA_W + 1;
  localparam integer PAIR_GEN_LSB = PAIR_DATA_W + 2;
  localparam integer ORDER_DEPTH_LOG2 = 5;
  localparam integer ORDER_DEPTH = 1 << ORDER_DEPTH_LOG2;

  input wire clk;
  input wire rst_n;
  input wire [NC-1:0] rf_enable;
  input wire [NC*RATIO_W-1:0] rf_ratio;
  input wire [NC*SHIFT_W-1:0] rf_shift;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire mix_valid;
  input wire [NC*SIR_MIX_W-1:0] mix_i;
  input wire [NC*SIR_MIX_W-1:0] mix_q;
  input wire [NC-1:0] mix_sat;
  input wire [NC-1:0] mix_retune;
  input wire [NC*SIR_GEN_W-1:0] mix_gen;
  output wire cic_valid;
  output wire [SIR_TAG_W-1:0] cic_tag;
  output wire [PAIR_DATA_W-1:0] cic_data;

  // ==========================================================================
  // Restart decode
  // ==========================================================================
  reg [NC-1:0] restart_hit;

  integer k;

  always @(*) begin
    for (k = 0; k < NC; k = k + 1) begin
      restart_hit[k] = rf_restart_valid && (rf_restart_car == k[SIR_CAR_W-1:0]);
    end
  end

  // ==========================================================================
  // Decimators
  // ==========================================================================
  wire [NC-1:0] lane_push;
  reg [NC-1:0] pop_first_q;
  reg [NC-1:0] pop_second_q;
  reg [SIR_CAR_W-1:0] pop_first_car_q;
  wire [PAIR_W-1:0] pair_head[0:NC-1];
  wire [NC-1:0] pair_empty;
  wire [FIFO_DEPTH_LOG2:0] pair_count[0:NC-1];

  genvar lane;
  generate
    for (lane = 0; lane < NC; lane = lane + 1) begin : g_lane
      localparam [SIR_CAR_W-1:0] CAR = lane;

      // Each lane decodes the restart ports itself, so that no restart path
      // leaves the bank in the clock it arrives.
      sir_cic u_cic (
          .clk          (clk),
          .rst_n        (rst_n),
          .car          (CAR),
          .restart_valid(rf_restart_valid),
          .restart_car  (rf_restart_car),
          .enable       (rf_enable[lane]),
          .ratio        (rf_ratio[lane*RATIO_W+:RATIO_W]),
          .shift        (rf_shift[lane*SHIFT_W+:SHIFT_W]),
          .gen          (rf_gen[lane*SIR_GEN_W+:SIR_GEN_W]),
          .in_valid     (mix_valid),
          .in_i         (mix_i[lane*SIR_MIX_W+:SIR_MIX_W]),
          .in_q         (mix_q[lane*SIR_MIX_W+:SIR_MIX_W]),
          .in_sat       (mix_sat[lane]),
          .in_retune    (mix_retune[lane]),
          .in_gen       (mix_gen[lane*SIR_GEN_W+:SIR_GEN_W]),
          .pair_push    (lane_push[lane]),
          .pop_first    (pop_first_q[lane]),
          .pop_second   (pop_second_q[lane]),
          .pop_first_car(pop_first_car_q),
          .pair_empty   (pair_empty[lane]),
          .pair_head    (pair_head[lane]),
          .pair_count   (pair_count[lane])
      );
    end
  endgenerate

  // ==========================================================================
  // Arrival order
  // ==========================================================================
  // One entry per clock with at least one new pair, holding the carriers
  // that pushed in that clock. Pairs leave oldest entry first and lowest
  // carrier first within an entry, which bounds the wait of every pair.
  reg [NC-1:0] order_q[0:ORDER_DEPTH-1];
  reg [ORDER_DEPTH_LOG2-1:0] order_head_q;
  reg [ORDER_DEPTH_LOG2-1:0] order_tail_q;
  reg [ORDER_DEPTH_LOG2:0] order_count_q;
  wire order_empty = (order_count_q == {(ORDER_DEPTH_LOG2 + 1) {1'b0}});
  wire [NC-1:0] pair_push = lane_push & ~restart_hit;
  wire order_push = |pair_push;
  wire [NC-1:0] head_entry = order_empty ? {NC{1'b0}} : order_q[order_head_q];
  wire [NC-1:0] head_mask = head_entry & ~restart_hit;
  wire first_restart = |(pop_first_q & restart_hit);
  wire [NC-1:0] grant = first_restart ? pop_second_q : pop_first_q;
  wire [NC-1:0] head_rest = head_mask & ~grant;
  wire order_pop = !order_empty && (head_rest == {NC{1'b0}});

  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q  <= {ORDER_DEPTH_LOG2{1'b0}};
      order_tail_q  <= {ORDER_DEPTH_LOG2{1'b0}};
      order_count_q <= {(ORDER_DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (order_push) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (order_pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
      order_count_q <= order_count_q + {{ORDER_DEPTH_LOG2{1'b0}}, order_push} -
          {{ORDER_DEPTH_LOG2{1'b0}}, order_pop};
    end
  end

  // A restart removes the carrier from every entry, since its FIFO is
  // flushed in the same clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < ORDER_DEPTH; e = e + 1) begin
        order_q[e] <= {NC{1'b0}};
      end
    end else begin
      for (e = 0; e < ORDER_DEPTH; e = e + 1) begin
        if (order_push && (order_tail_q == e[ORDER_DEPTH_LOG2-1:0])) begin
          order_q[e] <= pair_push;
        end else if (!order_empty && (order_head_q == e[ORDER_DEPTH_LOG2-1:0])) begin
          order_q[e] <= head_rest;
        end else begin
          order_q[e] <= order_q[e] & ~restart_hit;
        end
      end
    end
  end

  // ==========================================================================
  // Lane pops
  // ==========================================================================
  // The lowest two carriers of the oldest entry are registered from the
  // entry's next state, so the pops leave the bank from flops. The first
  // lane pops unless the second one sees the first restart in this clock,
  // which each lane decodes for itself. The grant is the same choice.
  // Slots outside the queue hold zero, because an entry leaves only empty.
  wire [ORDER_DEPTH_LOG2-1:0] head_next = order_pop ? order_head_q + 1'b1 : order_head_q;
  wire [NC-1:0] entry_next =
      (order_push && (order_tail_q == head_next)) ? pair_push :
      (!order_empty && (order_head_q == head_next)) ? head_rest :
      (order_q[head_next] & ~restart_hit);
  wire [NC-1:0] first_next = entry_next & (~entry_next + 1'b1);
  wire [NC-1:0] entry_rest_next = entry_next & ~first_next;
  wire [NC-1:0] second_next = entry_rest_next & (~entry_rest_next + 1'b1);
  reg [SIR_CAR_W-1:0] first_car_next;

  integer f;

  always @(*) begin
    first_car_next = {SIR_CAR_W{1'b0}};
    for (f = 0; f < NC; f = f + 1) begin
      if (first_next[f]) begin
        first_car_next = first_car_next | f[SIR_CAR_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_first_q     <= {NC{1'b0}};
      pop_second_q    <= {NC{1'b0}};
      pop_first_car_q <= {SIR_CAR_W{1'b0}};
    end else begin
      pop_first_q     <= first_next;
      pop_second_q    <= second_next;
      pop_first_car_q <= first_car_next;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  reg     [SIR_CAR_W-1:0] out_car_q;
  reg     [   PAIR_W-1:0] out_pair_q;
  reg                     out_valid_q;
  reg     [SIR_CAR_W-1:0] grant_car;
  reg     [   PAIR_W-1:0] grant_pair;
  wire    [SIR_GEN_W-1:0] grant_gen = grant_pair[PAIR_GEN_LSB+:SIR_GEN_W];
  reg     [SIR_GEN_W-1:0] grant_cur_gen;
  wire    [SIR_GEN_W-1:0] out_gen = out_pair_q[PAIR_GEN_LSB+:SIR_GEN_W];
  reg     [SIR_TAG_W-1:0] out_tag;

  integer                 g;

  always @(*) begin
    grant_car     = {SIR_CAR_W{1'b0}};
    grant_pair    = {PAIR_W{1'b0}};
    grant_cur_gen = {SIR_GEN_W{1'b0}};
    for (g = 0; g < NC; g = g + 1) begin
      if (grant[g]) begin
        grant_car     = grant_car | g[SIR_CAR_W-1:0];
        grant_pair    = grant_pair | pair_head[g];
        grant_cur_gen = grant_cur_gen | rf_gen[g*SIR_GEN_W+:SIR_GEN_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= (|grant) && (grant_gen == grant_cur_gen);
    end
  end

  always @(posedge clk) begin
    out_car_q  <= grant_car;
    out_pair_q <= grant_pair;
  end

  // The bus is driven from flops only. A pair stays on the bus when its
  // carrier restarts in that clock, and the engine drops it by its old
  // generation, because withdrawing it here would put the register file's
  // restart ports in front of an output port.
  assign cic_valid = out_valid_q;
  assign cic_data  = out_pair_q[PAIR_DATA_W-1:0];

  always @(*) begin
    out_tag = {SIR_TAG_W{1'b0}};
    out_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W] = out_car_q;
    out_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] = out_gen;
    out_tag[SIR_TAG_SAT] = out_pair_q[PAIR_SAT];
    out_tag[SIR_TAG_RETUNE] = out_pair_q[PAIR_RETUNE];
  end

  assign cic_tag = out_tag;

endmodule
