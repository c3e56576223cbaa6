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
  // Pending event, due at this symbol
  // ==========================================================================
  wire              due;
  wire [BITS_W-1:0] next_bits;
  wire [BITS_W-1:0] bits_now;

  sir_mode_pending #(
      .BITS_W   (BITS_W),
      .INDEX_W  (QW),
      .DROP_SAME(1)
  ) u_pending (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .event_valid     (acq_mode_valid),
      .event_car       (acq_mode_car),
      .event_gen       (acq_mode_gen),
      .event_index     (acq_mode_seq),
      .event_bits      ({acq_mode[SIR_MODE_FOUND], acq_mode[SIR_MODE_CR_TRACK]}),
      .sym_accept      (in_accept),
      .sym_car         (in_car),
      .sym_index       (in_seq),
      .sym_due         (due),
      .sym_next_bits   (next_bits),
      .sym_bits        (bits_now)
  );

  wire [BITS_W-1:0] bits_in = due ? next_bits : bits_now;

  assign in_track = bits_in[BIT_TRACK];
  assign in_found = bits_in[BIT_FOUND];

endmodule
