// ============================================================================
// sir_cic_bank_formal_sva.sv : simulation copy of the pair arbitration proof
// ============================================================================

module sir_cic_bank_formal_sva #(
    parameter integer NC = 16,
    parameter integer PAIR_DATA_W = 64,
    parameter integer TAG_W = 24,
    parameter integer GEN_W = 2
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire [      NC*GEN_W-1:0] rf_gen,
    input wire                      rf_restart_valid,
    input wire [               3:0] rf_restart_car,
    input wire [            NC-1:0] pair_push,
    input wire [            NC-1:0] pair_pop,
    input wire [NC*PAIR_DATA_W-1:0] push_data,
    input wire                      cic_valid,
    input wire [         TAG_W-1:0] cic_tag,
    input wire [   PAIR_DATA_W-1:0] cic_data
);

  // a pair is granted within NC clocks of its push and is on the bus one later
  localparam integer WAIT_MAX = NC + 1;

  wire [3:0] out_car = cic_tag[3:0];
  wire [GEN_W-1:0] out_gen = cic_tag[4+:GEN_W];

  // --------------------------------------------------------------------------
  // Pairs pushed and not yet on the bus, per lane
  // --------------------------------------------------------------------------
  longint unsigned now_q;
  logic [NC*GEN_W-1:0] gen_q;
  logic [PAIR_DATA_W-1:0] data_q[NC][$];
  longint unsigned time_q[NC][$];
  logic [NC-1:0] head_valid_q;
  logic [PAIR_DATA_W-1:0] head_data_q[NC];
  longint unsigned head_time_q[NC];

  always @(posedge clk) begin
    gen_q <= rf_gen;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q        <= 0;
      head_valid_q <= '0;
      for (int k = 0; k < NC; k++) begin
        data_q[k].delete();
        time_q[k].delete();
        head_data_q[k] <= '0;
        head_time_q[k] <= 0;
      end
    end else begin
      now_q <= now_q + 1;
      if (cic_valid && data_q[out_car].size() != 0) begin
        void'(data_q[out_car].pop_front());
        void'(time_q[out_car].pop_front());
      end
      // a restart flushes the lane, and a pair on the bus in its clock is stale
      if (rf_restart_valid) begin
        data_q[rf_restart_car].delete();
        time_q[rf_restart_car].delete();
      end
      for (int k = 0; k < NC; k++) begin
        if (pair_push[k]) begin
          data_q[k].push_back(push_data[k*PAIR_DATA_W+:PAIR_DATA_W]);
          time_q[k].push_back(now_q);
        end
      end
      // heads go to flops, so the checks below see the state before the edge
      for (int k = 0; k < NC; k++) begin
        head_valid_q[k] <= data_q[k].size() != 0;
        head_data_q[k]  <= (data_q[k].size() != 0) ? data_q[k][0] : '0;
        head_time_q[k]  <= (time_q[k].size() != 0) ? time_q[k][0] : 0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pair_pop));
  a_no_loss_no_dup :
  assert property (@(posedge clk) disable iff (!rst_n)
      cic_valid |-> head_valid_q[out_car] && cic_data == head_data_q[out_car]);
  a_current_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      cic_valid && !(rf_restart_valid && rf_restart_car == out_car) |->
      out_gen == rf_gen[out_car*GEN_W+:GEN_W]);
  a_restart_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      cic_valid && rf_restart_valid && rf_restart_car == out_car |->
      out_gen == gen_q[out_car*GEN_W+:GEN_W]);

  for (genvar lane = 0; lane < NC; lane++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid_q[lane] |-> now_q - head_time_q[lane] <= WAIT_MAX);
  end

endmodule

bind sir_cic_bank sir_cic_bank_formal_sva #(
    .NC         (NC),
    .PAIR_DATA_W(PAIR_DATA_W),
    .TAG_W      (SIR_TAG_W),
    .GEN_W      (SIR_GEN_W)
) u_sir_cic_bank_formal_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_gen          (rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .pair_push       (pair_push),
    .pair_pop        (grant),
    .push_data       ({
      g_lane[15].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[14].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[13].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[12].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[11].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[10].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[9].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[8].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[7].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[6].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[5].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[4].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[3].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[2].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[1].u_cic.pair_word[PAIR_DATA_W-1:0],
      g_lane[0].u_cic.pair_word[PAIR_DATA_W-1:0]
    }),
    .cic_valid       (cic_valid),
    .cic_tag         (cic_tag),
    .cic_data        (cic_data)
);
