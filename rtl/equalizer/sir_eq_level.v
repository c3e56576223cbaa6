// ============================================================================
// sir_eq_level.v : input level average and leakage step
// ============================================================================

module sir_eq_level (
    input  wire [31:0] mid,
    input  wire [31:0] on,
    input  wire        hold,
    input  wire [21:0] level,
    output wire [21:0] level_new,
    output wire [ 2:0] leak_add
);

  localparam integer SMP_W = 16;
  localparam integer MAG_W = SMP_W + 1;
  localparam integer LEVEL_W = 22;
  localparam integer AVG_SHIFT = 6;  // average over about 64 pairs
  localparam integer LOG_W = 6;
  // twice the log2 of an average of 64 x 4096, samples at about the output
  // unit
  localparam [LOG_W-1:0] LOG_REF = 6'd36;
  localparam [2:0] ADD_MAX = 3'd7;

  // --------------------------------------------------------------------------
  // Magnitudes, max + min / 2, mean of the two samples of the pair
  // --------------------------------------------------------------------------
  wire [MAG_W-1:0] mag_mid;
  wire [MAG_W-1:0] mag_on;

  assign mag_mid = magnitude(mid);
  assign mag_on  = magnitude(on);

  function automatic [MAG_W-1:0] magnitude;
    input [2*SMP_W-1:0] smp;
    reg signed [SMP_W-1:0] s_i;
    reg signed [SMP_W-1:0] s_q;
    reg [MAG_W-1:0] abs_i;
    reg [MAG_W-1:0] abs_q;
    begin
      s_i   = smp[SMP_W-1:0];
      s_q   = smp[2*SMP_W-1:SMP_W];
      abs_i = s_i[SMP_W-1] ? -{s_i[SMP_W-1], s_i} : {1'b0, s_i};
      abs_q = s_q[SMP_W-1] ? -{s_q[SMP_W-1], s_q} : {1'b0, s_q};
      if (abs_i >= abs_q) begin
        magnitude = abs_i + (abs_q >> 1);
      end else begin
        magnitude = abs_q + (abs_i >> 1);
      end
    end
  endfunction

  wire [MAG_W:0] mag_sum = {1'b0, mag_mid} + {1'b0, mag_on};

  // --------------------------------------------------------------------------
  // Average, held on saturated pairs
  // --------------------------------------------------------------------------
  wire [LEVEL_W-1:0] mag_wide = {{(LEVEL_W - MAG_W - 1) {1'b0}}, mag_sum} >> 1;

  assign level_new = hold ? level : level - (level >> AVG_SHIFT) + mag_wide;

  // --------------------------------------------------------------------------
  // Twice the log2 of the average, half a bit of resolution
  // --------------------------------------------------------------------------
  // The half bit is set from a mantissa of 1.375, close enough to the square
  // root of two for a leakage set in powers of two.
  reg     [LOG_W-2:0] lead;
  reg                 half;
  integer             k;

  always @(*) begin
    lead = {(LOG_W - 1) {1'b0}};
    half = 1'b0;
    for (k = 3; k < LEVEL_W; k = k + 1) begin
      if (level[k]) begin
        lead = k[LOG_W-2:0];
        half = level[k-1] || (level[k-2] && level[k-3]);
      end
    end
  end

  wire [LOG_W-1:0] log2_power = {lead, half};
  wire below = (log2_power < LOG_REF);
  wire [LOG_W-1:0] deficit = LOG_REF - log2_power;

  assign leak_add = !below ? 3'd0 : (deficit > {{(LOG_W - 3) {1'b0}}, ADD_MAX}) ? ADD_MAX :
      deficit[2:0];

endmodule
