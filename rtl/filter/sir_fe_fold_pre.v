// ============================================================================
// sir_fe_fold_pre.v : tap-pair pre-add of one filter lane
// ============================================================================

module sir_fe_fold_pre #(
    parameter integer N = 9
) (
    clk,
    engine_ready,
    engine_valid,
    smp,
    pre
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"

  localparam integer U = (N + 1) / 2;

  input wire clk;
  input wire engine_ready;
  input wire engine_valid;
  input wire [N*SIR_SMP_W-1:0] smp;
  output wire [U*SIR_FE_PRE_W-1:0] pre;

  reg [U*SIR_FE_PRE_W-1:0] pre_q;

  // engine step
  wire adv = engine_ready || !engine_valid;

  // the centre tap of an odd filter has no partner
  integer u;
  always @(posedge clk) begin
    if (adv) begin
      for (u = 0; u < U; u = u + 1) begin
        if (u == N - 1 - u) begin
          pre_q[u*SIR_FE_PRE_W+:SIR_FE_PRE_W] <= {
            smp[u*SIR_SMP_W+SIR_SMP_W-1], smp[u*SIR_SMP_W+:SIR_SMP_W]
          };
        end else begin
          pre_q[u*SIR_FE_PRE_W+:SIR_FE_PRE_W] <=
              {smp[u*SIR_SMP_W+SIR_SMP_W-1], smp[u*SIR_SMP_W+:SIR_SMP_W]} +
              {smp[(N-1-u)*SIR_SMP_W+SIR_SMP_W-1], smp[(N-1-u)*SIR_SMP_W+:SIR_SMP_W]};
        end
      end
    end
  end

  assign pre = pre_q;

endmodule
