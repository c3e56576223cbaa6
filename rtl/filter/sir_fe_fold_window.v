// ============================================================================
// sir_fe_fold_window.v : filter delay line with context swap
// ============================================================================

module sir_fe_fold_window #(
    parameter integer N = 9
) (
    clk,
    step,
    swap_sel,
    in_data,
    ctx_shadow,
    win
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"

  localparam integer CTX_W = (N - 1) * SIR_FE_CPX_W;

  input wire clk;
  input wire step;
  input wire swap_sel;
  input wire [SIR_FE_CPX_W-1:0] in_data;
  input wire [CTX_W-1:0] ctx_shadow;
  output wire [N*SIR_FE_CPX_W-1:0] win;

  reg [N*SIR_FE_CPX_W-1:0] win_q;

  always @(posedge clk) begin
    if (step) begin
      win_q <= {swap_sel ? ctx_shadow : win_q[CTX_W-1:0], in_data};
    end
  end

  assign win = win_q;

endmodule
