// ============================================================================
// sir_header_dec_formal_sva.sv : simulation copy of the header decoder proof
// ============================================================================

module sir_header_dec_formal_sva #(
    parameter integer LATENCY = 8
) (
    input wire       clk,
    input wire       rst_n,
    input wire       hd_in_valid,
    input wire [3:0] hd_in_car,
    input wire [1:0] hd_in_gen,
    input wire       hd_out_valid,
    input wire [3:0] hd_out_car,
    input wire [1:0] hd_out_gen
);

  // --------------------------------------------------------------------------
  // Inputs of the last LATENCY clocks, cleared by reset
  // --------------------------------------------------------------------------
  logic [LATENCY-1:0] valid_hist_q;
  logic [        3:0] car_hist_q   [LATENCY];
  logic [        1:0] gen_hist_q   [LATENCY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_hist_q <= '0;
    end else begin
      valid_hist_q <= {valid_hist_q[LATENCY-2:0], hd_in_valid};
    end
  end

  always @(posedge clk) begin
    car_hist_q[0] <= hd_in_car;
    gen_hist_q[0] <= hd_in_gen;
    for (int n = 1; n < LATENCY; n++) begin
      car_hist_q[n] <= car_hist_q[n-1];
      gen_hist_q[n] <= gen_hist_q[n-1];
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_one_result_per_input :
  assert property (@(posedge clk) disable iff (!rst_n) hd_out_valid == valid_hist_q[LATENCY-1]);
  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_hist_q[LATENCY-1] |->
      hd_out_car == car_hist_q[LATENCY-1] && hd_out_gen == gen_hist_q[LATENCY-1]);

endmodule

bind sir_header_dec sir_header_dec_formal_sva u_sir_header_dec_formal_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .hd_in_valid (hd_in_valid),
    .hd_in_car   (hd_in_car),
    .hd_in_gen   (hd_in_gen),
    .hd_out_valid(hd_out_valid),
    .hd_out_car  (hd_out_car),
    .hd_out_gen  (hd_out_gen)
);
