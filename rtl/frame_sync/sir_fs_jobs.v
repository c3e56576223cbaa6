// ============================================================================
// sir_fs_jobs.v : estimator job slots, deadlines and grants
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
    dl_valid,
    dl_car,
    dl_horizon,
    hend_valid,
    hend_car,
    hend_base,
    nv_req_valid,
    nv_req_car,
    nv_req_code,
    sym_count,
    tail_busy,
    fin_turn,
    ramp_ack,
    ramp_ack_slot,
    ramp_phase,
    ramp_prod,
    upd_valid,
    upd_slot,
    upd_freq_in,
    upd_step,
    upd_phase_in,
    upd_mul,
    upd_ang,
    upd_ref,
    sym_valid,
    sym_slot,
    sym_sat,
    slice_we,
    slice_slot,
    slice_index,
    slice_bit,
    iss_valid_q,
    iss_slot_q,
    st_rd_addr,
    ramp_gnt_q,
    ramp_slot_q,
    tail_gnt_q,
    tail_slot_q,
    fin_gnt_q,
    fin_slot_q,
    slot_clear,
    slot_busy,
    slot_kill,
    slot_kind,
    slot_gen,
    slot_job,
    slot_step,
    slot_pass,
    slot_n,
    slot_first,
    slot_last,
    slot_bshift,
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
  localparam integer HOR_W = 18;  // deadline horizon in clocks
  localparam integer TIME_W = 20;  // deadline clock, compared modulo 2^20
  localparam integer LEFT_W = 10;
  localparam integer ANG_W = 18;  // CORDIC angle, 2^-18 cycle

  // clocks from the start of a pass to the release of a fast carrier
  localparam [LEFT_W-1:0] LEFT_NV = 10'd66;
  localparam [LEFT_W-1:0] LEFT_SLICE = 10'd151;
  localparam [LEFT_W-1:0] LEFT_FOLD = 10'd269;
  localparam [LEFT_W-1:0] LEFT_EST = 10'd527;
  localparam [LEFT_W-1:0] LEFT_EST_PASS = 10'd86;

  localparam [1:0] PASS_FREQ = 2'd0;
  localparam [1:0] PASS_SLICE = 2'd1;
  localparam [1:0] PASS_NV = 2'd2;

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
  input wire dl_valid;
  input wire [CAR_W-1:0] dl_car;
  input wire [HOR_W-1:0] dl_horizon;
  input wire hend_valid;
  input wire [CAR_W-1:0] hend_car;
  input wire [CNT_W-1:0] hend_base;
  input wire nv_req_valid;
  input wire [CAR_W-1:0] nv_req_car;
  input wire [SIR_HDR_LEN-1:0] nv_req_code;
  input wire [NCAR*CNT_W-1:0] sym_count;
  input wire tail_busy;
  input wire fin_turn;
  input wire ramp_ack;
  input wire [CW-1:0] ramp_ack_slot;
  input wire [PH_W-1:0] ramp_phase;
  input wire [PH_W-1:0] ramp_prod;
  input wire upd_valid;
  input wire [CW-1:0] upd_slot;
  input wire [SIR_FREQ_W-1:0] upd_freq_in;
  input wire [SIR_FREQ_W-1:0] upd_step;
  input wire [PH_W-1:0] upd_phase_in;
  input wire [PH_W-1:0] upd_mul;
  input wire [ANG_W-1:0] upd_ang;
  input wire [REF_W-1:0] upd_ref;
  input wire sym_valid;
  input wire [CW-1:0] sym_slot;
  input wire sym_sat;
  input wire slice_we;
  input wire [CW-1:0] slice_slot;
  input wire [5:0] slice_index;
  input wire slice_bit;
  output reg iss_valid_q;
  output reg [CW-1:0] iss_slot_q;
  output reg [CW+SLOT_W-1:0] st_rd_addr;
  output reg ramp_gnt_q;
  output reg [CW-1:0] ramp_slot_q;
  output reg tail_gnt_q;
  output reg [CW-1:0] tail_slot_q;
  output reg fin_gnt_q;
  output reg [CW-1:0] fin_slot_q;
  output wire [NC-1:0] slot_clear;
  output wire [NC-1:0] slot_busy;
  output wire [NC-1:0] slot_kill;
  output wire [NC*FIN_W-1:0] slot_kind;
  output wire [NC*SIR_GEN_W-1:0] slot_gen;
  output wire [NC*2-1:0] slot_job;
  output wire [NC*2-1:0] slot_step;
  output wire [NC*2-1:0] slot_pass;
  output wire [NC*7-1:0] slot_n;
  output wire [NC*7-1:0] slot_first;
  output wire [NC*7-1:0] slot_last;
  output wire [NC*3-1:0] slot_bshift;
  output wire [NC-1:0] slot_search;
  output wire [NC*SIR_FREQ_W-1:0] slot_freq;
  output wire [NC*PH_W-1:0] slot_phase;
  output wire [NC*REF_W-1:0] slot_ref;
  output wire [NC*PH_W-1:0] slot_ramp;
  output wire [NC*SIR_HDR_LEN-1:0] slot_hbits;

  // ==========================================================================
  // Deadlines
  // ==========================================================================
  // Each slot keeps the clock at which the header wait of its last detection
  // ends. A pass is due that deadline less the work that still follows it on
  // the carrier's own chain, and every grant goes to the requesting slot whose
  // pass is due first. The order of every pair of slots is registered, so a
  // grant is one level of AND-OR. Equal times go to the lower slot.
  reg [TIME_W-1:0] now_q;
  reg [TIME_W-1:0] dl_r[0:NC-1];
  reg [TIME_W-1:0] due_r[0:NC-1];
  reg [NC-1:0] first_q[0:NC-1];  // first_q[i][j]: slot i goes before slot j
  wire [NC*LEFT_W-1:0] slot_left;

  function automatic [LEFT_W-1:0] left(input [1:0] pass, input [1:0] step);
    begin
      case (pass)
        PASS_FREQ: left = LEFT_EST - ({{(LEFT_W - 2) {1'b0}}, step} * LEFT_EST_PASS);
        PASS_SLICE: left = LEFT_SLICE;
        PASS_NV: left = LEFT_NV;
        default: left = LEFT_FOLD;
      endcase
    end
  endfunction

  wire [CW-1:0] dl_slot = dl_car[CAR_W-1:1];
  wire dl_mine = dl_valid && (dl_car[0] == LANE_BIT);

  integer c;
  integer d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {TIME_W{1'b0}};
      for (c = 0; c < NC; c = c + 1) begin
        dl_r[c]    <= {TIME_W{1'b0}};
        due_r[c]   <= {TIME_W{1'b0}};
        first_q[c] <= {NC{1'b0}};
      end
    end else begin
      now_q <= now_q + 1'b1;
      if (dl_mine) begin
        dl_r[dl_slot] <= now_q + {{(TIME_W - HOR_W) {1'b0}}, dl_horizon};
      end
      for (c = 0; c < NC; c = c + 1) begin
        due_r[c] <= dl_r[c] - {{(TIME_W - LEFT_W) {1'b0}}, slot_left[c*LEFT_W+:LEFT_W]};
        for (d = 0; d < NC; d = d + 1) begin
          if (c < d) begin
            first_q[c][d] <= !ahead(due_r[d], due_r[c]);
          end else if (c > d) begin
            first_q[c][d] <= ahead(due_r[c], due_r[d]);
          end else begin
            first_q[c][d] <= 1'b1;
          end
        end
      end
    end
  end

  // a ahead of b modulo 2^TIME_W
  function automatic ahead(input [TIME_W-1:0] a, input [TIME_W-1:0] b);
    reg [TIME_W-1:0] diff;
    begin
      diff  = a - b;
      ahead = diff[TIME_W-1];
    end
  endfunction

  // the requesting slot that goes before every other requesting slot
  function automatic [CW:0] pick(input [NC-1:0] req);
    integer i;
    integer j;
    reg win;
    reg [CW:0] sel;
    begin
      // the lowest request stands in, should stale deadlines ever wrap into
      // an order without a first slot
      sel = {1'b0, {CW{1'b0}}};
      for (i = NC - 1; i >= 0; i = i - 1) begin
        if (req[i]) begin
          sel = {1'b1, i[CW-1:0]};
        end
      end
      for (i = 0; i < NC; i = i + 1) begin
        win = req[i];
        for (j = 0; j < NC; j = j + 1) begin
          if (req[j] && !first_q[i][j]) begin
            win = 1'b0;
          end
        end
        if (win) begin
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

  // a registered grant masks its slot until the slot has left the request
  wire [NC-1:0] ramp_mask = ramp_gnt_q ? ({{(NC - 1) {1'b0}}, 1'b1} << ramp_slot_q) : {NC{1'b0}};
  wire [NC-1:0] fin_mask = fin_gnt_q ? ({{(NC - 1) {1'b0}}, 1'b1} << fin_slot_q) : {NC{1'b0}};

  wire [  CW:0] iss_pick = pick(iss_req);
  wire [  CW:0] ramp_pick = pick(ramp_req & ~ramp_mask);
  wire [  CW:0] tail_pick = pick(tail_req);
  wire [  CW:0] fin_pick = pick(fin_req & ~fin_mask);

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
  // Store read address
  // ==========================================================================
  // The address of the issued symbol is registered with the grant, from the
  // slot's base and index plus one for the slot issued now, so the store sees
  // it straight from a register.
  wire [NC*SLOT_W-1:0] slot_base;
  wire [NC*SLOT_W-1:0] addr_next;

  always @(posedge clk) begin
    st_rd_addr <= {iss_pick[CW-1:0], addr_next[iss_pick[CW-1:0]*SLOT_W+:SLOT_W]};
  end

  // ==========================================================================
  // Pass start and update values
  // ==========================================================================
  wire [PH_W-1:0] ramp_value = ramp_phase + ramp_prod;
  wire [SIR_FREQ_W-1:0] upd_freq = upd_freq_in + upd_step;
  wire [PH_W-1:0] upd_phase = upd_phase_in + upd_mul + {upd_ang, 3'd0};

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
          .hend_base  (hend_base),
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
          .p1_sat     (sym_valid && sym_sat && (sym_slot == me)),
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
          .kill_q     (slot_kill[k]),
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

      assign slot_left[k*LEFT_W+:LEFT_W] = left(slot_pass[k*2+:2], slot_step[k*2+:2]);
      assign addr_next[k*SLOT_W+:SLOT_W] = slot_base[k*SLOT_W+:SLOT_W] + slot_n[k*7+:7]
          + {{(SLOT_W - 1) {1'b0}}, iss_valid_q && (iss_slot_q == me)};
    end
  endgenerate

endmodule
