// ============================================================================
// sir_cic_integ.v : four carry-pipelined CIC integrators
// ============================================================================

module sir_cic_integ (
    clk,
    rst_n,
    clear,
    valid,
    x,
    y
);

  `include "sir_defs.vh"

  localparam integer ACC_W = SIR_CIC_ACC_W;
  localparam integer LOW_W = ACC_W / 2;
  localparam integer HIGH_W = ACC_W - LOW_W;
  localparam integer STAGES = 4;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [STAGES:0] valid;
  input wire [ACC_W-1:0] x;
  output wire [ACC_W-1:0] y;

  // ==========================================================================
  // Skewed accumulators
  // ==========================================================================
  // valid[d] marks the sample at depth d. Stage j adds its low half at depth
  // j-1 and its high half at depth j, so y holds the sum of stage 4 at
  // depth 4.
  reg  [ LOW_W-1:0] low_q    [1:STAGES];
  reg  [HIGH_W-1:0] high_q   [1:STAGES];
  reg               carry_q  [1:STAGES];
  reg  [HIGH_W-1:0] x_high_q;
  wire [ LOW_W-1:0] low_in   [1:STAGES];
  wire [HIGH_W-1:0] high_in  [1:STAGES];
  wire [   LOW_W:0] low_sum  [1:STAGES];
  wire [HIGH_W-1:0] high_sum [1:STAGES];

  genvar j;
  generate
    for (j = 1; j <= STAGES; j = j + 1) begin : g_stage
      if (j == 1) begin : g_first
        assign low_in[j]  = x[LOW_W-1:0];
        assign high_in[j] = x_high_q;
      end else begin : g_next
        assign low_in[j]  = low_q[j-1];
        assign high_in[j] = high_q[j-1];
      end

      assign low_sum[j]  = {1'b0, low_q[j]} + {1'b0, low_in[j]};
      assign high_sum[j] = high_q[j] + high_in[j] + {{(HIGH_W - 1) {1'b0}}, carry_q[j]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_q[j]   <= {LOW_W{1'b0}};
          high_q[j]  <= {HIGH_W{1'b0}};
          carry_q[j] <= 1'b0;
        end else if (clear) begin
          low_q[j]   <= {LOW_W{1'b0}};
          high_q[j]  <= {HIGH_W{1'b0}};
          carry_q[j] <= 1'b0;
        end else begin
          if (valid[j-1]) begin
            low_q[j]   <= low_sum[j][LOW_W-1:0];
            carry_q[j] <= low_sum[j][LOW_W];
          end
          if (valid[j]) begin
            high_q[j] <= high_sum[j];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (valid[0]) begin
      x_high_q <= x[ACC_W-1:LOW_W];
    end
  end

  assign y = {high_sum[STAGES], low_q[STAGES]};

endmodule
