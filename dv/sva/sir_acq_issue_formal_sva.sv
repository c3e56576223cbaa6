// ============================================================================
// sir_acq_issue_formal_sva.sv : simulation copy of the issue-rule proof
// ============================================================================

module sir_acq_issue_formal_sva (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    wr_ptr,
    fs_bar_valid,
    fs_bar_car,
    fs_bar_gen,
    fs_bar_seq,
    fs_rel_valid,
    fs_rel_car,
    fs_rel_gen,
    dec_pass,
    dec_car,
    dec_seq,
    iss_valid,
    iss_tag
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer CAR_GAP = 8;
  localparam integer GAP_W = 4;
  localparam integer PTR_W = 8;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [NC*PTR_W-1:0] wr_ptr;
  input wire fs_bar_valid;
  input wire [SIR_CAR_W-1:0] fs_bar_car;
  input wire [SIR_GEN_W-1:0] fs_bar_gen;
  input wire [SIR_SEQ_W-1:0] fs_bar_seq;
  input wire fs_rel_valid;
  input wire [SIR_CAR_W-1:0] fs_rel_car;
  input wire [SIR_GEN_W-1:0] fs_rel_gen;
  input wire dec_pass;
  input wire [SIR_CAR_W-1:0] dec_car;
  input wire [SIR_SEQ_W-1:0] dec_seq;
  input wire iss_valid;
  input wire [SIR_TAG_W-1:0] iss_tag;

  wire [SIR_CAR_W-1:0] iss_car = iss_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] iss_gen = iss_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire [SIR_SEQ_W-1:0] iss_seq = iss_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W];

  wire bar_live = fs_bar_valid && (rf_gen[fs_bar_car*SIR_GEN_W+:SIR_GEN_W] == fs_bar_gen);
  wire rel_live = fs_rel_valid && (rf_gen[fs_rel_car*SIR_GEN_W+:SIR_GEN_W] == fs_rel_gen);

  // --------------------------------------------------------------------------
  // Reference state per carrier
  // --------------------------------------------------------------------------
  logic                 iss_last_q;
  logic [    GAP_W-1:0] since_q     [NC];
  logic [SIR_SEQ_W-1:0] next_seq_q  [NC];
  logic [       NC-1:0] bar_q;
  logic [       NC-1:0] bar_d1_q;
  logic [       NC-1:0] bar_d2_q;
  logic [SIR_SEQ_W-1:0] bar_seq_q   [NC];
  logic [SIR_SEQ_W-1:0] bar_seq_d1_q[NC];
  logic [SIR_SEQ_W-1:0] bar_seq_d2_q[NC];

  // A barrier holds from its arrival. The budget decides a few clocks
  // later, and a passed barrier is lifted if it is still the carrier's
  // latest. The decision itself is taken from the unit.

  // Wait expired by the request clock, two clocks before the issue: held for
  // 56 symbol periods, 7 R (512 + SPSFRAC) / 16 clocks. A carrier is held from
  // the issue of the symbol before its barrier symbol until the barrier
  // symbol is issued.
  logic [       NC-1:0] expired;
  logic [       NC-1:0] held;
  logic [       NC-1:0] issuing;
  logic [       NC-1:0] expired_d1_q;
  logic [       NC-1:0] expired_d2_q;
  int                   waited_q    [NC];
  int                   limit       [NC];

  always_comb begin
    for (int k = 0; k < NC; k++) begin
      issuing[k] = iss_valid && iss_car == k;
      held[k] = bar_q[k] && ((issuing[k] ? SIR_SEQ_W'(iss_seq + 1) : next_seq_q[k]) == bar_seq_q[k]);
      limit[k] = int'(rf_cfg[k*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W]) *
                 (512 + int'(rf_cfg[k*SIR_CFG_W+SIR_CFG_SPSFRAC_LSB+:8])) * 7 / 16;
      expired[k] = held[k] && waited_q[k] >= limit[k];
    end
  end

  always @(posedge clk) begin
    for (int k = 0; k < NC; k++) begin
      if (!rst_n || !held[k] || (rf_restart_valid && rf_restart_car == k)) begin
        waited_q[k] <= 0;
      end else begin
        waited_q[k] <= waited_q[k] + 1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_last_q <= 1'b0;
      expired_d1_q <= '0;
      expired_d2_q <= '0;
      bar_q      <= '0;
      bar_d1_q   <= '0;
      bar_d2_q   <= '0;
      for (int k = 0; k < NC; k++) begin
        since_q[k]      <= GAP_W'(CAR_GAP);
        next_seq_q[k]   <= '0;
        bar_seq_q[k]    <= '0;
        bar_seq_d1_q[k] <= '0;
        bar_seq_d2_q[k] <= '0;
      end
    end else begin
      iss_last_q <= iss_valid;
      expired_d1_q <= expired;
      expired_d2_q <= expired_d1_q;
      bar_d1_q   <= bar_q;
      bar_d2_q   <= bar_d1_q;
      for (int k = 0; k < NC; k++) begin
        bar_seq_d1_q[k] <= bar_seq_q[k];
        bar_seq_d2_q[k] <= bar_seq_d1_q[k];
        if (rf_restart_valid && rf_restart_car == k) begin
          since_q[k]    <= GAP_W'(CAR_GAP);
          next_seq_q[k] <= '0;
          bar_q[k]      <= 1'b0;
        end else begin
          if (iss_valid && iss_car == k) begin
            since_q[k]    <= 1;
            next_seq_q[k] <= iss_seq + 1'b1;
          end else if (since_q[k] != GAP_W'(CAR_GAP)) begin
            since_q[k] <= since_q[k] + 1'b1;
          end
          if (bar_live && fs_bar_car == k) begin
            bar_q[k]     <= 1'b1;
            bar_seq_q[k] <= fs_bar_seq;
          end else if (dec_pass && dec_car == k && dec_seq == bar_seq_q[k]) begin
            bar_q[k] <= 1'b0;
          end else if (rel_live && fs_rel_car == k) begin
            bar_q[k] <= 1'b0;
          end else if (iss_valid && iss_car == k && iss_seq == bar_seq_q[k]) begin
            // An expired barrier is spent, as in the issue logic. Kept, it
            // would be met again when the seq wraps.
            bar_q[k] <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_issue_gap :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid |-> !iss_last_q);
  a_carrier_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid |-> since_q[iss_car] == GAP_W'(CAR_GAP));
  a_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid |-> iss_seq == next_seq_q[iss_car]);
  // an old generation only in the clock of the carrier's restart
  a_gen_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid && iss_gen != rf_gen[iss_car*SIR_GEN_W+:SIR_GEN_W] |->
        rf_restart_valid && rf_restart_car == iss_car);
  a_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid && !expired_d2_q[iss_car] |-> !(bar_d2_q[iss_car] && iss_seq == bar_seq_d2_q[iss_car]));

endmodule

bind sir_acq_issue sir_acq_issue_formal_sva u_sir_acq_issue_formal_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_cfg          (rf_cfg),
    .rf_gen          (rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .wr_ptr          (wr_ptr),
    .fs_bar_valid    (fs_bar_valid),
    .fs_bar_car      (fs_bar_car),
    .fs_bar_gen      (fs_bar_gen),
    .fs_bar_seq      (fs_bar_seq),
    .fs_rel_valid    (fs_rel_valid),
    .fs_rel_car      (fs_rel_car),
    .fs_rel_gen      (fs_rel_gen),
    .dec_pass        (pass_valid),
    .dec_car         (pass_car),
    .dec_seq         (pass_seq),
    .iss_valid       (iss_valid),
    .iss_tag         (iss_tag)
);
