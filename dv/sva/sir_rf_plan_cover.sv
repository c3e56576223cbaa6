// ============================================================================
// sir_rf_plan_cover.sv : channel plan verdicts reached
// ============================================================================

module sir_rf_plan_cover (
    clk,
    rst_n,
    check_valid,
    sym_sum,
    done,
    ok,
    refused_rate,
    refused_symrate,
    refused_credit,
    refused_range
);

  `include "sir_defs.vh"
  `include "sir_regmap.vh"

  localparam integer SUM_W = SIR_RF_SYM_ENTRY_W + 4;

  // Exactly 128 Msym/s weighs 2^28 / 425 = 631612.84 before rounding, so a
  // plan at the aggregate weighs between this floor and the limit.
  localparam integer AGGREGATE = 631612;

  // 64 weight units past the limit are 0.013 Msym/s
  localparam integer NEAR = 64;

  input wire clk;
  input wire rst_n;
  input wire check_valid;
  input wire [SUM_W-1:0] sym_sum;
  input wire done;
  input wire ok;
  input wire refused_rate;
  input wire refused_symrate;
  input wire refused_credit;
  input wire refused_range;

  // symbol-rate sum at the aggregate and just past its tolerance
  c_rf_plan_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_valid && sym_sum > AGGREGATE && sym_sum <= SIR_RF_SYM_LIMIT);
  c_rf_plan_just_over :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_valid && sym_sum > SIR_RF_SYM_LIMIT && sym_sum <= SIR_RF_SYM_LIMIT + NEAR);
  c_rf_refused_rate :
  cover property (@(posedge clk) disable iff (!rst_n) done && refused_rate);
  c_rf_refused_symrate :
  cover property (@(posedge clk) disable iff (!rst_n) done && refused_symrate);
  c_rf_refused_credit :
  cover property (@(posedge clk) disable iff (!rst_n) done && refused_credit);
  c_rf_refused_range :
  cover property (@(posedge clk) disable iff (!rst_n) done && refused_range);

endmodule

bind sir_rf_plan sir_rf_plan_cover u_sir_rf_plan_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .check_valid    (valid_q[4]),
    .sym_sum        (sym_sum),
    .done           (done),
    .ok             (ok),
    .refused_rate   (refused_rate),
    .refused_symrate(refused_symrate),
    .refused_credit (refused_credit),
    .refused_range  (refused_range)
);
