// ============================================================================
// sir_eq_read.v : context of an accepted pair for stage 1
// ============================================================================

module sir_eq_read (
    input  wire             clk,
    input  wire             load,
    input  wire [      1:0] count,
    input  wire [     63:0] pair,
    input  wire             sat,
    input  wire [12*64-1:0] hist_pairs_rd,
    input  wire [     11:0] hist_sat_rd,
    input  wire [     21:0] level_rd,
    input  wire [     21:0] out_tag_rd,
    input  wire [ 8*48-1:0] taps_rd,
    input  wire [      2:0] settle_rd,
    input  wire [      2:0] offset_rd,
    input  wire [      6:0] flag_rd,
    input  wire [    160:0] errw_rd,
    input  wire [      3:0] cma_step,
    input  wire [      3:0] lms_step,
    input  wire [      3:0] leak_cfg,
    output reg  [ 8*48-1:0] taps,
    output reg  [      2:0] settle,
    output reg  [      2:0] offset,
    output reg  [      6:0] flag,
    output reg  [ 4*64-1:0] window,
    output reg  [ 4*64-1:0] regressor,
    output reg              update,
    output reg  [     21:0] level_new,
    output reg  [     21:0] out_tag,
    output reg  [    160:0] errw,
    output reg  [      3:0] step,
    output reg  [      4:0] leak
);

  // The words enter as read in stage 0, with count the carrier's inputs
  // since restart, and the outputs are loaded for stage 1 while load is set.
  // out_tag is the low part of the tag of pair n-3, which is output s.
  localparam integer NTAP = 8;
  localparam integer TAP_W = 24;
  localparam integer TAPS_W = NTAP * 2 * TAP_W;
  localparam integer NPAIR = 12;
  localparam integer PAIR_W = 64;
  localparam integer SMP2_W = 32;
  localparam integer CNT_W = 2;
  localparam integer SETTLE_W = 3;
  localparam integer OFFSET_W = 3;
  localparam integer FLAG_W = 7;
  localparam integer LEVEL_W = 22;
  localparam integer OUT_TAG_W = 22;
  localparam integer ERRW_W = 161;
  localparam integer ERRW_DD = ERRW_W - 1;  // mode of the pending error
  localparam integer CENTRE = 3;
  localparam [TAP_W-1:0] TAP_ONE = 24'h10_0000;
  localparam [CNT_W-1:0] CNT_STEADY = 2'd3;
  localparam [OFFSET_W-1:0] OFFSET_MIN = -3'sd3;
  localparam integer WINDOW_BASE = NPAIR - 4;  // pair index of the oldest window pair at offset 0
  localparam integer REGRESSOR_BASE = NPAIR - 9;

  // --------------------------------------------------------------------------
  // Defaults after a restart
  // --------------------------------------------------------------------------
  // unit centre tap, empty history
  wire [TAPS_W-1:0] taps_default = {
    {(TAPS_W - CENTRE * 2 * TAP_W - TAP_W) {1'b0}}, TAP_ONE, {(CENTRE * 2 * TAP_W) {1'b0}}
  };
  wire fresh = (count == {CNT_W{1'b0}});
  wire emit = (count == CNT_STEADY);
  wire [TAPS_W-1:0] taps_s0 = fresh ? taps_default : taps_rd;
  wire [SETTLE_W-1:0] settle_s0 = fresh ? {SETTLE_W{1'b0}} : settle_rd;
  wire [OFFSET_W-1:0] offset_s0 = fresh ? {OFFSET_W{1'b0}} : offset_rd;
  wire [FLAG_W-1:0] flag_s0 = fresh ? {FLAG_W{1'b0}} : flag_rd;
  wire [LEVEL_W-1:0] level_s0 = fresh ? {LEVEL_W{1'b0}} : level_rd;
  wire [OUT_TAG_W-1:0] out_tag_s0 = fresh ? {OUT_TAG_W{1'b0}} : out_tag_rd;
  wire [ERRW_W-1:0] errw_s0 = fresh ? {ERRW_W{1'b0}} : errw_rd;

  // --------------------------------------------------------------------------
  // Window and regressor at the carrier's offset
  // --------------------------------------------------------------------------
  // Output s = n - 3 is filtered from pairs s-1+o to s+2+o and the update
  // uses the pairs of output s-5, s-6+o to s-3+o. Pair n sits at index
  // NPAIR, the oldest kept pair at index 0.
  wire [(NPAIR+1)*PAIR_W-1:0] pairs_s0 = {pair, hist_pairs_rd};
  wire [OFFSET_W-1:0] offset_index_s0 = offset_s0 - OFFSET_MIN;

  reg [4*PAIR_W-1:0] window_s0;
  reg [4*PAIR_W-1:0] regressor_s0;
  reg [NPAIR:0] sat_span_s0;

  always @(*) begin
    case (offset_index_s0)
      3'd0: begin
        window_s0    = pairs_s0[(WINDOW_BASE-3)*PAIR_W+:4*PAIR_W];
        regressor_s0 = pairs_s0[(REGRESSOR_BASE-3)*PAIR_W+:4*PAIR_W];
        sat_span_s0  = {sat, hist_sat_rd};
      end
      3'd1: begin
        window_s0    = pairs_s0[(WINDOW_BASE-2)*PAIR_W+:4*PAIR_W];
        regressor_s0 = pairs_s0[(REGRESSOR_BASE-2)*PAIR_W+:4*PAIR_W];
        sat_span_s0  = {sat, hist_sat_rd[NPAIR-1:1], 1'b0};
      end
      3'd2: begin
        window_s0    = pairs_s0[(WINDOW_BASE-1)*PAIR_W+:4*PAIR_W];
        regressor_s0 = pairs_s0[(REGRESSOR_BASE-1)*PAIR_W+:4*PAIR_W];
        sat_span_s0  = {sat, hist_sat_rd[NPAIR-1:2], 2'b00};
      end
      3'd4: begin
        window_s0    = pairs_s0[(WINDOW_BASE+1)*PAIR_W+:4*PAIR_W];
        regressor_s0 = pairs_s0[(REGRESSOR_BASE+1)*PAIR_W+:4*PAIR_W];
        sat_span_s0  = {sat, hist_sat_rd[NPAIR-1:4], 4'b0000};
      end
      default: begin
        window_s0    = pairs_s0[WINDOW_BASE*PAIR_W+:4*PAIR_W];
        regressor_s0 = pairs_s0[REGRESSOR_BASE*PAIR_W+:4*PAIR_W];
        sat_span_s0  = {sat, hist_sat_rd[NPAIR-1:3], 3'b000};
      end
    endcase
  end

  // The pairs are selected from the history as read. A fresh carrier is at
  // offset 0 with an empty history, so its window and regressor are cleared
  // after the selection, and it makes no update.
  wire [4*PAIR_W-1:0] window_clear_s0 = fresh ? {(4 * PAIR_W) {1'b0}} : window_s0;
  wire [4*PAIR_W-1:0] regressor_clear_s0 = fresh ? {(4 * PAIR_W) {1'b0}} : regressor_s0;
  wire update_s0 = emit && (sat_span_s0 == {(NPAIR + 1) {1'b0}}) && (settle_s0 == {SETTLE_W{1'b0}});

  // --------------------------------------------------------------------------
  // Input level
  // --------------------------------------------------------------------------
  wire [LEVEL_W-1:0] level_new_s0;
  wire [2:0] leak_add_s0;

  sir_eq_level u_level (
      .mid      (pair[0+:SMP2_W]),
      .on       (pair[SMP2_W+:SMP2_W]),
      .hold     (sat),
      .level    (level_s0),
      .level_new(level_new_s0),
      .leak_add (leak_add_s0)
  );

  // --------------------------------------------------------------------------
  // Step sizes
  // --------------------------------------------------------------------------
  wire pending_dd_s0 = errw_s0[ERRW_DD];
  wire [3:0] step_s0 = pending_dd_s0 ? lms_step : cma_step;

  // An LMS step acts in proportion to the input power and the leakage does
  // not, so below an on-time rms of about 4096 an LMS update leaks one step
  // less per halving of the power. The gain deficit is then the same at
  // every level. CMA updates keep the set leakage.
  wire leak_scaled_s0 = pending_dd_s0 && (leak_cfg != 4'd0);
  wire [4:0] leak_s0 = {1'b0, leak_cfg} + (leak_scaled_s0 ? {2'b00, leak_add_s0} : 5'd0);

  // --------------------------------------------------------------------------
  // Stage 1 registers
  // --------------------------------------------------------------------------
  // held until the next input, the shared multipliers use them for two clocks
  always @(posedge clk) begin
    if (load) begin
      taps      <= taps_s0;
      settle    <= settle_s0;
      offset    <= offset_s0;
      flag      <= flag_s0;
      window    <= window_clear_s0;
      regressor <= regressor_clear_s0;
      update    <= update_s0;
      level_new <= level_new_s0;
      out_tag   <= out_tag_s0;
      errw      <= errw_s0;
      step      <= step_s0;
      leak      <= leak_s0;
    end
  end

endmodule
