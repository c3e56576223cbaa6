// ============================================================================
// sir_fs_seq.v : estimator pass ends, estimate update and commit
// ============================================================================

module sir_fs_seq #(
    parameter integer NC   = 8,
    parameter integer CW   = 3,
    parameter integer LANE = 0
) (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    slot_kill,
    slot_kind,
    slot_gen,
    slot_first,
    slot_last,
    slot_bshift,
    slot_search,
    slot_freq,
    slot_phase,
    slot_ref,
    slot_hbits,
    ramp_gnt_q,
    ramp_slot_q,
    ramp_ack,
    ramp_ack_slot,
    ramp_phase,
    ramp_prod,
    tail_gnt_q,
    tail_slot_q,
    tail_re,
    tail_im,
    sum_re,
    sum_im,
    tail_busy,
    vec_valid,
    vec_slot,
    vec_sel,
    vec_x,
    vec_y,
    vec_done,
    vec_done_slot,
    ang_acc_q,
    ang_sum,
    upd_valid,
    upd_slot,
    upd_freq_in,
    upd_step,
    upd_phase_in,
    upd_mul,
    upd_ang,
    upd_ref,
    fin_gnt_q,
    fin_slot_q,
    fin_re,
    cm_valid,
    cm_car,
    cm_freq,
    cm_acc_re,
    c1_live,
    c1_kind,
    c1_gen,
    c1_hbits,
    c2_valid,
    c2_live,
    c2_kind,
    c2_car,
    c2_gen,
    c3_valid,
    c3_live,
    c3_kind,
    c3_search,
    c3_car,
    c3_gen,
    c3_theta,
    c3_freq
);

  `include "sir_defs.vh"

  localparam integer NCAR = SIR_NCAR;
  localparam integer CAR_W = SIR_CAR_W;
  localparam LANE_BIT = (LANE != 0);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer PH_W = 21;  // phase ramp, 2^-21 cycle
  localparam integer REF_W = 8;  // twice the reference symbol index
  localparam integer CD_W = 24;  // CORDIC data
  localparam integer ANG_W = 18;  // CORDIC angle, 2^-18 cycle
  localparam integer ACC_W = 44;
  localparam integer SUM_W = 24;
  localparam integer FIT_W = 22;  // vector input magnitude below 2^21
  localparam integer FIN_W = 6;
  localparam [REF_W-1:0] LOAD_REF = 8'd136;  // twice the first data symbol index
  localparam [SIR_PHASE_W-1:0] QUARTER_PI = 16'd8192;

  input wire clk;
  input wire rst_n;
  input wire [NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [CAR_W-1:0] rf_restart_car;
  input wire [NC-1:0] slot_kill;
  input wire [NC*FIN_W-1:0] slot_kind;
  input wire [NC*SIR_GEN_W-1:0] slot_gen;
  input wire [NC*7-1:0] slot_first;
  input wire [NC*7-1:0] slot_last;
  input wire [NC*3-1:0] slot_bshift;
  input wire [NC-1:0] slot_search;
  input wire [NC*SIR_FREQ_W-1:0] slot_freq;
  input wire [NC*PH_W-1:0] slot_phase;
  input wire [NC*REF_W-1:0] slot_ref;
  input wire [NC*SIR_HDR_LEN-1:0] slot_hbits;
  input wire ramp_gnt_q;
  input wire [CW-1:0] ramp_slot_q;
  output reg ramp_ack;
  output reg [CW-1:0] ramp_ack_slot;
  output reg [PH_W-1:0] ramp_phase;
  output reg [PH_W-1:0] ramp_prod;
  input wire tail_gnt_q;
  input wire [CW-1:0] tail_slot_q;
  input wire [ACC_W-1:0] tail_re;
  input wire [ACC_W-1:0] tail_im;
  input wire [SUM_W-1:0] sum_re;
  input wire [SUM_W-1:0] sum_im;
  output wire tail_busy;
  output wire vec_valid;
  output wire [CW-1:0] vec_slot;
  output wire vec_sel;
  output wire [CD_W-1:0] vec_x;
  output wire [CD_W-1:0] vec_y;
  input wire vec_done;
  input wire [CW-1:0] vec_done_slot;
  input wire [ANG_W-1:0] ang_acc_q;
  input wire [ANG_W-1:0] ang_sum;
  output reg upd_valid;
  output reg [CW-1:0] upd_slot;
  output reg [SIR_FREQ_W-1:0] upd_freq_in;
  output reg [SIR_FREQ_W-1:0] upd_step;
  output reg [PH_W-1:0] upd_phase_in;
  output reg [PH_W-1:0] upd_mul;
  output reg [ANG_W-1:0] upd_ang;
  output reg [REF_W-1:0] upd_ref;
  input wire fin_gnt_q;
  input wire [CW-1:0] fin_slot_q;
  input wire [ACC_W-1:0] fin_re;
  output reg cm_valid;
  output reg [CAR_W-1:0] cm_car;
  output reg [SIR_FREQ_W-1:0] cm_freq;
  output reg [ACC_W-1:0] cm_acc_re;
  output reg c1_live;
  output reg [FIN_W-1:0] c1_kind;
  output reg [SIR_GEN_W-1:0] c1_gen;
  output reg [SIR_HDR_LEN-1:0] c1_hbits;
  output reg c2_valid;
  output reg c2_live;
  output reg [FIN_W-1:0] c2_kind;
  output reg [CAR_W-1:0] c2_car;
  output reg [SIR_GEN_W-1:0] c2_gen;
  output reg c3_valid;
  output reg c3_live;
  output reg [FIN_W-1:0] c3_kind;
  output reg c3_search;
  output reg [CAR_W-1:0] c3_car;
  output reg [SIR_GEN_W-1:0] c3_gen;
  output reg [SIR_PHASE_W-1:0] c3_theta;
  output reg [SIR_FREQ_W-1:0] c3_freq;

  function automatic gen_match(input [CAR_W-1:0] car, input [SIR_GEN_W-1:0] gen);
    gen_match = (rf_gen[car*SIR_GEN_W+:SIR_GEN_W] == gen) &&
        !(rf_restart_valid && (rf_restart_car == car));
  endfunction

  // ==========================================================================
  // Ramp start of a pass
  // ==========================================================================
  wire [SIR_FREQ_W-1:0] ramp_freq = slot_freq[ramp_slot_q*SIR_FREQ_W+:SIR_FREQ_W];
  wire [REF_W-1:0] ramp_ofs = {slot_first[ramp_slot_q*7+:7], 1'b0} -
       slot_ref[ramp_slot_q*REF_W+:REF_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_ack      <= 1'b0;
      ramp_ack_slot <= {CW{1'b0}};
    end else begin
      ramp_ack      <= ramp_gnt_q;
      ramp_ack_slot <= ramp_slot_q;
    end
  end

  always @(posedge clk) begin
    ramp_prod  <= $signed(ramp_freq) * $signed(ramp_ofs);
    ramp_phase <= slot_phase[ramp_slot_q*PH_W+:PH_W];
  end

  // ==========================================================================
  // Pass end: normalisation and vectoring
  // ==========================================================================
  reg t1_valid;
  reg t2_valid;
  reg t3_valid;
  reg t4_valid;
  reg [CW-1:0] t1_slot;
  reg [CW-1:0] t2_slot;
  reg [CW-1:0] t3_slot;
  reg [ACC_W-1:0] t1_acc_re;
  reg [ACC_W-1:0] t1_acc_im;
  reg [SUM_W-1:0] t1_sum_re;
  reg [SUM_W-1:0] t1_sum_im;
  wire [CD_W-1:0] t3_acc_re;
  wire [CD_W-1:0] t3_acc_im;
  wire [CD_W-1:0] t3_sum_re;
  wire [CD_W-1:0] t3_sum_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
      t3_valid <= 1'b0;
      t4_valid <= 1'b0;
    end else begin
      t1_valid <= tail_gnt_q;
      t2_valid <= t1_valid;
      t3_valid <= t2_valid;
      t4_valid <= t3_valid;
    end
  end

  // the vectors are held from one tail to the next for the sum's second clock
  always @(posedge clk) begin
    if (tail_gnt_q) begin
      t1_slot   <= tail_slot_q;
      t1_acc_re <= tail_re;
      t1_acc_im <= tail_im;
      t1_sum_re <= sum_re;
      t1_sum_im <= sum_im;
    end
    t2_slot <= t1_slot;
    t3_slot <= t2_slot;
  end

  sir_fs_norm #(
      .ACC_W(ACC_W),
      .SUM_W(SUM_W),
      .FIT_W(FIT_W),
      .OUT_W(CD_W)
  ) u_norm (
      .clk        (clk),
      .acc_re     (t1_acc_re),
      .acc_im     (t1_acc_im),
      .sum_re     (t1_sum_re),
      .sum_im     (t1_sum_im),
      .norm_acc_re(t3_acc_re),
      .norm_acc_im(t3_acc_im),
      .norm_sum_re(t3_sum_re),
      .norm_sum_im(t3_sum_im)
  );

  // the issue is held off while the two vectoring inputs are on their way
  assign tail_busy = t1_valid || t2_valid;
  assign vec_valid = t3_valid || t4_valid;
  assign vec_slot  = t3_slot;
  assign vec_sel   = t4_valid;
  assign vec_x     = t4_valid ? t3_sum_re : t3_acc_re;
  assign vec_y     = t4_valid ? t3_sum_im : t3_acc_im;

  // ==========================================================================
  // Estimate update
  // ==========================================================================
  wire [6:0] upd_first = slot_first[vec_done_slot*7+:7];
  wire [6:0] upd_last = slot_last[vec_done_slot*7+:7];
  wire [2:0] upd_bshift = slot_bshift[vec_done_slot*3+:3];
  wire [SIR_FREQ_W-1:0] slot_freq_done = slot_freq[vec_done_slot*SIR_FREQ_W+:SIR_FREQ_W];
  wire [REF_W-1:0] pass_ref = {1'b0, upd_first} + {1'b0, upd_last};
  wire [REF_W-1:0] upd_ofs = pass_ref - slot_ref[vec_done_slot*REF_W+:REF_W];

  // frequency step from the lag of the block pairs, in 2^-20 cycle per symbol
  wire [SIR_FREQ_W+1:0] ang_acc_wide = {{4{ang_acc_q[ANG_W-1]}}, ang_acc_q};
  reg [SIR_FREQ_W-1:0] freq_step;

  always @(*) begin
    case (upd_bshift)
      3'd0:    freq_step = {ang_acc_wide[SIR_FREQ_W-3:0], 2'b00};
      3'd2:    freq_step = ang_acc_wide[SIR_FREQ_W-1:0];
      3'd4:    freq_step = ang_acc_wide[SIR_FREQ_W+1:2];
      default: freq_step = {ang_acc_wide[SIR_FREQ_W+1], ang_acc_wide[SIR_FREQ_W+1:3]};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid <= 1'b0;
      upd_slot  <= {CW{1'b0}};
    end else begin
      upd_valid <= vec_done;
      upd_slot  <= vec_done_slot;
    end
  end

  always @(posedge clk) begin
    upd_freq_in  <= slot_freq_done;
    upd_step     <= freq_step;
    upd_phase_in <= slot_phase[vec_done_slot*PH_W+:PH_W];
    upd_mul      <= $signed(slot_freq_done) * $signed(upd_ofs);
    upd_ang      <= ang_sum;
    upd_ref      <= pass_ref;
  end

  // ==========================================================================
  // Commit
  // ==========================================================================
  reg c1_search;
  reg [PH_W-1:0] c1_phase;
  reg [REF_W-1:0] c1_ref;
  reg c2_search;
  reg [SIR_FREQ_W-1:0] c2_freq;
  reg [PH_W-1:0] c2_phase;
  reg [PH_W-1:0] c2_mul;

  // The generation checks of the later stages and the result ports are in
  // the estimator, behind the merge of the lanes.
  wire [CAR_W-1:0] fin_car = {fin_slot_q, LANE_BIT};
  wire [REF_W-1:0] load_ofs = LOAD_REF - c1_ref;
  wire [PH_W-1:0] phase_68 = c2_phase + c2_mul;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_valid <= 1'b0;
      c2_valid <= 1'b0;
      c3_valid <= 1'b0;
    end else begin
      cm_valid <= fin_gnt_q;
      c2_valid <= cm_valid;
      c3_valid <= c2_valid;
    end
  end

  always @(posedge clk) begin
    cm_car    <= fin_car;
    cm_freq   <= slot_freq[fin_slot_q*SIR_FREQ_W+:SIR_FREQ_W];
    cm_acc_re <= fin_re;
    c1_kind   <= slot_kind[fin_slot_q*FIN_W+:FIN_W];
    c1_gen    <= slot_gen[fin_slot_q*SIR_GEN_W+:SIR_GEN_W];
    c1_live   <= !slot_kill[fin_slot_q] && gen_match(fin_car, slot_gen[fin_slot_q*SIR_GEN_W+:SIR_GEN_W]);
    c1_search <= slot_search[fin_slot_q];
    c1_phase  <= slot_phase[fin_slot_q*PH_W+:PH_W];
    c1_ref    <= slot_ref[fin_slot_q*REF_W+:REF_W];
    c1_hbits  <= slot_hbits[fin_slot_q*SIR_HDR_LEN+:SIR_HDR_LEN];
    c2_kind   <= c1_kind;
    c2_car    <= cm_car;
    c2_gen    <= c1_gen;
    c2_live   <= c1_live;
    c2_search <= c1_search;
    c2_freq   <= cm_freq;
    c2_phase  <= c1_phase;
    c2_mul    <= $signed(cm_freq) * $signed(load_ofs);
    c3_kind   <= c2_kind;
    c3_car    <= c2_car;
    c3_gen    <= c2_gen;
    c3_live   <= c2_live;
    c3_search <= c2_search;
    c3_freq   <= c2_freq;
    c3_theta  <= phase_68[PH_W-1:PH_W-SIR_PHASE_W] - QUARTER_PI;
  end

  wire unused_bits = &{1'b0, phase_68[PH_W-SIR_PHASE_W-1:0]};

endmodule
