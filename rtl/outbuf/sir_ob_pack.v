// ============================================================================
// sir_ob_pack.v : per-carrier LLR assembly into 64-bit beats
// ============================================================================

module sir_ob_pack (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    dm_valid,
    dm_tag,
    dm_llr,
    dm_nllr,
    dm_last,
    dm_slip,
    dm_lost,
    hd_out_valid,
    hd_out_car,
    hd_out_gen,
    hd_out_ok,
    hd_out_bits,
    hd_out_ncorr,
    beat_valid,
    beat_car,
    beat_data,
    beat_nllr,
    beat_side,
    beat_range,
    beat_tail
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer LLR_BITS = SIR_LLR_PER_BEAT * SIR_LLR_W;
  localparam integer COMB_W = LLR_BITS + 2 * SIR_LLR_W;
  localparam integer NLLR_W = 4;
  localparam integer HDR_W = SIR_HDR_K + 2;
  localparam integer SIDE_LAST = SIR_TUSER_TRUNC;
  localparam integer SIDE_W = SIDE_LAST + 1;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire dm_valid;
  input wire [SIR_TAG_W-1:0] dm_tag;
  input wire [3*SIR_LLR_W-1:0] dm_llr;
  input wire [1:0] dm_nllr;
  input wire dm_last;
  input wire dm_slip;
  input wire dm_lost;
  input wire hd_out_valid;
  input wire [SIR_CAR_W-1:0] hd_out_car;
  input wire [SIR_GEN_W-1:0] hd_out_gen;
  input wire hd_out_ok;
  input wire [SIR_HDR_K-1:0] hd_out_bits;
  input wire [1:0] hd_out_ncorr;
  output reg beat_valid;
  output reg [SIR_CAR_W-1:0] beat_car;
  output reg [LLR_BITS-1:0] beat_data;
  output reg [NLLR_W-1:0] beat_nllr;
  output reg [SIDE_W-1:0] beat_side;
  output reg beat_range;
  output reg beat_tail;

  // ==========================================================================
  // Input stage
  // ==========================================================================
  wire [SIR_CAR_W-1:0] dm_car = dm_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] dm_gen = dm_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire dm_fresh = (dm_gen == rf_gen[dm_car*SIR_GEN_W+:SIR_GEN_W]) &&
      !(rf_restart_valid && (rf_restart_car == dm_car));

  reg in_valid_s1;
  reg [SIR_CAR_W-1:0] in_car_s1;
  reg in_first_s1;
  reg in_sat_s1;
  reg in_range_s1;
  reg [3*SIR_LLR_W-1:0] in_llr_s1;
  reg [1:0] in_nllr_s1;
  reg in_last_s1;
  reg in_slip_s1;
  reg in_lost_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
    end else begin
      in_valid_s1 <= dm_valid && dm_fresh;
    end
  end

  // LLRs past the count are forced to zero, so unused TDATA bits stay zero
  always @(posedge clk) begin
    in_car_s1 <= dm_car;
    in_first_s1 <= dm_tag[SIR_TAG_FIRST];
    in_sat_s1 <= dm_tag[SIR_TAG_SAT];
    in_range_s1 <= dm_tag[SIR_TAG_EQRANGE];
    in_llr_s1   <= dm_llr & {{SIR_LLR_W{dm_nllr > 2'd2}}, {SIR_LLR_W{dm_nllr > 2'd1}},
                             {SIR_LLR_W{dm_nllr > 2'd0}}};
    in_nllr_s1 <= dm_nllr;
    in_last_s1 <= dm_last;
    in_slip_s1 <= dm_slip;
    in_lost_s1 <= dm_lost;
  end

  // ==========================================================================
  // Per-carrier context
  // ==========================================================================
  reg [LLR_BITS-1:0] asm_data_q[0:NC-1];
  reg [NLLR_W-1:0] asm_cnt_q[0:NC-1];
  reg [NC-1:0] in_frame_q;
  reg [NC-1:0] sof_pend_q;
  reg [NC-1:0] sat_q;
  reg [NC-1:0] slip_q;
  reg [NC-1:0] lost_q;
  reg [NC-1:0] range_q;
  reg [HDR_W-1:0] hdr_next_q[0:NC-1];
  reg [HDR_W-1:0] hdr_frame_q[0:NC-1];

  // header latch
  wire hd_take = hd_out_valid && hd_out_ok &&
      (hd_out_gen == rf_gen[hd_out_car*SIR_GEN_W+:SIR_GEN_W]) &&
      !(rf_restart_valid && (rf_restart_car == hd_out_car));

  always @(posedge clk) begin
    if (hd_take) begin
      hdr_next_q[hd_out_car] <= {hd_out_ncorr, hd_out_bits};
    end
  end

  // ==========================================================================
  // Assembly
  // ==========================================================================
  wire kill_s1 = rf_restart_valid && (rf_restart_car == in_car_s1);
  wire act_s1 = in_valid_s1 && !kill_s1 && (in_first_s1 || in_frame_q[in_car_s1]);

  wire [NLLR_W-1:0] base_cnt = in_first_s1 ? {NLLR_W{1'b0}} : asm_cnt_q[in_car_s1];
  wire [LLR_BITS-1:0] base_data = in_first_s1 ? {LLR_BITS{1'b0}} : asm_data_q[in_car_s1];
  wire [NLLR_W-1:0] total = base_cnt + {2'b00, in_nllr_s1};
  wire [  COMB_W-1:0]  shifted = {{(COMB_W - 3 * SIR_LLR_W) {1'b0}}, in_llr_s1} << (base_cnt * SIR_LLR_W);
  wire [COMB_W-1:0] comb = {{(2 * SIR_LLR_W) {1'b0}}, base_data} | shifted;
  wire full = total >= SIR_LLR_PER_BEAT[NLLR_W-1:0];
  wire emit_a = full || in_last_s1;
  wire emit_b = in_last_s1 && (total > SIR_LLR_PER_BEAT[NLLR_W-1:0]);
  wire [NLLR_W-1:0] rest = total - SIR_LLR_PER_BEAT[NLLR_W-1:0];

  wire sat_now = (!in_first_s1 && sat_q[in_car_s1]) || in_sat_s1;
  wire slip_now = (!in_first_s1 && slip_q[in_car_s1]) || in_slip_s1;
  wire lost_now = (!in_first_s1 && lost_q[in_car_s1]) || in_lost_s1;
  wire [HDR_W-1:0] hdr_now = in_first_s1 ? hdr_next_q[in_car_s1] : hdr_frame_q[in_car_s1];
  wire sof_now = in_first_s1 || sof_pend_q[in_car_s1];

  // a flagged symbol marks the beat that takes its first LLR
  wire range_now = (!in_first_s1 && range_q[in_car_s1]) || in_range_s1;

  wire [SIDE_W-1:0] side_a = {in_last_s1 && !emit_b, lost_now, slip_now, sat_now, hdr_now, sof_now};
  wire [SIDE_W-1:0] side_b = {1'b1, lost_now, slip_now, sat_now, hdr_now, 1'b0};

  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= {NC{1'b0}};
      sof_pend_q <= {NC{1'b0}};
      sat_q      <= {NC{1'b0}};
      slip_q     <= {NC{1'b0}};
      lost_q     <= {NC{1'b0}};
      range_q    <= {NC{1'b0}};
      for (k = 0; k < NC; k = k + 1) begin
        asm_cnt_q[k] <= {NLLR_W{1'b0}};
      end
    end else begin
      if (act_s1) begin
        in_frame_q[in_car_s1] <= !in_last_s1;
        sof_pend_q[in_car_s1] <= sof_now && !emit_a;
        sat_q[in_car_s1]      <= sat_now;
        slip_q[in_car_s1]     <= slip_now;
        lost_q[in_car_s1]     <= lost_now;
        range_q[in_car_s1]    <= range_now && !emit_a;
        if (in_last_s1) begin
          asm_cnt_q[in_car_s1] <= {NLLR_W{1'b0}};
        end else if (full) begin
          asm_cnt_q[in_car_s1] <= rest;
        end else begin
          asm_cnt_q[in_car_s1] <= total;
        end
      end
      if (rf_restart_valid) begin
        in_frame_q[rf_restart_car] <= 1'b0;
        sof_pend_q[rf_restart_car] <= 1'b0;
        asm_cnt_q[rf_restart_car]  <= {NLLR_W{1'b0}};
        range_q[rf_restart_car]    <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (act_s1) begin
      asm_data_q[in_car_s1] <= full ? {{(LLR_BITS - 2 * SIR_LLR_W) {1'b0}}, comb[COMB_W-1:LLR_BITS]} :
          comb[LLR_BITS-1:0];
      if (in_first_s1) begin
        hdr_frame_q[in_car_s1] <= hdr_now;
      end
    end
  end

  // ==========================================================================
  // Beat output, the straddle beat follows one clock later
  // ==========================================================================
  reg                    b_pend_q;
  reg  [  SIR_CAR_W-1:0] b_car_q;
  reg  [2*SIR_LLR_W-1:0] b_data_q;
  reg  [     NLLR_W-1:0] b_nllr_q;
  reg  [     SIDE_W-1:0] b_side_q;

  wire                   b_kill = rf_restart_valid && (rf_restart_car == b_car_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      b_pend_q   <= 1'b0;
    end else begin
      beat_valid <= (act_s1 && emit_a) || (b_pend_q && !b_kill);
      b_pend_q   <= act_s1 && emit_b;
    end
  end

  always @(posedge clk) begin
    if (act_s1 && emit_a) begin
      beat_car   <= in_car_s1;
      beat_data  <= comb[LLR_BITS-1:0];
      beat_nllr  <= full ? SIR_LLR_PER_BEAT[NLLR_W-1:0] : total;
      beat_side  <= side_a;
      beat_range <= range_now;
      beat_tail  <= 1'b0;
    end else begin
      beat_car   <= b_car_q;
      beat_data  <= {{(LLR_BITS - 2 * SIR_LLR_W) {1'b0}}, b_data_q};
      beat_nllr  <= b_nllr_q;
      beat_side  <= b_side_q;
      beat_range <= 1'b0;
      beat_tail  <= 1'b1;
    end
    b_car_q  <= in_car_s1;
    b_data_q <= comb[COMB_W-1:LLR_BITS];
    b_nllr_q <= rest;
    b_side_q <= side_b;
  end

endmodule
