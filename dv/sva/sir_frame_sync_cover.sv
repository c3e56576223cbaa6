// ============================================================================
// sir_frame_sync_cover.sv : header waits, timeouts and retunes reached
// ============================================================================

module sir_frame_sync_cover (
    clk,
    rst_n,
    rf_cfg,
    rf_restart_valid,
    rf_restart_car,
    hd_out_valid,
    hd_out_car,
    fs_bar_valid,
    fs_bar_car,
    fs_rel_valid,
    fs_rel_car,
    fs_evt_valid,
    fs_evt_car,
    fs_evt,
    fs_ret_valid,
    fs_ret_car,
    fs_ret_delta
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  // a header failure with no decoder result this recent was a timeout
  localparam integer RESULT_WINDOW = 32;
  // retunes of two carriers this close count as retuning together
  localparam integer RETUNE_WINDOW = 256;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire hd_out_valid;
  input wire [SIR_CAR_W-1:0] hd_out_car;
  input wire fs_bar_valid;
  input wire [SIR_CAR_W-1:0] fs_bar_car;
  input wire fs_rel_valid;
  input wire [SIR_CAR_W-1:0] fs_rel_car;
  input wire fs_evt_valid;
  input wire [SIR_CAR_W-1:0] fs_evt_car;
  input wire [SIR_FSE_W-1:0] fs_evt;
  input wire fs_ret_valid;
  input wire [SIR_CAR_W-1:0] fs_ret_car;
  input wire [SIR_NCO_W-1:0] fs_ret_delta;

  // --------------------------------------------------------------------------
  // Header waits, decoder results and retunes per carrier
  // --------------------------------------------------------------------------
  logic [NC-1:0] waiting_q;
  logic [5:0] result_age_q[NC];
  logic [8:0] retune_age_q[NC];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      for (int c = 0; c < NC; c++) begin
        result_age_q[c] <= '1;
        retune_age_q[c] <= '1;
      end
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (fs_bar_valid && fs_bar_car == c) waiting_q[c] <= 1'b1;
        else if ((fs_rel_valid && fs_rel_car == c) || (rf_restart_valid && rf_restart_car == c)) begin
          waiting_q[c] <= 1'b0;
        end
        if (hd_out_valid && hd_out_car == c) result_age_q[c] <= '0;
        else if (result_age_q[c] != '1) result_age_q[c] <= result_age_q[c] + 1'b1;
        if (fs_ret_valid && fs_ret_car == c) retune_age_q[c] <= '0;
        else if (retune_age_q[c] != '1) retune_age_q[c] <= retune_age_q[c] + 1'b1;
      end
    end
  end

  // carriers at R = 2 in a header wait, per lane (even and odd carriers)
  logic [NC-1:0] fast_waiting;
  logic [1:0][4:0] fast_per_lane;
  logic other_retune_near;

  always_comb begin
    fast_per_lane = '0;
    other_retune_near = 1'b0;
    for (int c = 0; c < NC; c++) begin
      fast_waiting[c] = waiting_q[c] &&
          rf_cfg[c*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W] == 8'd2;
      fast_per_lane[c%2] = fast_per_lane[c%2] + 5'(fast_waiting[c]);
      if (fs_ret_valid && fs_ret_car != c && retune_age_q[c] < 9'(RETUNE_WINDOW)) begin
        other_retune_near = 1'b1;
      end
    end
  end

  // 9% of the symbol rate: f = 0.09 x 2^20 and delta = f x SCALE / 2^14
  wire [23:0] ret_scale = rf_cfg[fs_ret_car*SIR_CFG_W+SIR_CFG_SCALE_LSB+:24];
  wire [31:0] ret_magnitude = fs_ret_delta[31] ? -fs_ret_delta : fs_ret_delta;
  wire ret_large = 64'(ret_magnitude) * 100 >= 64'(ret_scale) * 576;

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_fs_header_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      fs_evt_valid && fs_evt[SIR_FSE_HDR_FAIL] && result_age_q[fs_evt_car] >= 6'(RESULT_WINDOW - 1));
  c_fs_all_headers_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) &waiting_q);
  c_fs_fast_pair_one_lane :
  cover property (@(posedge clk) disable iff (!rst_n)
      fast_per_lane[0] >= 5'd2 || fast_per_lane[1] >= 5'd2);
  c_fs_two_retunes_together :
  cover property (@(posedge clk) disable iff (!rst_n) other_retune_near);
  c_fs_retune_over_9_percent :
  cover property (@(posedge clk) disable iff (!rst_n) fs_ret_valid && ret_large);

endmodule

bind sir_frame_sync sir_frame_sync_cover u_sir_frame_sync_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_cfg          (rf_cfg),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .hd_out_valid    (hd_out_valid),
    .hd_out_car      (hd_out_car),
    .fs_bar_valid    (fs_bar_valid),
    .fs_bar_car      (fs_bar_car),
    .fs_rel_valid    (fs_rel_valid),
    .fs_rel_car      (fs_rel_car),
    .fs_evt_valid    (fs_evt_valid),
    .fs_evt_car      (fs_evt_car),
    .fs_evt          (fs_evt),
    .fs_ret_valid    (fs_ret_valid),
    .fs_ret_car      (fs_ret_car),
    .fs_ret_delta    (fs_ret_delta)
);
