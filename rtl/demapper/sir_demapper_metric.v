// ============================================================================
// sir_demapper_metric.v : max-log metric differences and hard decisions
// ============================================================================

module sir_demapper_metric (
    clk,
    sym_i,
    sym_q,
    sym_mod,
    sym_parity,
    hard,
    mag
);

  `include "sir_defs.vh"

  localparam integer SUM_W = SIR_SMP_W + 1;
  localparam integer PROJ_W = 26;  // projections and differences, 2^20 per unit
  localparam integer MAG_W = 16;
  localparam integer MAG_SH = 9;
  localparam integer NBIT = 3;

  input wire clk;
  input wire [SIR_SMP_W-1:0] sym_i;
  input wire [SIR_SMP_W-1:0] sym_q;
  input wire [1:0] sym_mod;
  input wire sym_parity;
  output reg [NBIT-1:0] hard;
  output reg [NBIT*MAG_W-1:0] mag;

  // ==========================================================================
  // Stage 1: sum and difference
  // ==========================================================================
  reg signed [    SUM_W-1:0] sum_s1;
  reg signed [    SUM_W-1:0] dif_s1;
  reg signed [SIR_SMP_W-1:0] i_s1;
  reg signed [SIR_SMP_W-1:0] q_s1;
  reg        [          1:0] mod_s1;
  reg                        par_s1;

  always @(posedge clk) begin
    sum_s1 <= {sym_i[SIR_SMP_W-1], sym_i} + {sym_q[SIR_SMP_W-1], sym_q};
    dif_s1 <= {sym_q[SIR_SMP_W-1], sym_q} - {sym_i[SIR_SMP_W-1], sym_i};
    i_s1   <= sym_i;
    q_s1   <= sym_q;
    mod_s1 <= sym_mod;
    par_s1 <= sym_parity;
  end

  // ==========================================================================
  // Stage 2: projections
  // ==========================================================================
  // 181 = 128 + 32 + 16 + 4 + 1, the constant 256 / sqrt(2)
  function automatic signed [PROJ_W-1:0] times181;
    input signed [SUM_W-1:0] v;
    reg signed [PROJ_W-1:0] w;
    begin
      w        = {{(PROJ_W - SUM_W) {v[SUM_W-1]}}, v};
      times181 = (w <<< 7) + (w <<< 5) + (w <<< 4) + (w <<< 2) + w;
    end
  endfunction

  reg signed [PROJ_W-1:0] pa_s2;
  reg signed [PROJ_W-1:0] pb_s2;
  reg signed [PROJ_W-1:0] pc_s2;
  reg signed [PROJ_W-1:0] pd_s2;
  reg        [       1:0] mod_s2;
  reg                     par_s2;

  always @(posedge clk) begin
    pa_s2  <= {{(PROJ_W - SIR_SMP_W - 8) {i_s1[SIR_SMP_W-1]}}, i_s1, 8'd0};
    pb_s2  <= {{(PROJ_W - SIR_SMP_W - 8) {q_s1[SIR_SMP_W-1]}}, q_s1, 8'd0};
    pc_s2  <= times181(sum_s1);
    pd_s2  <= times181(dif_s1);
    mod_s2 <= mod_s1;
    par_s2 <= par_s1;
  end

  // ==========================================================================
  // Stage 3: negated and absolute projections
  // ==========================================================================
  reg signed [PROJ_W-1:0] pa_s3;
  reg signed [PROJ_W-1:0] pb_s3;
  reg signed [PROJ_W-1:0] pc_s3;
  reg signed [PROJ_W-1:0] pd_s3;
  reg signed [PROJ_W-1:0] na_s3;
  reg signed [PROJ_W-1:0] nb_s3;
  reg signed [PROJ_W-1:0] nc_s3;
  reg signed [PROJ_W-1:0] nd_s3;
  reg        [       1:0] mod_s3;
  reg                     par_s3;

  always @(posedge clk) begin
    pa_s3  <= pa_s2;
    pb_s3  <= pb_s2;
    pc_s3  <= pc_s2;
    pd_s3  <= pd_s2;
    na_s3  <= -pa_s2;
    nb_s3  <= -pb_s2;
    nc_s3  <= -pc_s2;
    nd_s3  <= -pd_s2;
    mod_s3 <= mod_s2;
    par_s3 <= par_s2;
  end

  // ==========================================================================
  // Stage 4: pairwise maxima
  // ==========================================================================
  function automatic signed [PROJ_W-1:0] smax;
    input signed [PROJ_W-1:0] a;
    input signed [PROJ_W-1:0] b;
    begin
      smax = (a >= b) ? a : b;
    end
  endfunction

  wire signed [PROJ_W-1:0] abs_a = pa_s3[PROJ_W-1] ? na_s3 : pa_s3;
  wire signed [PROJ_W-1:0] abs_b = pb_s3[PROJ_W-1] ? nb_s3 : pb_s3;
  wire signed [PROJ_W-1:0] abs_c = pc_s3[PROJ_W-1] ? nc_s3 : pc_s3;
  wire signed [PROJ_W-1:0] abs_d = pd_s3[PROJ_W-1] ? nd_s3 : pd_s3;

  reg signed  [PROJ_W-1:0] x0_s4;
  reg signed  [PROJ_W-1:0] y0_s4;
  reg signed  [PROJ_W-1:0] x1a_s4;
  reg signed  [PROJ_W-1:0] x1b_s4;
  reg signed  [PROJ_W-1:0] y1a_s4;
  reg signed  [PROJ_W-1:0] y1b_s4;
  reg signed  [PROJ_W-1:0] x2a_s4;
  reg signed  [PROJ_W-1:0] x2b_s4;
  reg signed  [PROJ_W-1:0] y2a_s4;
  reg signed  [PROJ_W-1:0] y2b_s4;
  reg signed  [PROJ_W-1:0] pc_s4;
  reg signed  [PROJ_W-1:0] pd_s4;
  reg         [       1:0] mod_s4;
  reg                      par_s4;

  always @(posedge clk) begin
    x0_s4  <= smax(abs_a, abs_c);
    y0_s4  <= smax(abs_b, abs_d);
    x1a_s4 <= smax(pa_s3, pc_s3);
    x1b_s4 <= smax(pb_s3, nd_s3);
    y1a_s4 <= smax(na_s3, nc_s3);
    y1b_s4 <= smax(pd_s3, nb_s3);
    x2a_s4 <= smax(pc_s3, na_s3);
    x2b_s4 <= smax(pb_s3, pd_s3);
    y2a_s4 <= smax(pa_s3, nc_s3);
    y2b_s4 <= smax(nd_s3, nb_s3);
    pc_s4  <= pc_s3;
    pd_s4  <= pd_s3;
    mod_s4 <= mod_s3;
    par_s4 <= par_s3;
  end

  // ==========================================================================
  // Stage 5: subtraction operands per modulation
  // ==========================================================================
  reg signed [PROJ_W-1:0] x0_s5;
  reg signed [PROJ_W-1:0] y0_s5;
  reg signed [PROJ_W-1:0] x1_s5;
  reg signed [PROJ_W-1:0] y1_s5;
  reg signed [PROJ_W-1:0] x2_s5;
  reg signed [PROJ_W-1:0] y2_s5;

  always @(posedge clk) begin
    case (mod_s4)
      SIR_MOD_BPSK: begin
        x0_s5 <= par_s4 ? (pd_s4 <<< 1) : (pc_s4 <<< 1);
        y0_s5 <= {PROJ_W{1'b0}};
        x1_s5 <= {PROJ_W{1'b0}};
        y1_s5 <= {PROJ_W{1'b0}};
      end
      SIR_MOD_QPSK: begin
        x0_s5 <= pc_s4;
        y0_s5 <= pd_s4;
        x1_s5 <= pc_s4;
        y1_s5 <= -pd_s4;
      end
      default: begin
        x0_s5 <= x0_s4;
        y0_s5 <= y0_s4;
        x1_s5 <= smax(x1a_s4, x1b_s4);
        y1_s5 <= smax(y1a_s4, y1b_s4);
      end
    endcase
    x2_s5 <= smax(x2a_s4, x2b_s4);
    y2_s5 <= smax(y2a_s4, y2b_s4);
  end

  // ==========================================================================
  // Stage 6: metric differences
  // ==========================================================================
  reg signed [PROJ_W-1:0] d0_s6;
  reg signed [PROJ_W-1:0] d1_s6;
  reg signed [PROJ_W-1:0] d2_s6;

  always @(posedge clk) begin
    d0_s6 <= x0_s5 - y0_s5;
    d1_s6 <= x1_s5 - y1_s5;
    d2_s6 <= x2_s5 - y2_s5;
  end

  // ==========================================================================
  // Stage 7: hard decisions and magnitudes
  // ==========================================================================
  // |d| is below 2^25, and bits 8 to 0 are dropped
  function automatic [MAG_W-1:0] magnitude;
    input signed [PROJ_W-1:0] d;
    reg [PROJ_W-1:0] a;
    begin
      a         = d[PROJ_W-1] ? -d : d;
      magnitude = a[MAG_SH+:MAG_W];
    end
  endfunction

  always @(posedge clk) begin
    hard <= {d2_s6[PROJ_W-1], d1_s6[PROJ_W-1], d0_s6[PROJ_W-1]};
    mag  <= {magnitude(d2_s6), magnitude(d1_s6), magnitude(d0_s6)};
  end

endmodule
