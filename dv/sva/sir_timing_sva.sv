// ============================================================================
// sir_timing_sva.sv : timing recovery checker
// ============================================================================

module sir_timing_sva (
    input wire        clk,
    input wire        rst_n,
    input wire [31:0] rf_gen,
    input wire        rf_restart_valid,
    input wire [ 3:0] rf_restart_car,
    input wire        fe_valid,
    input wire        fe_ready,
    input wire        take_s0,
    input wire [ 1:0] strobes_s0,
    input wire        hold_s1,
    input wire        second_s1,
    input wire        tim_valid,
    input wire [23:0] tim_tag,
    input wire [63:0] sym_q,
    input wire        live_s0,
    input wire        has_ontime_s0,
    input wire [ 3:0] car_s0,
    input wire        upd_valid,
    input wire [ 3:0] upd_car,
    input wire        tim_mode_valid,
    input wire [ 3:0] tim_mode_car,
    input wire        tim_mode_wide
);

  // doubled strobes lower ready for exactly one clock
  a_ready_after_double :
  assert property (@(posedge clk) disable iff (!rst_n)
    (strobes_s0 == 2'd2) |=> !fe_ready ##1 fe_ready);
  a_ready_low_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_ready && $past(
      rst_n
  ) |-> $past(
      strobes_s0 == 2'd2
  ));
  a_no_take_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold_s1 |-> !take_s0);
  a_second_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) second_s1 |-> $past(hold_s1));

  // A generation changes only in the clock of its carrier's restart pulse,
  // so a stale output is confined to that clock.
  reg [31:0] gen_prev_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_prev_q <= 32'd0;
    end else begin
      gen_prev_q <= rf_gen;
    end
  end

  // an old generation only in the clock of the carrier's restart
  a_stale_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_valid && (tim_tag[5:4] != rf_gen[tim_tag[3:0]*2+:2]) |->
      rf_restart_valid && rf_restart_car == tim_tag[3:0]);

  // seq and first are left to the issue stage
  a_tag_clean :
  assert property (@(posedge clk) disable iff (!rst_n) tim_valid |-> (tim_tag[23:9] == 15'd0));

  // symbol counters stay below the loop delay
  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_car
      a_sym_range :
      assert property (@(posedge clk) disable iff (!rst_n) sym_q[g*4+:4] < 4'd10);

      a_gen_with_restart :
      assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) &&
        rf_gen[g*2+:2] != gen_prev_q[g*2+:2] |-> rf_restart_valid && rf_restart_car == g);
    end
  endgenerate

  // midpoint and on-time alternate per carrier, midpoint first
  reg [15:0] expect_on_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_on_q <= 16'd0;
    end else begin
      if (tim_valid) begin
        expect_on_q[tim_tag[3:0]] <= !tim_tag[8];
      end
      if (rf_restart_valid) begin
        expect_on_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  a_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_valid |-> (tim_tag[8] == expect_on_q[tim_tag[3:0]]));

  // a loop correction is in the ring before the strobe that loads it
  reg [16*16-1:0] decided_q;
  reg [16*16-1:0] written_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q <= {256{1'b0}};
      written_q <= {256{1'b0}};
    end else begin
      if (live_s0 && has_ontime_s0) begin
        decided_q[car_s0*16+:16] <= decided_q[car_s0*16+:16] + 1'b1;
      end
      if (upd_valid) begin
        written_q[upd_car*16+:16] <= written_q[upd_car*16+:16] + 1'b1;
      end
      if (rf_restart_valid) begin
        decided_q[rf_restart_car*16+:16] <= 16'd0;
        written_q[rf_restart_car*16+:16] <= 16'd0;
      end
    end
  end

  a_ring_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_s0 && has_ontime_s0 && decided_q[car_s0*16+:16] >= 16'd10 |->
      written_q[car_s0*16+:16] >= decided_q[car_s0*16+:16] - 16'd9);

  // the relay sends a carrier's wide bit only when it changes
  reg [15:0] sent_wide_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_wide_q <= 16'd0;
    end else begin
      if (tim_mode_valid) begin
        sent_wide_q[tim_mode_car] <= tim_mode_wide;
      end
      if (rf_restart_valid) begin
        sent_wide_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  a_relay_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_mode_valid && !(rf_restart_valid && rf_restart_car == tim_mode_car) |->
      tim_mode_wide != sent_wide_q[tim_mode_car]);

endmodule

bind sir_timing sir_timing_sva u_sir_timing_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_gen          (rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .fe_valid        (fe_valid),
    .fe_ready        (fe_ready),
    .take_s0         (take_s0),
    .strobes_s0      (strobes_s0),
    .hold_s1         (hold_s1),
    .second_s1       (second_s1),
    .tim_valid       (tim_valid),
    .tim_tag         (tim_tag),
    .sym_q           (sym_q),
    .live_s0         (live_s0),
    .has_ontime_s0   (has_ontime_s0),
    .car_s0          (car_s0),
    .upd_valid       (upd_valid_s18),
    .upd_car         (upd_car_s18),
    .tim_mode_valid  (tim_mode_valid),
    .tim_mode_car    (tim_mode_car),
    .tim_mode_wide   (tim_mode_wide)
);
