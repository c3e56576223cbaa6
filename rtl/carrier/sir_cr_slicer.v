// ============================================================================
// sir_cr_slicer.v : PSK decision as a multiple of pi/4
// ============================================================================

module sir_cr_slicer (
    input  wire [15:0] z_i,
    input  wire [15:0] z_q,
    input  wire [ 1:0] mode,
    input  wire        parity,
    output reg  [ 2:0] point
);

  `include "sir_defs.vh"

  // tan(pi/8) is 106/256
  localparam integer TAN_W = 8;
  localparam [TAN_W-1:0] TAN_PI8 = 8'd106;
  localparam integer MAG_W = 17;
  localparam integer PROD_W = MAG_W + TAN_W;

  wire signed [      15:0] zi_s = z_i;
  wire signed [      15:0] zq_s = z_q;
  wire        [      16:0] zi_ext = {zi_s[15], zi_s};
  wire        [      16:0] zq_ext = {zq_s[15], zq_s};
  wire        [ MAG_W-1:0] mag_i = zi_s[15] ? -zi_ext : zi_ext;
  wire        [ MAG_W-1:0] mag_q = zq_s[15] ? -zq_ext : zq_ext;
  wire        [PROD_W-1:0] mag_i_up = {mag_i, {TAN_W{1'b0}}};
  wire        [PROD_W-1:0] mag_q_up = {mag_q, {TAN_W{1'b0}}};
  wire        [PROD_W-1:0] mag_i_tan = mag_i * TAN_PI8;
  wire        [PROD_W-1:0] mag_q_tan = mag_q * TAN_PI8;
  wire                     near_i_axis = mag_q_up < mag_i_tan;
  wire                     near_q_axis = mag_i_up < mag_q_tan;
  wire                     neg_i = zi_s[15];
  wire                     neg_q = zq_s[15];
  wire                     sum_neg = $signed(zi_ext) < -$signed(zq_ext);
  wire                     diff_neg = $signed(zq_ext) < $signed(zi_ext);

  // --------------------------------------------------------------------------
  // Diagonal points
  // --------------------------------------------------------------------------
  reg         [       2:0] diagonal;

  always @(*) begin
    case ({
      neg_i, neg_q
    })
      2'b00:   diagonal = 3'd1;
      2'b10:   diagonal = 3'd3;
      2'b11:   diagonal = 3'd5;
      default: diagonal = 3'd7;
    endcase
  end

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  always @(*) begin
    case (mode)
      SIR_MOD_8PSK: begin
        if (near_i_axis) begin
          point = neg_i ? 3'd4 : 3'd0;
        end else if (near_q_axis) begin
          point = neg_q ? 3'd6 : 3'd2;
        end else begin
          point = diagonal;
        end
      end
      SIR_MOD_QPSK: begin
        point = diagonal;
      end
      default: begin
        if (parity) begin
          point = diff_neg ? 3'd7 : 3'd3;
        end else begin
          point = sum_neg ? 3'd5 : 3'd1;
        end
      end
    endcase
  end

endmodule
