// ============================================================================
// sir_fe_fold_window.v : filter delay line with context swap
// ============================================================================

module sir_fe_fold_window #(
    parameter integer N = 9
) (
    clk,
    engine_ready,
    engine_valid,
    in_valid,
    in_car,
    in_gen,
    own_valid,
    own_car,
    own_gen,
    in_data,
    ctx_shadow,
    win
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"

  localparam integer CTX_W = (N - 1) * SIR_FE_CPX_W;

  input wire clk;
  input wire engine_ready;
  input wire engine_valid;
  input wire in_valid;
  input wire [SIR_CAR_W-1:0] in_car;
  input wire [SIR_GEN_W-1:0] in_gen;
  input wire own_valid;
  input wire [SIR_CAR_W-1:0] own_car;
  input wire [SIR_GEN_W-1:0] own_gen;
  input wire [SIR_FE_CPX_W-1:0] in_data;
  input wire [CTX_W-1:0] ctx_shadow;
  output wire [N*SIR_FE_CPX_W-1:0] win;

  reg [N*SIR_FE_CPX_W-1:0] win_q;

  // step and context swap, formed as in the fold
  wire adv = engine_ready || !engine_valid;
  wire step = adv && in_valid;
  wire swap_sel = !own_valid || (own_car != in_car) || (own_gen != in_gen);

  always @(posedge clk) begin
    if (step) begin
      win_q <= {swap_sel ? ctx_shadow : win_q[CTX_W-1:0], in_data};
    end
  end

  assign win = win_q;

endmodule
