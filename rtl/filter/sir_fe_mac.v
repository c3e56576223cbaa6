// ============================================================================
// sir_fe_mac.v : multiply, adder tree, round and saturate
// ============================================================================

module sir_fe_mac #(
    parameter integer TERMS = 5,
    parameter integer EXTRA = 0,
    parameter integer SHIFT = 15,
    parameter integer LANES = 2
) (
    clk,
    rst_n,
    engine_ready,
    engine_valid,
    in_valid,
    in_info,
    in_pre,
    in_coef,
    in_shadow,
    in_shadow_sel,
    in_extra,
    out_valid,
    out_info,
    out_data
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"
  `include "sir_fe_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire engine_ready;
  input wire engine_valid;
  input wire in_valid;
  input wire [SIR_FE_INFO_W-1:0] in_info;
  input wire [LANES*TERMS*SIR_FE_PRE_W-1:0] in_pre;
  input wire [TERMS*SIR_FE_COEF_W-1:0] in_coef;
  input wire [TERMS*SIR_FE_COEF_W-1:0] in_shadow;
  input wire in_shadow_sel;
  input wire [LANES*SIR_FE_ACC_W-1:0] in_extra;
  output wire out_valid;
  output wire [SIR_FE_INFO_W-1:0] out_info;
  output wire [LANES*SIR_SMP_W-1:0] out_data;

  function integer clog2;
    input integer value;
    integer v;
    begin
      v = value - 1;
      clog2 = 0;
      while (v > 0) begin
        clog2 = clog2 + 1;
        v = v >> 1;
      end
    end
  endfunction

  localparam integer LEAVES = TERMS + EXTRA;
  localparam integer LEVELS = clog2(LEAVES);
  localparam integer P = 1 << LEVELS;
  localparam integer DEPTH = LEVELS + 2;
  localparam integer PART_LEVELS = LEVELS < 3 ? LEVELS : 3;
  localparam integer PART_LEAVES = 1 << PART_LEVELS;
  localparam integer PARTS = P / PART_LEAVES;
  localparam integer COEF_W = SIR_FE_COEF_W;
  localparam signed [SIR_FE_ACC_W-1:0] ROUND = 1 <<< (SHIFT - 1);
  localparam signed [SIR_FE_ACC_W-1:0] SMP_MAX = (1 <<< (SIR_SMP_W - 1)) - 1;
  localparam signed [SIR_FE_ACC_W-1:0] SMP_MIN = -(1 <<< (SIR_SMP_W - 1));

  // engine step
  wire adv = engine_ready || !engine_valid;

  // ==========================================================================
  // Sideband pipeline
  // ==========================================================================
  reg [DEPTH-1:0] valid_q;
  reg [SIR_FE_INFO_W-1:0] info_q[0:DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {DEPTH{1'b0}};
    end else if (adv) begin
      valid_q <= {valid_q[DEPTH-2:0], in_valid};
    end
  end

  integer s;
  always @(posedge clk) begin
    if (adv) begin
      info_q[0] <= in_info;
      for (s = 1; s < DEPTH; s = s + 1) begin
        info_q[s] <= info_q[s-1];
      end
    end
  end

  assign out_valid = valid_q[DEPTH-1];
  assign out_info  = info_q[DEPTH-1];

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // Each lane sums its leaves in parts of at most 8 leaves, one subtree of
  // the full tree per part, so a part is laid out once and repeated.
  genvar lane, k, j;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [SIR_FE_ACC_W-1:0] part_sum[0:PARTS-1];
      reg signed [SIR_SMP_W-1:0] out_q;
      wire signed [SIR_FE_ACC_W-1:0] root;
      wire signed [SIR_FE_ACC_W-1:0] rounded = root + ROUND;
      wire signed [SIR_FE_ACC_W-1:0] scaled = rounded >>> SHIFT;

      // parts, padded past the last product
      for (k = 0; k < PARTS; k = k + 1) begin : g_part
        localparam integer FIRST = k * PART_LEAVES;
        localparam integer LAST = FIRST + PART_LEAVES;
        localparam integer PART_TERMS = TERMS <= FIRST ? 0
            : TERMS - FIRST >= PART_LEAVES ? PART_LEAVES : TERMS - FIRST;
        localparam integer PART_EXTRA = (EXTRA != 0 && TERMS >= FIRST && TERMS < LAST) ? 1 : 0;
        wire [PART_LEAVES*SIR_FE_PRE_W-1:0] part_pre;
        wire [PART_LEAVES*COEF_W-1:0] part_coef;
        wire [PART_LEAVES*COEF_W-1:0] part_shadow;

        for (j = 0; j < PART_LEAVES; j = j + 1) begin : g_leaf
          if (j < PART_TERMS) begin : g_term
            assign part_pre[j*SIR_FE_PRE_W+:SIR_FE_PRE_W] =
                in_pre[(lane*TERMS+FIRST+j)*SIR_FE_PRE_W+:SIR_FE_PRE_W];
            assign part_coef[j*COEF_W+:COEF_W] = in_coef[(FIRST+j)*COEF_W+:COEF_W];
            assign part_shadow[j*COEF_W+:COEF_W] = in_shadow[(FIRST+j)*COEF_W+:COEF_W];
          end else begin : g_pad
            assign part_pre[j*SIR_FE_PRE_W+:SIR_FE_PRE_W] = {SIR_FE_PRE_W{1'b0}};
            assign part_coef[j*COEF_W+:COEF_W] = {COEF_W{1'b0}};
            assign part_shadow[j*COEF_W+:COEF_W] = {COEF_W{1'b0}};
          end
        end

        sir_fe_mac_part #(
            .LEVELS(PART_LEVELS),
            .TERMS (PART_TERMS),
            .EXTRA (PART_EXTRA)
        ) u_part (
            .clk          (clk),
            .engine_ready (engine_ready),
            .engine_valid (engine_valid),
            .in_pre       (part_pre),
            .in_coef      (part_coef),
            .in_shadow    (part_shadow),
            .in_shadow_sel(in_shadow_sel),
            .in_extra     (in_extra[lane*SIR_FE_ACC_W+:SIR_FE_ACC_W]),
            .out_sum      (part_sum[k])
        );
      end

      // upper levels of the tree, one level per stage
      if (PARTS == 1) begin : g_one_part
        assign root = part_sum[0];
      end else begin : g_upper
        reg signed [SIR_FE_ACC_W-1:0] node_q[1:PARTS-1];
        for (j = 1; j < PARTS; j = j + 1) begin : g_node
          if (2 * j < PARTS) begin : g_inner
            always @(posedge clk) begin
              if (adv) begin
                node_q[j] <= node_q[2*j] + node_q[2*j+1];
              end
            end
          end else begin : g_base
            always @(posedge clk) begin
              if (adv) begin
                node_q[j] <= part_sum[2*j-PARTS] + part_sum[2*j+1-PARTS];
              end
            end
          end
        end
        assign root = node_q[1];
      end

      // round half up and saturate
      always @(posedge clk) begin
        if (adv) begin
          if (scaled > SMP_MAX) begin
            out_q <= SMP_MAX[SIR_SMP_W-1:0];
          end else if (scaled < SMP_MIN) begin
            out_q <= SMP_MIN[SIR_SMP_W-1:0];
          end else begin
            out_q <= scaled[SIR_SMP_W-1:0];
          end
        end
      end

      assign out_data[lane*SIR_SMP_W+:SIR_SMP_W] = out_q;
    end
  endgenerate

endmodule
