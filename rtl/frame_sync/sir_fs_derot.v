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
    slot_base,
    slot_n,
    slot_ramp,
    slot_pass,
    slot_hbits,
    vec_valid,
    vec_slot,
    vec_sel,
    vec_x,
    vec_y,
    st_rd_en,
    st_rd_addr,
    st_rd_data,
    p1_valid,
    p1_slot,
    p1_sat,
    cd_out_valid,
    cd_out_x,
    cd_out_y,
    cd_out_angle,
    cd_out_tag
);

  `include "sir_defs.vh"

  localparam integer SLOT_W = 7;
  localparam integer ST_W = 2 * SIR_SMP_W + 1;
  localparam integer ST_ADDR_W = CW + SLOT_W;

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
  input wire [NC*SLOT_W-1:0] slot_base;
  input wire [NC*7-1:0] slot_n;
  input wire [NC*PH_W-1:0] slot_ramp;
  input wire [NC*2-1:0] slot_pass;
  input wire [NC*SIR_HDR_LEN-1:0] slot_hbits;
  input wire vec_valid;
  input wire [CW-1:0] vec_slot;
  input wire vec_sel;
  input wire [CD_W-1:0] vec_x;
  input wire [CD_W-1:0] vec_y;
  output wire st_rd_en;
  output wire [ST_ADDR_W-1:0] st_rd_addr;
  input wire [ST_W-1:0] st_rd_data;
  output reg p1_valid;
  output reg [CW-1:0] p1_slot;
  output wire p1_sat;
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

  // store address of each slot, one clock ahead
  //
  // Base plus index is summed from the previous clock's slot registers, plus
  // one for the slot issued then, so the address leaves through a mux only.
  // A slot issues only while running, where its base holds and its index
  // steps by one per issue, so the sum can be stale only in a clock where
  // that slot cannot issue.
  reg  [NC*SLOT_W-1:0] addr_next_q;

  genvar slot;

  generate
    for (slot = 0; slot < NC; slot = slot + 1) begin : g_addr
      localparam [CW-1:0] SLOT_ID = slot;

      always @(posedge clk) begin
        addr_next_q[slot*SLOT_W+:SLOT_W] <= slot_base[slot*SLOT_W+:SLOT_W] + slot_n[slot*7+:7]
                                          + {{(SLOT_W - 1) {1'b0}}, iss_valid_q && (iss_slot_q == SLOT_ID)};
      end
    end
  endgenerate

  assign st_rd_en   = iss_valid_q;
  assign st_rd_addr = {iss_slot_q, addr_next_q[iss_slot_q*SLOT_W+:SLOT_W]};

  reg [      6:0] p1_n;
  reg [ANG_W-1:0] p1_angle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= iss_valid_q;
    end
  end

  // the CORDIC turns by minus the ramp phase
  wire [PH_W-1:0] ramp_neg = ~ramp_cur + 1'b1;

  always @(posedge clk) begin
    p1_n     <= iss_n;
    p1_slot  <= iss_slot_q;
    p1_angle <= ramp_neg[PH_W-1:PH_W-ANG_W] + {{(ANG_W - 1) {1'b0}}, ramp_neg[PH_W-ANG_W-1]};
  end

  wire [SIR_SMP_W-1:0] p1_i = st_rd_data[2*SIR_SMP_W-1:SIR_SMP_W];
  wire [SIR_SMP_W-1:0] p1_q = st_rd_data[SIR_SMP_W-1:0];
  assign p1_sat = st_rd_data[ST_W-1];
  wire [1:0] p1_pass = slot_pass[p1_slot*2+:2];
  wire [5:0] p1_h = p1_n[5:0] - 6'd32;
  wire p1_sof = (p1_n < 7'd32);
  wire [SIR_HDR_LEN-1:0] p1_hbits = slot_hbits[p1_slot*SIR_HDR_LEN+:SIR_HDR_LEN];
  wire p1_hbit = p1_hbits[p1_h];
  wire p1_bit = p1_sof ? SIR_SOF_WORD[5'd31-p1_n[4:0]] : p1_hbit;
  // the folded pass slices the header and leaves its signs to the slicer
  wire p1_neg = (p1_pass != PASS_SLICE) && !((p1_pass == PASS_FOLD) && !p1_sof) && p1_bit;

  // multiply by (-j)^(n mod 2) and by the known symbol sign
  reg [SIR_SMP_W:0] p1_x;
  reg [SIR_SMP_W:0] p1_y;

  always @(*) begin
    if (p1_n[0]) begin
      p1_x = {p1_q[SIR_SMP_W-1], p1_q};
      p1_y = -{p1_i[SIR_SMP_W-1], p1_i};
    end else begin
      p1_x = {p1_i[SIR_SMP_W-1], p1_i};
      p1_y = {p1_q[SIR_SMP_W-1], p1_q};
    end
    if (p1_neg) begin
      p1_x = -p1_x;
      p1_y = -p1_y;
    end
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
    cd_in_x      = {{(CD_W - SIR_SMP_W - 5) {p1_x[SIR_SMP_W]}}, p1_x, 4'd0};
    cd_in_y      = {{(CD_W - SIR_SMP_W - 5) {p1_y[SIR_SMP_W]}}, p1_y, 4'd0};
    cd_in_angle  = p1_angle;
    cd_in_tag    = {1'b0, p1_slot, p1_n};
    if (p1_valid) begin
      cd_in_valid = 1'b1;
    end else if (vec_valid) begin
      cd_in_valid  = 1'b1;
      cd_in_vector = 1'b1;
      cd_in_x      = vec_x;
      cd_in_y      = vec_y;
      cd_in_tag    = {1'b1, vec_slot, 6'd0, vec_sel};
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
