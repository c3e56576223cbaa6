// ============================================================================
// sir_acq_issue.v : symbol issue arbiter, spacing and barrier
// ============================================================================

module sir_acq_issue (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    wr_ptr,
    rd_ptr,
    rd_ahead,
    rd_en,
    rd_addr,
    rd_data,
    fs_bar_valid,
    fs_bar_car,
    fs_bar_gen,
    fs_bar_seq,
    fs_bar_free,
    fs_rel_valid,
    fs_rel_car,
    fs_rel_gen,
    iss_valid,
    iss_tag,
    iss_mid_i,
    iss_mid_q,
    iss_on_i,
    iss_on_q,
    pass_valid,
    pass_car,
    pass_gen,
    pass_seq
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer SW = SIR_SMP_W;
  localparam integer REGION_LOG2 = 7;
  localparam integer PTR_W = REGION_LOG2 + 1;
  localparam integer ADDR_W = SIR_CAR_W + REGION_LOG2;
  localparam integer ENTRY_W = 4 * SW + 2;
  localparam integer COOL_W = 3;
  // The registered request adds one clock to the count, so a load of 6 gives
  // exactly one symbol per carrier every 8 clocks.
  localparam [COOL_W-1:0] CAR_GAP = 3'd6;
  // Wait budget in 1/1024 pair. A held wait is charged 49 pairs, and the
  // budget caps the backlog at 110 pairs.
  localparam integer FRAC_W = 10;
  localparam integer DEBT_W = 7 + FRAC_W;
  localparam [DEBT_W-1:0] CHARGE = 17'd50176;
  localparam [DEBT_W-1:0] REPLACE_CHARGE = 17'd2048;
  localparam [DEBT_W-1:0] DEBT_CAP = 17'd112640;
  localparam integer REPLACE_SPAN = SIR_HDR_LEN - 1;
  localparam [SIR_SEQ_W-1:0] HOLD_REPLACE = REPLACE_SPAN[SIR_SEQ_W-1:0];
  localparam [SIR_SEQ_W-1:0] HOLD_FORGET = 12'd2048;
  localparam integer LIMIT_W = SIR_CFG_RATIO_W + 9;
  localparam integer LEVEL_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [NC*PTR_W-1:0] wr_ptr;
  output wire [NC*PTR_W-1:0] rd_ptr;
  output wire [NC-1:0] rd_ahead;
  output wire rd_en;
  output wire [ADDR_W-1:0] rd_addr;
  input wire [ENTRY_W-1:0] rd_data;
  input wire fs_bar_valid;
  input wire [SIR_CAR_W-1:0] fs_bar_car;
  input wire [SIR_GEN_W-1:0] fs_bar_gen;
  input wire [SIR_SEQ_W-1:0] fs_bar_seq;
  input wire fs_bar_free;
  input wire fs_rel_valid;
  input wire [SIR_CAR_W-1:0] fs_rel_car;
  input wire [SIR_GEN_W-1:0] fs_rel_gen;
  output wire iss_valid;
  output wire [SIR_TAG_W-1:0] iss_tag;
  output wire [SW-1:0] iss_mid_i;
  output wire [SW-1:0] iss_mid_q;
  output wire [SW-1:0] iss_on_i;
  output wire [SW-1:0] iss_on_q;
  output reg pass_valid;
  output reg [SIR_CAR_W-1:0] pass_car;
  output reg [SIR_GEN_W-1:0] pass_gen;
  output reg [SIR_SEQ_W-1:0] pass_seq;

  // ==========================================================================
  // Per-carrier issue state
  // ==========================================================================
  reg  [    NC*PTR_W-1:0] rd_ptr_q;
  reg  [NC*SIR_SEQ_W-1:0] seq_q;
  reg  [NC*SIR_SEQ_W-1:0] bar_seq_q;
  reg  [          NC-1:0] bar_q;
  reg  [   NC*COOL_W-1:0] cool_q;
  reg  [   SIR_CAR_W-1:0] rr_q;
  reg                     slot_q;

  // last held barrier, its backlog before the charge, and whether issue is
  // still within HOLD_FORGET of it
  reg  [NC*SIR_SEQ_W-1:0] held_seq_q;
  reg  [   NC*DEBT_W-1:0] held_debt_q;
  reg  [          NC-1:0] recent_q;

  // ==========================================================================
  // Requests
  // ==========================================================================
  wire [          NC-1:0] request;
  wire [  NC*LEVEL_W-1:0] level;

  // Header-wait expiry, counted in clocks while held
  reg  [ NC*LIMIT_W-1:0] limit_q;
  reg  [ NC*LIMIT_W-1:0] waited_q;
  wire [         NC-1:0] held;
  wire [         NC-1:0] expired;

  genvar g;
  genvar l;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_req
      wire enabled = rf_cfg[g*SIR_CFG_W+SIR_CFG_ENABLE];
      wire [PTR_W-1:0] count = wr_ptr[g*PTR_W+:PTR_W] - rd_ptr_q[g*PTR_W+:PTR_W];
      wire filled = (count != {PTR_W{1'b0}});
      wire [LIMIT_W-1:0] waited = waited_q[g*LIMIT_W+:LIMIT_W];
      assign held[g] = bar_q[g] &&
                       (seq_q[g*SIR_SEQ_W+:SIR_SEQ_W] == bar_seq_q[g*SIR_SEQ_W+:SIR_SEQ_W]);
      assign expired[g] = held[g] && (waited >= limit_q[g*LIMIT_W+:LIMIT_W]);
      wire cooled = (cool_q[g*COOL_W+:COOL_W] == {COOL_W{1'b0}});
      wire clearing = rf_restart_valid && (rf_restart_car == g);
      assign request[g] = enabled && filled && (!held[g] || expired[g]) && cooled && !clearing;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waited_q[g*LIMIT_W+:LIMIT_W] <= {LIMIT_W{1'b0}};
        end else if (!held[g] || clearing) begin
          waited_q[g*LIMIT_W+:LIMIT_W] <= {LIMIT_W{1'b0}};
        end else if (!expired[g]) begin
          waited_q[g*LIMIT_W+:LIMIT_W] <= waited + 1'b1;
        end
      end

      assign level[g*LEVEL_W+:LEVEL_W] = count[PTR_W-1] ? {LEVEL_W{1'b1}} :
                                                         count[PTR_W-2-:LEVEL_W];
    end
  endgenerate

  // ==========================================================================
  // Fullest requesters
  // ==========================================================================
  // Only requesters in the highest fill level of 16 symbols take part in the
  // round robin, so a fast carrier behind a header wait is not starved by
  // slow carriers that were released at the same time.
  wire [NC-1:0] level_bit  [0:LEVEL_W-1];
  wire [NC-1:0] candidates [0:LEVEL_W];

  assign candidates[0] = request;

  generate
    for (g = 0; g < NC; g = g + 1) begin : g_level_bits
      for (l = 0; l < LEVEL_W; l = l + 1) begin : g_bit
        assign level_bit[l][g] = level[g*LEVEL_W+l];
      end
    end
  endgenerate

  generate
    for (l = 0; l < LEVEL_W; l = l + 1) begin : g_filter
      wire [NC-1:0] higher = candidates[l] & level_bit[LEVEL_W-1-l];
      assign candidates[l+1] = (higher != {NC{1'b0}}) ? higher : candidates[l];
    end
  endgenerate

  // ==========================================================================
  // Round-robin grant
  // ==========================================================================
  // Requests are registered to keep the arbiter off the context read path.
  // A request seen in the clock after a grant is harmless because that
  // clock never grants, and a restart masks its carrier in both clocks.
  reg [NC-1:0] request_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= {NC{1'b0}};
    end else begin
      request_q <= candidates[LEVEL_W];
    end
  end

  // A grant can fall only on the clock after this one, so the queue reads
  // the head pair of every carrier that will request there.
  assign rd_ahead = slot_q ? candidates[LEVEL_W] : {NC{1'b0}};

  function automatic [SIR_CAR_W-1:0] lowest_set;
    input [NC-1:0] bits;
    integer b;
    begin
      lowest_set = {SIR_CAR_W{1'b0}};
      for (b = NC - 1; b >= 0; b = b - 1) begin
        if (bits[b]) begin
          lowest_set = b[SIR_CAR_W-1:0];
        end
      end
    end
  endfunction

  wire [NC-1:0] rotated;

  generate
    for (g = 0; g < NC; g = g + 1) begin : g_rotate
      wire [SIR_CAR_W-1:0] index = rr_q + g[SIR_CAR_W-1:0];
      assign rotated[g] = request_q[index];
    end
  endgenerate

  // First and second requester in round-robin order, both from registers.
  // A restart masks one carrier at most, so it only chooses between them
  // and stays off the priority search.
  wire [NC-1:0] rotated_rest = rotated & (rotated - 1'b1);
  wire [SIR_CAR_W-1:0] first_car = rr_q + lowest_set(rotated);
  wire [SIR_CAR_W-1:0] second_car = rr_q + lowest_set(rotated_rest);
  wire [PTR_W-1:0] first_ptr = rd_ptr_q[first_car*PTR_W+:PTR_W];
  wire [PTR_W-1:0] second_ptr = rd_ptr_q[second_car*PTR_W+:PTR_W];
  wire [SIR_SEQ_W-1:0] first_seq = seq_q[first_car*SIR_SEQ_W+:SIR_SEQ_W];
  wire [SIR_SEQ_W-1:0] second_seq = seq_q[second_car*SIR_SEQ_W+:SIR_SEQ_W];
  wire first_masked = rf_restart_valid && (rf_restart_car == first_car);

  // Grants fall on even clocks only, so a carrier issuing every 8 clocks
  // keeps its slot and is never pushed back by a grant in the clock before.
  wire grant = !slot_q && (rotated != {NC{1'b0}}) &&
               (!first_masked || (rotated_rest != {NC{1'b0}}));
  wire [SIR_CAR_W-1:0] grant_car = first_masked ? second_car : first_car;
  wire [PTR_W-1:0] grant_ptr = first_masked ? second_ptr : first_ptr;
  wire [SIR_SEQ_W-1:0] grant_seq = first_masked ? second_seq : first_seq;

  wire bar_live = fs_bar_valid && (rf_gen[fs_bar_car*SIR_GEN_W+:SIR_GEN_W] == fs_bar_gen);
  wire rel_live = fs_rel_valid && (rf_gen[fs_rel_car*SIR_GEN_W+:SIR_GEN_W] == fs_rel_gen);

  // ==========================================================================
  // Barrier decision
  // ==========================================================================
  // A barrier holds from its arrival while its decision is made over five
  // clocks, far ahead of the barrier symbol. The decision uses only symbol
  // indices and the carrier's own settings, so it does not depend on when
  // the carrier's pairs are written. The backlog left by the last held wait
  // drains by at least 1 - 8 / C pairs per symbol issued, C being the
  // carrier's clocks per symbol. A barrier holds when its wait fits under
  // the cap, and a free detection only while one more wait fits.
  wire [SIR_SEQ_W-1:0] bar_dist = fs_bar_seq - held_seq_q[fs_bar_car*SIR_SEQ_W+:SIR_SEQ_W];
  wire [DEBT_W-1:0] bar_debt = held_debt_q[fs_bar_car*DEBT_W+:DEBT_W];
  wire bar_recent = recent_q[fs_bar_car];
  wire [7:0] bar_ratio = rf_cfg[fs_bar_car*SIR_CFG_W+SIR_CFG_RATIO_LSB+:8];
  wire [7:0] bar_spsfrac = rf_cfg[fs_bar_car*SIR_CFG_W+SIR_CFG_SPSFRAC_LSB+:8];
  wire [15:0] unused_entry;
  wire [19:0] ratio_inverse;
  wire [19:0] sps_inverse;

  sir_rf_rate_rom u_rate_rom (
      .ratio  (bar_ratio),
      .entry  (unused_entry),
      .inverse(ratio_inverse)
  );

  sir_rf_sps_rom u_sps_rom (
      .spsfrac(bar_spsfrac),
      .inverse(sps_inverse)
  );

  // stage d1: backlog at the last held barrier, table entries rounded up
  reg                 valid_d1;
  reg [SIR_CAR_W-1:0] car_d1;
  reg [SIR_GEN_W-1:0] gen_d1;
  reg [SIR_SEQ_W-1:0] seq_d1;
  reg                 free_d1;
  reg [SIR_SEQ_W-1:0] dist_d1;
  reg [   DEBT_W-1:0] base_d1;
  reg [         10:0] ratio_d1;
  reg [         10:0] sps_d1;

  // stage d2: 8 / C in 1/256, rounded up
  reg                 valid_d2;
  reg [SIR_CAR_W-1:0] car_d2;
  reg [SIR_GEN_W-1:0] gen_d2;
  reg [SIR_SEQ_W-1:0] seq_d2;
  reg                 free_d2;
  reg [SIR_SEQ_W-1:0] dist_d2;
  reg [   DEBT_W-1:0] base_d2;
  reg [         21:0] slope_d2;

  // stage d3: drain per symbol in 1/1024 pair
  reg                 valid_d3;
  reg [SIR_CAR_W-1:0] car_d3;
  reg [SIR_GEN_W-1:0] gen_d3;
  reg [SIR_SEQ_W-1:0] seq_d3;
  reg                 free_d3;
  reg [SIR_SEQ_W-1:0] dist_d3;
  reg [   DEBT_W-1:0] base_d3;
  reg [   FRAC_W:0]   rate_d3;

  // stage d4: drain since the last held barrier
  reg                 valid_d4;
  reg [SIR_CAR_W-1:0] car_d4;
  reg [SIR_GEN_W-1:0] gen_d4;
  reg [SIR_SEQ_W-1:0] seq_d4;
  reg                 free_d4;
  reg [   DEBT_W-1:0] base_d4;
  reg [SIR_SEQ_W+FRAC_W:0] drain_d4;

  // A barrier up to 35 symbols after the held one was completed by a header
  // symbol of the held frame, so it ends the held wait within 19 clocks and
  // is charged 2 pairs. One further on was completed by a later symbol, which
  // the equalizer look-ahead keeps from the frame synchronizer until the held
  // wait is over, so the held charge stays. One more than HOLD_FORGET
  // symbols on starts from zero whether or not issue has reached that point.
  wire bar_replace = (bar_dist <= HOLD_REPLACE);
  wire bar_stale = !bar_recent || (bar_dist > HOLD_FORGET);
  wire [DEBT_W-1:0] bar_base = bar_stale ? {DEBT_W{1'b0}} :
                               bar_replace ? bar_debt + REPLACE_CHARGE : bar_debt + CHARGE;

  wire [13:0] slope_up = slope_d2[21:8] + {13'd0, (slope_d2[7:0] != 8'd0)};
  wire [FRAC_W:0] rate_c = (slope_up >= 14'd1024) ? {(FRAC_W + 1) {1'b0}} :
                                                   11'd1024 - slope_up[FRAC_W:0];

  wire [SIR_SEQ_W+FRAC_W:0] debt_wide = {{(SIR_SEQ_W + FRAC_W + 1 - DEBT_W) {1'b0}}, base_d4};
  wire [DEBT_W-1:0] left_d4 = (debt_wide > drain_d4) ? base_d4 - drain_d4[DEBT_W-1:0] :
                                                       {DEBT_W{1'b0}};
  wire [DEBT_W+1:0] need_d4 = {2'b00, left_d4} + {2'b00, CHARGE} +
                              (free_d4 ? {2'b00, CHARGE} : {(DEBT_W + 2) {1'b0}});
  wire hold_d4 = (need_d4 <= {2'b00, DEBT_CAP});
  wire live_d4 = valid_d4 && (rf_gen[car_d4*SIR_GEN_W+:SIR_GEN_W] == gen_d4) &&
                 !(rf_restart_valid && (rf_restart_car == car_d4));
  wire pass_d4 = live_d4 && !hold_d4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
      valid_d2 <= 1'b0;
      valid_d3 <= 1'b0;
      valid_d4 <= 1'b0;
    end else begin
      valid_d1 <= bar_live;
      valid_d2 <= valid_d1;
      valid_d3 <= valid_d2;
      valid_d4 <= valid_d3;
    end
  end

  always @(posedge clk) begin
    car_d1   <= fs_bar_car;
    gen_d1   <= fs_bar_gen;
    seq_d1   <= fs_bar_seq;
    free_d1  <= fs_bar_free;
    dist_d1  <= bar_dist;
    base_d1  <= bar_base;
    ratio_d1 <= {1'b0, ratio_inverse[19:10]} + 11'd1;
    sps_d1   <= {1'b0, sps_inverse[19:10]} + 11'd1;

    car_d2   <= car_d1;
    gen_d2   <= gen_d1;
    seq_d2   <= seq_d1;
    free_d2  <= free_d1;
    dist_d2  <= dist_d1;
    base_d2  <= base_d1;
    slope_d2 <= ratio_d1 * sps_d1;

    car_d3   <= car_d2;
    gen_d3   <= gen_d2;
    seq_d3   <= seq_d2;
    free_d3  <= free_d2;
    dist_d3  <= dist_d2;
    base_d3  <= base_d2;
    rate_d3  <= rate_c;

    car_d4   <= car_d3;
    gen_d4   <= gen_d3;
    seq_d4   <= seq_d3;
    free_d4  <= free_d3;
    base_d4  <= base_d3;
    drain_d4 <= dist_d3 * rate_d3;
  end

  // Expiry limit of the carrier, 56 periods of R (512 + SPSFRAC) / 128
  // clocks, one multiply per barrier. It is in place when the wait can
  // first start.
  wire [SIR_CFG_RATIO_W-1:0] bar_ratio_cfg =
      rf_cfg[fs_bar_car*SIR_CFG_W+SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W];
  wire [9:0] bar_frac = {2'b10, bar_spsfrac};
  wire [LIMIT_W:0] bar_period = bar_ratio_cfg * bar_frac;
  wire [LIMIT_W+3:0] bar_product = {bar_period, 3'b000} - {3'b000, bar_period};
  wire unused_product = &{
      1'b0, bar_product[3:0], unused_entry, ratio_inverse[9:0], sps_inverse[9:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= {NC * LIMIT_W{1'b0}};
    end else if (bar_live) begin
      limit_q[fs_bar_car*LIMIT_W+:LIMIT_W] <= bar_product[LIMIT_W+3:4];
    end
  end

  // passed barrier to the frame synchronizer, which fails its header
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid <= 1'b0;
    end else begin
      pass_valid <= pass_d4;
    end
  end

  always @(posedge clk) begin
    pass_car <= car_d4;
    pass_gen <= gen_d4;
    pass_seq <= seq_d4;
  end

  // spacing counters run down to zero
  wire [NC*COOL_W-1:0] cool_next;

  generate
    for (g = 0; g < NC; g = g + 1) begin : g_cool
      wire [COOL_W-1:0] now = cool_q[g*COOL_W+:COOL_W];
      assign cool_next[g*COOL_W+:COOL_W] = (now == {COOL_W{1'b0}}) ? now : now - 1'b1;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q  <= {NC * PTR_W{1'b0}};
      seq_q     <= {NC * SIR_SEQ_W{1'b0}};
      bar_seq_q <= {NC * SIR_SEQ_W{1'b0}};
      bar_q     <= {NC{1'b0}};
      cool_q    <= {NC * COOL_W{1'b0}};
      rr_q      <= {SIR_CAR_W{1'b0}};
      slot_q    <= 1'b0;
      held_seq_q <= {NC * SIR_SEQ_W{1'b0}};
      held_debt_q <= {NC * DEBT_W{1'b0}};
      recent_q  <= {NC{1'b0}};
    end else begin
      slot_q <= !slot_q;
      cool_q <= cool_next;
      if (grant) begin
        rd_ptr_q[grant_car*PTR_W+:PTR_W]      <= grant_ptr + 1'b1;
        seq_q[grant_car*SIR_SEQ_W+:SIR_SEQ_W] <= grant_seq + 1'b1;
        cool_q[grant_car*COOL_W+:COOL_W]      <= CAR_GAP;
        rr_q                                  <= grant_car + 1'b1;
        if (grant_seq == bar_seq_q[grant_car*SIR_SEQ_W+:SIR_SEQ_W]) begin
          bar_q[grant_car] <= 1'b0;
        end
        if (grant_seq == held_seq_q[grant_car*SIR_SEQ_W+:SIR_SEQ_W] + HOLD_FORGET) begin
          recent_q[grant_car] <= 1'b0;
        end
      end
      if (rel_live) begin
        bar_q[fs_rel_car] <= 1'b0;
      end

      // decided barrier, held or passed
      if (live_d4 && hold_d4) begin
        held_seq_q[car_d4*SIR_SEQ_W+:SIR_SEQ_W] <= seq_d4;
        held_debt_q[car_d4*DEBT_W+:DEBT_W]      <= left_d4;
        recent_q[car_d4]                        <= 1'b1;
      end
      if (pass_valid && (bar_seq_q[pass_car*SIR_SEQ_W+:SIR_SEQ_W] == pass_seq)) begin
        bar_q[pass_car] <= 1'b0;
      end

      if (bar_live) begin
        bar_q[fs_bar_car]                          <= 1'b1;
        bar_seq_q[fs_bar_car*SIR_SEQ_W+:SIR_SEQ_W] <= fs_bar_seq;
      end
      if (rf_restart_valid) begin
        rd_ptr_q[rf_restart_car*PTR_W+:PTR_W]      <= {PTR_W{1'b0}};
        seq_q[rf_restart_car*SIR_SEQ_W+:SIR_SEQ_W] <= {SIR_SEQ_W{1'b0}};
        bar_q[rf_restart_car]                      <= 1'b0;
        recent_q[rf_restart_car]                   <= 1'b0;
        cool_q[rf_restart_car*COOL_W+:COOL_W]      <= {COOL_W{1'b0}};
      end
    end
  end

  assign rd_en   = grant;
  assign rd_addr = {grant_car, grant_ptr[REGION_LOG2-1:0]};
  assign rd_ptr  = rd_ptr_q;

  // ==========================================================================
  // Stage i1: symbol out
  // ==========================================================================
  reg                 valid_i1;
  reg [SIR_CAR_W-1:0] car_i1;
  reg [SIR_GEN_W-1:0] gen_i1;
  reg [SIR_SEQ_W-1:0] seq_i1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_i1 <= 1'b0;
    end else begin
      valid_i1 <= grant;
    end
  end

  always @(posedge clk) begin
    car_i1 <= grant_car;
    gen_i1 <= rf_gen[grant_car*SIR_GEN_W+:SIR_GEN_W];
    seq_i1 <= grant_seq;
  end

  // Registered, so a symbol of a carrier restarted in this clock still
  // leaves with its old generation. Every receiver drops it.
  assign iss_valid = valid_i1;
  assign iss_tag   = {2'b00, seq_i1, 1'b0, 1'b0, rd_data[0], rd_data[1], gen_i1, car_i1};
  assign iss_mid_i = rd_data[4*SW+1-:SW];
  assign iss_mid_q = rd_data[3*SW+1-:SW];
  assign iss_on_i  = rd_data[2*SW+1-:SW];
  assign iss_on_q  = rd_data[SW+1-:SW];

endmodule
