// ============================================================================
// sir_mode_pending.v : pending mode event per carrier
// ============================================================================

module sir_mode_pending #(
    parameter integer BITS_W    = 2,
    parameter integer INDEX_W   = 12,
    parameter integer DROP_SAME = 0
) (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    event_valid,
    event_car,
    event_gen,
    event_index,
    event_bits,
    sym_accept,
    sym_car,
    sym_index,
    sym_due,
    sym_next_bits,
    sym_bits
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire event_valid;
  input wire [SIR_CAR_W-1:0] event_car;
  input wire [SIR_GEN_W-1:0] event_gen;
  input wire [INDEX_W-1:0] event_index;
  input wire [BITS_W-1:0] event_bits;
  input wire sym_accept;
  input wire [SIR_CAR_W-1:0] sym_car;
  input wire [INDEX_W-1:0] sym_index;
  output wire sym_due;
  output wire [BITS_W-1:0] sym_next_bits;
  output wire [BITS_W-1:0] sym_bits;

  // ==========================================================================
  // Per-carrier state
  // ==========================================================================
  reg  [        NC-1:0] pend_valid_q;
  reg  [NC*INDEX_W-1:0] pend_index_q;
  reg  [ NC*BITS_W-1:0] pend_bits_q;
  reg  [ NC*BITS_W-1:0] bits_q;

  // ==========================================================================
  // Event due at this symbol
  // ==========================================================================
  // An index up to half the index range behind the symbol is due, so an
  // event that arrives late applies at the carrier's next symbol.
  wire [   INDEX_W-1:0] ahead = sym_index - pend_index_q[sym_car*INDEX_W+:INDEX_W];
  wire                  sym_apply = sym_accept && sym_due;

  assign sym_due       = pend_valid_q[sym_car] && !ahead[INDEX_W-1];
  assign sym_next_bits = pend_bits_q[sym_car*BITS_W+:BITS_W];
  assign sym_bits      = bits_q[sym_car*BITS_W+:BITS_W];

  // ==========================================================================
  // Incoming events
  // ==========================================================================
  wire event_live = event_valid &&
                    (rf_gen[event_car*SIR_GEN_W+:SIR_GEN_W] == event_gen) &&
                    !(rf_restart_valid && (rf_restart_car == event_car));
  wire event_take;

  // An event that leaves the kept bits as they will be is dropped, so that
  // one changing only another unit's bits cannot push back a pending change.
  generate
    if (DROP_SAME != 0) begin : g_drop_same
      wire [BITS_W-1:0] latest_bits = pend_valid_q[event_car] ?
           pend_bits_q[event_car*BITS_W+:BITS_W] : bits_q[event_car*BITS_W+:BITS_W];
      assign event_take = event_live && (event_bits != latest_bits);
    end else begin : g_take_all
      assign event_take = event_live;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= {NC{1'b0}};
      pend_index_q <= {(NC * INDEX_W) {1'b0}};
      pend_bits_q  <= {(NC * BITS_W) {1'b0}};
      bits_q       <= {(NC * BITS_W) {1'b0}};
    end else begin
      if (sym_apply) begin
        pend_valid_q[sym_car]          <= 1'b0;
        bits_q[sym_car*BITS_W+:BITS_W] <= pend_bits_q[sym_car*BITS_W+:BITS_W];
      end

      // a newer event replaces the pending one
      if (event_take) begin
        pend_valid_q[event_car]                  <= 1'b1;
        pend_index_q[event_car*INDEX_W+:INDEX_W] <= event_index;
        pend_bits_q[event_car*BITS_W+:BITS_W]    <= event_bits;
      end

      // restart to mode 0
      if (rf_restart_valid) begin
        pend_valid_q[rf_restart_car]          <= 1'b0;
        bits_q[rf_restart_car*BITS_W+:BITS_W] <= {BITS_W{1'b0}};
      end
    end
  end

endmodule
