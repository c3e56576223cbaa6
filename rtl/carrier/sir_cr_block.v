// ============================================================================
// sir_cr_block.v : pilot and SOF phase estimate, blend and slip test
// ============================================================================

module sir_cr_block (
    clk,
    rst_n,
    rf_restart_valid,
    rf_restart_car,
    in_valid,
    in_car,
    in_acc_i,
    in_acc_q,
    in_mod,
    in_sat,
    out_valid,
    out_car,
    out_delta,
    out_slip,
    out_skip
);

  `include "sir_defs.vh"

  localparam integer ACC_W = 24;
  localparam integer ROT_W = ACC_W + 2;
  localparam integer DIR_W = 16;
  localparam integer DIR_SHIFT = 4;
  localparam integer THETA_W = 32;
  localparam integer TAN_W = 9;
  localparam integer BLEND_W = 12;
  localparam integer CMP_W = ROT_W + TAN_W;
  localparam integer SLIP_LSB = THETA_W - 3;  // one eighth of a cycle
  // tan(pi/M) * 256 for M = 4, 8, the half width of the decision sector
  localparam [TAN_W-1:0] TAN_QPSK = 9'd256;
  localparam [TAN_W-1:0] TAN_8PSK = 9'd106;
  // half of the residual, in 2^-32 cycles per unit of the 32-symbol sum
  localparam [BLEND_W-1:0] BLEND_GAIN = 12'd1844;

  input wire clk;
  input wire rst_n;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire in_valid;
  input wire [SIR_CAR_W-1:0] in_car;
  input wire [ACC_W-1:0] in_acc_i;
  input wire [ACC_W-1:0] in_acc_q;
  input wire [1:0] in_mod;
  input wire in_sat;
  output reg out_valid;
  output reg [SIR_CAR_W-1:0] out_car;
  output reg [THETA_W-1:0] out_delta;
  output reg out_slip;
  output reg out_skip;

  // ==========================================================================
  // Stage 1, nearest multiple of 2*pi/M
  // ==========================================================================
  wire signed [ACC_W-1:0] acc_i = in_acc_i;
  wire signed [ACC_W-1:0] acc_q = in_acc_q;
  wire signed [ACC_W-1:0] dir_i_wide = acc_i >>> DIR_SHIFT;
  wire signed [ACC_W-1:0] dir_q_wide = acc_q >>> DIR_SHIFT;
  wire [DIR_W-1:0] dir_i = sat_dir(dir_i_wide);
  wire [DIR_W-1:0] dir_q = sat_dir(dir_q_wide);
  wire [2:0] point_8psk;

  sir_cr_slicer u_slicer (
      .z_i   (dir_i),
      .z_q   (dir_q),
      .mode  (SIR_MOD_8PSK),
      .parity(1'b0),
      .point (point_8psk)
  );

  wire [ACC_W-1:0] mag_i = acc_i[ACC_W-1] ? -acc_i : acc_i;
  wire [ACC_W-1:0] mag_q = acc_q[ACC_W-1] ? -acc_q : acc_q;
  reg  [      2:0] point;

  always @(*) begin
    case (in_mod)
      SIR_MOD_8PSK: point = point_8psk;
      SIR_MOD_QPSK: begin
        if (mag_i >= mag_q) begin
          point = acc_i[ACC_W-1] ? 3'd4 : 3'd0;
        end else begin
          point = acc_q[ACC_W-1] ? 3'd6 : 3'd2;
        end
      end
      default: point = acc_i[ACC_W-1] ? 3'd4 : 3'd0;
    endcase
  end

  reg                 valid_s2;
  reg [SIR_CAR_W-1:0] car_s2;
  reg [    ACC_W-1:0] acc_i_s2;
  reg [    ACC_W-1:0] acc_q_s2;
  reg [          2:0] point_s2;
  reg [    TAN_W-1:0] tan_s2;
  reg                 half_plane_s2;
  reg                 sat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= in_valid && !(rf_restart_valid && (rf_restart_car == in_car));
    end
  end

  always @(posedge clk) begin
    car_s2 <= in_car;
    acc_i_s2 <= in_acc_i;
    acc_q_s2 <= in_acc_q;
    point_s2 <= point;
    sat_s2 <= in_sat;
    half_plane_s2 <= (in_mod != SIR_MOD_8PSK) && (in_mod != SIR_MOD_QPSK);
    case (in_mod)
      SIR_MOD_8PSK: tan_s2 <= TAN_8PSK;
      default:      tan_s2 <= TAN_QPSK;
    endcase
  end

  // ==========================================================================
  // Stage 2, residual after removing the multiple
  // ==========================================================================
  wire [ROT_W-1:0] rot_i;
  wire [ROT_W-1:0] rot_q;

  sir_cr_rotate #(
      .DATA_W(ACC_W)
  ) u_rotate (
      .in_i (acc_i_s2),
      .in_q (acc_q_s2),
      .point(point_s2),
      .out_i(rot_i),
      .out_q(rot_q)
  );

  reg                        valid_s3;
  reg        [SIR_CAR_W-1:0] car_s3;
  reg signed [    ROT_W-1:0] rot_i_s3;
  reg signed [    ROT_W-1:0] rot_q_s3;
  reg        [          2:0] point_s3;
  reg        [    TAN_W-1:0] tan_s3;
  reg                        half_plane_s3;
  reg                        sat_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 && !(rf_restart_valid && (rf_restart_car == car_s2));
    end
  end

  always @(posedge clk) begin
    car_s3 <= car_s2;
    rot_i_s3 <= rot_i;
    rot_q_s3 <= rot_q;
    point_s3 <= point_s2;
    tan_s3 <= tan_s2;
    half_plane_s3 <= half_plane_s2;
    sat_s3 <= sat_s2;
  end

  // ==========================================================================
  // Stage 3, nearness test and blend product
  // ==========================================================================
  wire [ROT_W-1:0] res_mag = rot_q_s3[ROT_W-1] ? -rot_q_s3 : rot_q_s3;
  wire [CMP_W-1:0] res_scaled = {{(TAN_W - 8) {1'b0}}, res_mag, 8'd0};
  wire signed [CMP_W-1:0] bound = rot_i_s3 * $signed({1'b0, tan_s3});
  // A residual up to the sector edge still counts, because a slip that the
  // loop or the equalizer has partly pulled back must be repaired, not skipped.
  wire near = !rot_i_s3[ROT_W-1] && (half_plane_s3 || ($signed(res_scaled) <= bound));
  // the blend wraps modulo one cycle, so only the phase width is formed
  wire signed [THETA_W-1:0] blend_q = {{(THETA_W - ROT_W) {rot_q_s3[ROT_W-1]}}, rot_q_s3};
  wire signed [THETA_W-1:0] blend_gain = {{(THETA_W - BLEND_W) {1'b0}}, BLEND_GAIN};
  wire [THETA_W-1:0] blend = blend_q * blend_gain;

  reg valid_s4;
  reg [SIR_CAR_W-1:0] car_s4;
  reg [2:0] point_s4;
  reg [THETA_W-1:0] blend_s4;
  reg near_s4;
  reg sat_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && !(rf_restart_valid && (rf_restart_car == car_s3));
    end
  end

  always @(posedge clk) begin
    car_s4   <= car_s3;
    point_s4 <= point_s3;
    blend_s4 <= blend;
    near_s4  <= near;
    sat_s4   <= sat_s3;
  end

  // ==========================================================================
  // Stage 4, slip and correction
  // ==========================================================================
  wire [THETA_W-1:0] slip_delta = {point_s4, {SLIP_LSB{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s4 && !(rf_restart_valid && (rf_restart_car == car_s4));
    end
  end

  always @(posedge clk) begin
    out_car  <= car_s4;
    out_skip <= sat_s4;
    out_slip <= !sat_s4 && near_s4 && (point_s4 != 3'd0);
    if (sat_s4 || !near_s4) begin
      out_delta <= {THETA_W{1'b0}};
    end else begin
      out_delta <= slip_delta + blend_s4;
    end
  end

  // --------------------------------------------------------------------------
  // Direction estimate saturation
  // --------------------------------------------------------------------------
  function automatic [DIR_W-1:0] sat_dir;
    input signed [ACC_W-1:0] value;
    begin
      if (value > 32767) begin
        sat_dir = 16'h7fff;
      end else if (value < -32768) begin
        sat_dir = 16'h8000;
      end else begin
        sat_dir = value[DIR_W-1:0];
      end
    end
  endfunction

endmodule
