// ============================================================================
// sir_fs_derot.v : estimator symbol read, derotation and shared CORDIC
// ============================================================================

module sir_fs_derot #(
    parameter integer NC = 8,
    parameter integer CW = 3
) (
    clk,
    rst_n,
    iss_valid_q,
    iss_slot_q,
    slot_n,
    slot_ramp,
    slot_pass,
    slot_hbits,
    vec_valid,
    vec_slot,
    vec_sel,
    vec_x,
    vec_y,
    st_rd_data,
    sym_valid,
    sym_slot,
    cd_out_valid,
    cd_out_x,
    cd_out_y,
    cd_out_angle,
    cd_out_tag
);

  `include "sir_defs.vh"

  localparam integer ST_W = 2 * SIR_SMP_W + 1;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer PH_W = 21;  // phase ramp, 2^-21 cycle
  localparam integer CD_W = 24;  // CORDIC data
  localparam integer ANG_W = 18;  // CORDIC angle, 2^-18 cycle
  localparam integer CTAG_W = CW + 8;  // vector, slot, symbol or vector select

  // passes
  localparam [1:0] PASS_SLICE = 2'd1;
  localparam [1:0] PASS_FOLD = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire iss_valid_q;
  input wire [CW-1:0] iss_slot_q;
  input wire [NC*7-1:0] slot_n;
  input wire [NC*PH_W-1:0] slot_ramp;
  input wire [NC*2-1:0] slot_pass;
  input wire [NC*SIR_HDR_LEN-1:0] slot_hbits;
  input wire vec_valid;
  input wire [CW-1:0] vec_slot;
  input wire vec_sel;
  input wire [CD_W-1:0] vec_x;
  input wire [CD_W-1:0] vec_y;
  input wire [ST_W-1:0] st_rd_data;
  output reg sym_valid;
  output reg [CW-1:0] sym_slot;
  output wire cd_out_valid;
  output wire [CD_W-1:0] cd_out_x;
  output wire [CD_W-1:0] cd_out_y;
  output wire [ANG_W-1:0] cd_out_angle;
  output wire [CTAG_W-1:0] cd_out_tag;

  // ==========================================================================
  // Store read and symbol preparation
  // ==========================================================================
  wire [          6:0] iss_n = slot_n[iss_slot_q*7+:7];
  wire [     PH_W-1:0] ramp_cur = slot_ramp[iss_slot_q*PH_W+:PH_W];

  // The store word of an issue arrives two clocks later, from the output
  // register behind the store banks. The symbol's slot values are looked up
  // in the clock after the issue and carried along with it.
  reg              p1_valid;
  reg  [     CW-1:0] p1_slot;
  reg  [        6:0] p1_n;
  reg  [  ANG_W-1:0] p1_angle;
  reg  [        6:0] sym_n;
  reg  [  ANG_W-1:0] sym_angle;
  reg                sym_neg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid  <= 1'b0;
      sym_valid <= 1'b0;
    end else begin
      p1_valid  <= iss_valid_q;
      sym_valid <= p1_valid;
    end
  end

  // the CORDIC turns by minus the ramp phase
  wire [PH_W-1:0] ramp_neg = ~ramp_cur + 1'b1;

  always @(posedge clk) begin
    p1_n     <= iss_n;
    p1_slot  <= iss_slot_q;
    p1_angle <= ramp_neg[PH_W-1:PH_W-ANG_W] + {{(ANG_W - 1) {1'b0}}, ramp_neg[PH_W-ANG_W-1]};
  end

  wire [1:0] p1_pass = slot_pass[p1_slot*2+:2];
  wire [5:0] p1_h = p1_n[5:0] - 6'd32;
  wire p1_sof = (p1_n < 7'd32);
  wire [SIR_HDR_LEN-1:0] p1_hbits = slot_hbits[p1_slot*SIR_HDR_LEN+:SIR_HDR_LEN];
  wire p1_hbit = p1_hbits[p1_h];
  wire p1_bit = p1_sof ? SIR_SOF_WORD[5'd31-p1_n[4:0]] : p1_hbit;
  // the folded pass slices the header and leaves its signs to the slicer
  wire p1_neg = (p1_pass != PASS_SLICE) && !((p1_pass == PASS_FOLD) && !p1_sof) && p1_bit;

  always @(posedge clk) begin
    sym_n     <= p1_n;
    sym_slot  <= p1_slot;
    sym_angle <= p1_angle;
    sym_neg   <= p1_neg;
  end

  wire [SIR_SMP_W-1:0] sym_i = st_rd_data[2*SIR_SMP_W-1:SIR_SMP_W];
  wire [SIR_SMP_W-1:0] sym_q = st_rd_data[SIR_SMP_W-1:0];

  // multiply by (-j)^(n mod 2) and by the known symbol sign
  reg [SIR_SMP_W:0] sym_x;
  reg [SIR_SMP_W:0] sym_y;

  always @(*) begin
    if (sym_n[0]) begin
      sym_x = {sym_q[SIR_SMP_W-1], sym_q};
      sym_y = -{sym_i[SIR_SMP_W-1], sym_i};
    end else begin
      sym_x = {sym_i[SIR_SMP_W-1], sym_i};
      sym_y = {sym_q[SIR_SMP_W-1], sym_q};
    end
    if (sym_neg) begin
      sym_x = -sym_x;
      sym_y = -sym_y;
    end
  end

  wire unused_sat = &{1'b0, st_rd_data[ST_W-1]};

  // vectoring inputs, one clock behind the lane like the symbols
  reg              vec_valid_q;
  reg              vec_sel_q;
  reg [    CW-1:0] vec_slot_q;
  reg [  CD_W-1:0] vec_x_q;
  reg [  CD_W-1:0] vec_y_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid_q <= 1'b0;
    end else begin
      vec_valid_q <= vec_valid;
    end
  end

  always @(posedge clk) begin
    vec_sel_q  <= vec_sel;
    vec_slot_q <= vec_slot;
    vec_x_q    <= vec_x;
    vec_y_q    <= vec_y;
  end

  // ==========================================================================
  // Shared CORDIC
  // ==========================================================================
  reg              cd_in_valid;
  reg              cd_in_vector;
  reg [  CD_W-1:0] cd_in_x;
  reg [  CD_W-1:0] cd_in_y;
  reg [ ANG_W-1:0] cd_in_angle;
  reg [CTAG_W-1:0] cd_in_tag;

  // tag: {vector, slot, n} or {vector, slot, sum select}
  always @(*) begin
    cd_in_valid  = 1'b0;
    cd_in_vector = 1'b0;
    cd_in_x      = {{(CD_W - SIR_SMP_W - 5) {sym_x[SIR_SMP_W]}}, sym_x, 4'd0};
    cd_in_y      = {{(CD_W - SIR_SMP_W - 5) {sym_y[SIR_SMP_W]}}, sym_y, 4'd0};
    cd_in_angle  = sym_angle;
    cd_in_tag    = {1'b0, sym_slot, sym_n};
    if (sym_valid) begin
      cd_in_valid = 1'b1;
    end else if (vec_valid_q) begin
      cd_in_valid  = 1'b1;
      cd_in_vector = 1'b1;
      cd_in_x      = vec_x_q;
      cd_in_y      = vec_y_q;
      cd_in_tag    = {1'b1, vec_slot_q, 6'd0, vec_sel_q};
    end
  end

  sir_cordic #(
      .DATA_W(CD_W),
      .TAG_W (CTAG_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cd_in_valid),
      .in_vector(cd_in_vector),
      .in_x     (cd_in_x),
      .in_y     (cd_in_y),
      .in_angle (cd_in_angle),
      .in_tag   (cd_in_tag),
      .out_valid(cd_out_valid),
      .out_x    (cd_out_x),
      .out_y    (cd_out_y),
      .out_angle(cd_out_angle),
      .out_tag  (cd_out_tag)
  );

endmodule
