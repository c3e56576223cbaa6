// ============================================================================
// sir_ob_pack_stub.sv : free beat source in place of sir_ob_pack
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
  localparam integer NLLR_W = 4;
  localparam integer SIDE_W = SIR_TUSER_TRUNC + 1;
  localparam integer USED_CARS = 2;
  localparam integer SEQ_W = 5;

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
  output wire beat_valid;
  output wire [SIR_CAR_W-1:0] beat_car;
  output wire [LLR_BITS-1:0] beat_data;
  output wire [NLLR_W-1:0] beat_nllr;
  output wire [SIDE_W-1:0] beat_side;
  output wire beat_range;
  output wire beat_tail;

  // Left undriven, so the proof treats them as free inputs. Only the frame
  // flags and the beat number are free, the other fields do not steer the
  // buffer. A tail is a frame's last beat, as the assembly makes it.
  wire free_valid;
  wire [SIR_CAR_W-1:0] free_car;
  wire free_sof;
  wire free_last;
  wire free_tail;

  // Every beat carries its number within its carrier, so the harness can
  // tell beats apart at the stream.
  reg [SEQ_W-1:0] seq_q[0:USED_CARS-1];

  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < USED_CARS; c = c + 1) begin
        seq_q[c] <= {SEQ_W{1'b0}};
      end
    end else if (free_valid) begin
      seq_q[free_car] <= seq_q[free_car] + 1'b1;
    end
  end

  always @(*) begin
    assume (free_car < USED_CARS);
    if (free_valid) begin
      assume (seq_q[free_car] != {SEQ_W{1'b1}});
      assume (!free_tail || (free_last && !free_sof));
    end
  end

  assign beat_valid = free_valid;
  assign beat_car   = free_car;
  assign beat_data  = {{(LLR_BITS - SEQ_W) {1'b0}}, seq_q[free_car]};
  assign beat_nllr  = {NLLR_W{1'b0}};
  assign beat_side  = {free_last, {(SIDE_W - 2) {1'b0}}, free_sof};
  assign beat_range = 1'b0;
  assign beat_tail  = free_tail;

endmodule
