// ============================================================================
// sir_rf_plan.v : pipelined channel-plan check
// ============================================================================

module sir_rf_plan (
    clk,
    rst_n,
    start,
    start_car,
    start_word,
    act_word,
    commit,
    done,
    ok,
    refused_rate,
    refused_symrate,
    refused_credit,
    refused_range
);

  `include "sir_defs.vh"
  `include "sir_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [SIR_CAR_W-1:0] start_car;
  input wire [31:0] start_word;
  input wire [(SIR_NCAR * 32) - 1:0] act_word;
  input wire commit;
  output reg done;
  output reg ok;
  output reg refused_rate;
  output reg refused_symrate;
  output reg refused_credit;
  output reg refused_range;

  localparam integer NC = SIR_NCAR;
  localparam integer ENTRY_W = SIR_RF_RATE_FRAC_W;
  localparam integer CRED_W = SIR_RF_CFG_CREDIT_W;
  localparam integer SUM_W = ENTRY_W + 4;
  localparam integer CSUM_W = CRED_W + 4;
  localparam integer INV_W = SIR_RF_SYM_INV_W;
  localparam integer SYM_W = SIR_RF_SYM_ENTRY_W;
  localparam integer SSUM_W = SYM_W + 4;
  localparam integer PROD_W = INV_W + SYM_W;

  // --------------------------------------------------------------------------
  // Stage 1: candidate fields and table look-up
  // --------------------------------------------------------------------------
  reg  [SIR_CAR_W-1:0] car_s1;
  reg  [   CRED_W-1:0] credit_s1;
  reg  [  ENTRY_W-1:0] entry_s1;
  reg  [    INV_W-1:0] inv_ratio_s1;
  reg  [    INV_W-1:0] inv_sps_s1;
  reg                  range_bad_s1;
  reg  [          4:1] valid_q;

  wire [          7:0] start_ratio = start_word[SIR_RF_CFG_RATIO_LSB+:SIR_RF_CFG_RATIO_W];
  wire [   CRED_W-1:0] start_credit = start_word[SIR_RF_CFG_CREDIT_LSB+:CRED_W];
  wire                 start_en = start_word[SIR_RF_CFG_ENABLE];
  wire [          7:0] start_spsfrac = start_word[SIR_RF_CFG_SPSFRAC_LSB+:SIR_RF_CFG_SPSFRAC_W];
  wire [  ENTRY_W-1:0] start_entry;
  wire [    INV_W-1:0] start_inv_ratio;
  wire [    INV_W-1:0] start_inv_sps;

  sir_rf_rate_rom u_rate_rom (
      .ratio  (start_ratio),
      .entry  (start_entry),
      .inverse(start_inv_ratio)
  );

  sir_rf_sps_rom u_sps_rom (
      .spsfrac(start_spsfrac),
      .inverse(start_inv_sps)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 4'd0;
    end else begin
      valid_q <= {valid_q[3:1], start};
    end
  end

  always @(posedge clk) begin
    if (start) begin
      car_s1 <= start_car;
      credit_s1 <= start_en ? start_credit : {CRED_W{1'b0}};
      entry_s1 <= start_en ? start_entry : {ENTRY_W{1'b0}};
      inv_ratio_s1 <= start_en ? start_inv_ratio : {INV_W{1'b0}};
      inv_sps_s1 <= start_inv_sps;
      range_bad_s1 <= start_en &&
          ((start_ratio < SIR_RF_RATIO_MIN[7:0]) || (start_ratio > SIR_RF_RATIO_MAX[7:0]) ||
           (start_credit == {CRED_W{1'b0}}));
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2 and 3: candidate symbol weight
  // --------------------------------------------------------------------------
  // The candidate joins the symbol-rate tree at its third level, after its
  // product and rounding stages, so the verdict keeps the clock of the
  // sample-rate rule. Both table entries are at most 2^19, so the product
  // fits in 39 bits.
  reg  [PROD_W-1:0] sym_prod_s2;
  reg  [ SYM_W-1:0] sym_cand_s3;

  wire              sym_round_up = |sym_prod_s2[INV_W-1:0];

  always @(posedge clk) begin
    sym_prod_s2 <= {{(PROD_W - INV_W) {1'b0}}, inv_ratio_s1} *
        {{(PROD_W - INV_W) {1'b0}}, inv_sps_s1};
    sym_cand_s3 <= sym_prod_s2[INV_W+:SYM_W] + {{(SYM_W - 1) {1'b0}}, sym_round_up};
  end

  // --------------------------------------------------------------------------
  // Active entries
  // --------------------------------------------------------------------------
  reg [NC*ENTRY_W-1:0] act_entry_q;
  reg [NC*SYM_W-1:0] act_sym_q;
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_entry_q <= {(NC * ENTRY_W) {1'b0}};
      act_sym_q   <= {(NC * SYM_W) {1'b0}};
    end else if (commit) begin
      act_entry_q[car_s1*ENTRY_W+:ENTRY_W] <= entry_s1;
      act_sym_q[car_s1*SYM_W+:SYM_W]       <= sym_cand_s3;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2 to 5: adder trees
  // --------------------------------------------------------------------------
  reg [  SUM_W-1:0] rate_l1_q    [   0:7];
  reg [ CSUM_W-1:0] cred_l1_q    [   0:7];
  reg [  SUM_W-1:0] rate_l2_q    [   0:3];
  reg [ CSUM_W-1:0] cred_l2_q    [   0:3];
  reg [  SUM_W-1:0] rate_l3_q    [   0:1];
  reg [ CSUM_W-1:0] cred_l3_q    [   0:1];
  reg [ SSUM_W-1:0] sym_l1_q     [   0:7];
  reg [ SSUM_W-1:0] sym_l2_q     [   0:3];
  reg [ SSUM_W-1:0] sym_l3_q     [   0:1];
  reg               range_bad_s2;
  reg               range_bad_s3;
  reg               range_bad_s4;

  reg [ENTRY_W-1:0] rate_leaf    [0:NC-1];
  reg [ CRED_W-1:0] cred_leaf    [0:NC-1];
  reg [  SYM_W-1:0] sym_leaf     [0:NC-1];

  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      if (c[SIR_CAR_W-1:0] == car_s1) begin
        rate_leaf[c] = entry_s1;
        cred_leaf[c] = credit_s1;
        sym_leaf[c]  = {SYM_W{1'b0}};
      end else begin
        rate_leaf[c] = act_entry_q[c*ENTRY_W+:ENTRY_W];
        sym_leaf[c] = act_sym_q[c*SYM_W+:SYM_W];
        cred_leaf[c] = act_word[c*32+SIR_RF_CFG_ENABLE] ?
            act_word[c*32+SIR_RF_CFG_CREDIT_LSB+:CRED_W] : {CRED_W{1'b0}};
      end
    end
  end

  integer t;

  always @(posedge clk) begin
    for (t = 0; t < 8; t = t + 1) begin
      rate_l1_q[t] <= {4'd0, rate_leaf[2*t]} + {4'd0, rate_leaf[2*t+1]};
      cred_l1_q[t] <= {4'd0, cred_leaf[2*t]} + {4'd0, cred_leaf[2*t+1]};
      sym_l1_q[t]  <= {4'd0, sym_leaf[2*t]} + {4'd0, sym_leaf[2*t+1]};
    end
    for (t = 0; t < 4; t = t + 1) begin
      rate_l2_q[t] <= rate_l1_q[2*t] + rate_l1_q[2*t+1];
      cred_l2_q[t] <= cred_l1_q[2*t] + cred_l1_q[2*t+1];
      sym_l2_q[t]  <= sym_l1_q[2*t] + sym_l1_q[2*t+1];
    end
    for (t = 0; t < 2; t = t + 1) begin
      rate_l3_q[t] <= rate_l2_q[2*t] + rate_l2_q[2*t+1];
      cred_l3_q[t] <= cred_l2_q[2*t] + cred_l2_q[2*t+1];
    end
    sym_l3_q[0]  <= sym_l2_q[0] + sym_l2_q[1];
    sym_l3_q[1]  <= sym_l2_q[2] + sym_l2_q[3] + {4'd0, sym_cand_s3};
    range_bad_s2 <= range_bad_s1;
    range_bad_s3 <= range_bad_s2;
    range_bad_s4 <= range_bad_s3;
  end

  wire [ SUM_W-1:0] rate_sum = rate_l3_q[0] + rate_l3_q[1];
  wire [CSUM_W-1:0] cred_sum = cred_l3_q[0] + cred_l3_q[1];
  wire              rate_bad = rate_sum > SIR_RF_RATE_LIMIT[SUM_W-1:0];
  wire [SSUM_W-1:0] sym_sum = sym_l3_q[0] + sym_l3_q[1];
  wire              cred_bad = cred_sum > SIR_OB_PAGES[CSUM_W-1:0];
  wire              sym_bad = sym_sum > SIR_RF_SYM_LIMIT[SSUM_W-1:0];

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done            <= 1'b0;
      ok              <= 1'b0;
      refused_rate    <= 1'b0;
      refused_symrate <= 1'b0;
      refused_credit  <= 1'b0;
      refused_range   <= 1'b0;
    end else begin
      done <= valid_q[4];
      if (valid_q[4]) begin
        ok              <= !(rate_bad || sym_bad || cred_bad || range_bad_s4);
        refused_rate    <= rate_bad;
        refused_symrate <= sym_bad;
        refused_credit  <= cred_bad;
        refused_range   <= range_bad_s4;
      end
    end
  end

endmodule
