// ============================================================================
// sir_carrier_rec_sva.sv : carrier recovery input rules and invariants
// ============================================================================

module sir_carrier_rec_sva (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    rf_steer_en,
    fs_valid,
    fs_tag,
    fs_kind,
    fs_index,
    fs_discard,
    fs_coast,
    in_accept,
    valid_s1,
    car_s1,
    apply_s1,
    load_s1,
    first_s1,
    mod_s1,
    drop_s1,
    phase_use_s1,
    load_phase_s1,
    wb_valid,
    wb_car,
    wb_kind,
    wb_index,
    err_s7,
    level_s7,
    valid_d,
    car_stages,
    block_busy,
    cr_valid,
    cr_tag,
    cr_fb_valid,
    cr_off_valid,
    cr_slip_valid,
    cr_skip_valid
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer GAP_W = 4;
  localparam integer CAR_SPACING = 8;
  localparam integer OFF_LATENCY = 4;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire rf_steer_en;
  input wire fs_valid;
  input wire [SIR_TAG_W-1:0] fs_tag;
  input wire [SIR_KIND_W-1:0] fs_kind;
  input wire [SIR_INDEX_W-1:0] fs_index;
  input wire fs_discard;
  input wire fs_coast;
  input wire in_accept;
  input wire valid_s1;
  input wire [SIR_CAR_W-1:0] car_s1;
  input wire apply_s1;
  input wire load_s1;
  input wire first_s1;
  input wire [1:0] mod_s1;
  input wire drop_s1;
  input wire [SIR_PHASE_W-1:0] phase_use_s1;
  input wire [SIR_PHASE_W-1:0] load_phase_s1;
  input wire wb_valid;
  input wire [SIR_CAR_W-1:0] wb_car;
  input wire [SIR_KIND_W-1:0] wb_kind;
  input wire [SIR_INDEX_W-1:0] wb_index;
  input wire [15:0] err_s7;
  input wire [15:0] level_s7;
  input wire [7:2] valid_d;
  input wire [6*SIR_CAR_W-1:0] car_stages;
  input wire [NC-1:0] block_busy;
  input wire cr_valid;
  input wire [SIR_TAG_W-1:0] cr_tag;
  input wire cr_fb_valid;
  input wire cr_off_valid;
  input wire cr_slip_valid;
  input wire cr_skip_valid;

  wire [SIR_CAR_W-1:0] in_car = fs_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_CAR_W-1:0] out_car = cr_tag[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_SEQ_W-1:0] out_seq = cr_tag[SIR_TAG_SEQ_LSB+:SIR_SEQ_W];

  // --------------------------------------------------------------------------
  // Input rate, one symbol every 2 clocks and one per carrier every 8
  // --------------------------------------------------------------------------
  a_fs_rate :
  assert property (@(posedge clk) disable iff (!rst_n) fs_valid |=> !fs_valid);

  reg [GAP_W-1:0] gap_q[0:NC-1];
  reg [SIR_SEQ_W-1:0] last_seq_q[0:NC-1];
  reg [NC-1:0] seen_q;

  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NC; c = c + 1) begin
        gap_q[c] <= {GAP_W{1'b1}};
        last_seq_q[c] <= {SIR_SEQ_W{1'b0}};
      end
      seen_q <= {NC{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (fs_valid && (in_car == c)) begin
          gap_q[c] <= {GAP_W{1'b0}};
        end else if (gap_q[c] != {GAP_W{1'b1}}) begin
          gap_q[c] <= gap_q[c] + 1'b1;
        end
      end
      if (cr_valid) begin
        seen_q[out_car] <= 1'b1;
        last_seq_q[out_car] <= out_seq;
      end
      if (rf_restart_valid) begin
        seen_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  a_fs_car_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      fs_valid |-> (gap_q[in_car] >= CAR_SPACING - 1));

  // --------------------------------------------------------------------------
  // Per-carrier recursion closes before the next symbol of that carrier
  // --------------------------------------------------------------------------
  function automatic bit car_in_flight(input [SIR_CAR_W-1:0] car);
    car_in_flight = valid_s1 && (car_s1 == car);
    for (int k = 2; k <= 7; k++) begin
      if (valid_d[k] && (car_stages[(k-2)*SIR_CAR_W+:SIR_CAR_W] == car)) car_in_flight = 1'b1;
    end
  endfunction

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) in_accept |-> !car_in_flight(in_car));

  // the block estimate is stored before the symbol that applies it
  a_block_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s1 && apply_s1) |-> !block_busy[car_s1]);

  // --------------------------------------------------------------------------
  // Coasted frames
  // --------------------------------------------------------------------------
  // The flag comes with header symbol 0. The frame's first data symbol never
  // takes the load values, and the SOF before the flag gives no correction.
  a_coast_on_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fs_valid && fs_coast) |-> ((fs_kind == SIR_KIND_HDR) && (fs_index == {SIR_INDEX_W{1'b0}})));

  wire in_hdr_start = (fs_kind == SIR_KIND_HDR) && (fs_index == {SIR_INDEX_W{1'b0}});
  reg [NC-1:0] coast_last_q;
  reg [NC-1:0] coast_open_q;
  reg coast_last_s1;
  reg coast_open_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coast_last_q  <= {NC{1'b0}};
      coast_open_q  <= {NC{1'b0}};
      coast_last_s1 <= 1'b0;
      coast_open_s1 <= 1'b0;
    end else begin
      if (in_accept) begin
        coast_last_s1 <= coast_last_q[in_car];
        coast_open_s1 <= coast_open_q[in_car];
        coast_last_q[in_car] <= fs_coast;
        coast_open_q[in_car] <= in_hdr_start ? fs_coast :
            (coast_open_q[in_car] && !fs_tag[SIR_TAG_FIRST] && !fs_discard);
      end
      if (rf_restart_valid) begin
        coast_last_q[rf_restart_car] <= 1'b0;
        coast_open_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  a_coast_no_load :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s1 && load_s1) |-> !coast_open_s1);

  a_coast_no_block :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s1 && apply_s1) |-> !coast_last_s1);

  // A coasted frame keeps the loop phase only when the decision-directed
  // sums over header symbols 0 to 34 give 256 * abs(E) < T * L, T = 68,
  // 147 and 443 for 8PSK, QPSK and BPSK data, and the load estimate lies
  // within a quarter cycle of the loop phase.
  localparam integer HDR_SUMMED = SIR_HDR_LEN - 1;

  longint hdr_e[NC];
  longint hdr_l[NC];

  always @(posedge clk) begin
    if (wb_valid && (wb_kind == SIR_KIND_HDR) && (wb_index < HDR_SUMMED)) begin
      hdr_e[wb_car] <= ((wb_index == 0) ? 0 : hdr_e[wb_car]) + longint'($signed(err_s7));
      hdr_l[wb_car] <= ((wb_index == 0) ? 0 : hdr_l[wb_car]) + longint'($signed(level_s7));
    end
  end

  wire [SIR_PHASE_W-1:0] est_diff_s1 = load_phase_s1 - phase_use_s1;
  wire signed [SIR_PHASE_W-1:0] est_diff_signed_s1 = est_diff_s1;
  wire est_near_s1 = (est_diff_signed_s1 >= -16384) && (est_diff_signed_s1 < 16384);
  longint hdr_e_mag_s1;
  longint hdr_tan_s1;
  bit hdr_ok_s1;

  always @(*) begin
    case (mod_s1)
      SIR_MOD_8PSK: hdr_tan_s1 = 68;
      SIR_MOD_QPSK: hdr_tan_s1 = 147;
      default:      hdr_tan_s1 = 443;
    endcase
    hdr_e_mag_s1 = (hdr_e[car_s1] < 0) ? -hdr_e[car_s1] : hdr_e[car_s1];
    hdr_ok_s1 = (256 * hdr_e_mag_s1 < hdr_tan_s1 * hdr_l[car_s1]);
  end

  a_coast_header_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_s1 && first_s1 && coast_open_s1 && !drop_s1) |-> (hdr_ok_s1 && est_near_s1));

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  a_fb_with_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) cr_fb_valid == cr_valid);

  a_out_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cr_valid && !(rf_restart_valid && (rf_restart_car == out_car))) |->
      (cr_tag[SIR_TAG_GEN_LSB+:SIR_GEN_W] == rf_gen[out_car*SIR_GEN_W+:SIR_GEN_W]));

  a_out_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cr_valid && seen_q[out_car]) |-> (out_seq == last_seq_q[out_car] + 1'b1));

  // a slip is counted by the symbol that applies its repair
  a_slip_at_repair :
  assert property (@(posedge clk) disable iff (!rst_n) cr_slip_valid |-> $past(
      valid_s1 && apply_s1
  ));

  a_offload_steered :
  assert property (@(posedge clk) disable iff (!rst_n) cr_off_valid |-> $past(
      rf_steer_en, OFF_LATENCY
  ));

endmodule

bind sir_carrier_rec sir_carrier_rec_sva u_sir_carrier_rec_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rf_gen(rf_gen),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car(rf_restart_car),
    .rf_steer_en(rf_steer_en),
    .fs_valid(fs_valid),
    .fs_tag(fs_tag),
    .fs_kind(fs_kind),
    .fs_index(fs_index),
    .fs_discard(fs_discard),
    .fs_coast(fs_coast),
    .in_accept(in_accept),
    .valid_s1(valid_s1),
    .car_s1(car_s1),
    .apply_s1(u_corr.apply_s1),
    .load_s1(load_s1),
    .first_s1(first_s1),
    .mod_s1(mod_s1),
    .drop_s1(drop_s1),
    .phase_use_s1(phase_use_s1),
    .load_phase_s1(load_phase_s1),
    .wb_valid(u_pipeline.ctx_we),
    .wb_car(u_pipeline.ctx_wr_car),
    .wb_kind(u_pipeline.ann_d[7][SIR_CR_ANN_KIND+:SIR_KIND_W]),
    .wb_index(u_pipeline.ann_d[7][SIR_CR_ANN_INDEX+:SIR_INDEX_W]),
    .err_s7(err_s7),
    .level_s7(level_s7),
    .valid_d(u_pipeline.valid_d),
    .car_stages({
      u_pipeline.car_d[7], u_pipeline.car_d[6], u_pipeline.car_d[5], u_pipeline.car_d[4], car_s3, car_s2
    }),
    .block_busy      (
        ({{(SIR_NCAR - 1) {1'b0}}, u_blend.u_block.valid_s2} << u_blend.u_block.car_s2) |
        ({{(SIR_NCAR - 1) {1'b0}}, u_blend.u_block.valid_s3} << u_blend.u_block.car_s3) |
        ({{(SIR_NCAR - 1) {1'b0}}, u_blend.u_block.valid_s4} << u_blend.u_block.car_s4) |
        ({{(SIR_NCAR - 1) {1'b0}}, u_blend.u_block.out_valid} << u_blend.u_block.out_car)),
    .cr_valid(cr_valid),
    .cr_tag(cr_tag),
    .cr_fb_valid(cr_fb_valid),
    .cr_off_valid(cr_off_valid),
    .cr_slip_valid(cr_slip_valid),
    .cr_skip_valid(cr_skip_valid)
);
