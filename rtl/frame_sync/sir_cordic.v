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

  reg               valid_q                                                         [0:ITER];
  reg               vector_q                                                        [0:ITER];
  reg  [DATA_W-1:0] x_q                                                             [0:ITER];
  reg  [DATA_W-1:0] y_q                                                             [0:ITER];
  reg  [ ANG_W-1:0] z_q                                                             [0:ITER];
  reg  [ TAG_W-1:0] tag_q                                                           [0:ITER];

  // --------------------------------------------------------------------------
  // Quadrant pre-rotation
  // --------------------------------------------------------------------------
  wire              in_x_neg = in_x[DATA_W-1];
  wire              in_y_neg = in_y[DATA_W-1];
  wire              in_z_high = !in_angle[ANG_W-1] && (in_angle > QUARTER);
  wire              in_z_low = in_angle[ANG_W-1] && (in_angle < (~QUARTER + 18'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
    end
  end

  always @(posedge clk) begin
    vector_q[0] <= in_vector;
    tag_q[0]    <= in_tag;
    if (in_vector) begin
      if (in_x_neg && !in_y_neg) begin
        x_q[0] <= in_y;
        y_q[0] <= -in_x;
        z_q[0] <= QUARTER;
      end else if (in_x_neg) begin
        x_q[0] <= -in_y;
        y_q[0] <= in_x;
        z_q[0] <= ~QUARTER + 18'd1;
      end else begin
        x_q[0] <= in_x;
        y_q[0] <= in_y;
        z_q[0] <= {ANG_W{1'b0}};
      end
    end else begin
      if (in_z_high) begin
        x_q[0] <= -in_y;
        y_q[0] <= in_x;
        z_q[0] <= in_angle - QUARTER;
      end else if (in_z_low) begin
        x_q[0] <= in_y;
        y_q[0] <= -in_x;
        z_q[0] <= in_angle + QUARTER;
      end else begin
        x_q[0] <= in_x;
        y_q[0] <= in_y;
        z_q[0] <= in_angle;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Micro-rotations
  // --------------------------------------------------------------------------
  genvar s;
  generate
    for (s = 0; s < ITER; s = s + 1) begin : g_stage
      wire              up = vector_q[s] ? y_q[s][DATA_W-1] : !z_q[s][ANG_W-1];
      wire [DATA_W-1:0] x_shift = $signed(x_q[s]) >>> s;
      wire [DATA_W-1:0] y_shift = $signed(y_q[s]) >>> s;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[s+1] <= 1'b0;
        end else begin
          valid_q[s+1] <= valid_q[s];
        end
      end

      always @(posedge clk) begin
        vector_q[s+1] <= vector_q[s];
        tag_q[s+1]    <= tag_q[s];
        if (up) begin
          x_q[s+1] <= x_q[s] - y_shift;
          y_q[s+1] <= y_q[s] + x_shift;
          z_q[s+1] <= z_q[s] - atan_step(s);
        end else begin
          x_q[s+1] <= x_q[s] + y_shift;
          y_q[s+1] <= y_q[s] - x_shift;
          z_q[s+1] <= z_q[s] + atan_step(s);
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
