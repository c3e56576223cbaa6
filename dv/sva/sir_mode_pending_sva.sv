// ============================================================================
// sir_mode_pending_sva.sv : pending mode event checker
// ============================================================================

module sir_mode_pending_sva #(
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
  localparam integer HALF = 1 << (INDEX_W - 1);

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
  input wire sym_due;
  input wire [BITS_W-1:0] sym_next_bits;
  input wire [BITS_W-1:0] sym_bits;

  // --------------------------------------------------------------------------
  // Shadow of every carrier's pending event
  // --------------------------------------------------------------------------
  reg [NC-1:0] sh_pend_q;
  reg [INDEX_W-1:0] sh_index_q[0:NC-1];
  reg [BITS_W-1:0] sh_bits_q[0:NC-1];
  reg [BITS_W-1:0] sh_applied_q[0:NC-1];

  integer c;

  wire [INDEX_W-1:0] sym_past = sym_index - sh_index_q[sym_car];
  wire sh_due = sh_pend_q[sym_car] && (sym_past < HALF);
  wire sym_apply = sym_accept && sym_due;
  wire [BITS_W-1:0] ev_latest = sh_pend_q[event_car] ? sh_bits_q[event_car] : sh_applied_q[event_car];
  wire ev_take = event_valid && (event_gen == rf_gen[event_car*SIR_GEN_W+:SIR_GEN_W]) &&
       !(rf_restart_valid && (rf_restart_car == event_car)) &&
       ((DROP_SAME == 0) || (event_bits != ev_latest));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_pend_q <= {NC{1'b0}};
      for (c = 0; c < NC; c = c + 1) begin
        sh_index_q[c]   <= {INDEX_W{1'b0}};
        sh_bits_q[c]    <= {BITS_W{1'b0}};
        sh_applied_q[c] <= {BITS_W{1'b0}};
      end
    end else begin
      if (sym_accept && sh_due) begin
        sh_pend_q[sym_car]    <= 1'b0;
        sh_applied_q[sym_car] <= sh_bits_q[sym_car];
      end
      if (ev_take) begin
        sh_pend_q[event_car]  <= 1'b1;
        sh_index_q[event_car] <= event_index;
        sh_bits_q[event_car]  <= event_bits;
      end
      if (rf_restart_valid) begin
        sh_pend_q[rf_restart_car]    <= 1'b0;
        sh_applied_q[rf_restart_car] <= {BITS_W{1'b0}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // applied at the first symbol at or past its index
  a_mode_at_index :
  assert property (@(posedge clk) disable iff (!rst_n) sym_accept |-> (sym_apply == sh_due));

  // an applied event's index is never more than half the range behind
  a_mode_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_apply |-> (sh_pend_q[sym_car] && (sym_past < HALF)));

  // the applied bits, and the pending ones once due
  a_mode_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_accept |-> (sym_bits == sh_applied_q[sym_car]) &&
      (!sh_due || (sym_next_bits == sh_bits_q[sym_car])));

endmodule

bind sir_mode_pending sir_mode_pending_sva #(
    .BITS_W   (BITS_W),
    .INDEX_W  (INDEX_W),
    .DROP_SAME(DROP_SAME)
) u_sir_mode_pending_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_gen          (rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .event_valid     (event_valid),
    .event_car       (event_car),
    .event_gen       (event_gen),
    .event_index     (event_index),
    .event_bits      (event_bits),
    .sym_accept      (sym_accept),
    .sym_car         (sym_car),
    .sym_index       (sym_index),
    .sym_due         (sym_due),
    .sym_next_bits   (sym_next_bits),
    .sym_bits        (sym_bits)
);
