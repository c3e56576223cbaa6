// ============================================================================
// sir_fs_jobs.v : estimator job slots, rate classes and grants
// ============================================================================

module sir_fs_jobs #(
    parameter integer NC   = 8,
    parameter integer CW   = 3,
    parameter integer LANE = 0
) (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    det_valid,
    det_car,
    det_base,
    det_refine,
    det_search,
    det_cr_freq,
    hend_valid,
    hend_car,
    nv_req_valid,
    nv_req_car,
    nv_req_code,
    sym_count,
    tail_busy,
    fin_turn,
    ramp_ack,
    ramp_ack_slot,
    ramp_value,
    upd_valid,
    upd_slot,
    upd_freq,
    upd_phase,
    upd_ref,
    p1_sat_valid,
    p1_slot,
    slice_we,
    slice_slot,
    slice_index,
    slice_bit,
    iss_valid_q,
    iss_slot_q,
    ramp_gnt_q,
    ramp_slot_q,
    tail_gnt_q,
    tail_slot_q,
    fin_gnt_q,
    fin_slot_q,
    slot_clear,
    slot_busy,
    slot_live,
    slot_kind,
    slot_gen,
    slot_job,
    slot_step,
    slot_pass,
    slot_n,
    slot_first,
    slot_last,
    slot_bshift,
    slot_base,
    slot_search,
    slot_freq,
    slot_phase,
    slot_ref,
    slot_ramp,
    slot_hbits
);

  `include "sir_defs.vh"

  localparam integer NCAR = SIR_NCAR;
  localparam integer CAR_W = SIR_CAR_W;
  localparam LANE_BIT = (LANE != 0);
  localparam integer CNT_W = 16;
  localparam integer SLOT_W = 7;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer PH_W = 21;  // phase ramp, 2^-21 cycle
  localparam integer REF_W = 8;  // twice the reference symbol index
  localparam integer FIN_W = 6;
  localparam integer RK_W = 4;  // rate class, half an octave per step
  localparam integer KEY_W = RK_W + 1;  // noise first, then the rate class
  localparam integer NKEY = 1 << KEY_W;
  localparam integer WIN_W = 12;  // rate window, 4096 clocks
  localparam integer RATE_W = 10;
  localparam [1:0] JOB_NV = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [CAR_W-1:0] rf_restart_car;
  input wire det_valid;
  input wire [CAR_W-1:0] det_car;
  input wire [CNT_W-1:0] det_base;
  input wire det_refine;
  input wire det_search;
  input wire [SIR_FREQ_W-1:0] det_cr_freq;
  input wire hend_valid;
  input wire [CAR_W-1:0] hend_car;
  input wire nv_req_valid;
  input wire [CAR_W-1:0] nv_req_car;
  input wire [SIR_HDR_LEN-1:0] nv_req_code;
  input wire [NCAR*CNT_W-1:0] sym_count;
  input wire tail_busy;
  input wire fin_turn;
  input wire ramp_ack;
  input wire [CW-1:0] ramp_ack_slot;
  input wire [PH_W-1:0] ramp_value;
  input wire upd_valid;
  input wire [CW-1:0] upd_slot;
  input wire [SIR_FREQ_W-1:0] upd_freq;
  input wire [PH_W-1:0] upd_phase;
  input wire [REF_W-1:0] upd_ref;
  input wire p1_sat_valid;
  input wire [CW-1:0] p1_slot;
  input wire slice_we;
  input wire [CW-1:0] slice_slot;
  input wire [5:0] slice_index;
  input wire slice_bit;
  output reg iss_valid_q;
  output reg [CW-1:0] iss_slot_q;
  output reg ramp_gnt_q;
  output reg [CW-1:0] ramp_slot_q;
  output reg tail_gnt_q;
  output reg [CW-1:0] tail_slot_q;
  output reg fin_gnt_q;
  output reg [CW-1:0] fin_slot_q;
  output wire [NC-1:0] slot_clear;
  output wire [NC-1:0] slot_busy;
  output wire [NC-1:0] slot_live;
  output wire [NC*FIN_W-1:0] slot_kind;
  output wire [NC*SIR_GEN_W-1:0] slot_gen;
  output wire [NC*2-1:0] slot_job;
  output wire [NC*2-1:0] slot_step;
  output wire [NC*2-1:0] slot_pass;
  output wire [NC*7-1:0] slot_n;
  output wire [NC*7-1:0] slot_first;
  output wire [NC*7-1:0] slot_last;
  output wire [NC*3-1:0] slot_bshift;
  output wire [NC*SLOT_W-1:0] slot_base;
  output wire [NC-1:0] slot_search;
  output wire [NC*SIR_FREQ_W-1:0] slot_freq;
  output wire [NC*PH_W-1:0] slot_phase;
  output wire [NC*REF_W-1:0] slot_ref;
  output wire [NC*PH_W-1:0] slot_ramp;
  output wire [NC*SIR_HDR_LEN-1:0] slot_hbits;

  // ==========================================================================
  // Rate classes
  // ==========================================================================
  // Symbols per 4096 clocks, counted from the symbol counters, give each
  // carrier a class of half an octave. Every grant goes to a noise job first,
  // because the demapper takes its result only ahead of the first data
  // symbol, and otherwise to the fastest carrier, whose header-wait bound is
  // the shortest.
  reg [WIN_W-1:0] win_q;
  reg [CNT_W-1:0] snap_r[0:NC-1];
  reg [RK_W-1:0] key_r[0:NC-1];

  // two classes per octave, from 4 symbols per window up
  function automatic [RK_W-1:0] rate_key(input [CNT_W-1:0] delta);
    integer i;
    reg [RATE_W-1:0] rate;
    reg [RK_W-1:0] key;
    begin
      rate = (delta[CNT_W-1:RATE_W] != 0) ? {RATE_W{1'b1}} : delta[RATE_W-1:0];
      key  = {RK_W{1'b0}};
      for (i = 2; i < RATE_W; i = i + 1) begin
        if (rate[i]) begin
          key = {i[RK_W-2:0] - 3'd2, rate[i-1]};
        end
      end
      rate_key = key;
    end
  endfunction

  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q <= {WIN_W{1'b0}};
      for (c = 0; c < NC; c = c + 1) begin
        snap_r[c] <= {CNT_W{1'b0}};
        key_r[c]  <= {RK_W{1'b0}};
      end
    end else begin
      win_q <= win_q + 1'b1;
      if (win_q == {WIN_W{1'b1}}) begin
        for (c = 0; c < NC; c = c + 1) begin
          snap_r[c] <= sym_count[(2*c+LANE)*CNT_W+:CNT_W];
          key_r[c]  <= rate_key(sym_count[(2*c+LANE)*CNT_W+:CNT_W] - snap_r[c]);
        end
      end
    end
  end

  // highest class first, then the lowest carrier
  function automatic [CW:0] pick(input [NC-1:0] req, input [NC*KEY_W-1:0] keys);
    integer i;
    integer j;
    reg [NKEY-1:0] hit;
    reg [KEY_W-1:0] top;
    reg [CW:0] sel;
    begin
      hit = {NKEY{1'b0}};
      for (i = 0; i < NC; i = i + 1) begin
        for (j = 0; j < NKEY; j = j + 1) begin
          if (req[i] && (keys[i*KEY_W+:KEY_W] == j[KEY_W-1:0])) begin
            hit[j] = 1'b1;
          end
        end
      end
      top = {KEY_W{1'b0}};
      for (j = 0; j < NKEY; j = j + 1) begin
        if (hit[j]) begin
          top = j[KEY_W-1:0];
        end
      end
      sel = {1'b0, {CW{1'b0}}};
      for (i = NC - 1; i >= 0; i = i - 1) begin
        if (req[i] && (keys[i*KEY_W+:KEY_W] == top)) begin
          sel = {1'b1, i[CW-1:0]};
        end
      end
      pick = sel;
    end
  endfunction

  // ==========================================================================
  // Grants
  // ==========================================================================
  wire [NC-1:0] iss_req;
  wire [NC-1:0] ramp_req;
  wire [NC-1:0] tail_req;
  wire [NC-1:0] fin_req;
  wire [NC*KEY_W-1:0] keys;

  // a registered grant masks its slot until the slot has left the request
  wire [NC-1:0] ramp_mask = ramp_gnt_q ? ({{(NC - 1) {1'b0}}, 1'b1} << ramp_slot_q) : {NC{1'b0}};
  wire [NC-1:0] fin_mask = fin_gnt_q ? ({{(NC - 1) {1'b0}}, 1'b1} << fin_slot_q) : {NC{1'b0}};

  wire [CW:0] iss_pick = pick(iss_req, keys);
  wire [CW:0] ramp_pick = pick(ramp_req & ~ramp_mask, keys);
  wire [CW:0] tail_pick = pick(tail_req, keys);
  wire [CW:0] fin_pick = pick(fin_req & ~fin_mask, keys);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid_q <= 1'b0;
      iss_slot_q  <= {CW{1'b0}};
      ramp_gnt_q  <= 1'b0;
      ramp_slot_q <= {CW{1'b0}};
      tail_gnt_q  <= 1'b0;
      tail_slot_q <= {CW{1'b0}};
      fin_gnt_q   <= 1'b0;
      fin_slot_q  <= {CW{1'b0}};
    end else begin
      // the two vectoring inputs of a tail take the CORDIC from the issue
      iss_valid_q <= iss_pick[CW] && !tail_busy;
      iss_slot_q  <= iss_pick[CW-1:0];
      ramp_gnt_q  <= ramp_pick[CW];
      ramp_slot_q <= ramp_pick[CW-1:0];
      tail_gnt_q  <= tail_pick[CW] && !tail_gnt_q;
      tail_slot_q <= tail_pick[CW-1:0];
      fin_gnt_q   <= fin_pick[CW] && fin_turn;
      fin_slot_q  <= fin_pick[CW-1:0];
    end
  end

  // ==========================================================================
  // Job slots
  // ==========================================================================
  genvar k;
  generate
    for (k = 0; k < NC; k = k + 1) begin : g_slot
      wire [CW-1:0] me = k;
      wire [CAR_W-1:0] car = {me, LANE_BIT};

      sir_fs_slot u_slot (
          .clk        (clk),
          .rst_n      (rst_n),
          .gen        (rf_gen[car*SIR_GEN_W+:SIR_GEN_W]),
          .restart    (rf_restart_valid && (rf_restart_car == car)),
          .det        (det_valid && (det_car == car)),
          .det_base   (det_base),
          .det_refine (det_refine),
          .det_search (det_search),
          .det_cr_freq(det_cr_freq),
          .hend       (hend_valid && (hend_car == car)),
          .nvreq      (nv_req_valid && (nv_req_car == car)),
          .nvreq_code (nv_req_code),
          .count      (sym_count[car*CNT_W+:CNT_W]),
          .iss_now    (iss_valid_q && (iss_slot_q == me)),
          .ramp_gnt   (ramp_gnt_q && (ramp_slot_q == me)),
          .ramp_ack   (ramp_ack && (ramp_ack_slot == me)),
          .ramp_value (ramp_value),
          .tail_gnt   (tail_gnt_q && (tail_slot_q == me)),
          .upd_ack    (upd_valid && (upd_slot == me)),
          .upd_freq   (upd_freq),
          .upd_phase  (upd_phase),
          .upd_ref    (upd_ref),
          .p1_sat     (p1_sat_valid && (p1_slot == me)),
          .slice_we   (slice_we && (slice_slot == me)),
          .slice_index(slice_index),
          .slice_bit  (slice_bit),
          .fin_gnt    (fin_gnt_q && (fin_slot_q == me)),
          .iss_req    (iss_req[k]),
          .ramp_req   (ramp_req[k]),
          .tail_req   (tail_req[k]),
          .fin_req    (fin_req[k]),
          .fin_kind   (slot_kind[k*FIN_W+:FIN_W]),
          .clear      (slot_clear[k]),
          .busy       (slot_busy[k]),
          .live       (slot_live[k]),
          .gen_q      (slot_gen[k*SIR_GEN_W+:SIR_GEN_W]),
          .job_q      (slot_job[k*2+:2]),
          .step_q     (slot_step[k*2+:2]),
          .pass_q     (slot_pass[k*2+:2]),
          .n_q        (slot_n[k*7+:7]),
          .n_first_q  (slot_first[k*7+:7]),
          .n_last_q   (slot_last[k*7+:7]),
          .bshift_q   (slot_bshift[k*3+:3]),
          .base_q     (slot_base[k*SLOT_W+:SLOT_W]),
          .search_q   (slot_search[k]),
          .freq_q     (slot_freq[k*SIR_FREQ_W+:SIR_FREQ_W]),
          .phase_q    (slot_phase[k*PH_W+:PH_W]),
          .ref_q      (slot_ref[k*REF_W+:REF_W]),
          .ramp_q     (slot_ramp[k*PH_W+:PH_W]),
          .hbits_q    (slot_hbits[k*SIR_HDR_LEN+:SIR_HDR_LEN])
      );

      assign keys[k*KEY_W+:KEY_W] = {slot_job[k*2+:2] == JOB_NV, key_r[k]};
    end
  endgenerate

endmodule
