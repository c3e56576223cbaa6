// ============================================================================
// sir_acq_issue_formal.sv : issue spacing, order and barrier proof harness
// ============================================================================

module sir_acq_issue_formal (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    wr_ptr,
    rd_data,
    fs_bar_valid,
    fs_bar_car,
    fs_bar_gen,
    fs_bar_seq,
    fs_bar_free,
    fs_rel_valid,
    fs_rel_car,
    fs_rel_gen
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer PTR_W = 8;
  localparam integer ENTRY_W = 4 * SIR_SMP_W + 2;
  localparam integer ADDR_W = SIR_CAR_W + 7;
  localparam integer CAR_GAP = 8;
  localparam integer GAP_W = 4;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [NC*PTR_W-1:0] wr_ptr;
  input wire [ENTRY_W-1:0] rd_data;
  input wire fs_bar_valid;
  input wire [SIR_CAR_W-1:0] fs_bar_car;
  input wire [SIR_GEN_W-1:0] fs_bar_gen;
  input wire [SIR_SEQ_W-1:0] fs_bar_seq;
  input wire fs_bar_free;
  input wire fs_rel_valid;
  input wire [SIR_CAR_W-1:0] fs_rel_car;
  input wire [SIR_GEN_W-1:0] fs_rel_gen;

  wire [NC*PTR_W-1:0] rd_ptr;
  wire rd_en;
  wire [ADDR_W-1:0] rd_addr;
  wire iss_valid;
  wire pass_valid;
  wire [SIR_CAR_W-1:0] pass_car;
  wire [SIR_SEQ_W-1:0] pass_seq;
  wire [SIR_TAG_W-1:0] iss_tag;

  sir_acq_issue u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .wr_ptr          (wr_ptr),
      .rd_ptr          (rd_ptr),
      .rd_ahead        (),
      .rd_en           (rd_en),
      .rd_addr         (rd_addr),
      .rd_data         (rd_data),
      .fs_bar_valid    (fs_bar_valid),
      .fs_bar_car      (fs_bar_car),
      .fs_bar_gen      (fs_bar_gen),
      .fs_bar_seq      (fs_bar_seq),
      .fs_bar_free     (fs_bar_free),
      .fs_rel_valid    (fs_rel_valid),
      .fs_rel_car      (fs_rel_car),
      .fs_rel_gen      (fs_rel_gen),
      .iss_valid       (iss_valid),
      .iss_tag         (iss_tag),
      .iss_mid_i       (),
      .iss_mid_q       (),
      .iss_on_i        (),
      .iss_on_q        (),
      .pass_valid      (pass_valid),
      .pass_car        (pass_car),
      .pass_gen        (),
      .pass_seq        (pass_seq)
  );

  wire [SIR_CAR_W-1:0] iss_car = iss_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] iss_gen = iss_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire [SIR_SEQ_W-1:0] iss_seq = iss_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W];

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // Settings and generations change only with a restart of their carrier,
  // as the register file drives them.
  reg started_q = 1'b0;
  reg [NC*SIR_CFG_W-1:0] cfg_q;
  reg [NC*SIR_GEN_W-1:0] gen_q;

  // The queue writes at most one pair of a carrier per clock, never more than
  // a region ahead of issue, and clears the pointer at a restart.
  reg [NC*PTR_W-1:0] wr_prev_q;
  reg                restart_prev_q;
  reg [SIR_CAR_W-1:0] restart_car_prev_q;

  always @(posedge clk) begin
    started_q          <= 1'b1;
    cfg_q              <= rf_cfg;
    gen_q              <= rf_gen;
    wr_prev_q          <= wr_ptr;
    restart_prev_q     <= rf_restart_valid;
    restart_car_prev_q <= rf_restart_car;
  end

  integer k;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
    for (k = 0; k < NC; k = k + 1) begin
      if (started_q && !(rf_restart_valid && rf_restart_car == k)) begin
        assume (rf_gen[k*SIR_GEN_W+:SIR_GEN_W] == gen_q[k*SIR_GEN_W+:SIR_GEN_W]);
        assume (rf_cfg[k*SIR_CFG_W+SIR_CFG_ENABLE] == cfg_q[k*SIR_CFG_W+SIR_CFG_ENABLE]);
        assume (rf_cfg[k*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W] ==
                cfg_q[k*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W]);
        assume (rf_cfg[k*SIR_CFG_W+SIR_CFG_SPSFRAC_LSB+:8] ==
                cfg_q[k*SIR_CFG_W+SIR_CFG_SPSFRAC_LSB+:8]);
      end
      if (!rst_n || (restart_prev_q && restart_car_prev_q == k)) begin
        assume (wr_ptr[k*PTR_W+:PTR_W] == {PTR_W{1'b0}});
      end else if (started_q) begin
        assume (wr_ptr[k*PTR_W+:PTR_W] == wr_prev_q[k*PTR_W+:PTR_W] ||
                wr_ptr[k*PTR_W+:PTR_W] == wr_prev_q[k*PTR_W+:PTR_W] + 1'b1);
        assume (PTR_W'(wr_ptr[k*PTR_W+:PTR_W] - rd_ptr[k*PTR_W+:PTR_W]) <= PTR_W'(128));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference state per carrier
  // --------------------------------------------------------------------------
  reg                 iss_last_q;
  reg [    GAP_W-1:0] since_q   [0:NC-1];
  reg [SIR_SEQ_W-1:0] next_seq_q[0:NC-1];

  // barrier as set by the events of the clocks before, then the same state
  // two clocks later, when it reaches the issue output
  reg [       NC-1:0] bar_q;
  reg [SIR_SEQ_W-1:0] bar_seq_q [0:NC-1];
  reg [       NC-1:0] bar_d1_q;
  reg [SIR_SEQ_W-1:0] bar_seq_d1_q [0:NC-1];
  reg [       NC-1:0] bar_d2_q;
  reg [SIR_SEQ_W-1:0] bar_seq_d2_q [0:NC-1];

  // A barrier holds from its arrival. The wait budget decides a few clocks
  // later, and a passed barrier is lifted when it is still the carrier's
  // latest. The decision is taken from the unit, so the proof holds for
  // every decision.

  // Wait expired by the request clock, two clocks before the issue: held for
  // 56 symbol periods, 7 R (512 + SPSFRAC) / 16 clocks. A carrier is held
  // from the issue of the symbol before its barrier symbol until the barrier
  // symbol is issued, because the issue logic clears the barrier at its grant.
  localparam integer WAIT_W = 18;
  reg  [       NC-1:0] expired_d1_q;
  reg  [       NC-1:0] expired_d2_q;
  reg  [ NC*WAIT_W-1:0] waited_q;
  wire [       NC-1:0] expired;
  wire [       NC-1:0] held;

  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_expired
      wire issuing = iss_valid && (iss_car == g);
      wire [SIR_SEQ_W-1:0] next_seq = issuing ? iss_seq + 1'b1 : next_seq_q[g];
      wire [SIR_CFG_RATIO_W-1:0] ratio = rf_cfg[g*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W];
      wire [7:0] spsfrac = rf_cfg[g*SIR_CFG_W+SIR_CFG_SPSFRAC_LSB+:8];
      wire [WAIT_W+3:0] limit = (22'(ratio) * (22'd512 + 22'(spsfrac)) * 22'd7) >> 4;
      assign held[g] = bar_q[g] && (next_seq == bar_seq_q[g]);
      assign expired[g] = held[g] && (22'(waited_q[g*WAIT_W+:WAIT_W]) >= limit);
      always @(posedge clk) begin
        if (!rst_n || !held[g] || (rf_restart_valid && rf_restart_car == g)) begin
          waited_q[g*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        end else if (!(&waited_q[g*WAIT_W+:WAIT_W])) begin
          waited_q[g*WAIT_W+:WAIT_W] <= waited_q[g*WAIT_W+:WAIT_W] + 1'b1;
        end
      end
    end
  endgenerate

  wire bar_live = fs_bar_valid && (rf_gen[fs_bar_car*SIR_GEN_W+:SIR_GEN_W] == fs_bar_gen);

  // A barrier names a symbol not yet issued and less than half the seq range
  // ahead, as the checker of the controller asserts for the frame
  // synchronizer, so issue meets it before the symbol that forgets it.
  wire [SIR_SEQ_W-1:0] bar_ahead = fs_bar_seq - next_seq_q[fs_bar_car];

  always @(*) begin
    if (started_q && bar_live) begin
      assume (bar_ahead < 12'd2000);
    end
  end
  wire rel_live = fs_rel_valid && (rf_gen[fs_rel_car*SIR_GEN_W+:SIR_GEN_W] == fs_rel_gen);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_last_q <= 1'b0;
      expired_d1_q <= {NC{1'b0}};
      expired_d2_q <= {NC{1'b0}};
      bar_q      <= {NC{1'b0}};
      bar_d1_q   <= {NC{1'b0}};
      bar_d2_q   <= {NC{1'b0}};
      for (k = 0; k < NC; k = k + 1) begin
        since_q[k]      <= CAR_GAP[GAP_W-1:0];
        next_seq_q[k]   <= {SIR_SEQ_W{1'b0}};
        bar_seq_q[k]    <= {SIR_SEQ_W{1'b0}};
        bar_seq_d1_q[k] <= {SIR_SEQ_W{1'b0}};
        bar_seq_d2_q[k] <= {SIR_SEQ_W{1'b0}};
      end
    end else begin
      iss_last_q <= iss_valid;
      expired_d1_q <= expired;
      expired_d2_q <= expired_d1_q;
      bar_d1_q   <= bar_q;
      bar_d2_q   <= bar_d1_q;
      for (k = 0; k < NC; k = k + 1) begin
        bar_seq_d1_q[k] <= bar_seq_q[k];
        bar_seq_d2_q[k] <= bar_seq_d1_q[k];

        if (rf_restart_valid && rf_restart_car == k) begin
          since_q[k]    <= CAR_GAP[GAP_W-1:0];
          next_seq_q[k] <= {SIR_SEQ_W{1'b0}};
          bar_q[k]      <= 1'b0;
        end else begin
          if (iss_valid && iss_car == k) begin
            since_q[k]    <= 1;
            next_seq_q[k] <= iss_seq + 1'b1;
          end else if (since_q[k] != CAR_GAP[GAP_W-1:0]) begin
            since_q[k] <= since_q[k] + 1'b1;
          end
          if (bar_live && fs_bar_car == k) begin
            bar_q[k]     <= 1'b1;
            bar_seq_q[k] <= fs_bar_seq;
          end else if (pass_valid && pass_car == k && pass_seq == bar_seq_q[k]) begin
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
  // A symbol with an old generation is on the output only in the clock of
  // its carrier's restart.
  wire iss_restarted = rf_restart_valid && (rf_restart_car == iss_car);

  always @(posedge clk) begin
    if (rst_n && iss_valid) begin
      a_issue_gap : assert (!iss_last_q);
      a_carrier_gap : assert (since_q[iss_car] == CAR_GAP[GAP_W-1:0]);
      a_seq_order : assert (iss_seq == next_seq_q[iss_car]);
      a_gen_current : assert (iss_gen == rf_gen[iss_car*SIR_GEN_W+:SIR_GEN_W] || iss_restarted);
      a_barrier : assert (expired_d2_q[iss_car] || !(bar_d2_q[iss_car] && iss_seq == bar_seq_d2_q[iss_car]));
    end
  end

endmodule
