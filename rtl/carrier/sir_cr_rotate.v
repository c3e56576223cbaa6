// ============================================================================
// sir_cr_rotate.v : rotation by a multiple of pi/4
// ============================================================================

module sir_cr_rotate #(
    parameter integer DATA_W = 16
) (
    input  wire [DATA_W-1:0] in_i,
    input  wire [DATA_W-1:0] in_q,
    input  wire [       2:0] point,
    output reg  [DATA_W+1:0] out_i,
    output reg  [DATA_W+1:0] out_q
);

  // Output is in * exp(-j*point*pi/4), one bit wider than needed for odd points.
  localparam integer WIDE_W = DATA_W + 2;
  localparam integer PROD_W = WIDE_W + 8;
  localparam [7:0] INV_SQRT2 = 8'd181;

  wire signed [WIDE_W-1:0] a_i = {{2{in_i[DATA_W-1]}}, in_i};
  wire signed [WIDE_W-1:0] a_q = {{2{in_q[DATA_W-1]}}, in_q};
  wire signed [WIDE_W-1:0] sum = a_i + a_q;
  wire signed [WIDE_W-1:0] diff = a_q - a_i;
  // the low product bits are the dropped fraction
  wire signed [PROD_W-1:0] sum_prod = sum * $signed({1'b0, INV_SQRT2});
  wire signed [PROD_W-1:0] diff_prod = diff * $signed({1'b0, INV_SQRT2});
  wire signed [WIDE_W-1:0] sum_s = sum_prod[PROD_W-1:8];
  wire signed [WIDE_W-1:0] diff_s = diff_prod[PROD_W-1:8];

  always @(*) begin
    case (point)
      3'd0: begin
        out_i = a_i;
        out_q = a_q;
      end
      3'd1: begin
        out_i = sum_s;
        out_q = diff_s;
      end
      3'd2: begin
        out_i = a_q;
        out_q = -a_i;
      end
      3'd3: begin
        out_i = diff_s;
        out_q = -sum_s;
      end
      3'd4: begin
        out_i = -a_i;
        out_q = -a_q;
      end
      3'd5: begin
        out_i = -sum_s;
        out_q = -diff_s;
      end
      3'd6: begin
        out_i = -a_q;
        out_q = a_i;
      end
      default: begin
        out_i = -diff_s;
        out_q = sum_s;
      end
    endcase
  end

endmodule
