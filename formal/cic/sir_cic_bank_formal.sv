// ============================================================================
// sir_cic_bank_formal.sv : pair arbitration proof harness
// ============================================================================

module sir_cic_bank_formal (
    clk,
    rst_n,
    rf_enable,
    rf_ratio,
    rf_shift,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    track_pick
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer PAIR_DATA_W = 4 * SIR_CIC_W;
  localparam integer SEQ_W = 6;
  localparam integer AGE_W = 6;
  // grant within NC clocks of the push, on the bus one clock later
  localparam integer WAIT_MAX = NC + 1;
  // pairs pushed in NC clocks at one pair every four clocks
  localparam integer FIFO_MAX = (NC + 3) / 4;

  input wire clk;
  input wire rst_n;
  input wire [NC-1:0] rf_enable;
  input wire [NC*SIR_CFG_RATIO_W-1:0] rf_ratio;
  input wire [NC*SIR_CFG_SHIFT_W-1:0] rf_shift;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire track_pick;

  wire cic_valid;
  wire [SIR_TAG_W-1:0] cic_tag;
  wire [PAIR_DATA_W-1:0] cic_data;

  sir_cic_bank u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_enable       (rf_enable),
      .rf_ratio        (rf_ratio),
      .rf_shift        (rf_shift),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .mix_valid       (1'b0),
      .mix_i           ({(NC * SIR_MIX_W) {1'b0}}),
      .mix_q           ({(NC * SIR_MIX_W) {1'b0}}),
      .mix_sat         ({NC{1'b0}}),
      .mix_retune      ({NC{1'b0}}),
      .mix_gen         ({(NC * SIR_GEN_W) {1'b0}}),
      .cic_valid       (cic_valid),
      .cic_tag         (cic_tag),
      .cic_data        (cic_data)
  );

  wire [SIR_CAR_W-1:0] out_car = cic_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] out_gen = cic_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire [SEQ_W-1:0] out_seq = cic_data[SEQ_W-1:0];

  // Pushes and lane levels are read inside the pair source and the lanes
  wire [NC-1:0] push;
  wire [SEQ_W-1:0] push_seq[0:NC-1];
  wire [3:0] lane_count[0:NC-1];
  wire [NC-1:0] pop;

  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_tap
      assign push[g]       = u_dut.g_lane[g].u_cic.pair_push;
      assign push_seq[g]   = u_dut.g_lane[g].u_cic.push_count_q;
      assign lane_count[g] = u_dut.g_lane[g].u_cic.pair_count;
      assign pop[g]        = u_dut.g_lane[g].u_cic.pair_pop;

`ifdef FORMAL_BOUNDS
      always @(posedge clk) begin
        if (rst_n) begin
          a_fifo_bound : assert (lane_count[g] <= FIFO_MAX);
        end
      end
`endif
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  reg started_q = 1'b0;
  reg [NC*SIR_GEN_W-1:0] gen_q;

  always @(posedge clk) begin
    started_q <= 1'b1;
    gen_q     <= rf_gen;
  end

  integer k;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
    for (k = 0; k < NC; k = k + 1) begin
      if (started_q && !(rf_restart_valid && rf_restart_car == k)) begin
        assume (rf_gen[k*SIR_GEN_W+:SIR_GEN_W] == gen_q[k*SIR_GEN_W+:SIR_GEN_W]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Next pair expected on the bus from each lane
  // --------------------------------------------------------------------------
  reg [SEQ_W-1:0] expect_q[0:NC-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NC; k = k + 1) begin
        expect_q[k] <= {SEQ_W{1'b0}};
      end
    end else begin
      for (k = 0; k < NC; k = k + 1) begin
        if (rf_restart_valid && rf_restart_car == k) begin
          expect_q[k] <= push_seq[k];
        end else if (cic_valid && out_car == k) begin
          expect_q[k] <= out_seq + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tracked pair
  // --------------------------------------------------------------------------
  reg                 track_q;
  reg [SIR_CAR_W-1:0] track_car_q;
  reg [    SEQ_W-1:0] track_seq_q;
  reg [    AGE_W-1:0] track_age_q;

  reg                 pick_any;
  reg [SIR_CAR_W-1:0] pick_car;

  always @(*) begin
    pick_any = 1'b0;
    pick_car = {SIR_CAR_W{1'b0}};
    for (k = NC - 1; k >= 0; k = k - 1) begin
      if (push[k]) begin
        pick_any = 1'b1;
        pick_car = k;
      end
    end
  end

  wire track_out = track_q && cic_valid && (out_car == track_car_q) && (out_seq == track_seq_q);
  wire track_kill = track_q && rf_restart_valid && (rf_restart_car == track_car_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q     <= 1'b0;
      track_car_q <= {SIR_CAR_W{1'b0}};
      track_seq_q <= {SEQ_W{1'b0}};
      track_age_q <= {AGE_W{1'b0}};
    end else if (track_q) begin
      if (track_out || track_kill) begin
        track_q <= 1'b0;
      end else if (track_age_q != {AGE_W{1'b1}}) begin
        track_age_q <= track_age_q + 1'b1;
      end
    end else if (track_pick && pick_any) begin
      track_q     <= 1'b1;
      track_car_q <= pick_car;
      track_seq_q <= push_seq[pick_car];
      track_age_q <= 1;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef FORMAL_BOUNDS
      a_order_room : assert (u_dut.order_count_q <= NC);
      a_wait_bound : assert (!track_q || track_age_q <= WAIT_MAX);
`else
      a_one_pop : assert ((pop & (pop - 1'b1)) == {NC{1'b0}});
      if (cic_valid) begin
        a_no_loss_no_dup : assert (out_seq == expect_q[out_car]);
      end
      // a pair of the previous generation only in the clock of its restart
      if (cic_valid && !(rf_restart_valid && rf_restart_car == out_car)) begin
        a_current_gen : assert (out_gen == rf_gen[out_car*SIR_GEN_W+:SIR_GEN_W]);
      end
      if (cic_valid && rf_restart_valid && rf_restart_car == out_car) begin
        a_restart_gen : assert (out_gen == gen_q[out_car*SIR_GEN_W+:SIR_GEN_W]);
      end
`endif
    end
  end

endmodule
