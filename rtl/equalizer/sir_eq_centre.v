// ============================================================================
// sir_eq_centre.v : tap energies, main tap and energy centre
// ============================================================================

module sir_eq_centre (
    input  wire            clk,
    input  wire [8*48-1:0] taps,
    output reg  [     2:0] main,
    output wire            late,
    output wire            early
);

  // The taps enter in stage 6, the outputs are valid from stage 10 regs. The
  // energy of a tap is re^2 + im^2 of its magnitude bits 22 to 12 (unit
  // 2^12), with the one's complement standing in for the magnitude.
  localparam integer NTAP = 8;
  localparam integer TAP_W = 24;
  localparam integer MAG_W = 11;
  localparam integer MAG_LSB = 12;
  localparam integer EN_W = 2 * MAG_W + 1;
  localparam integer HALF_W = EN_W + 2;
  localparam integer SUM_W = EN_W + 3;
  localparam integer MOM_W = EN_W + 5;
  localparam integer DIFF_W = MOM_W + 5;

  integer k;

  // --------------------------------------------------------------------------
  // Stage 7, magnitudes
  // --------------------------------------------------------------------------
  reg [MAG_W-1:0] mag_re_s7[0:NTAP-1];
  reg [MAG_W-1:0] mag_im_s7[0:NTAP-1];

  always @(posedge clk) begin
    for (k = 0; k < NTAP; k = k + 1) begin
      mag_re_s7[k] <= magnitude(taps[k*48+:TAP_W]);
      mag_im_s7[k] <= magnitude(taps[k*48+TAP_W+:TAP_W]);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 8, energies
  // --------------------------------------------------------------------------
  reg [EN_W-1:0] energy_s8[0:NTAP-1];

  genvar g;

  generate
    for (g = 0; g < NTAP; g = g + 1) begin : g_energy
      wire [2*MAG_W-1:0] square_re = mag_re_s7[g] * mag_re_s7[g];
      wire [2*MAG_W-1:0] square_im = mag_im_s7[g] * mag_im_s7[g];

      always @(posedge clk) begin
        energy_s8[g] <= {1'b0, square_re} + {1'b0, square_im};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 9, half sums, half moments about tap 3, first two argmax levels
  // --------------------------------------------------------------------------
  wire [EN_W-1:0] e0 = energy_s8[0];
  wire [EN_W-1:0] e1 = energy_s8[1];
  wire [EN_W-1:0] e2 = energy_s8[2];
  wire [EN_W-1:0] e3 = energy_s8[3];
  wire [EN_W-1:0] e4 = energy_s8[4];
  wire [EN_W-1:0] e5 = energy_s8[5];
  wire [EN_W-1:0] e6 = energy_s8[6];
  wire [EN_W-1:0] e7 = energy_s8[7];

  reg [HALF_W-1:0] sum_early_s9;
  reg [HALF_W-1:0] sum_late_s9;
  reg [MOM_W-1:0] mom_early_s9;
  reg [MOM_W-1:0] mom_late_s9;

  always @(posedge clk) begin
    sum_early_s9 <= {2'b00, e0} + {2'b00, e1} + {2'b00, e2} + {2'b00, e3};
    sum_late_s9  <= {2'b00, e4} + {2'b00, e5} + {2'b00, e6} + {2'b00, e7};
    mom_early_s9 <= {4'd0, e0, 1'b0} + {5'd0, e0} + {4'd0, e1, 1'b0} + {5'd0, e2};
    mom_late_s9  <= {5'd0, e4} + {4'd0, e5, 1'b0} + {4'd0, e6, 1'b0} + {5'd0, e6} + {3'd0, e7, 2'b00};
  end

  // ties go to the lower index
  wire [2:0] win_01 = (e1 > e0) ? 3'd1 : 3'd0;
  wire [2:0] win_23 = (e3 > e2) ? 3'd3 : 3'd2;
  wire [2:0] win_45 = (e5 > e4) ? 3'd5 : 3'd4;
  wire [2:0] win_67 = (e7 > e6) ? 3'd7 : 3'd6;
  wire [EN_W-1:0] max_01 = (e1 > e0) ? e1 : e0;
  wire [EN_W-1:0] max_23 = (e3 > e2) ? e3 : e2;
  wire [EN_W-1:0] max_45 = (e5 > e4) ? e5 : e4;
  wire [EN_W-1:0] max_67 = (e7 > e6) ? e7 : e6;

  reg [2:0] win_early_s9;
  reg [2:0] win_late_s9;
  reg [EN_W-1:0] max_early_s9;
  reg [EN_W-1:0] max_late_s9;

  always @(posedge clk) begin
    win_early_s9 <= (max_23 > max_01) ? win_23 : win_01;
    max_early_s9 <= (max_23 > max_01) ? max_23 : max_01;
    win_late_s9  <= (max_67 > max_45) ? win_67 : win_45;
    max_late_s9  <= (max_67 > max_45) ? max_67 : max_45;
  end

  // --------------------------------------------------------------------------
  // Stage 10, total energy, moment and main tap
  // --------------------------------------------------------------------------
  reg [SUM_W-1:0] sum_s10;
  reg signed [MOM_W:0] mom_s10;

  always @(posedge clk) begin
    sum_s10 <= {1'b0, sum_early_s9} + {1'b0, sum_late_s9};
    mom_s10 <= $signed({1'b0, mom_late_s9}) - $signed({1'b0, mom_early_s9});
    main    <= (max_late_s9 > max_early_s9) ? win_late_s9 : win_early_s9;
  end

  // centre = moment / sum, compared with +-1.125 taps as 8 * moment against 9 * sum
  wire signed [DIFF_W-1:0] mom8 = {{(DIFF_W - MOM_W - 4) {mom_s10[MOM_W]}}, mom_s10, 3'b000};
  wire signed [DIFF_W-1:0] sum9 = $signed({{(DIFF_W - SUM_W - 3) {1'b0}}, sum_s10, 3'b000}) +
      $signed({{(DIFF_W - SUM_W) {1'b0}}, sum_s10});

  assign late  = (mom8 > sum9);
  assign early = (mom8 < -sum9);

  // --------------------------------------------------------------------------
  // Magnitude bits of a tap
  // --------------------------------------------------------------------------
  function automatic [MAG_W-1:0] magnitude;
    input [TAP_W-1:0] value;
    begin
      magnitude = value[TAP_W-1] ? ~value[MAG_LSB+:MAG_W] : value[MAG_LSB+:MAG_W];
    end
  endfunction

endmodule
