// ============================================================================
// sir_cr_offload.v : loop frequency offload to the NCO steering
// ============================================================================

module sir_cr_offload (
    clk,
    rst_n,
    rf_restart_valid,
    rf_restart_car,
    rf_steer_en,
    run_s1,
    sat_s1,
    gen_s1,
    count_s1,
    foff_s1,
    scale_s1,
    count_next_s1,
    freq_coarse_s2,
    valid_s3,
    car_s3,
    off_s3,
    cr_off_valid,
    cr_off_car,
    cr_off_gen,
    cr_off_delta
);

  `include "sir_defs.vh"
  `include "sir_functions.vh"

  localparam integer OFF_CNT_W = 10;  // offload every 1024 symbols
  localparam integer SCALE_W = 24;
  localparam integer SCALE_FRAC = 14;
  localparam integer OFF_PROD_W = SIR_FREQ_W + SCALE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire rf_steer_en;
  input wire run_s1;
  input wire sat_s1;
  input wire [SIR_GEN_W-1:0] gen_s1;
  input wire [OFF_CNT_W-1:0] count_s1;
  input wire [3:0] foff_s1;
  input wire [SCALE_W-1:0] scale_s1;
  output wire [OFF_CNT_W-1:0] count_next_s1;
  input wire [SIR_FREQ_W-1:0] freq_coarse_s2;
  input wire valid_s3;
  input wire [SIR_CAR_W-1:0] car_s3;
  output reg [SIR_FREQ_W-1:0] off_s3;
  output reg cr_off_valid;
  output reg [SIR_CAR_W-1:0] cr_off_car;
  output reg [SIR_GEN_W-1:0] cr_off_gen;
  output reg [SIR_NCO_W-1:0] cr_off_delta;

  // --------------------------------------------------------------------------
  // Symbol count, one offload every 1024 running symbols
  // --------------------------------------------------------------------------
  wire tick_s1 = run_s1 && !sat_s1;
  wire offload_s1 = tick_s1 && rf_steer_en && (count_s1 == {OFF_CNT_W{1'b1}});

  assign count_next_s1 = tick_s1 ? count_s1 + 1'b1 : count_s1;

  // --------------------------------------------------------------------------
  // Share of the loop frequency
  // --------------------------------------------------------------------------
  reg [3:0] foff_s2;
  reg offload_s2;
  reg offload_s3;
  reg [SIR_GEN_W-1:0] gen_d[2:3];
  reg [SCALE_W-1:0] scale_d[2:3];

  // f >> (12 + FOFF) taken from the coarse frequency, which is f >> 12
  wire signed [SIR_FREQ_W-1:0] share_s2 = $signed(freq_coarse_s2) >>> foff_s2;

  always @(posedge clk) begin
    foff_s2    <= foff_s1;
    offload_s2 <= offload_s1;
    off_s3     <= offload_s2 ? share_s2 : {SIR_FREQ_W{1'b0}};
    offload_s3 <= offload_s2;
    gen_d[2]   <= gen_s1;
    gen_d[3]   <= gen_d[2];
    scale_d[2] <= scale_s1;
    scale_d[3] <= scale_d[2];
  end

  // --------------------------------------------------------------------------
  // Scale to NCO units
  // --------------------------------------------------------------------------
  reg off_valid_s4;
  reg [SIR_CAR_W-1:0] off_car_s4;
  reg [SIR_GEN_W-1:0] off_gen_s4;
  reg signed [OFF_PROD_W-1:0] off_prod_s4;

  wire restart_s3 = restarted(rf_restart_valid, rf_restart_car, car_s3);
  wire restart_s4 = restarted(rf_restart_valid, rf_restart_car, off_car_s4);

  always @(posedge clk) begin
    off_car_s4  <= car_s3;
    off_gen_s4  <= gen_d[3];
    off_prod_s4 <= $signed(off_s3) * $signed({1'b0, scale_d[3]});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_valid_s4 <= 1'b0;
      cr_off_valid <= 1'b0;
    end else begin
      off_valid_s4 <= valid_s3 && offload_s3 && !restart_s3;
      cr_off_valid <= off_valid_s4 && !restart_s4;
    end
  end

  // the product has one sign bit fewer than the delta, so it is extended
  always @(posedge clk) begin
    cr_off_car   <= off_car_s4;
    cr_off_gen   <= off_gen_s4;
    cr_off_delta <= {off_prod_s4[OFF_PROD_W-1], off_prod_s4[OFF_PROD_W-1:SCALE_FRAC]};
  end

endmodule
