// ============================================================================
// sir_fs_corr_window.v : SOF correlator lag history and group sums
// ============================================================================

module sir_fs_corr_window (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    c1_car,
    c2_valid,
    c2_car,
    c2_gen,
    c2_fresh,
    c2_re,
    c2_im,
    c4_valid,
    c4_car,
    c4_gen,
    c4_up,
    c4_down,
    c4_grp_re,
    c4_grp_im,
    c4_grp_energy
);

  `include "sir_defs.vh"

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer NC = SIR_NCAR;
  localparam integer LAGS = SIR_SOF_LEN - 1;
  localparam integer GROUPS = 4;
  localparam integer DQ_W = 4;  // quantized differential product, per rail
  localparam integer ENT_W = 2 * DQ_W;
  localparam integer HIST_W = (LAGS - 1) * ENT_W;  // the newest entry is not stored
  localparam integer GRP_W = 7;
  localparam integer GRP_E_W = 10;  // energy of eight lags
  localparam integer PROD_W = 2 * SIR_SMP_W;
  localparam integer DQ_SHIFT = 22;  // unit product is 2^24, step 1/4
  localparam signed [PROD_W:0] DQ_MAX = 7;

  // product gain, a left shift of 0 to 12 ahead of the quantizer
  localparam integer GAIN_W = 4;
  localparam [GAIN_W-1:0] GAIN_MAX = 4'd12;
  localparam integer LEVEL_W = 9;  // U4.5, mean of |re| + |im| in steps
  localparam integer LEVEL_SHIFT = 4;
  localparam [LEVEL_W-1:0] LEVEL_LOW = 9'd56;  // 1.75 steps
  localparam [LEVEL_W-1:0] LEVEL_HIGH = 9'd176;  // 5.5 steps
  localparam integer HOLD_W = 4;

  // pending rescale of the history and the noise estimate
  localparam [1:0] RS_NONE = 2'd0;
  localparam [1:0] RS_UP = 2'd1;
  localparam [1:0] RS_DOWN = 2'd2;

  // Sign of each lag: entry k holds the product of SOF symbols 31-k and 30-k.
  // The pi/2 turn alternates, so a product is j times the bit product for an
  // odd later symbol and -j times it for an even one (odd k).
  localparam [LAGS-1:0] EVEN_LATER = 31'h2AAA_AAAA;
  localparam [LAGS-1:0] PATTERN = SIR_SOF_WORD[LAGS-1:0] ^ SIR_SOF_WORD[SIR_SOF_LEN-1:1] ^ EVEN_LATER;

  input wire clk;
  input wire rst_n;
  input wire [SIR_NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [SIR_CAR_W-1:0] c1_car;
  input wire c2_valid;
  input wire [SIR_CAR_W-1:0] c2_car;
  input wire [SIR_GEN_W-1:0] c2_gen;
  input wire c2_fresh;
  input wire [PROD_W:0] c2_re;
  input wire [PROD_W:0] c2_im;
  output reg c4_valid;
  output reg [SIR_CAR_W-1:0] c4_car;
  output reg [SIR_GEN_W-1:0] c4_gen;
  output reg c4_up;
  output reg c4_down;
  output reg [GROUPS*GRP_W-1:0] c4_grp_re;
  output reg [GROUPS*GRP_W-1:0] c4_grp_im;
  output reg [GROUPS*GRP_E_W-1:0] c4_grp_energy;

  function automatic [SIR_GEN_W-1:0] gen_of(input [SIR_CAR_W-1:0] car);
    gen_of = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
  endfunction

  function automatic [DQ_W-1:0] quantize(input [PROD_W:0] value, input [GAIN_W-1:0] gain);
    reg signed [PROD_W+1:0] rounded;
    reg signed [PROD_W+1:0] scaled;
    begin
      rounded = $signed({value[PROD_W], value}) +
          $signed({{(PROD_W + 2 - DQ_SHIFT) {1'b0}}, 1'b1, {(DQ_SHIFT - 1) {1'b0}}} >> gain);
      scaled = rounded >>> (DQ_SHIFT[5:0] - {2'b00, gain});
      if (scaled > $signed({1'b0, DQ_MAX})) begin
        quantize = DQ_MAX[DQ_W-1:0];
      end else if (scaled < -$signed({1'b0, DQ_MAX})) begin
        quantize = -DQ_MAX[DQ_W-1:0];
      end else begin
        quantize = scaled[DQ_W-1:0];
      end
    end
  endfunction

  function automatic [DQ_W-1:0] magnitude(input [DQ_W-1:0] value);
    magnitude = value[DQ_W-1] ? -value : value;
  endfunction

  // --------------------------------------------------------------------------
  // Per-carrier state
  // --------------------------------------------------------------------------
  reg [GAIN_W-1:0] gain_r   [0:NC-1];
  reg [LEVEL_W-1:0] level_r  [0:NC-1];
  reg [HOLD_W-1:0] hold_r   [0:NC-1];
  reg [1:0] rescale_r[0:NC-1];

  // --------------------------------------------------------------------------
  // c2: quantize, read history
  // --------------------------------------------------------------------------
  reg c3_valid;
  reg [SIR_CAR_W-1:0] c3_car;
  reg [SIR_GEN_W-1:0] c3_gen;
  reg c3_fresh;
  reg [ENT_W-1:0] c3_entry;
  reg [GAIN_W-1:0] c2_gain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_valid <= 1'b0;
    end else begin
      c3_valid <= c2_valid;
    end
  end

  always @(posedge clk) begin
    c3_car   <= c2_car;
    c3_gen   <= c2_gen;
    c3_fresh <= c2_fresh;
    c3_entry <= {quantize(c2_im, c2_gain), quantize(c2_re, c2_gain)};
  end

  wire [HIST_W-1:0] hist_rd;
  // A gain change doubles or halves the stored products at the next symbol
  // of the carrier, and the noise estimate with them, so the metric never
  // mixes two gains.
  function automatic [DQ_W-1:0] rescale(input [DQ_W-1:0] value, input [1:0] step);
    reg [DQ_W-1:0] mag;
    reg [DQ_W-1:0] res;
    begin
      mag = value[DQ_W-1] ? -value : value;
      if (step == RS_UP) begin
        res = (mag > 4'd3) ? DQ_MAX[DQ_W-1:0] : {mag[DQ_W-2:0], 1'b0};
      end else if (step == RS_DOWN) begin
        res = (mag + 1'b1) >> 1;
      end else begin
        res = mag;
      end
      rescale = value[DQ_W-1] ? -res : res;
    end
  endfunction

  wire [1:0] c3_rescale = rescale_r[c3_car];
  reg [HIST_W-1:0] c3_hist;
  integer h;

  always @(*) begin
    for (h = 0; h < 2 * (LAGS - 1); h = h + 1) begin
      c3_hist[h*DQ_W+:DQ_W] = c3_fresh ? {DQ_W{1'b0}} : rescale(hist_rd[h*DQ_W+:DQ_W], c3_rescale);
    end
  end

  wire [HIST_W+ENT_W-1:0] c3_hist_new = {c3_hist, c3_entry};
  wire [SIR_GEN_W-1:0] c3_gen_now = gen_of(c3_car);
  wire c3_restart = rf_restart_valid && (rf_restart_car == c3_car);
  wire c3_write = c3_valid && (c3_gen == c3_gen_now) && !c3_restart;

  sir_ram_1r1w #(
      .DATA_W(HIST_W),
      .ADDR_W(SIR_CAR_W)
  ) u_hist_ram (
      .clk    (clk),
      .wr_en  (c3_write),
      .wr_addr(c3_car),
      .wr_data(c3_hist_new[HIST_W-1:0]),
      .rd_en  (c2_valid),
      .rd_addr(c2_car),
      .rd_data(hist_rd)
  );

  // --------------------------------------------------------------------------
  // c3: product gain
  // --------------------------------------------------------------------------
  // The equalizer output of a carrier in search can be far below unit
  // amplitude, and its products would round to zero. The gain keeps the mean
  // quantized |re| + |im| between 1.75 and 5.5 steps, with at most one change
  // per 16 symbols.
  wire [DQ_W-1:0] c3_mag_re = magnitude(c3_entry[DQ_W-1:0]);
  wire [DQ_W-1:0] c3_mag_im = magnitude(c3_entry[ENT_W-1:DQ_W]);
  wire [DQ_W:0] c3_mag = {1'b0, c3_mag_re} + {1'b0, c3_mag_im};
  wire [LEVEL_W-1:0] c3_level = level_r[c3_car];
  wire [GAIN_W-1:0] c3_gain = gain_r[c3_car];
  wire signed [LEVEL_W+1:0] c3_level_delta = {1'b0, c3_mag, 5'd0} - {2'b00, c3_level};
  wire signed [LEVEL_W+1:0] c3_level_step = c3_level_delta >>> LEVEL_SHIFT;
  wire [LEVEL_W+1:0] c3_level_sum = {2'b00, c3_level} + c3_level_step;
  wire [LEVEL_W-1:0] c3_level_new = c3_level_sum[LEVEL_W-1:0];
  wire unused_level = &{1'b0, c3_level_sum[LEVEL_W+1:LEVEL_W]};
  wire c3_gain_up = (hold_r[c3_car] == {HOLD_W{1'b0}}) && (c3_level_new < LEVEL_LOW) &&
       (c3_gain != GAIN_MAX);
  wire c3_gain_down = (hold_r[c3_car] == {HOLD_W{1'b0}}) && (c3_level_new > LEVEL_HIGH) &&
       (c3_gain != {GAIN_W{1'b0}});

  // --------------------------------------------------------------------------
  // c1: gain read
  // --------------------------------------------------------------------------
  // The gain is read one clock early, with the update of the c3 stage and a
  // restart forwarded, so the carrier mux stays off the quantizer path.
  wire c1_restart = rf_restart_valid && (rf_restart_car == c1_car);
  wire c1_update = c3_write && (c3_car == c1_car) && !c3_fresh;
  reg [GAIN_W-1:0] c1_gain;

  always @(*) begin
    if (c1_restart) begin
      c1_gain = {GAIN_W{1'b0}};
    end else if (c1_update && c3_gain_up) begin
      c1_gain = c3_gain + 1'b1;
    end else if (c1_update && c3_gain_down) begin
      c1_gain = c3_gain - 1'b1;
    end else begin
      c1_gain = gain_r[c1_car];
    end
  end

  always @(posedge clk) begin
    c2_gain <= c1_gain;
  end

  integer a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (a = 0; a < NC; a = a + 1) begin
        gain_r[a]    <= {GAIN_W{1'b0}};
        level_r[a]   <= {LEVEL_W{1'b0}};
        hold_r[a]    <= {HOLD_W{1'b0}};
        rescale_r[a] <= RS_NONE;
      end
    end else begin
      for (a = 0; a < NC; a = a + 1) begin
        if (rf_restart_valid && (rf_restart_car == a[SIR_CAR_W-1:0])) begin
          gain_r[a]    <= {GAIN_W{1'b0}};
          level_r[a]   <= {LEVEL_W{1'b0}};
          hold_r[a]    <= {HOLD_W{1'b0}};
          rescale_r[a] <= RS_NONE;
        end else if (c3_write && (c3_car == a[SIR_CAR_W-1:0])) begin
          rescale_r[a] <= RS_NONE;
          if (c3_fresh) begin
            // first symbol after a restart, no product yet
          end else if (c3_gain_up) begin
            gain_r[a] <= c3_gain + 1'b1;
            level_r[a]   <= c3_level_new[LEVEL_W-1] ? {LEVEL_W{1'b1}} : {c3_level_new[LEVEL_W-2:0], 1'b0};
            hold_r[a] <= {HOLD_W{1'b1}};
            rescale_r[a] <= RS_UP;
          end else if (c3_gain_down) begin
            gain_r[a]    <= c3_gain - 1'b1;
            level_r[a]   <= {1'b0, c3_level_new[LEVEL_W-1:1]};
            hold_r[a]    <= {HOLD_W{1'b1}};
            rescale_r[a] <= RS_DOWN;
          end else begin
            level_r[a] <= c3_level_new;
            if (hold_r[a] != {HOLD_W{1'b0}}) begin
              hold_r[a] <= hold_r[a] - 1'b1;
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // c3: correlation, groups of eight lags
  // --------------------------------------------------------------------------
  reg [GRP_W-1:0] c3_grp_re[0:GROUPS-1];
  reg [GRP_W-1:0] c3_grp_im[0:GROUPS-1];
  integer g;
  integer k;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      c3_grp_re[g] = {GRP_W{1'b0}};
      c3_grp_im[g] = {GRP_W{1'b0}};
      for (k = 8 * g; k < 8 * g + 8; k = k + 1) begin
        if (k < LAGS) begin
          if (PATTERN[k]) begin
            c3_grp_re[g] = c3_grp_re[g] - {{(GRP_W - DQ_W) {c3_hist_new[k*ENT_W+DQ_W-1]}},
                                            c3_hist_new[k*ENT_W+:DQ_W]};
            c3_grp_im[g] = c3_grp_im[g] - {{(GRP_W - DQ_W) {c3_hist_new[k*ENT_W+ENT_W-1]}},
                                            c3_hist_new[k*ENT_W+DQ_W+:DQ_W]};
          end else begin
            c3_grp_re[g] = c3_grp_re[g] + {{(GRP_W - DQ_W) {c3_hist_new[k*ENT_W+DQ_W-1]}},
                                            c3_hist_new[k*ENT_W+:DQ_W]};
            c3_grp_im[g] = c3_grp_im[g] + {{(GRP_W - DQ_W) {c3_hist_new[k*ENT_W+ENT_W-1]}},
                                            c3_hist_new[k*ENT_W+DQ_W+:DQ_W]};
          end
        end
      end
    end
  end

  // window energy, the sum of |d|^2 over the 31 lags
  function automatic [5:0] square(input [DQ_W-1:0] value);
    square = {2'd0, magnitude(value)} * {2'd0, magnitude(value)};
  endfunction

  reg [GRP_E_W-1:0] c3_grp_energy[0:GROUPS-1];
  integer e;
  integer j;

  always @(*) begin
    for (e = 0; e < GROUPS; e = e + 1) begin
      c3_grp_energy[e] = {GRP_E_W{1'b0}};
      for (j = 8 * e; j < 8 * e + 8; j = j + 1) begin
        if (j < LAGS) begin
          c3_grp_energy[e] = c3_grp_energy[e] + {4'd0, square(c3_hist_new[j*ENT_W+:DQ_W])} +
              {4'd0, square(c3_hist_new[j*ENT_W+DQ_W+:DQ_W])};
        end
      end
    end
  end

  integer gs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c4_valid <= 1'b0;
    end else begin
      c4_valid <= c3_valid;
    end
  end

  always @(posedge clk) begin
    c4_car  <= c3_car;
    c4_gen  <= c3_gen;
    c4_up   <= c3_rescale[0];
    c4_down <= c3_rescale[1];
    for (gs = 0; gs < GROUPS; gs = gs + 1) begin
      c4_grp_re[gs*GRP_W+:GRP_W]         <= c3_grp_re[gs];
      c4_grp_im[gs*GRP_W+:GRP_W]         <= c3_grp_im[gs];
      c4_grp_energy[gs*GRP_E_W+:GRP_E_W] <= c3_grp_energy[gs];
    end
  end

endmodule
