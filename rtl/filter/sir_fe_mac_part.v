// ============================================================================
// sir_fe_mac_part.v : products and adder subtree of one lane
// ============================================================================

module sir_fe_mac_part #(
    parameter integer LEVELS = 3,
    parameter integer TERMS  = 8,
    parameter integer EXTRA  = 0
) (
    clk,
    engine_ready,
    engine_valid,
    in_pre,
    in_coef,
    in_shadow,
    in_shadow_sel,
    in_extra,
    out_sum
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"
  `include "sir_fe_tables.vh"

  localparam integer LEAVES = 1 << LEVELS;
  localparam integer COEF_W = SIR_FE_COEF_W;

  input wire clk;
  input wire engine_ready;
  input wire engine_valid;
  input wire [LEAVES*SIR_FE_PRE_W-1:0] in_pre;
  input wire [LEAVES*COEF_W-1:0] in_coef;
  input wire [LEAVES*COEF_W-1:0] in_shadow;
  input wire in_shadow_sel;
  input wire [SIR_FE_ACC_W-1:0] in_extra;
  output wire [SIR_FE_ACC_W-1:0] out_sum;

  reg signed [SIR_FE_ACC_W-1:0] node_q[1:2*LEAVES-1];

  // engine step
  wire adv = engine_ready || !engine_valid;

  // ==========================================================================
  // Products and padding leaves
  // ==========================================================================
  genvar j;
  generate
    for (j = 0; j < LEAVES; j = j + 1) begin : g_leaf
      if (j < TERMS) begin : g_prod
        wire signed [SIR_FE_PRE_W-1:0] pre = in_pre[j*SIR_FE_PRE_W+:SIR_FE_PRE_W];
        // a set switched in this clock comes from the shadow
        wire signed [COEF_W-1:0] coef = in_shadow_sel ? in_shadow[j*COEF_W+:COEF_W]
            : in_coef[j*COEF_W+:COEF_W];
        always @(posedge clk) begin
          if (adv) begin
            node_q[LEAVES+j] <= pre * coef;
          end
        end
      end else if (j == TERMS && EXTRA != 0) begin : g_extra
        wire unused_pre = ^{
          in_pre[j*SIR_FE_PRE_W+:SIR_FE_PRE_W],
          in_coef[j*COEF_W+:COEF_W],
          in_shadow[j*COEF_W+:COEF_W]
        };
        always @(posedge clk) begin
          if (adv) begin
            node_q[LEAVES+j] <= in_extra;
          end
        end
      end else begin : g_pad
        wire unused_pre = ^{
          in_pre[j*SIR_FE_PRE_W+:SIR_FE_PRE_W],
          in_coef[j*COEF_W+:COEF_W],
          in_shadow[j*COEF_W+:COEF_W]
        };
        always @(posedge clk) begin
          node_q[LEAVES+j] <= {SIR_FE_ACC_W{1'b0}};
        end
      end
    end

    if (EXTRA == 0 || TERMS >= LEAVES) begin : g_no_extra
      wire unused_extra = ^in_extra;
    end

    if (TERMS == 0) begin : g_no_terms
      wire unused_sel = in_shadow_sel;
    end
  endgenerate

  // ==========================================================================
  // Adder subtree, one level per stage
  // ==========================================================================
  generate
    for (j = 1; j < LEAVES; j = j + 1) begin : g_node
      always @(posedge clk) begin
        if (adv) begin
          node_q[j] <= node_q[2*j] + node_q[2*j+1];
        end
      end
    end
  endgenerate

  assign out_sum = node_q[1];

endmodule
