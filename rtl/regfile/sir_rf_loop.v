// ============================================================================
// sir_rf_loop.v : loop status snapshot of every carrier
// ============================================================================

module sir_rf_loop (
    clk,
    rst_n,
    snap_start,
    snap_car,
    snap_busy,
    snap_take,
    stat_car,
    tim_stat_corr,
    dm_stat_nv,
    eq_stat_main,
    read_car,
    read_corr,
    read_nv,
    read_main
);

  `include "sir_defs.vh"
  `include "sir_regmap.vh"

  localparam integer NC = SIR_NCAR;

  input wire clk;
  input wire rst_n;

  // snapshot request from the transfer sequencer
  input wire snap_start;
  input wire [SIR_CAR_W-1:0] snap_car;
  input wire snap_busy;
  output wire snap_take;
  output wire [SIR_CAR_W-1:0] stat_car;

  // values of the carrier on stat_car
  input wire [SIR_TIM_CORR_W-1:0] tim_stat_corr;
  input wire [SIR_NV_W-1:0] dm_stat_nv;
  input wire [SIR_EQ_TAP_W-1:0] eq_stat_main;

  // read data of the addressed carrier
  input wire [SIR_CAR_W-1:0] read_car;
  output wire [SIR_TIM_CORR_W-1:0] read_corr;
  output wire [SIR_NV_W-1:0] read_nv;
  output wire [SIR_EQ_TAP_W-1:0] read_main;

  // ==========================================================================
  // Snapshot timing
  // ==========================================================================
  // The units sample the requested carrier SIR_STAT_LAT clocks after the
  // index changes, all at one edge, and the snapshot is taken one clock later.
  // The frequency offset goes straight to the read data, so only the other
  // values are held.
  localparam integer SNAP_WAIT_W = $clog2(SIR_STAT_LAT + 1);
  localparam [SNAP_WAIT_W-1:0] SNAP_TAKE = SIR_STAT_LAT[SNAP_WAIT_W-1:0];

  reg [SIR_CAR_W-1:0] stat_car_q;
  reg [SNAP_WAIT_W-1:0] snap_wait_q;
  reg [SIR_TIM_CORR_W-1:0] snap_corr_q[0:NC-1];
  reg [SIR_NV_W-1:0] snap_nv_q[0:NC-1];
  reg [SIR_EQ_TAP_W-1:0] snap_main_q[0:NC-1];

  assign snap_take = snap_busy && (snap_wait_q == SNAP_TAKE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_car_q  <= {SIR_CAR_W{1'b0}};
      snap_wait_q <= {SNAP_WAIT_W{1'b0}};
    end else begin
      if (snap_start) begin
        stat_car_q  <= snap_car;
        snap_wait_q <= {SNAP_WAIT_W{1'b0}};
      end else if (snap_busy) begin
        snap_wait_q <= snap_wait_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Snapshot registers
  // ==========================================================================
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NC; s = s + 1) begin
        snap_corr_q[s] <= {SIR_TIM_CORR_W{1'b0}};
        snap_nv_q[s]   <= SIR_RF_NOISE_VAR_RESET[SIR_NV_W-1:0];
        snap_main_q[s] <= SIR_RF_EQ_MAIN_RESET[SIR_EQ_TAP_W-1:0];
      end
    end else if (snap_take) begin
      snap_corr_q[stat_car_q] <= tim_stat_corr;
      snap_nv_q[stat_car_q]   <= dm_stat_nv;
      snap_main_q[stat_car_q] <= eq_stat_main;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign stat_car  = stat_car_q;
  assign read_corr = snap_corr_q[read_car];
  assign read_nv   = snap_nv_q[read_car];
  assign read_main = snap_main_q[read_car];

endmodule
