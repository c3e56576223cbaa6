// ============================================================================
// sir_regfile_sva.sv : register file APB and restart checker
// ============================================================================

module sir_regfile_sva #(
    parameter int NC = 16,
    parameter int CFG_W = 320,
    parameter int GUARD = 1024,
    parameter int NEVT = 7
) (
    input wire                clk,
    input wire                rst_n,
    input wire                psel,
    input wire                penable,
    input wire                pready,
    input wire                pslverr,
    input wire [NC*CFG_W-1:0] rf_cfg,
    input wire [    NC*2-1:0] rf_gen,
    input wire                rf_restart_valid,
    input wire [         3:0] rf_restart_car,
    input wire                irq,
    input wire [    NEVT-1:0] int_status,
    input wire [    NEVT-1:0] int_enable_q,
    input wire [         3:0] rf_stat_car,
    input wire                snap_start
);

  // --------------------------------------------------------------------------
  // APB4
  // --------------------------------------------------------------------------
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);
  a_ready_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  // --------------------------------------------------------------------------
  // Settings change only with a restart
  // --------------------------------------------------------------------------
  a_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rf_restart_valid |=> !rf_restart_valid);
  a_cfg_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(rf_cfg) |-> rf_restart_valid);
  a_gen_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(rf_gen) |-> rf_restart_valid);
  logic [NC*2-1:0] gen_prev;
  always @(posedge clk) gen_prev <= rf_gen;

  a_gen_steps_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      rf_restart_valid |-> rf_gen[2*rf_restart_car+:2] == gen_prev[2*rf_restart_car+:2] + 2'd1);

  // --------------------------------------------------------------------------
  // Every accepted plan meets the three sums of the specification
  // --------------------------------------------------------------------------
  // The weights are computed here by division, independently of the tables.
  function automatic bit plan_within(input logic [NC*CFG_W-1:0] cfg);
    longint rate;
    longint sym;
    longint credit;
    rate   = 0;
    sym    = 0;
    credit = 0;
    for (int k = 0; k < NC; k++) begin
      logic [31:0] w;
      longint ratio;
      longint inv_ratio;
      longint inv_sps;
      w = cfg[k*CFG_W+:32];
      if (w[0]) begin
        ratio = longint'(w[10:3]);
        if ((ratio < 2) || (ratio > 128) || (w[31:24] == 8'd0)) return 0;
        inv_ratio = ((64'd1 << 20) + ratio - 1) / ratio;
        inv_sps   = ((64'd1 << 28) + 511 + longint'(w[23:16])) / (512 + longint'(w[23:16]));
        rate += (65536 + ratio - 1) / ratio;
        sym += (inv_ratio * inv_sps + (64'd1 << 20) - 1) >> 20;
        credit += longint'(w[31:24]);
      end
    end
    return (rate <= 123361) && (sym <= 631636) && (credit <= 64);
  endfunction

  a_plan_within_limits :
  assert property (@(posedge clk) disable iff (!rst_n) rf_restart_valid |-> plan_within(rf_cfg));

  // --------------------------------------------------------------------------
  // Interrupt level
  // --------------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      |(int_status & int_enable_q)
  ));

  // --------------------------------------------------------------------------
  // Loop status snapshot
  // --------------------------------------------------------------------------
  a_stat_car_at_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(rf_stat_car) |-> $past(snap_start));
  a_snapshot_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_start |-> ##1 !pready ##1 !pready ##1 !pready ##1 pready);

  // --------------------------------------------------------------------------
  // Restart guard, never two pulses of one carrier within the guard
  // --------------------------------------------------------------------------
  genvar c;
  generate
    for (c = 0; c < NC; c++) begin : g_guard
      int since;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) since <= GUARD;
        else if (rf_restart_valid && rf_restart_car == c) since <= 1;
        else if (since < GUARD) since <= since + 1;
      end
      a_guard :
      assert property (@(posedge clk) disable iff (!rst_n)
          rf_restart_valid && rf_restart_car == c |-> since >= GUARD);
    end
  endgenerate

endmodule

bind sir_regfile sir_regfile_sva u_sir_regfile_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pready          (pready),
    .pslverr         (pslverr),
    .rf_cfg          (rf_cfg),
    .rf_gen          (rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .irq             (irq),
    .int_status      (int_status),
    .int_enable_q    (int_enable_q),
    .rf_stat_car     (rf_stat_car),
    .snap_start      (snap_start)
);
