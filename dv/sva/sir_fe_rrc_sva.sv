// ============================================================================
// sir_fe_rrc_sva.sv : RRC coefficient switch checker
// ============================================================================

module sir_fe_rrc_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        pre_valid,
    input wire [11:0] pre_info,
    input wire        set_valid_q,
    input wire [ 3:0] set_car_q,
    input wire [ 1:0] set_gen_q,
    input wire        set_wide_q,
    input wire        coef_sel_q
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the switch found a clock ahead matches the multiply stage it meets
  wire direct_sel = pre_valid && (!set_valid_q ||
      (set_car_q != pre_info[SIR_FE_INFO_CAR_LSB+:SIR_CAR_W]) ||
      (set_gen_q != pre_info[SIR_FE_INFO_GEN_LSB+:SIR_GEN_W]) ||
      (set_wide_q != pre_info[SIR_FE_INFO_WIDE]));

  a_sel_direct :
  assert property (coef_sel_q == direct_sel);

endmodule

bind sir_fe_rrc sir_fe_rrc_sva u_sir_fe_rrc_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .pre_valid  (pre_valid),
    .pre_info   (pre_info),
    .set_valid_q(set_valid_q),
    .set_car_q  (set_car_q),
    .set_gen_q  (set_gen_q),
    .set_wide_q (set_wide_q),
    .coef_sel_q (coef_sel_q)
);
