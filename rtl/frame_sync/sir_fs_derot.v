// ============================================================================
// sir_fs_derot.v : estimator symbol read, derotation and shared CORDIC
// ============================================================================

module sir_fs_derot (
    clk,
    rst_n,
    state_q,
    job_car_q,
    job_base_q,
    n_q,
    ramp_cur,
    pass_q,
    hbits_q,
    norm_acc_re,
    norm_acc_im,
    norm_sum_re,
    norm_sum_im,
    st_rd_en,
    st_rd_addr,
    st_rd_data,
    p1_valid,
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
  localparam integer ST_ADDR_W = SIR_CAR_W + SLOT_W;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer PH_W = 21;  // phase ramp, 2^-21 cycle
  localparam integer CD_W = 24;  // CORDIC data
  localparam integer ANG_W = 18;  // CORDIC angle, 2^-18 cycle
  localparam integer CTAG_W = 8;

  // passes
  localparam [1:0] PASS_SLICE = 2'd1;

  // sequencer states
  localparam [4:0] S_RUN = 5'd4;
  localparam [4:0] S_VEC_ACC = 5'd7;
  localparam [4:0] S_VEC_SUM = 5'd8;

  input wire clk;
  input wire rst_n;
  input wire [4:0] state_q;
  input wire [SIR_CAR_W-1:0] job_car_q;
  input wire [SLOT_W-1:0] job_base_q;
  input wire [6:0] n_q;
  input wire [PH_W-1:0] ramp_cur;
  input wire [1:0] pass_q;
  input wire [SIR_HDR_LEN-1:0] hbits_q;
  input wire [CD_W-1:0] norm_acc_re;
  input wire [CD_W-1:0] norm_acc_im;
  input wire [CD_W-1:0] norm_sum_re;
  input wire [CD_W-1:0] norm_sum_im;
  output wire st_rd_en;
  output wire [ST_ADDR_W-1:0] st_rd_addr;
  input wire [ST_W-1:0] st_rd_data;
  output reg p1_valid;
  output wire p1_sat;
  output wire cd_out_valid;
  output wire [CD_W-1:0] cd_out_x;
  output wire [CD_W-1:0] cd_out_y;
  output wire [ANG_W-1:0] cd_out_angle;
  output wire [CTAG_W-1:0] cd_out_tag;

  // ==========================================================================
  // Store read and symbol preparation
  // ==========================================================================
  wire in_run = (state_q == S_RUN);
  assign st_rd_en   = in_run;
  assign st_rd_addr = {job_car_q, job_base_q + n_q};

  reg [      6:0] p1_n;
  reg [ANG_W-1:0] p1_angle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= in_run;
    end
  end

  // the CORDIC turns by minus the ramp phase
  wire [PH_W-1:0] ramp_neg = ~ramp_cur + 1'b1;

  always @(posedge clk) begin
    p1_n     <= n_q;
    p1_angle <= ramp_neg[PH_W-1:PH_W-ANG_W] + {{(ANG_W - 1) {1'b0}}, ramp_neg[PH_W-ANG_W-1]};
  end

  wire [SIR_SMP_W-1:0] p1_i = st_rd_data[2*SIR_SMP_W-1:SIR_SMP_W];
  wire [SIR_SMP_W-1:0] p1_q = st_rd_data[SIR_SMP_W-1:0];
  assign p1_sat = st_rd_data[ST_W-1];
  wire [5:0] p1_h = p1_n[5:0] - 6'd32;
  wire p1_sof = (p1_n < 7'd32);
  wire p1_bit = p1_sof ? SIR_SOF_WORD[5'd31-p1_n[4:0]] : hbits_q[p1_h];
  wire p1_neg = (pass_q != PASS_SLICE) && p1_bit;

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

  // tag: {vector, n} or {vector, sum select}
  always @(*) begin
    cd_in_valid  = 1'b0;
    cd_in_vector = 1'b0;
    cd_in_x      = {{(CD_W - SIR_SMP_W - 5) {p1_x[SIR_SMP_W]}}, p1_x, 4'd0};
    cd_in_y      = {{(CD_W - SIR_SMP_W - 5) {p1_y[SIR_SMP_W]}}, p1_y, 4'd0};
    cd_in_angle  = p1_angle;
    cd_in_tag    = {1'b0, p1_n};
    if (p1_valid) begin
      cd_in_valid = 1'b1;
    end else if (state_q == S_VEC_ACC) begin
      cd_in_valid  = 1'b1;
      cd_in_vector = 1'b1;
      cd_in_x      = norm_acc_re;
      cd_in_y      = norm_acc_im;
      cd_in_tag    = {1'b1, 7'd0};
    end else if (state_q == S_VEC_SUM) begin
      cd_in_valid  = 1'b1;
      cd_in_vector = 1'b1;
      cd_in_x      = norm_sum_re;
      cd_in_y      = norm_sum_im;
      cd_in_tag    = {1'b1, 7'd1};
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
