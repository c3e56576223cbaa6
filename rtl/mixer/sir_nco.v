// ============================================================================
// sir_nco.v : one carrier NCO with steering offset
// ============================================================================

module sir_nco (
    clk,
    rst_n,
    clear,
    steer_ret,
    steer_off,
    steer_clr,
    ret_delta,
    off_delta,
    freq,
    valid_s0,
    nco_retune_s3,
    nco_cos_s3,
    nco_sin_s3,
    nco_offset
);

  // verilator lint_off UNUSEDPARAM
  `include "sir_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer TABLE_ADDR_W = 10;
  localparam integer TABLE_MAG_W = 15;
  localparam integer COS_W = TABLE_MAG_W + 1;
  localparam integer PHASE_MSB = SIR_NCO_W - 1;
  localparam integer INDEX_LSB = SIR_NCO_W - 2 - TABLE_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire steer_ret;
  input wire steer_off;
  input wire steer_clr;
  input wire [SIR_NCO_W-1:0] ret_delta;
  input wire [SIR_NCO_W-1:0] off_delta;
  input wire [SIR_NCO_W-1:0] freq;
  input wire valid_s0;
  output reg nco_retune_s3;
  output reg signed [COS_W-1:0] nco_cos_s3;
  output reg signed [COS_W-1:0] nco_sin_s3;
  output wire [SIR_NCO_W-1:0] nco_offset;

  // ==========================================================================
  // Steering offset
  // ==========================================================================
  reg [SIR_NCO_W-1:0] offset_q;
  reg pending_q;

  wire [SIR_NCO_W-1:0] ret_term = steer_ret ? ret_delta : {SIR_NCO_W{1'b0}};
  wire [SIR_NCO_W-1:0] off_term = steer_off ? off_delta : {SIR_NCO_W{1'b0}};

  // 3:2 compression ahead of the single carry-propagate adder
  wire [SIR_NCO_W-1:0] offset_sum = offset_q ^ ret_term ^ off_term;
  wire [SIR_NCO_W-2:0] offset_carry = (offset_q[SIR_NCO_W-2:0] & ret_term[SIR_NCO_W-2:0]) |
      (offset_q[SIR_NCO_W-2:0] & off_term[SIR_NCO_W-2:0]) |
      (ret_term[SIR_NCO_W-2:0] & off_term[SIR_NCO_W-2:0]);
  wire [SIR_NCO_W-1:0] offset_next = offset_sum + {offset_carry, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= {SIR_NCO_W{1'b0}};
    end else if (clear || steer_clr) begin
      offset_q <= {SIR_NCO_W{1'b0}};
    end else begin
      offset_q <= offset_next;
    end
  end

  // A marker set in the clock that a sample consumes the old one is kept for
  // the next sample, so back-to-back retunes are never lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (clear) begin
      pending_q <= 1'b0;
    end else if (steer_ret || steer_clr) begin
      pending_q <= 1'b1;
    end else if (valid_s0) begin
      pending_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Phase accumulator
  // ==========================================================================
  reg [SIR_NCO_W-1:0] phase_q;
  reg [PHASE_MSB:INDEX_LSB] phase_s1;
  reg retune_s1;

  wire [SIR_NCO_W-1:0] step_sum = phase_q ^ freq ^ offset_q;
  wire [SIR_NCO_W-2:0] step_carry = (phase_q[SIR_NCO_W-2:0] & freq[SIR_NCO_W-2:0]) |
      (phase_q[SIR_NCO_W-2:0] & offset_q[SIR_NCO_W-2:0]) |
      (freq[SIR_NCO_W-2:0] & offset_q[SIR_NCO_W-2:0]);
  wire [SIR_NCO_W-1:0] phase_next = step_sum + {step_carry, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {SIR_NCO_W{1'b0}};
    end else if (clear) begin
      phase_q <= {SIR_NCO_W{1'b0}};
    end else if (valid_s0) begin
      phase_q <= phase_next;
    end
  end

  always @(posedge clk) begin
    phase_s1  <= phase_q[PHASE_MSB:INDEX_LSB];
    retune_s1 <= valid_s0 & pending_q;
  end

  // ==========================================================================
  // Quarter-wave lookup
  // ==========================================================================
  wire [             1:0] quadrant_s1 = phase_s1[PHASE_MSB-:2];
  wire [TABLE_ADDR_W-1:0] index_s1 = phase_s1[INDEX_LSB+:TABLE_ADDR_W];
  wire [TABLE_ADDR_W-1:0] sin_addr_s1 = quadrant_s1[0] ? ~index_s1 : index_s1;
  wire [TABLE_ADDR_W-1:0] cos_addr_s1 = quadrant_s1[0] ? index_s1 : ~index_s1;
  wire [ TABLE_MAG_W-1:0] sin_mag_s2;
  wire [ TABLE_MAG_W-1:0] cos_mag_s2;
  reg                     sin_neg_s2;
  reg                     cos_neg_s2;
  reg                     retune_s2;

  sir_nco_table u_sin_table (
      .clk (clk),
      .addr(sin_addr_s1),
      .data(sin_mag_s2)
  );

  sir_nco_table u_cos_table (
      .clk (clk),
      .addr(cos_addr_s1),
      .data(cos_mag_s2)
  );

  always @(posedge clk) begin
    sin_neg_s2 <= quadrant_s1[1];
    cos_neg_s2 <= quadrant_s1[1] ^ quadrant_s1[0];
    retune_s2  <= retune_s1;
  end

  // ==========================================================================
  // Sign
  // ==========================================================================
  wire signed [COS_W-1:0] sin_pos_s2 = $signed({1'b0, sin_mag_s2});
  wire signed [COS_W-1:0] cos_pos_s2 = $signed({1'b0, cos_mag_s2});

  always @(posedge clk) begin
    nco_sin_s3    <= sin_neg_s2 ? -sin_pos_s2 : sin_pos_s2;
    nco_cos_s3    <= cos_neg_s2 ? -cos_pos_s2 : cos_pos_s2;
    nco_retune_s3 <= retune_s2;
  end

  assign nco_offset = offset_q;

endmodule
