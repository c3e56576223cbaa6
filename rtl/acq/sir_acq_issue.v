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
    rd_en,
    rd_addr,
    rd_data,
    fs_bar_valid,
    fs_bar_car,
    fs_bar_gen,
    fs_bar_seq,
    fs_rel_valid,
    fs_rel_car,
    fs_rel_gen,
    iss_valid,
    iss_tag,
    iss_mid_i,
    iss_mid_q,
    iss_on_i,
    iss_on_q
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
  localparam integer BUDGET_W = 6;
  localparam integer REFILL_W = 5;
  localparam [BUDGET_W-1:0] HOLD_MAX = SIR_SQ_HOLD_MAX[BUDGET_W-1:0];
  localparam [REFILL_W-1:0] REFILL_LAST = 5'd19;  // one pair back per 20 written unheld
  localparam integer LEVEL_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [NC*PTR_W-1:0] wr_ptr;
  output wire [NC*PTR_W-1:0] rd_ptr;
  output wire rd_en;
  output wire [ADDR_W-1:0] rd_addr;
  input wire [ENTRY_W-1:0] rd_data;
  input wire fs_bar_valid;
  input wire [SIR_CAR_W-1:0] fs_bar_car;
  input wire [SIR_GEN_W-1:0] fs_bar_gen;
  input wire [SIR_SEQ_W-1:0] fs_bar_seq;
  input wire fs_rel_valid;
  input wire [SIR_CAR_W-1:0] fs_rel_car;
  input wire [SIR_GEN_W-1:0] fs_rel_gen;
  output wire iss_valid;
  output wire [SIR_TAG_W-1:0] iss_tag;
  output wire [SW-1:0] iss_mid_i;
  output wire [SW-1:0] iss_mid_q;
  output wire [SW-1:0] iss_on_i;
  output wire [SW-1:0] iss_on_q;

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

  // ==========================================================================
  // Requests
  // ==========================================================================
  wire [          NC-1:0] request;
  wire [  NC*LEVEL_W-1:0] level;

  // Wait budget. A pair written while held takes one, and every 20 pairs
  // written while not held give one back, so a run of waits close together
  // leaves no more backlog than one wait of HOLD_MAX pairs.
  reg  [   NC*PTR_W-1:0] wr_last_q;
  reg  [NC*BUDGET_W-1:0] budget_q;
  reg  [NC*REFILL_W-1:0] refill_q;
  wire [         NC-1:0] held;
  wire [         NC-1:0] expired;

  genvar g;
  genvar l;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_req
      wire enabled = rf_cfg[g*SIR_CFG_W+SIR_CFG_ENABLE];
      wire [PTR_W-1:0] count = wr_ptr[g*PTR_W+:PTR_W] - rd_ptr_q[g*PTR_W+:PTR_W];
      wire filled = (count != {PTR_W{1'b0}});
      wire written = (wr_ptr[g*PTR_W+:PTR_W] != wr_last_q[g*PTR_W+:PTR_W]);
      wire [BUDGET_W-1:0] budget = budget_q[g*BUDGET_W+:BUDGET_W];
      wire [REFILL_W-1:0] refill = refill_q[g*REFILL_W+:REFILL_W];
      wire take = written && held[g] && (budget != {BUDGET_W{1'b0}});
      wire [BUDGET_W-1:0] budget_left = budget - {{(BUDGET_W - 1) {1'b0}}, take};
      assign held[g] = bar_q[g] &&
                       (seq_q[g*SIR_SEQ_W+:SIR_SEQ_W] == bar_seq_q[g*SIR_SEQ_W+:SIR_SEQ_W]);
      assign expired[g] = (budget_left == {BUDGET_W{1'b0}});
      wire cooled = (cool_q[g*COOL_W+:COOL_W] == {COOL_W{1'b0}});
      wire clearing = rf_restart_valid && (rf_restart_car == g);
      assign request[g] = enabled && filled && (!held[g] || expired[g]) && cooled && !clearing;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_last_q[g*PTR_W+:PTR_W]       <= {PTR_W{1'b0}};
          budget_q[g*BUDGET_W+:BUDGET_W]  <= HOLD_MAX;
          refill_q[g*REFILL_W+:REFILL_W]  <= {REFILL_W{1'b0}};
        end else if (clearing) begin
          wr_last_q[g*PTR_W+:PTR_W]       <= {PTR_W{1'b0}};
          budget_q[g*BUDGET_W+:BUDGET_W]  <= HOLD_MAX;
          refill_q[g*REFILL_W+:REFILL_W]  <= {REFILL_W{1'b0}};
        end else begin
          wr_last_q[g*PTR_W+:PTR_W] <= wr_ptr[g*PTR_W+:PTR_W];
          if (written && held[g]) begin
            budget_q[g*BUDGET_W+:BUDGET_W] <= budget_left;
          end else if (written) begin
            if (refill == REFILL_LAST) begin
              refill_q[g*REFILL_W+:REFILL_W] <= {REFILL_W{1'b0}};
              if (budget != HOLD_MAX) begin
                budget_q[g*BUDGET_W+:BUDGET_W] <= budget + 1'b1;
              end
            end else begin
              refill_q[g*REFILL_W+:REFILL_W] <= refill + 1'b1;
            end
          end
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

  wire [NC-1:0] restart_mask = rf_restart_valid ? ({{(NC - 1) {1'b0}}, 1'b1} << rf_restart_car) :
                                                  {NC{1'b0}};
  wire [NC-1:0] eligible = request_q & ~restart_mask;

  wire [NC-1:0] rotated;

  generate
    for (g = 0; g < NC; g = g + 1) begin : g_rotate
      wire [SIR_CAR_W-1:0] index = rr_q + g[SIR_CAR_W-1:0];
      assign rotated[g] = eligible[index];
    end
  endgenerate

  reg [SIR_CAR_W-1:0] offset;
  integer b;
  always @(*) begin
    offset = {SIR_CAR_W{1'b0}};
    for (b = NC - 1; b >= 0; b = b - 1) begin
      if (rotated[b]) begin
        offset = b[SIR_CAR_W-1:0];
      end
    end
  end

  // Grants fall on even clocks only, so a carrier issuing every 8 clocks
  // keeps its slot and is never pushed back by a grant in the clock before.
  wire grant = !slot_q && (eligible != {NC{1'b0}});
  wire [SIR_CAR_W-1:0] grant_car = rr_q + offset;
  wire [PTR_W-1:0] grant_ptr = rd_ptr_q[grant_car*PTR_W+:PTR_W];
  wire [SIR_SEQ_W-1:0] grant_seq = seq_q[grant_car*SIR_SEQ_W+:SIR_SEQ_W];

  wire bar_live = fs_bar_valid && (rf_gen[fs_bar_car*SIR_GEN_W+:SIR_GEN_W] == fs_bar_gen);
  wire rel_live = fs_rel_valid && (rf_gen[fs_rel_car*SIR_GEN_W+:SIR_GEN_W] == fs_rel_gen);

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
      end
      if (rel_live) begin
        bar_q[fs_rel_car] <= 1'b0;
      end
      if (bar_live) begin
        bar_q[fs_bar_car]                          <= 1'b1;
        bar_seq_q[fs_bar_car*SIR_SEQ_W+:SIR_SEQ_W] <= fs_bar_seq;
      end
      if (rf_restart_valid) begin
        rd_ptr_q[rf_restart_car*PTR_W+:PTR_W]      <= {PTR_W{1'b0}};
        seq_q[rf_restart_car*SIR_SEQ_W+:SIR_SEQ_W] <= {SIR_SEQ_W{1'b0}};
        bar_q[rf_restart_car]                      <= 1'b0;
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
