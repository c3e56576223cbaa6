// ============================================================================
// sir_eq_centre.v : main tap and in-band energy centre of the taps
// ============================================================================

module sir_eq_centre (
    input  wire            clk,
    input  wire [8*28-1:0] taps_top,
    output reg  [     2:0] main,
    output reg             late,
    output reg             early,
    output reg             pull,
    output reg             pull_late
);

  // The top bits of the taps enter in stage 7, each tap with its real part
  // in the low bits, and the outputs are valid in stage 12. The main tap has
  // the largest |re| + |im|. The centre is taken from the taps smoothed by
  // [1 2 1], which removes the part of the taps near half the T/2 rate. The
  // signal has no energy there, so LMS leaves that part to the leakage, and
  // it would move the centre without moving the response.
  localparam integer NTAP = 8;
  localparam integer TOP_W = 14;  // tap bits 23 to 10, unit 2^10
  localparam integer L1_W = TOP_W;
  localparam integer SMO_W = TOP_W + 3;
  localparam integer MAG_W = 11;
  localparam integer MAG_LSB = 5;
  localparam integer EN_W = 2 * MAG_W + 1;
  localparam integer HALF_W = EN_W + 2;
  localparam integer SUM_W = EN_W + 3;
  localparam integer MOM_W = EN_W + 5;
  localparam integer DIFF_W = MOM_W + 5;

  integer k;
  genvar g;

  // --------------------------------------------------------------------------
  // Stage 7, top bits of the taps
  // --------------------------------------------------------------------------
  wire [(NTAP+2)*TOP_W-1:0] top_re_s7;
  wire [(NTAP+2)*TOP_W-1:0] top_im_s7;

  // with a zero tap beside each end
  assign top_re_s7[0+:TOP_W] = {TOP_W{1'b0}};
  assign top_im_s7[0+:TOP_W] = {TOP_W{1'b0}};
  assign top_re_s7[(NTAP+1)*TOP_W+:TOP_W] = {TOP_W{1'b0}};
  assign top_im_s7[(NTAP+1)*TOP_W+:TOP_W] = {TOP_W{1'b0}};

  generate
    for (g = 0; g < NTAP; g = g + 1) begin : g_top
      assign top_re_s7[(g+1)*TOP_W+:TOP_W] = taps_top[g*2*TOP_W+:TOP_W];
      assign top_im_s7[(g+1)*TOP_W+:TOP_W] = taps_top[g*2*TOP_W+TOP_W+:TOP_W];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 8, smoothed taps and |re| + |im|
  // --------------------------------------------------------------------------
  reg [SMO_W-1:0] smo_re_s8[0:NTAP-1];
  reg [SMO_W-1:0] smo_im_s8[0:NTAP-1];
  reg [L1_W-1:0] l1_s8[0:NTAP-1];

  always @(posedge clk) begin
    for (k = 0; k < NTAP; k = k + 1) begin
      smo_re_s8[k] <= smooth(top_re_s7[k*TOP_W+:3*TOP_W]);
      smo_im_s8[k] <= smooth(top_im_s7[k*TOP_W+:3*TOP_W]);
      l1_s8[k] <= {1'b0, fold(
          top_re_s7[(k+1)*TOP_W+:TOP_W]
      )} + {1'b0, fold(
          top_im_s7[(k+1)*TOP_W+:TOP_W]
      )};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 9, magnitudes, first two levels of the main tap search
  // --------------------------------------------------------------------------
  reg [MAG_W-1:0] mag_re_s9[0:NTAP-1];
  reg [MAG_W-1:0] mag_im_s9[0:NTAP-1];

  always @(posedge clk) begin
    for (k = 0; k < NTAP; k = k + 1) begin
      mag_re_s9[k] <= magnitude(smo_re_s8[k]);
      mag_im_s9[k] <= magnitude(smo_im_s8[k]);
    end
  end

  // ties go to the lower index
  wire [2:0] win_01 = (l1_s8[1] > l1_s8[0]) ? 3'd1 : 3'd0;
  wire [2:0] win_23 = (l1_s8[3] > l1_s8[2]) ? 3'd3 : 3'd2;
  wire [2:0] win_45 = (l1_s8[5] > l1_s8[4]) ? 3'd5 : 3'd4;
  wire [2:0] win_67 = (l1_s8[7] > l1_s8[6]) ? 3'd7 : 3'd6;
  wire [L1_W-1:0] max_01 = (l1_s8[1] > l1_s8[0]) ? l1_s8[1] : l1_s8[0];
  wire [L1_W-1:0] max_23 = (l1_s8[3] > l1_s8[2]) ? l1_s8[3] : l1_s8[2];
  wire [L1_W-1:0] max_45 = (l1_s8[5] > l1_s8[4]) ? l1_s8[5] : l1_s8[4];
  wire [L1_W-1:0] max_67 = (l1_s8[7] > l1_s8[6]) ? l1_s8[7] : l1_s8[6];

  reg [2:0] win_early_s9;
  reg [2:0] win_late_s9;
  reg [L1_W-1:0] max_early_s9;
  reg [L1_W-1:0] max_late_s9;

  always @(posedge clk) begin
    win_early_s9 <= (max_23 > max_01) ? win_23 : win_01;
    max_early_s9 <= (max_23 > max_01) ? max_23 : max_01;
    win_late_s9  <= (max_67 > max_45) ? win_67 : win_45;
    max_late_s9  <= (max_67 > max_45) ? max_67 : max_45;
  end

  // --------------------------------------------------------------------------
  // Stage 10, energies of the smoothed taps, main tap
  // --------------------------------------------------------------------------
  reg [EN_W-1:0] energy_s10[0:NTAP-1];
  reg [2:0] main_s10;

  generate
    for (g = 0; g < NTAP; g = g + 1) begin : g_energy
      wire [2*MAG_W-1:0] square_re = mag_re_s9[g] * mag_re_s9[g];
      wire [2*MAG_W-1:0] square_im = mag_im_s9[g] * mag_im_s9[g];

      always @(posedge clk) begin
        energy_s10[g] <= {1'b0, square_re} + {1'b0, square_im};
      end
    end
  endgenerate

  always @(posedge clk) begin
    main_s10 <= (max_late_s9 > max_early_s9) ? win_late_s9 : win_early_s9;
  end

  // --------------------------------------------------------------------------
  // Stage 11, half sums and half moments about tap 3
  // --------------------------------------------------------------------------
  wire [EN_W-1:0] e0 = energy_s10[0];
  wire [EN_W-1:0] e1 = energy_s10[1];
  wire [EN_W-1:0] e2 = energy_s10[2];
  wire [EN_W-1:0] e3 = energy_s10[3];
  wire [EN_W-1:0] e4 = energy_s10[4];
  wire [EN_W-1:0] e5 = energy_s10[5];
  wire [EN_W-1:0] e6 = energy_s10[6];
  wire [EN_W-1:0] e7 = energy_s10[7];

  reg [HALF_W-1:0] sum_early_s11;
  reg [HALF_W-1:0] sum_late_s11;
  reg [MOM_W-1:0] mom_early_s11;
  reg [MOM_W-1:0] mom_late_s11;
  reg [2:0] main_s11;

  always @(posedge clk) begin
    sum_early_s11 <= {2'b00, e0} + {2'b00, e1} + {2'b00, e2} + {2'b00, e3};
    sum_late_s11 <= {2'b00, e4} + {2'b00, e5} + {2'b00, e6} + {2'b00, e7};
    mom_early_s11 <= {4'd0, e0, 1'b0} + {5'd0, e0} + {4'd0, e1, 1'b0} + {5'd0, e2};
    mom_late_s11  <= {5'd0, e4} + {4'd0, e5, 1'b0} + {4'd0, e6, 1'b0} + {5'd0, e6} + {3'd0, e7, 2'b00};
    main_s11 <= main_s10;
  end

  // --------------------------------------------------------------------------
  // Stage 12, total energy and moment, decisions
  // --------------------------------------------------------------------------
  wire [SUM_W-1:0] sum_s11 = {1'b0, sum_early_s11} + {1'b0, sum_late_s11};
  wire signed [MOM_W:0] mom_s11 = $signed({1'b0, mom_late_s11}) - $signed({1'b0, mom_early_s11});

  // centre = moment / sum, compared with +-1.125 taps as 8 * moment against 9 * sum
  wire signed [DIFF_W-1:0] mom8 = {{(DIFF_W - MOM_W - 4) {mom_s11[MOM_W]}}, mom_s11, 3'b000};
  wire signed [DIFF_W-1:0] sum9 = $signed(
      {{(DIFF_W - SUM_W - 3) {1'b0}}, sum_s11, 3'b000}
  ) + $signed(
      {{(DIFF_W - SUM_W) {1'b0}}, sum_s11}
  );

  // outer-tap leakage past 1.0625 taps, as 16 |moment| against 17 * sum
  wire [MOM_W-1:0] mom_abs = mom_s11[MOM_W] ? -mom_s11[MOM_W-1:0] : mom_s11[MOM_W-1:0];
  wire [DIFF_W-1:0] mom16 = {1'b0, mom_abs, 4'b0000};
  wire [DIFF_W-1:0] sum17 = {{(DIFF_W - SUM_W - 4) {1'b0}}, sum_s11, 4'b0000} +
      {{(DIFF_W - SUM_W) {1'b0}}, sum_s11};

  always @(posedge clk) begin
    late      <= (mom8 > sum9);
    early     <= (mom8 < -sum9);
    pull      <= (mom16 > sum17);
    pull_late <= !mom_s11[MOM_W];
    main      <= main_s11;
  end

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // three neighbouring taps, the earliest in the low bits
  function automatic [SMO_W-1:0] smooth;
    input [3*TOP_W-1:0] three;
    reg [TOP_W-1:0] earlier;
    reg [TOP_W-1:0] middle;
    reg [TOP_W-1:0] later;
    begin
      earlier = three[0+:TOP_W];
      middle = three[TOP_W+:TOP_W];
      later = three[2*TOP_W+:TOP_W];
      smooth = {{3{earlier[TOP_W-1]}}, earlier} + {{2{middle[TOP_W-1]}}, middle, 1'b0} +
          {{3{later[TOP_W-1]}}, later};
    end
  endfunction

  // one's complement stands in for the magnitude
  function automatic [TOP_W-2:0] fold;
    input [TOP_W-1:0] value;
    begin
      fold = value[TOP_W-1] ? ~value[TOP_W-2:0] : value[TOP_W-2:0];
    end
  endfunction

  function automatic [MAG_W-1:0] magnitude;
    input [SMO_W-1:0] value;
    begin
      magnitude = value[SMO_W-1] ? ~value[MAG_LSB+:MAG_W] : value[MAG_LSB+:MAG_W];
    end
  endfunction

endmodule
