// ============================================================================
// sir_fe_mode.v : per-carrier filter choice from mode events
// ============================================================================

module sir_fe_mode (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    tim_mode_valid,
    tim_mode_car,
    tim_mode_gen,
    tim_mode_burst,
    tim_mode_wide,
    start_valid,
    start_car,
    take_valid,
    take_car,
    mode_wide
);

  `include "sir_defs.vh"

  localparam integer CNT_W = SIR_BURST_CNT_W;

  input wire clk;
  input wire rst_n;
  input wire [SIR_NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire tim_mode_valid;
  input wire [SIR_CAR_W-1:0] tim_mode_car;
  input wire [SIR_GEN_W-1:0] tim_mode_gen;
  input wire [CNT_W-1:0] tim_mode_burst;
  input wire tim_mode_wide;
  input wire start_valid;
  input wire [SIR_CAR_W-1:0] start_car;
  input wire take_valid;
  input wire [SIR_CAR_W-1:0] take_car;
  output wire [SIR_NCAR-1:0] mode_wide;

  // ==========================================================================
  // Burst count, pending event and current choice
  // ==========================================================================
  reg     [    SIR_NCAR*CNT_W-1:0] count_q;
  reg     [          SIR_NCAR-1:0] pend_valid_q;
  reg     [SIR_NCAR*SIR_GEN_W-1:0] pend_gen_q;
  reg     [    SIR_NCAR*CNT_W-1:0] pend_burst_q;
  reg     [          SIR_NCAR-1:0] pend_wide_q;
  reg     [          SIR_NCAR-1:0] wide_q;

  // The next burst of carrier k has index count_q[k]. A pending event is due
  // once that index is at or past its burst, within half the count range, so
  // an event that arrives late still applies at the next burst.
  reg     [          SIR_NCAR-1:0] due;
  reg     [             CNT_W-1:0] ahead;
  integer                          k;
  always @(*) begin
    for (k = 0; k < SIR_NCAR; k = k + 1) begin
      ahead = count_q[k*CNT_W+:CNT_W] - pend_burst_q[k*CNT_W+:CNT_W];
      due[k] = pend_valid_q[k] && !ahead[CNT_W-1] &&
          (pend_gen_q[k*SIR_GEN_W+:SIR_GEN_W] == rf_gen[k*SIR_GEN_W+:SIR_GEN_W]);
    end
  end

  assign mode_wide = (due & pend_wide_q) | (~due & wide_q);

  // event kept only for the current generation, and a restart in the same clock wins
  wire event_live = tim_mode_valid &&
      (tim_mode_gen == rf_gen[tim_mode_car*SIR_GEN_W+:SIR_GEN_W]) &&
      !(rf_restart_valid && (rf_restart_car == tim_mode_car));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= {(SIR_NCAR * CNT_W) {1'b0}};
      pend_valid_q <= {SIR_NCAR{1'b0}};
      pend_gen_q   <= {(SIR_NCAR * SIR_GEN_W) {1'b0}};
      pend_burst_q <= {(SIR_NCAR * CNT_W) {1'b0}};
      pend_wide_q  <= {SIR_NCAR{1'b0}};
      wide_q       <= {SIR_NCAR{1'b0}};
    end else begin
      for (k = 0; k < SIR_NCAR; k = k + 1) begin
        if (rf_restart_valid && (rf_restart_car == k[SIR_CAR_W-1:0])) begin
          count_q[k*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          pend_valid_q[k]         <= 1'b0;
          wide_q[k]               <= 1'b0;
        end else begin
          if (start_valid && (start_car == k[SIR_CAR_W-1:0])) begin
            count_q[k*CNT_W+:CNT_W] <= count_q[k*CNT_W+:CNT_W] + 1'b1;
          end

          // a decided burst consumes a due event
          if (take_valid && (take_car == k[SIR_CAR_W-1:0]) && due[k]) begin
            wide_q[k]       <= pend_wide_q[k];
            pend_valid_q[k] <= 1'b0;
          end

          // a newer event replaces the pending one
          if (event_live && (tim_mode_car == k[SIR_CAR_W-1:0])) begin
            pend_valid_q[k]                    <= 1'b1;
            pend_gen_q[k*SIR_GEN_W+:SIR_GEN_W] <= tim_mode_gen;
            pend_burst_q[k*CNT_W+:CNT_W]       <= tim_mode_burst;
            pend_wide_q[k]                     <= tim_mode_wide;
          end
        end
      end
    end
  end

endmodule
