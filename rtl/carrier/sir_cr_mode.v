// ============================================================================
// sir_cr_mode.v : mode events applied at the symbol index
// ============================================================================

module sir_cr_mode (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    acq_mode_valid,
    acq_mode_car,
    acq_mode_gen,
    acq_mode_seq,
    acq_mode,
    in_accept,
    in_car,
    in_seq,
    in_track,
    in_found
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer QW = SIR_SEQ_W;

  // the two mode bits of this unit, in this order
  localparam integer BIT_TRACK = 0;
  localparam integer BIT_FOUND = 1;
  localparam integer BITS_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire acq_mode_valid;
  input wire [SIR_CAR_W-1:0] acq_mode_car;
  input wire [SIR_GEN_W-1:0] acq_mode_gen;
  input wire [QW-1:0] acq_mode_seq;
  input wire [SIR_MODE_W-1:0] acq_mode;
  input wire in_accept;
  input wire [SIR_CAR_W-1:0] in_car;
  input wire [QW-1:0] in_seq;
  output wire in_track;
  output wire in_found;

  // ==========================================================================
  // Per-carrier state
  // ==========================================================================
  reg [NC-1:0] pend_valid_q;
  reg [NC*QW-1:0] pend_seq_q;
  reg [NC*BITS_W-1:0] pend_bits_q;
  reg [NC*BITS_W-1:0] bits_q;

  // ==========================================================================
  // Event due at this symbol
  // ==========================================================================
  // An index up to half the sequence range behind the symbol is due, so an
  // event that arrives late applies at the carrier's next symbol.
  wire [QW-1:0] ahead = in_seq - pend_seq_q[in_car*QW+:QW];
  wire due = pend_valid_q[in_car] && !ahead[QW-1];
  wire [BITS_W-1:0] bits_in = due ? pend_bits_q[in_car*BITS_W+:BITS_W] :
                                    bits_q[in_car*BITS_W+:BITS_W];

  wire in_apply = in_accept && due;

  assign in_track = bits_in[BIT_TRACK];
  assign in_found = bits_in[BIT_FOUND];

  // ==========================================================================
  // Incoming events
  // ==========================================================================
  // An event that leaves both bits as this unit will have them is dropped, so
  // that one changing only the timing or filter bits cannot push back a
  // pending change of its own.
  wire [BITS_W-1:0] event_bits = {acq_mode[SIR_MODE_FOUND], acq_mode[SIR_MODE_CR_TRACK]};
  wire [BITS_W-1:0] latest_bits = pend_valid_q[acq_mode_car] ?
       pend_bits_q[acq_mode_car*BITS_W+:BITS_W] : bits_q[acq_mode_car*BITS_W+:BITS_W];
  wire event_live = acq_mode_valid &&
                    (rf_gen[acq_mode_car*SIR_GEN_W+:SIR_GEN_W] == acq_mode_gen) &&
                    !(rf_restart_valid && (rf_restart_car == acq_mode_car));
  wire event_take = event_live && (event_bits != latest_bits);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= {NC{1'b0}};
      pend_seq_q   <= {(NC * QW) {1'b0}};
      pend_bits_q  <= {(NC * BITS_W) {1'b0}};
      bits_q       <= {(NC * BITS_W) {1'b0}};
    end else begin
      if (in_apply) begin
        pend_valid_q[in_car]          <= 1'b0;
        bits_q[in_car*BITS_W+:BITS_W] <= pend_bits_q[in_car*BITS_W+:BITS_W];
      end

      // a newer event replaces the pending one
      if (event_take) begin
        pend_valid_q[acq_mode_car]               <= 1'b1;
        pend_seq_q[acq_mode_car*QW+:QW]          <= acq_mode_seq;
        pend_bits_q[acq_mode_car*BITS_W+:BITS_W] <= event_bits;
      end

      // restart to mode 0
      if (rf_restart_valid) begin
        pend_valid_q[rf_restart_car]          <= 1'b0;
        bits_q[rf_restart_car*BITS_W+:BITS_W] <= {BITS_W{1'b0}};
      end
    end
  end

endmodule
