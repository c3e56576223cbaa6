// ============================================================================
// sir_eq_tapupd.v : tap update with step shift and leakage
// ============================================================================

module sir_eq_tapupd (
    input  wire            clk,
    input  wire            in_first,
    input  wire [8*48-1:0] taps,
    input  wire [8*32-1:0] regressor,
    input  wire [    31:0] err,
    input  wire [     3:0] step_shift,
    input  wire [     4:0] leak_shift,
    input  wire            enable,
    output wire [8*48-1:0] taps_new
);

  // Like the filter, taps 0 to 3 are handled in the first clock after an
  // input (in_first set) and taps 4 to 7 one clock later. The new taps are
  // complete five clocks after in_first.
  localparam integer NHALF = 4;
  localparam integer GRAD_SHIFT = 4;  // e*conj(x) at 2^24 per unit to taps at 2^20

  // --------------------------------------------------------------------------
  // Control, held for both halves
  // --------------------------------------------------------------------------
  reg [4:0] shift_s2;
  reg [4:0] shift_s3;
  reg [4:0] leak_s2;
  reg       enable_s2;
  reg       enable_s3;
  reg       enable_s4;

  always @(posedge clk) begin
    if (in_first) begin
      shift_s2  <= {1'b0, step_shift} + GRAD_SHIFT[4:0];
      leak_s2   <= leak_shift;
      enable_s2 <= enable;
    end
    shift_s3  <= shift_s2;
    enable_s3 <= enable_s2;
    enable_s4 <= enable_s3;
  end

  wire [4*48-1:0] taps_half = in_first ? taps[4*48-1:0] : taps[8*48-1:4*48];
  wire [4*32-1:0] regressor_half = in_first ? regressor[4*32-1:0] : regressor[8*32-1:4*32];
  wire [4*48-1:0] half_new;

  genvar g;

  generate
    for (g = 0; g < NHALF; g = g + 1) begin : g_tap
      sir_eq_tapupd_slot u_slot (
          .clk      (clk),
          .err      (err),
          .x        (regressor_half[g*32+:32]),
          .w        (taps_half[g*48+:48]),
          .shift_s2 (shift_s2),
          .shift_s3 (shift_s3),
          .leak_s2  (leak_s2),
          .enable_s4(enable_s4),
          .w_new    (half_new[g*48+:48])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // First half held one clock to meet the second
  // --------------------------------------------------------------------------
  reg [4*48-1:0] first_new;

  always @(posedge clk) begin
    first_new <= half_new;
  end

  assign taps_new = {half_new, first_new};

endmodule
