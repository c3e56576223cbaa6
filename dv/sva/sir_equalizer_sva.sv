// ============================================================================
// sir_equalizer_sva.sv : equalizer input rules and invariants
// ============================================================================

module sir_equalizer_sva (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    iss_valid,
    iss_tag,
    in_accept,
    count_q,
    valid_s1,
    car_s1,
    valid_d,
    car_stages,
    eq_valid,
    eq_tag,
    fb_write,
    fb_seq,
    fb_car_w,
    centre_valid_d,
    centre_cars,
    taps_we,
    tap_car,
    tap_shift,
    lms_update,
    centre_past,
    offset_wr,
    eq_range_valid,
    bar_live,
    bar_car,
    bar_seq,
    eval_valid,
    eval_car,
    eval_seq,
    defer_wb
);

  `include "sir_defs.vh"

  // The inputs are bound after the port register, so the rules are checked
  // in the clocks in which the unit sees them.
  localparam integer NC = SIR_NCAR;
  localparam integer CNT_W = 2;
  localparam integer GAP_W = 4;
  localparam integer CAR_SPACING = 8;
  localparam integer OFFSET_W = 3;
  localparam integer FB_BACK = SIR_FB_DELAY + SIR_EQ_LOOKAHEAD;
  localparam integer DEFER_LEAD = 34;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire iss_valid;
  input wire [SIR_TAG_W-1:0] iss_tag;
  input wire in_accept;
  input wire [NC*CNT_W-1:0] count_q;
  input wire valid_s1;
  input wire [SIR_CAR_W-1:0] car_s1;
  input wire [7:2] valid_d;
  input wire [6*SIR_CAR_W-1:0] car_stages;
  input wire eq_valid;
  input wire [SIR_TAG_W-1:0] eq_tag;
  input wire fb_write;
  input wire [SIR_SEQ_W-1:0] fb_seq;
  input wire [SIR_CAR_W-1:0] fb_car_w;
  input wire [12:8] centre_valid_d;
  input wire [5*SIR_CAR_W-1:0] centre_cars;
  input wire taps_we;
  input wire [SIR_CAR_W-1:0] tap_car;
  input wire tap_shift;
  input wire lms_update;
  input wire centre_past;
  input wire [OFFSET_W-1:0] offset_wr;
  input wire eq_range_valid;
  input wire bar_live;
  input wire [SIR_CAR_W-1:0] bar_car;
  input wire [SIR_SEQ_W-1:0] bar_seq;
  input wire eval_valid;
  input wire [SIR_CAR_W-1:0] eval_car;
  input wire [SIR_SEQ_W-1:0] eval_seq;
  input wire defer_wb;

  wire [SIR_CAR_W-1:0] in_car = iss_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] in_gen = iss_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire [SIR_CAR_W-1:0] out_car = eq_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_SEQ_W-1:0] out_seq = eq_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W];

  // --------------------------------------------------------------------------
  // Issue rate, one pair every 2 clocks and one per carrier every 8
  // --------------------------------------------------------------------------
  a_iss_rate :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid |=> !iss_valid);

  // A symbol issued in the clock of its carrier's restart carries the old
  // generation. It is never accepted and does not start a new spacing.
  wire in_stale = (in_gen != rf_gen[in_car*SIR_GEN_W+:SIR_GEN_W]) ||
                  (rf_restart_valid && rf_restart_car == in_car);

  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid && in_stale |-> !in_accept);

  reg [GAP_W-1:0] gap_q[0:NC-1];
  reg [SIR_SEQ_W-1:0] last_seq_q[0:NC-1];
  reg [NC-1:0] seen_q;
  reg [SIR_SEQ_W-1:0] in_seq_q[0:NC-1];
  reg [NC-1:0] in_seen_q;

  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NC; c = c + 1) begin
        gap_q[c] <= {GAP_W{1'b1}};
        last_seq_q[c] <= {SIR_SEQ_W{1'b0}};
        in_seq_q[c] <= {SIR_SEQ_W{1'b0}};
      end
      seen_q <= {NC{1'b0}};
      in_seen_q <= {NC{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (iss_valid && !in_stale && (in_car == c)) begin
          gap_q[c] <= {GAP_W{1'b0}};
        end else if (gap_q[c] != {GAP_W{1'b1}}) begin
          gap_q[c] <= gap_q[c] + 1'b1;
        end
      end
      if (eq_valid) begin
        seen_q[out_car] <= 1'b1;
        last_seq_q[out_car] <= out_seq;
      end
      if (in_accept) begin
        in_seen_q[in_car] <= 1'b1;
        in_seq_q[in_car]  <= iss_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W];
      end
      if (rf_restart_valid) begin
        seen_q[rf_restart_car] <= 1'b0;
        in_seen_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  a_iss_car_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      iss_valid |-> (gap_q[in_car] >= CAR_SPACING - 1));

  // --------------------------------------------------------------------------
  // Per-carrier recursion closes before the next input of that carrier
  // --------------------------------------------------------------------------
  function automatic bit car_in_flight(input [SIR_CAR_W-1:0] car);
    car_in_flight = valid_s1 && (car_s1 == car);
    for (int k = 2; k <= 7; k++) begin
      if (valid_d[k] && (car_stages[(k-2)*SIR_CAR_W+:SIR_CAR_W] == car)) car_in_flight = 1'b1;
    end
  endfunction

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) in_accept |-> !car_in_flight(in_car));

  // --------------------------------------------------------------------------
  // Counters and outputs
  // --------------------------------------------------------------------------
  generate
    genvar g;
    for (g = 0; g < NC; g = g + 1) begin : g_car
      a_count_bound :
      assert property (@(posedge clk) disable iff (!rst_n) count_q[g*CNT_W+:CNT_W] <= 2'd3);
    end
  endgenerate

  a_out_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eq_valid && !(rf_restart_valid && (rf_restart_car == out_car))) |->
      (eq_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] == rf_gen[out_car*SIR_GEN_W+:SIR_GEN_W]));

  // a record must be stored before the input that reads it, FB_BACK symbols later
  wire [SIR_CAR_W-1:0] fb_car = fb_car_w;
  wire [SIR_SEQ_W-1:0] fb_age = in_seq_q[fb_car] - fb_seq;
  wire fb_late = in_seen_q[fb_car] && (fb_age >= FB_BACK[SIR_SEQ_W-1:0]) && (fb_age < 12'd2048);

  a_record_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) fb_write |-> !fb_late);

  // --------------------------------------------------------------------------
  // Centre decision stored before the next write-back of the carrier
  // --------------------------------------------------------------------------
  function automatic bit centre_pending(input [SIR_CAR_W-1:0] car);
    centre_pending = 1'b0;
    for (int k = 8; k <= 12; k++) begin
      if (centre_valid_d[k] && (centre_cars[(k-8)*SIR_CAR_W+:SIR_CAR_W] == car)) centre_pending = 1'b1;
    end
  endfunction

  a_centre_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_d[6] |-> !centre_pending(car_stages[4*SIR_CAR_W+:SIR_CAR_W]));

  // --------------------------------------------------------------------------
  // Centring after the first LMS update
  // --------------------------------------------------------------------------
  // Once a carrier has adapted by LMS, a shift is made only from a centre
  // that the outer-tap leakage could not hold below the shift limit.
  reg [NC-1:0] lms_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_seen_q <= {NC{1'b0}};
    end else begin
      if (taps_we && lms_update) begin
        lms_seen_q[tap_car] <= 1'b1;
      end
      if (rf_restart_valid) begin
        lms_seen_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  a_no_shift_after_lms :
  assert property (@(posedge clk) disable iff (!rst_n)
      (taps_we && tap_shift && lms_seen_q[tap_car]) |-> centre_past);

  // --------------------------------------------------------------------------
  // Latency and window offset
  // --------------------------------------------------------------------------
  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n) eq_valid |-> eq_tag[SIR_TAG_EQLAT]);

  // offsets -3 to +1
  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      taps_we |-> ($signed(offset_wr) >= -3 && $signed(offset_wr) <= 1));

  a_range_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) eq_range_valid |=> !eq_range_valid);

  // --------------------------------------------------------------------------
  // Barrier deferral
  // --------------------------------------------------------------------------
  // The deferral of a carrier is independent of other carriers only if its
  // barrier arrives before the first deferred pair, B - 34, is checked.
  reg [SIR_SEQ_W-1:0] eval_last_q[0:NC-1];
  reg [NC-1:0] eval_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NC; c = c + 1) begin
        eval_last_q[c] <= {SIR_SEQ_W{1'b0}};
      end
      eval_seen_q <= {NC{1'b0}};
    end else begin
      if (eval_valid) begin
        eval_last_q[eval_car] <= eval_seq;
        eval_seen_q[eval_car] <= 1'b1;
      end
      if (rf_restart_valid) begin
        eval_seen_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  wire [SIR_SEQ_W-1:0] bar_age = eval_last_q[bar_car] - (bar_seq - DEFER_LEAD[SIR_SEQ_W-1:0]);

  a_defer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bar_live && eval_seen_q[bar_car]) |-> (bar_age >= DEFER_LEAD[SIR_SEQ_W-1:0]));

  a_no_deferred_shift :
  assert property (@(posedge clk) disable iff (!rst_n) (taps_we && defer_wb) |-> !tap_shift);

  a_out_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eq_valid && seen_q[out_car]) |-> (out_seq == last_seq_q[out_car] + 1'b1));

endmodule

bind sir_equalizer sir_equalizer_sva u_sir_equalizer_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_gen          (gen_s0),
    .rf_restart_valid(restart_valid_s0),
    .rf_restart_car  (restart_car_s0),
    .iss_valid       (iss_valid_s0),
    .iss_tag         (iss_tag_s0),
    .in_accept       (in_accept),
    .count_q         (count_q),
    .valid_s1        (valid_s1),
    .car_s1          (car_s1),
    .valid_d         (valid_d),
    .car_stages      ({car_d[7], car_d[6], car_d[5], car_d[4], car_d[3], car_d[2]}),
    .eq_valid        (eq_valid),
    .eq_tag          (eq_tag),
    .fb_write        (fb_write),
    .fb_seq          (fb_seq),
    .fb_car_w        (fb_car_s0),
    .centre_valid_d  (centre_valid_d),
    .centre_cars     ({centre_car_d[12], centre_car_d[11], centre_car_d[10], centre_car_d[9], centre_car_d[8]}),
    .taps_we         (taps_we),
    .tap_car         (car_d[6]),
    .tap_shift       (shift_late_s6 || shift_early_s6),
    .lms_update      (update_d[6] && lms_d[6]),
    .centre_past     (pull_q[car_d[6]] && (late_q[car_d[6]] || early_q[car_d[6]])),
    .offset_wr       (offset_out_s6),
    .eq_range_valid  (eq_range_valid),
    .bar_live        (bar_live),
    .bar_car         (bar_car_s0),
    .bar_seq         (bar_seq_s0),
    .eval_valid      (live_d[4]),
    .eval_car        (car_d[4]),
    .eval_seq        (seq_d[4]),
    .defer_wb        (defer_d[6])
);
