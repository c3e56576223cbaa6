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
    foff_s1,
    scale_s1,
    freq_upper_s2,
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
  `include "sir_cr_defs.vh"

  localparam integer SCALE_W = 24;
  localparam integer SCALE_FRAC = 14;
  localparam integer DELTA_SHIFT = SCALE_FRAC + SIR_CR_FRQ_W - SIR_FREQ_W;
  localparam integer OFF_PROD_W = SIR_CR_SHARE_W + SCALE_W + 1;
  localparam integer DELTA_W = OFF_PROD_W - DELTA_SHIFT;

  input wire clk;
  input wire rst_n;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire rf_steer_en;
  input wire run_s1;
  input wire sat_s1;
  input wire [SIR_GEN_W-1:0] gen_s1;
  input wire [3:0] foff_s1;
  input wire [SCALE_W-1:0] scale_s1;
  input wire [SIR_CR_SHARE_W-1:0] freq_upper_s2;
  input wire valid_s3;
  input wire [SIR_CAR_W-1:0] car_s3;
  output reg [SIR_CR_FRQ_W-1:0] off_s3;
  output reg cr_off_valid;
  output reg [SIR_CAR_W-1:0] cr_off_car;
  output reg [SIR_GEN_W-1:0] cr_off_gen;
  output reg [SIR_NCO_W-1:0] cr_off_delta;

  // --------------------------------------------------------------------------
  // Share of the loop frequency, every running symbol
  // --------------------------------------------------------------------------
  wire offload_s1 = run_s1 && !sat_s1 && rf_steer_en;

  reg [3:0] foff_s2;
  reg offload_s2;
  reg offload_s3;
  reg [SIR_GEN_W-1:0] gen_d[2:3];
  reg [SCALE_W-1:0] scale_d[2:3];

  // f >> (10 + FOFF) taken from the upper frequency, which is f >> 10
  wire signed [SIR_CR_FRQ_W-1:0] upper_s2 = {
    {SIR_CR_OFF_BASE{freq_upper_s2[SIR_CR_SHARE_W-1]}}, freq_upper_s2
  };
  wire signed [SIR_CR_FRQ_W-1:0] share_s2 = upper_s2 >>> foff_s2;

  always @(posedge clk) begin
    foff_s2    <= foff_s1;
    offload_s2 <= offload_s1;
    off_s3     <= offload_s2 ? share_s2 : {SIR_CR_FRQ_W{1'b0}};
    offload_s3 <= offload_s2;
    gen_d[2]   <= gen_s1;
    gen_d[3]   <= gen_d[2];
    scale_d[2] <= scale_s1;
    scale_d[3] <= scale_d[2];
  end

  // --------------------------------------------------------------------------
  // Scale to NCO units
  // --------------------------------------------------------------------------
  localparam signed [OFF_PROD_W-1:0] DELTA_HALF = 1 <<< (DELTA_SHIFT - 1);

  reg off_valid_s4;
  reg [SIR_CAR_W-1:0] off_car_s4;
  reg [SIR_GEN_W-1:0] off_gen_s4;
  reg signed [OFF_PROD_W-1:0] off_prod_s4;

  wire restart_s3 = restarted(rf_restart_valid, rf_restart_car, car_s3);
  wire restart_s4 = restarted(rf_restart_valid, rf_restart_car, off_car_s4);

  // rounded to the nearest NCO unit, so the steering and the loop differ by
  // at most half a unit per symbol
  always @(posedge clk) begin
    off_car_s4  <= car_s3;
    off_gen_s4  <= gen_d[3];
    off_prod_s4 <= $signed(off_s3[SIR_CR_SHARE_W-1:0]) * $signed({1'b0, scale_d[3]}) + DELTA_HALF;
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

  always @(posedge clk) begin
    cr_off_car <= off_car_s4;
    cr_off_gen <= off_gen_s4;
    cr_off_delta <= {
      {(SIR_NCO_W - DELTA_W) {off_prod_s4[OFF_PROD_W-1]}}, off_prod_s4[OFF_PROD_W-1:DELTA_SHIFT]
    };
  end

endmodule
