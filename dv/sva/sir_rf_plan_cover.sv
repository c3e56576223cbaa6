// ============================================================================
// sir_rf_plan_cover.sv : channel plan verdicts reached
// ============================================================================

module sir_rf_plan_cover (
    clk,
    rst_n,
    check_valid,
    rate_sum,
    done,
    ok,
    refused_rate,
    refused_credit,
    refused_range
);

  `include "sir_defs.vh"
  `include "sir_regmap.vh"

  // a refusal this close to the limit is one ratio step of a slow carrier
  localparam integer NEAR = 64;

  input wire clk;
  input wire rst_n;
  input wire check_valid;
  input wire [31:0] rate_sum;
  input wire done;
  input wire ok;
  input wire refused_rate;
  input wire refused_credit;
  input wire refused_range;

  // the rate rule refuses a sum above the limit, so this plan passes it
  c_rf_plan_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_valid && rate_sum == SIR_RF_RATE_LIMIT);
  c_rf_plan_just_over :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_valid && rate_sum > SIR_RF_RATE_LIMIT && rate_sum <= SIR_RF_RATE_LIMIT + NEAR);
  c_rf_refused_rate :
  cover property (@(posedge clk) disable iff (!rst_n) done && refused_rate);
  c_rf_refused_credit :
  cover property (@(posedge clk) disable iff (!rst_n) done && refused_credit);
  c_rf_refused_range :
  cover property (@(posedge clk) disable iff (!rst_n) done && refused_range);

endmodule

bind sir_rf_plan sir_rf_plan_cover u_sir_rf_plan_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .check_valid   (valid_q[4]),
    .rate_sum      (rate_sum),
    .done          (done),
    .ok            (ok),
    .refused_rate  (refused_rate),
    .refused_credit(refused_credit),
    .refused_range (refused_range)
);
