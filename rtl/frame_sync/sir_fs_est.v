// ============================================================================
// sir_fs_est.v : two-lane frequency, phase, header and noise engine
// ============================================================================

module sir_fs_est (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    rf_steer_en,
    det_valid,
    det_car,
    det_base,
    det_refine,
    det_search,
    det_cr_freq,
    hend_valid,
    hend_car,
    hend_base,
    nv_req_valid,
    nv_req_car,
    nv_req_code,
    sym_count,
    st_wr_en,
    st_wr_addr,
    st_wr_data,
    hd_in_valid,
    hd_in_car,
    hd_in_gen,
    hd_in_bits,
    hfail_valid,
    hfail_car,
    nv_done_valid,
    nv_done_car,
    ret_valid,
    ret_car,
    ret_gen,
    ret_delta,
    nv_valid,
    nv_car,
    nv_gen,
    nv_value,
    skip_valid,
    skip_car,
    load_phase,
    load_freq
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer CNT_W = 16;
  localparam integer SLOT_W = 7;
  localparam integer ST_W = 2 * SIR_SMP_W + 1;
  localparam integer ST_ADDR_W = SIR_CAR_W + SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire rf_steer_en;
  input wire det_valid;
  input wire [SIR_CAR_W-1:0] det_car;
  input wire [CNT_W-1:0] det_base;
  input wire det_refine;
  input wire det_search;
  input wire [SIR_FREQ_W-1:0] det_cr_freq;
  input wire hend_valid;
  input wire [SIR_CAR_W-1:0] hend_car;
  input wire [CNT_W-1:0] hend_base;
  input wire nv_req_valid;
  input wire [SIR_CAR_W-1:0] nv_req_car;
  input wire [SIR_HDR_LEN-1:0] nv_req_code;
  input wire [NC*CNT_W-1:0] sym_count;
  input wire st_wr_en;
  input wire [ST_ADDR_W-1:0] st_wr_addr;
  input wire [ST_W-1:0] st_wr_data;
  output reg hd_in_valid;
  output reg [SIR_CAR_W-1:0] hd_in_car;
  output reg [SIR_GEN_W-1:0] hd_in_gen;
  output reg [SIR_HDR_LEN-1:0] hd_in_bits;
  output reg hfail_valid;
  output reg [SIR_CAR_W-1:0] hfail_car;
  output reg nv_done_valid;
  output reg [SIR_CAR_W-1:0] nv_done_car;
  output wire ret_valid;
  output wire [SIR_CAR_W-1:0] ret_car;
  output wire [SIR_GEN_W-1:0] ret_gen;
  output wire [SIR_NCO_W-1:0] ret_delta;
  output reg nv_valid;
  output reg [SIR_CAR_W-1:0] nv_car;
  output reg [SIR_GEN_W-1:0] nv_gen;
  output reg [SIR_NV_W-1:0] nv_value;
  output reg skip_valid;
  output reg [SIR_CAR_W-1:0] skip_car;
  output wire [NC*SIR_PHASE_W-1:0] load_phase;
  output wire [NC*SIR_FREQ_W-1:0] load_freq;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer NL = 2;  // lanes, one per store bank
  localparam integer BANK_W = ST_ADDR_W - 1;
  localparam integer ACC_W = 44;
  localparam integer HOR_W = 18;  // deadline horizon in clocks
  localparam integer PER_W = 18;  // 128 symbol periods in clocks
  localparam integer FIN_W = 6;
  // periods from a detection to the end of a header wait
  localparam integer HOR_SYMS = SIR_HDR_LEN + SIR_EQ_LOOKAHEAD + SIR_SQ_HOLD_MAX;

  // commit kinds
  localparam integer FIN_HDR = 0;
  localparam integer FIN_NV = 1;
  localparam integer FIN_HFAIL = 2;
  localparam integer FIN_SKIP = 3;
  localparam integer FIN_NV_END = 5;

  function automatic [SIR_HDR_LEN-1:0] code_reversed(input [SIR_HDR_LEN-1:0] code);
    integer i;
    begin
      for (i = 0; i < SIR_HDR_LEN; i = i + 1) begin
        code_reversed[i] = code[SIR_HDR_LEN-1-i];
      end
    end
  endfunction

  function automatic gen_match(input [SIR_CAR_W-1:0] car, input [SIR_GEN_W-1:0] gen);
    gen_match = (rf_gen[car*SIR_GEN_W+:SIR_GEN_W] == gen) &&
        !(rf_restart_valid && (rf_restart_car == car));
  endfunction

  // ==========================================================================
  // Symbol store, banked by the lowest carrier bit
  // ==========================================================================
  // Even carriers are written to bank 0 and odd ones to bank 1, so each lane
  // reads its own bank once per clock. The read word is registered once more
  // behind the bank mux, and the lane takes it two clocks after the issue.
  wire [SIR_CAR_W-1:0] wr_car = st_wr_addr[ST_ADDR_W-1:SLOT_W];
  wire [BANK_W-1:0] wr_bank_addr = {wr_car[SIR_CAR_W-1:1], st_wr_addr[SLOT_W-1:0]};
  wire [NL-1:0] rd_en;
  wire [NL*BANK_W-1:0] rd_addr;
  wire [NL*ST_W-1:0] rd_data;
  reg [NL*ST_W-1:0] rd_data_q;

  always @(posedge clk) begin
    rd_data_q <= rd_data;
  end

  genvar b;
  generate
    for (b = 0; b < NL; b = b + 1) begin : g_bank
      sir_ram_1r1w #(
          .DATA_W(ST_W),
          .ADDR_W(BANK_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (st_wr_en && (wr_car[0] == b[0])),
          .wr_addr(wr_bank_addr),
          .wr_data(st_wr_data),
          .rd_en  (rd_en[b]),
          .rd_addr(rd_addr[b*BANK_W+:BANK_W]),
          .rd_data(rd_data[b*ST_W+:ST_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Deadline horizon of a detection
  // ==========================================================================
  // A symbol period is 2R sps = R (512 + SPSFRAC) / 128 clocks. The horizon
  // of a detection is the time to the end of its header wait, HOR_SYMS
  // periods, and the lanes grant jobs to the earliest deadline.
  reg dl_valid_q1;
  reg dl_valid_q2;
  reg [SIR_CAR_W-1:0] dl_car_q1;
  reg [SIR_CAR_W-1:0] dl_car_q2;
  reg [PER_W-1:0] dl_period_q1;
  reg [HOR_W-1:0] dl_horizon_q2;

  wire [SIR_CFG_RATIO_W-1:0] dl_ratio =
      rf_cfg[det_car*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W];
  wire [7:0] dl_spsfrac = rf_cfg[det_car*SIR_CFG_W+SIR_CFG_SPSFRAC_LSB+:8];
  wire [PER_W+6:0] dl_scaled = {7'd0, dl_period_q1} * {{PER_W{1'b0}}, HOR_SYMS[6:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_valid_q1 <= 1'b0;
      dl_valid_q2 <= 1'b0;
    end else begin
      dl_valid_q1 <= det_valid;
      dl_valid_q2 <= dl_valid_q1;
    end
  end

  always @(posedge clk) begin
    dl_car_q1 <= det_car;
    dl_period_q1  <= {{(PER_W - SIR_CFG_RATIO_W) {1'b0}}, dl_ratio} *
        {{(PER_W - 10) {1'b0}}, 2'b10, dl_spsfrac};
    dl_car_q2 <= dl_car_q1;
    dl_horizon_q2 <= dl_scaled[HOR_W+6:7];
  end

  wire unused_scaled = &{1'b0, dl_scaled[6:0]};

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // Commits alternate between the lanes clock by clock, so the result ports,
  // the retune and the load values see one job at a time.
  reg  turn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= 1'b0;
    end else begin
      turn_q <= !turn_q;
    end
  end

  wire [NL-1:0] l_cm_valid;
  wire [NL*SIR_CAR_W-1:0] l_cm_car;
  wire [NL*SIR_FREQ_W-1:0] l_cm_freq;
  wire [NL*ACC_W-1:0] l_cm_acc_re;
  wire [NL-1:0] l_c1_live;
  wire [NL*FIN_W-1:0] l_c1_kind;
  wire [NL*SIR_GEN_W-1:0] l_c1_gen;
  wire [NL*SIR_HDR_LEN-1:0] l_c1_hbits;
  wire [NL-1:0] l_c2_valid;
  wire [NL-1:0] l_c2_live;
  wire [NL*FIN_W-1:0] l_c2_kind;
  wire [NL*SIR_CAR_W-1:0] l_c2_car;
  wire [NL*SIR_GEN_W-1:0] l_c2_gen;
  wire [NL-1:0] l_c3_valid;
  wire [NL-1:0] l_c3_live;
  wire [NL*FIN_W-1:0] l_c3_kind;
  wire [NL-1:0] l_c3_search;
  wire [NL*SIR_CAR_W-1:0] l_c3_car;
  wire [NL*SIR_GEN_W-1:0] l_c3_gen;
  wire [NL*SIR_PHASE_W-1:0] l_ld_phase;
  wire [NL*SIR_FREQ_W-1:0] l_ld_freq;
  wire [42:0] nv_prod_q;

  genvar l;
  generate
    for (l = 0; l < NL; l = l + 1) begin : g_lane
      sir_fs_lane #(
          .LANE(l)
      ) u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .rf_gen          (rf_gen),
          .rf_restart_valid(rf_restart_valid),
          .rf_restart_car  (rf_restart_car),
          .det_valid       (det_valid),
          .det_car         (det_car),
          .det_base        (det_base),
          .det_refine      (det_refine),
          .det_search      (det_search),
          .det_cr_freq     (det_cr_freq),
          .dl_valid        (dl_valid_q2),
          .dl_car          (dl_car_q2),
          .dl_horizon      (dl_horizon_q2),
          .hend_valid      (hend_valid),
          .hend_car        (hend_car),
          .hend_base       (hend_base),
          .nv_req_valid    (nv_req_valid),
          .nv_req_car      (nv_req_car),
          .nv_req_code     (nv_req_code),
          .sym_count       (sym_count),
          .st_rd_en        (rd_en[l]),
          .st_rd_addr      (rd_addr[l*BANK_W+:BANK_W]),
          .st_rd_data      (rd_data_q[l*ST_W+:ST_W]),
          .fin_turn        (turn_q == l[0]),
          .cm_valid        (l_cm_valid[l]),
          .cm_car          (l_cm_car[l*SIR_CAR_W+:SIR_CAR_W]),
          .cm_freq         (l_cm_freq[l*SIR_FREQ_W+:SIR_FREQ_W]),
          .cm_acc_re       (l_cm_acc_re[l*ACC_W+:ACC_W]),
          .c1_live         (l_c1_live[l]),
          .c1_kind         (l_c1_kind[l*FIN_W+:FIN_W]),
          .c1_gen          (l_c1_gen[l*SIR_GEN_W+:SIR_GEN_W]),
          .c1_hbits        (l_c1_hbits[l*SIR_HDR_LEN+:SIR_HDR_LEN]),
          .c2_valid        (l_c2_valid[l]),
          .c2_live         (l_c2_live[l]),
          .c2_kind         (l_c2_kind[l*FIN_W+:FIN_W]),
          .c2_car          (l_c2_car[l*SIR_CAR_W+:SIR_CAR_W]),
          .c2_gen          (l_c2_gen[l*SIR_GEN_W+:SIR_GEN_W]),
          .c3_valid        (l_c3_valid[l]),
          .c3_live         (l_c3_live[l]),
          .c3_kind         (l_c3_kind[l*FIN_W+:FIN_W]),
          .c3_search       (l_c3_search[l]),
          .c3_car          (l_c3_car[l*SIR_CAR_W+:SIR_CAR_W]),
          .c3_gen          (l_c3_gen[l*SIR_GEN_W+:SIR_GEN_W]),
          .ld_phase        (l_ld_phase[l*SIR_PHASE_W+:SIR_PHASE_W]),
          .ld_freq         (l_ld_freq[l*SIR_FREQ_W+:SIR_FREQ_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Commit checks and result merge
  // ==========================================================================
  // A lane's commit stands if its carrier was neither restarted nor moved to
  // a new generation since the job started, checked again in every stage.
  wire [NL-1:0] c1_ok;
  wire [NL-1:0] c2_ok;
  wire [NL-1:0] c3_ok;
  wire [NL-1:0] hd_ok;
  wire [NL-1:0] hfail_ok;
  wire [NL-1:0] skip_ok;
  wire [NL-1:0] nv_ok;
  wire [NL-1:0] nv_done_ok;
  wire [NL-1:0] ld_ok;
  wire [NL-1:0] park_ok;

  genvar m;
  generate
    for (m = 0; m < NL; m = m + 1) begin : g_check
      assign c1_ok[m] = l_cm_valid[m] && l_c1_live[m] &&
          gen_match(l_cm_car[m*SIR_CAR_W+:SIR_CAR_W], l_c1_gen[m*SIR_GEN_W+:SIR_GEN_W]);
      assign c2_ok[m] = l_c2_valid[m] && l_c2_live[m] &&
          gen_match(l_c2_car[m*SIR_CAR_W+:SIR_CAR_W], l_c2_gen[m*SIR_GEN_W+:SIR_GEN_W]);
      assign c3_ok[m] = l_c3_valid[m] && l_c3_live[m] &&
          gen_match(l_c3_car[m*SIR_CAR_W+:SIR_CAR_W], l_c3_gen[m*SIR_GEN_W+:SIR_GEN_W]);
      assign hd_ok[m] = c1_ok[m] && l_c1_kind[m*FIN_W+FIN_HDR];
      assign hfail_ok[m] = c1_ok[m] && l_c1_kind[m*FIN_W+FIN_HFAIL];
      assign skip_ok[m] = c1_ok[m] && l_c1_kind[m*FIN_W+FIN_SKIP];
      assign nv_ok[m] = c2_ok[m] && l_c2_kind[m*FIN_W+FIN_NV];
      assign nv_done_ok[m] = c2_ok[m] && l_c2_kind[m*FIN_W+FIN_NV_END];
      assign ld_ok[m] = c3_ok[m] && l_c3_kind[m*FIN_W+FIN_HDR];
      assign park_ok[m] = ld_ok[m] && l_c3_search[m];
    end
  endgenerate

  // Commits alternate between the lanes, so lane 1 is taken when it has a
  // result and lane 0 otherwise.
  wire hd_sel = hd_ok[1];
  wire hfail_sel = hfail_ok[1];
  wire skip_sel = skip_ok[1];
  wire nv_sel = nv_ok[1];
  wire nv_done_sel = nv_done_ok[1];
  wire cm_sel = l_cm_valid[1];
  wire park_sel = park_ok[1];
  wire ld_sel = ld_ok[1];
  wire unused_cm = &{1'b0, l_cm_valid[0]};

  // header, failure and skip pulses one clock after the grant, noise two later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_in_valid   <= 1'b0;
      hd_in_car     <= {SIR_CAR_W{1'b0}};
      hd_in_gen     <= {SIR_GEN_W{1'b0}};
      hd_in_bits    <= {SIR_HDR_LEN{1'b0}};
      hfail_valid   <= 1'b0;
      hfail_car     <= {SIR_CAR_W{1'b0}};
      skip_valid    <= 1'b0;
      skip_car      <= {SIR_CAR_W{1'b0}};
      nv_valid      <= 1'b0;
      nv_done_valid <= 1'b0;
      nv_done_car   <= {SIR_CAR_W{1'b0}};
      nv_car        <= {SIR_CAR_W{1'b0}};
      nv_gen        <= {SIR_GEN_W{1'b0}};
      nv_value      <= {SIR_NV_W{1'b0}};
    end else begin
      hd_in_valid   <= |hd_ok;
      hd_in_car     <= l_cm_car[hd_sel*SIR_CAR_W+:SIR_CAR_W];
      hd_in_gen     <= l_c1_gen[hd_sel*SIR_GEN_W+:SIR_GEN_W];
      hd_in_bits    <= code_reversed(l_c1_hbits[hd_sel*SIR_HDR_LEN+:SIR_HDR_LEN]);
      hfail_valid   <= |hfail_ok;
      hfail_car     <= l_cm_car[hfail_sel*SIR_CAR_W+:SIR_CAR_W];
      skip_valid    <= |skip_ok;
      skip_car      <= l_cm_car[skip_sel*SIR_CAR_W+:SIR_CAR_W];
      nv_valid      <= |nv_ok;
      nv_done_valid <= |nv_done_ok;
      nv_done_car   <= l_c2_car[nv_done_sel*SIR_CAR_W+:SIR_CAR_W];
      nv_car        <= l_c2_car[nv_sel*SIR_CAR_W+:SIR_CAR_W];
      nv_gen        <= l_c2_gen[nv_sel*SIR_GEN_W+:SIR_GEN_W];
      nv_value      <= (nv_prod_q[42:32] != 11'd0) ? {SIR_NV_W{1'b1}} : nv_prod_q[31:16];
    end
  end

  wire unused_kind = &{1'b0, l_c1_kind, l_c2_kind, l_c3_kind, nv_prod_q[15:0]};

  // ==========================================================================
  // Load values
  // ==========================================================================
  reg [SIR_PHASE_W-1:0] load_phase_r[0:NC-1];
  reg [SIR_FREQ_W-1:0] load_freq_r[0:NC-1];
  wire [SIR_CAR_W-1:0] ld_car = l_c3_car[ld_sel*SIR_CAR_W+:SIR_CAR_W];
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NC; c = c + 1) begin
        load_phase_r[c] <= {SIR_PHASE_W{1'b0}};
        load_freq_r[c]  <= {SIR_FREQ_W{1'b0}};
      end
    end else if (|ld_ok) begin
      load_phase_r[ld_car] <= l_ld_phase[ld_sel*SIR_PHASE_W+:SIR_PHASE_W];
      load_freq_r[ld_car]  <= l_ld_freq[ld_sel*SIR_FREQ_W+:SIR_FREQ_W];
    end
  end

  genvar k;
  generate
    for (k = 0; k < NC; k = k + 1) begin : g_load
      assign load_phase[k*SIR_PHASE_W+:SIR_PHASE_W] = load_phase_r[k];
      assign load_freq[k*SIR_FREQ_W+:SIR_FREQ_W]    = load_freq_r[k];
    end
  endgenerate

  // ==========================================================================
  // Retune and noise scaling
  // ==========================================================================
  sir_fs_retune u_retune (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .det_valid       (det_valid),
      .det_car         (det_car),
      .nv_req_valid    (nv_req_valid),
      .nv_req_car      (nv_req_car),
      .cm_car          (l_cm_car[cm_sel*SIR_CAR_W+:SIR_CAR_W]),
      .cm_freq         (l_cm_freq[cm_sel*SIR_FREQ_W+:SIR_FREQ_W]),
      .cm_acc_re       (l_cm_acc_re[cm_sel*ACC_W+:ACC_W]),
      .park_valid      (|park_ok),
      .park_car        (l_c3_car[park_sel*SIR_CAR_W+:SIR_CAR_W]),
      .nv_prod_q       (nv_prod_q),
      .ret_valid       (ret_valid),
      .ret_car         (ret_car),
      .ret_gen         (ret_gen),
      .ret_delta       (ret_delta)
  );

endmodule
