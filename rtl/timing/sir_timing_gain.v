// ============================================================================
// sir_timing_gain.v : per-carrier output level steps
// ============================================================================

module sir_timing_gain (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    lvl_valid_s16,
    lvl_car_s16,
    lvl_gen_s16,
    lvl_sym_s16,
    lvl_clip_s16,
    lvl_fast_s16,
    lvl_lost_s16,
    lvl_pwr_s16,
    out_valid_s13,
    out_car_s13,
    out_gen_s13,
    out_ontime_s13,
    out_sym_s13,
    out_i_s13,
    out_q_s13,
    gain_i_s14,
    gain_q_s14
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer SW = SIR_SMP_W;
  localparam integer PW = 32;
  localparam integer TIM_SYM_W = 4;
  localparam integer LEAD_W = 5;
  localparam integer SHIFT_W = 3;
  localparam integer LEVEL_SHIFT = 7;
  localparam integer LEVEL_SHIFT_FAST = 3;

  // The level of an on-time sample is (i^2 + q^2) / 2. The average starts at
  // the level of a 4096 rms output, so a carrier near that level keeps the
  // unit gain from its first sample on.
  localparam [PW-1:0] LEVEL_INIT = 32'h0080_0000;
  // A step down from G = 0 needs M 6.5 dB above the nominal level, so a
  // carrier near the nominal level and its multipath keep G = 0.
  localparam signed [LEAD_W+1:0] RAISE_MAX = 7'sd20;
  localparam signed [LEAD_W+1:0] RAISE_MAX_CUT = 7'sd22;
  localparam signed [LEAD_W+1:0] LOWER_MIN = 7'sd25;
  localparam signed [LEAD_W+1:0] LOWER_MIN_CUT = 7'sd26;
  localparam signed [SHIFT_W-1:0] SHIFT_MAX = 3'sd3;
  localparam signed [SHIFT_W-1:0] SHIFT_MIN = -3'sd3;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire lvl_valid_s16;
  input wire [SIR_CAR_W-1:0] lvl_car_s16;
  input wire [SIR_GEN_W-1:0] lvl_gen_s16;
  input wire [TIM_SYM_W-1:0] lvl_sym_s16;
  input wire lvl_clip_s16;
  input wire lvl_fast_s16;
  input wire lvl_lost_s16;
  input wire [PW-1:0] lvl_pwr_s16;
  input wire out_valid_s13;
  input wire [SIR_CAR_W-1:0] out_car_s13;
  input wire [SIR_GEN_W-1:0] out_gen_s13;
  input wire out_ontime_s13;
  input wire [TIM_SYM_W-1:0] out_sym_s13;
  input wire [SW-1:0] out_i_s13;
  input wire [SW-1:0] out_q_s13;
  output reg [SW-1:0] gain_i_s14;
  output reg [SW-1:0] gain_q_s14;

  // ==========================================================================
  // Level average, stage s16
  // ==========================================================================
  reg [NC*PW-1:0] level_q;

  wire lvl_live_s16 = lvl_valid_s16 &&
                      (rf_gen[lvl_car_s16*SIR_GEN_W+:SIR_GEN_W] == lvl_gen_s16) &&
                      !(rf_restart_valid && rf_restart_car == lvl_car_s16);

  // The warm-up of the loop weighs every sample by 1/8 instead of 1/128,
  // so that a carrier far from the initial level settles within it.
  wire [PW-1:0] level_s16 = level_q[lvl_car_s16*PW+:PW];
  wire [PW-1:0] level_slow_s16 = level_s16 - (level_s16 >> LEVEL_SHIFT) + (lvl_pwr_s16 >> LEVEL_SHIFT);
  wire [   PW-1:0] level_fast_s16 = level_s16 - (level_s16 >> LEVEL_SHIFT_FAST) +
                                    (lvl_pwr_s16 >> LEVEL_SHIFT_FAST);
  wire [   PW-1:0] level_next_s16 = lvl_clip_s16 ? level_s16 :
                                    lvl_fast_s16 ? level_fast_s16 : level_slow_s16;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= {NC{LEVEL_INIT}};
    end else begin
      if (lvl_live_s16) begin
        level_q[lvl_car_s16*PW+:PW] <= level_next_s16;
      end
      if (rf_restart_valid) begin
        level_q[rf_restart_car*PW+:PW] <= LEVEL_INIT;
      end
    end
  end

  reg                 decide_s17;
  reg [SIR_CAR_W-1:0] car_s17;
  reg [       PW-1:0] level_s17;
  reg                 lost_s17;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_s17 <= 1'b0;
    end else begin
      decide_s17 <= lvl_live_s16 && !lvl_fast_s16 && (lvl_sym_s16 == {TIM_SYM_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    car_s17   <= lvl_car_s16;
    level_s17 <= level_next_s16;
    lost_s17  <= lvl_lost_s16;
  end

  // ==========================================================================
  // Step decision, stage s17
  // ==========================================================================
  // A decision is taken at the on-time sample of every tenth symbol and
  // applied at the next one, which comes at least 19 clocks later. The
  // window between raise and lower is 12 dB wide, so one 6 dB step never
  // leaves it and the gain cannot oscillate.
  reg [LEAD_W-1:0] lead_s17;
  integer b;
  always @(*) begin
    lead_s17 = {LEAD_W{1'b0}};
    for (b = 0; b < PW; b = b + 1) begin
      if (level_s17[b]) begin
        lead_s17 = b[LEAD_W-1:0];
      end
    end
  end

  reg [NC*SHIFT_W-1:0] shift_q;
  reg [NC-1:0] raise_q;
  reg [NC-1:0] lower_q;

  wire signed [SHIFT_W-1:0] shift_s17 = shift_q[car_s17*SHIFT_W+:SHIFT_W];
  wire signed [LEAD_W+1:0] out_lead_s17 = $signed({2'b00, lead_s17}) +
                                          $signed({{(LEAD_W - SHIFT_W + 1) {shift_s17[SHIFT_W-1]}}, shift_s17, 1'b0});
  wire cut_s17 = shift_s17[SHIFT_W-1];
  wire boost_s17 = !cut_s17 && (shift_s17 != {SHIFT_W{1'b0}});
  wire raise_s17 = !lost_s17 && (shift_s17 != SHIFT_MAX) &&
                   ((out_lead_s17 <= RAISE_MAX) || (cut_s17 && (out_lead_s17 <= RAISE_MAX_CUT)));
  wire lower_s17 = (shift_s17 != SHIFT_MIN) &&
                   (boost_s17 ? (out_lead_s17 >= LOWER_MIN) : (out_lead_s17 >= LOWER_MIN_CUT));

  // ==========================================================================
  // Step update, stage s13
  // ==========================================================================
  wire [SHIFT_W-1:0] shift_s13 = shift_q[out_car_s13*SHIFT_W+:SHIFT_W];
  wire live_s13 = out_valid_s13 && (rf_gen[out_car_s13*SIR_GEN_W+:SIR_GEN_W] == out_gen_s13) &&
                  !(rf_restart_valid && rf_restart_car == out_car_s13);
  wire apply_s13 = live_s13 && out_ontime_s13 && (out_sym_s13 == {TIM_SYM_W{1'b0}});
  wire [   SHIFT_W-1:0] shift_new_s13 = raise_q[out_car_s13] ? shift_s13 + 1'b1 :
                                        lower_q[out_car_s13] ? shift_s13 - 1'b1 : shift_s13;
  wire [SHIFT_W-1:0] out_shift_s13 = apply_s13 ? shift_new_s13 : shift_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= {NC * SHIFT_W{1'b0}};
      raise_q <= {NC{1'b0}};
      lower_q <= {NC{1'b0}};
    end else begin
      if (apply_s13) begin
        shift_q[out_car_s13*SHIFT_W+:SHIFT_W] <= shift_new_s13;
        raise_q[out_car_s13]                  <= 1'b0;
        lower_q[out_car_s13]                  <= 1'b0;
      end
      if (decide_s17) begin
        raise_q[car_s17] <= raise_s17;
        lower_q[car_s17] <= lower_s17;
      end
      if (rf_restart_valid) begin
        shift_q[rf_restart_car*SHIFT_W+:SHIFT_W] <= {SHIFT_W{1'b0}};
        raise_q[rf_restart_car]                  <= 1'b0;
        lower_q[rf_restart_car]                  <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Scaled output, stages s13 and s14
  // ==========================================================================
  // The sample is placed SHIFT_MAX bits up and shifted right by
  // SHIFT_MAX - G, so one arithmetic shifter serves both signs of G.
  localparam integer WIDE_W = SW + 3;
  localparam signed [WIDE_W-1:0] OUT_MAX = (1 <<< (SW - 1)) - 1;
  localparam signed [WIDE_W-1:0] OUT_MIN = -(1 <<< (SW - 1));

  function automatic [SW-1:0] scale;
    input [SW-1:0] value;
    input [SHIFT_W-1:0] shift;
    reg signed [WIDE_W-1:0] wide;
    reg [SHIFT_W-1:0] down;
    begin
      down  = SHIFT_MAX - shift;
      wide  = $signed({value, 3'b000}) >>> down;
      if (wide > OUT_MAX) begin
        scale = OUT_MAX[SW-1:0];
      end else if (wide < OUT_MIN) begin
        scale = OUT_MIN[SW-1:0];
      end else begin
        scale = wide[SW-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    gain_i_s14 <= scale(out_i_s13, out_shift_s13);
    gain_q_s14 <= scale(out_q_s13, out_shift_s13);
  end

endmodule
