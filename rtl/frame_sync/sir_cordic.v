// ============================================================================
// sir_cordic.v : pipelined CORDIC, rotation and vectoring
// ============================================================================

module sir_cordic #(
    parameter integer DATA_W = 24,
    parameter integer TAG_W  = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    input  wire              in_vector,
    input  wire [DATA_W-1:0] in_x,
    input  wire [DATA_W-1:0] in_y,
    input  wire [      17:0] in_angle,
    input  wire [ TAG_W-1:0] in_tag,
    output wire              out_valid,
    output wire [DATA_W-1:0] out_x,
    output wire [DATA_W-1:0] out_y,
    output wire [      17:0] out_angle,
    output wire [ TAG_W-1:0] out_tag
);

  // Angles are in units of 2^-18 cycle. Outputs carry the CORDIC gain of
  // about 1.64676 on x and y.
  localparam integer ITER = 16;
  localparam integer ANG_W = 18;
  localparam [ANG_W-1:0] QUARTER = 18'h1_0000;

  // --------------------------------------------------------------------------
  // Arctangent table
  // --------------------------------------------------------------------------
  function automatic [ANG_W-1:0] atan_step(input integer i);
    case (i)
      0:       atan_step = 18'd32768;
      1:       atan_step = 18'd19344;
      2:       atan_step = 18'd10221;
      3:       atan_step = 18'd5188;
      4:       atan_step = 18'd2604;
      5:       atan_step = 18'd1303;
      6:       atan_step = 18'd652;
      7:       atan_step = 18'd326;
      8:       atan_step = 18'd163;
      9:       atan_step = 18'd81;
      10:      atan_step = 18'd41;
      11:      atan_step = 18'd20;
      12:      atan_step = 18'd10;
      13:      atan_step = 18'd5;
      14:      atan_step = 18'd3;
      default: atan_step = 18'd1;
    endcase
  endfunction

  reg               valid_q [1:ITER];
  reg               vector_q[1:ITER];
  reg  [DATA_W-1:0] x_q     [1:ITER];
  reg  [DATA_W-1:0] y_q     [1:ITER];
  reg  [ ANG_W-1:0] z_q     [1:ITER];
  reg  [ TAG_W-1:0] tag_q   [1:ITER];

  // --------------------------------------------------------------------------
  // Quadrant pre-rotation
  // --------------------------------------------------------------------------
  // The pre-rotation shares the clock of the first micro-rotation.
  wire              in_x_neg = in_x[DATA_W-1];
  wire              in_y_neg = in_y[DATA_W-1];
  wire              in_z_high = !in_angle[ANG_W-1] && (in_angle > QUARTER);
  wire              in_z_low = in_angle[ANG_W-1] && (in_angle < (~QUARTER + 18'd1));
  reg  [DATA_W-1:0] pre_x;
  reg  [DATA_W-1:0] pre_y;
  reg  [ ANG_W-1:0] pre_z;

  always @(*) begin
    if (in_vector) begin
      if (in_x_neg && !in_y_neg) begin
        pre_x = in_y;
        pre_y = -in_x;
        pre_z = QUARTER;
      end else if (in_x_neg) begin
        pre_x = -in_y;
        pre_y = in_x;
        pre_z = ~QUARTER + 18'd1;
      end else begin
        pre_x = in_x;
        pre_y = in_y;
        pre_z = {ANG_W{1'b0}};
      end
    end else begin
      if (in_z_high) begin
        pre_x = -in_y;
        pre_y = in_x;
        pre_z = in_angle - QUARTER;
      end else if (in_z_low) begin
        pre_x = in_y;
        pre_y = -in_x;
        pre_z = in_angle + QUARTER;
      end else begin
        pre_x = in_x;
        pre_y = in_y;
        pre_z = in_angle;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Micro-rotations
  // --------------------------------------------------------------------------
  genvar s;
  generate
    for (s = 0; s < ITER; s = s + 1) begin : g_stage
      wire              valid;
      wire              vector;
      wire [DATA_W-1:0] x;
      wire [DATA_W-1:0] y;
      wire [ ANG_W-1:0] z;
      wire [ TAG_W-1:0] tag;

      if (s == 0) begin : g_first
        assign valid  = in_valid;
        assign vector = in_vector;
        assign x      = pre_x;
        assign y      = pre_y;
        assign z      = pre_z;
        assign tag    = in_tag;
      end else begin : g_next
        assign valid  = valid_q[s];
        assign vector = vector_q[s];
        assign x      = x_q[s];
        assign y      = y_q[s];
        assign z      = z_q[s];
        assign tag    = tag_q[s];
      end

      wire              up = vector ? y[DATA_W-1] : !z[ANG_W-1];
      wire [DATA_W-1:0] x_shift = $signed(x) >>> s;
      wire [DATA_W-1:0] y_shift = $signed(y) >>> s;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[s+1] <= 1'b0;
        end else begin
          valid_q[s+1] <= valid;
        end
      end

      always @(posedge clk) begin
        vector_q[s+1] <= vector;
        tag_q[s+1]    <= tag;
        if (up) begin
          x_q[s+1] <= x - y_shift;
          y_q[s+1] <= y + x_shift;
          z_q[s+1] <= z - atan_step(s);
        end else begin
          x_q[s+1] <= x + y_shift;
          y_q[s+1] <= y - x_shift;
          z_q[s+1] <= z + atan_step(s);
        end
      end
    end
  endgenerate

  assign out_valid = valid_q[ITER];
  assign out_x     = x_q[ITER];
  assign out_y     = y_q[ITER];
  assign out_angle = z_q[ITER];
  assign out_tag   = tag_q[ITER];

endmodule
