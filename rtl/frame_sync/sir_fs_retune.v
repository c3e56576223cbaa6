// ============================================================================
// sir_fs_retune.v : retune scaling, parking and noise scaling
// ============================================================================

module sir_fs_retune (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    rf_steer_en,
    det_valid,
    det_car,
    nv_req_valid,
    nv_req_car,
    cm_car,
    cm_freq,
    cm_acc_re,
    park_valid,
    park_car,
    nv_prod_q,
    ret_valid,
    ret_car,
    ret_gen,
    ret_delta
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer ACC_W = 44;
  localparam [15:0] NV_SCALE = 16'd42963;  // 2^30 / (36 * 256 * gain^2)

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire rf_steer_en;
  input wire det_valid;
  input wire [SIR_CAR_W-1:0] det_car;
  input wire nv_req_valid;
  input wire [SIR_CAR_W-1:0] nv_req_car;
  input wire [SIR_CAR_W-1:0] cm_car;
  input wire [SIR_FREQ_W-1:0] cm_freq;
  input wire [ACC_W-1:0] cm_acc_re;
  input wire park_valid;
  input wire [SIR_CAR_W-1:0] park_car;
  output reg [42:0] nv_prod_q;
  output reg ret_valid;
  output reg [SIR_CAR_W-1:0] ret_car;
  output reg [SIR_GEN_W-1:0] ret_gen;
  output reg [SIR_NCO_W-1:0] ret_delta;

  function automatic [SIR_GEN_W-1:0] gen_of(input [SIR_CAR_W-1:0] car);
    gen_of = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
  endfunction

  // ==========================================================================
  // Retune and noise scaling
  // ==========================================================================
  localparam integer SCALE_W = 24;
  wire [SCALE_W-1:0] job_scale = rf_cfg[cm_car*SIR_CFG_W+SIR_CFG_SCALE_LSB+:SCALE_W];
  reg [SIR_FREQ_W+11:0] ret_lo_q;
  reg [SIR_FREQ_W+11:0] ret_hi_q;
  wire [SIR_FREQ_W+SCALE_W-1:0] ret_prod = {ret_hi_q, 12'd0} + {{12{ret_lo_q[SIR_FREQ_W+11]}}, ret_lo_q};
  reg [SIR_NCO_W-1:0] ret_next_q;

  always @(posedge clk) begin
    ret_lo_q <= $signed(cm_freq) * $signed({1'b0, job_scale[11:0]});
    ret_hi_q <= $signed(cm_freq) * $signed({1'b0, job_scale[23:12]});
    ret_next_q <= {
      {(SIR_NCO_W - SIR_FREQ_W - SCALE_W + 14) {ret_prod[SIR_FREQ_W+SCALE_W-1]}},
      ret_prod[SIR_FREQ_W+SCALE_W-1:14]
    };
    nv_prod_q <= cm_acc_re[40:14] * NV_SCALE;
  end

  // ==========================================================================
  // Parked retunes of confirming frames
  // ==========================================================================
  // The retune of a frame that confirms a pending header is parked here once
  // its header has gone to the decoder, and it is sent on the decoded-header
  // pulse (nv_req), so a header that fails or times out never moves the NCO.
  reg [NC-1:0] ret_pend_r;
  reg [SIR_NCO_W-1:0] ret_hold_r[0:NC-1];

  wire ret_send = nv_req_valid && ret_pend_r[nv_req_car] && rf_steer_en &&
       !(rf_restart_valid && (rf_restart_car == nv_req_car));
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < NC; r = r + 1) begin
        ret_pend_r[r] <= 1'b0;
      end
    end else begin
      for (r = 0; r < NC; r = r + 1) begin
        if ((rf_restart_valid && (rf_restart_car == r[SIR_CAR_W-1:0])) ||
            (det_valid && (det_car == r[SIR_CAR_W-1:0]))) begin
          ret_pend_r[r] <= 1'b0;
        end else if (park_valid && (park_car == r[SIR_CAR_W-1:0])) begin
          ret_pend_r[r] <= 1'b1;
        end else if (nv_req_valid && (nv_req_car == r[SIR_CAR_W-1:0])) begin
          ret_pend_r[r] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (park_valid) begin
      ret_hold_r[park_car] <= ret_next_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
      ret_car   <= {SIR_CAR_W{1'b0}};
      ret_gen   <= {SIR_GEN_W{1'b0}};
      ret_delta <= {SIR_NCO_W{1'b0}};
    end else begin
      ret_valid <= ret_send;
      ret_car   <= nv_req_car;
      ret_gen   <= gen_of(nv_req_car);
      ret_delta <= ret_hold_r[nv_req_car];
    end
  end

  wire unused_bits = &{1'b0, cm_acc_re[ACC_W-1:41], cm_acc_re[13:0]};

endmodule
