// ============================================================================
// sir_acq_queue.v : symbol queue write side and room accounting
// ============================================================================

module sir_acq_queue (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    tim_valid,
    tim_tag,
    tim_i,
    tim_q,
    tim_bend_valid,
    tim_bend_car,
    tim_bend_gen,
    fe_start_valid,
    fe_start_car,
    fe_start_gen,
    rd_ptr,
    rd_ahead,
    rd_en,
    rd_addr,
    rd_data,
    wr_ptr,
    room,
    ovf_valid,
    ovf_car
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer SW = SIR_SMP_W;
  localparam integer REGION_LOG2 = 7;  // 128 pairs per carrier
  localparam integer PTR_W = REGION_LOG2 + 1;
  localparam integer ADDR_W = SIR_CAR_W + REGION_LOG2;
  localparam integer ENTRY_W = 4 * SW + 2;
  localparam integer FLIGHT_W = 4;
  // room while count + BURST_SYMS * bursts in flight <= region - BURST_SYMS
  localparam [5:0] BURST_SYMS = SIR_BURST_SYMS[5:0];
  localparam integer ROOM_LIMIT = (1 << REGION_LOG2) - SIR_BURST_SYMS;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire tim_valid;
  input wire [SIR_TAG_W-1:0] tim_tag;
  input wire [SW-1:0] tim_i;
  input wire [SW-1:0] tim_q;
  input wire tim_bend_valid;
  input wire [SIR_CAR_W-1:0] tim_bend_car;
  input wire [SIR_GEN_W-1:0] tim_bend_gen;
  input wire fe_start_valid;
  input wire [SIR_CAR_W-1:0] fe_start_car;
  input wire [SIR_GEN_W-1:0] fe_start_gen;
  input wire [NC*PTR_W-1:0] rd_ptr;
  input wire [NC-1:0] rd_ahead;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [ENTRY_W-1:0] rd_data;
  output wire [NC*PTR_W-1:0] wr_ptr;
  output wire [NC-1:0] room;
  output wire ovf_valid;
  output wire [SIR_CAR_W-1:0] ovf_car;

  function automatic live;
    input [SIR_CAR_W-1:0] car;
    input [SIR_GEN_W-1:0] gen;
    input [NC*SIR_GEN_W-1:0] gens;
    input restart_valid;
    input [SIR_CAR_W-1:0] restart_car;
    begin
      live = (gens[car*SIR_GEN_W+:SIR_GEN_W] == gen) && !(restart_valid && restart_car == car);
    end
  endfunction

  // ==========================================================================
  // Stage w1: registered input
  // ==========================================================================
  reg                 valid_w1;
  reg [SIR_TAG_W-1:0] tag_w1;
  reg [       SW-1:0] i_w1;
  reg [       SW-1:0] q_w1;
  reg                 bend_w1;
  reg [SIR_CAR_W-1:0] bend_car_w1;
  reg [SIR_GEN_W-1:0] bend_gen_w1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w1 <= 1'b0;
      bend_w1  <= 1'b0;
    end else begin
      valid_w1 <= tim_valid;
      bend_w1  <= tim_bend_valid;
    end
  end

  always @(posedge clk) begin
    tag_w1      <= tim_tag;
    i_w1        <= tim_i;
    q_w1        <= tim_q;
    bend_car_w1 <= tim_bend_car;
    bend_gen_w1 <= tim_bend_gen;
  end

  wire [SIR_CAR_W-1:0] car_w1 = tag_w1[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] gen_w1 = tag_w1[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire live_w1 = valid_w1 && live(car_w1, gen_w1, rf_gen, rf_restart_valid, rf_restart_car);
  wire ontime_w1 = tag_w1[SIR_TAG_ONTIME];

  // ==========================================================================
  // Midpoint holding registers
  // ==========================================================================
  reg [NC*SW-1:0] mid_i_q;
  reg [NC*SW-1:0] mid_q_q;
  reg [NC-1:0] mid_sat_q;
  reg [NC-1:0] mid_retune_q;
  reg [NC-1:0] mid_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_i_q      <= {NC * SW{1'b0}};
      mid_q_q      <= {NC * SW{1'b0}};
      mid_sat_q    <= {NC{1'b0}};
      mid_retune_q <= {NC{1'b0}};
      mid_ok_q     <= {NC{1'b0}};
    end else begin
      if (live_w1 && !ontime_w1) begin
        mid_i_q[car_w1*SW+:SW] <= i_w1;
        mid_q_q[car_w1*SW+:SW] <= q_w1;
        mid_sat_q[car_w1]      <= tag_w1[SIR_TAG_SAT];
        mid_retune_q[car_w1]   <= tag_w1[SIR_TAG_RETUNE];
        mid_ok_q[car_w1]       <= 1'b1;
      end
      if (live_w1 && ontime_w1) begin
        mid_ok_q[car_w1] <= 1'b0;
      end
      if (rf_restart_valid) begin
        mid_ok_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Pair write
  // ==========================================================================
  reg [NC*PTR_W-1:0] wr_ptr_q;
  reg ovf_valid_q;
  reg [SIR_CAR_W-1:0] ovf_car_q;

  wire [PTR_W-1:0] wr_ptr_w1 = wr_ptr_q[car_w1*PTR_W+:PTR_W];
  wire [PTR_W-1:0] rd_ptr_w1 = rd_ptr[car_w1*PTR_W+:PTR_W];
  wire [PTR_W-1:0] count_w1 = wr_ptr_w1 - rd_ptr_w1;
  wire full_w1 = count_w1[PTR_W-1];
  wire pair_w1 = live_w1 && ontime_w1 && mid_ok_q[car_w1];
  wire write_w1 = pair_w1 && !full_w1;
  wire [ENTRY_W-1:0] wr_data_w1 = {
    mid_i_q[car_w1*SW+:SW],
    mid_q_q[car_w1*SW+:SW],
    i_w1,
    q_w1,
    mid_sat_q[car_w1] || tag_w1[SIR_TAG_SAT],
    mid_retune_q[car_w1] || tag_w1[SIR_TAG_RETUNE]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= {NC * PTR_W{1'b0}};
      ovf_valid_q <= 1'b0;
      ovf_car_q   <= {SIR_CAR_W{1'b0}};
    end else begin
      if (write_w1) begin
        wr_ptr_q[car_w1*PTR_W+:PTR_W] <= wr_ptr_w1 + 1'b1;
      end
      if (rf_restart_valid) begin
        wr_ptr_q[rf_restart_car*PTR_W+:PTR_W] <= {PTR_W{1'b0}};
      end
      ovf_valid_q <= pair_w1 && full_w1;
      ovf_car_q   <= car_w1;
    end
  end

  // ==========================================================================
  // Pair arrays, one region per carrier
  // ==========================================================================
  // Each carrier reads its head pair in the clock before a grant can fall,
  // at its read pointer, which a grant alone moves. The grant then only
  // picks a head, so the issue ports start at a register. Samples and flags
  // sit in separate arrays so that the 64-bit samples fill whole
  // register-file macros.
  wire [NC*ENTRY_W-1:0] head;

  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_region
      wire region_wr = write_w1 && (car_w1 == g);
      wire [REGION_LOG2-1:0] region_rd_addr = rd_ptr[g*PTR_W+:REGION_LOG2];

      sir_ram_1r1w #(
          .DATA_W(4 * SW),
          .ADDR_W(REGION_LOG2)
      ) u_ram_samples (
          .clk    (clk),
          .wr_en  (region_wr),
          .wr_addr(wr_ptr_w1[REGION_LOG2-1:0]),
          .wr_data(wr_data_w1[ENTRY_W-1:2]),
          .rd_en  (rd_ahead[g]),
          .rd_addr(region_rd_addr),
          .rd_data(head[g*ENTRY_W+2+:4*SW])
      );

      sir_ram_1r1w #(
          .DATA_W(2),
          .ADDR_W(REGION_LOG2)
      ) u_ram_flags (
          .clk    (clk),
          .wr_en  (region_wr),
          .wr_addr(wr_ptr_w1[REGION_LOG2-1:0]),
          .wr_data(wr_data_w1[1:0]),
          .rd_en  (rd_ahead[g]),
          .rd_addr(region_rd_addr),
          .rd_data(head[g*ENTRY_W+:2])
      );
    end
  endgenerate

  // granted head, held until the next grant
  wire [SIR_CAR_W-1:0] rd_car = rd_addr[ADDR_W-1-:SIR_CAR_W];
  reg  [  ENTRY_W-1:0] rd_data_q;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_q <= head[rd_car*ENTRY_W+:ENTRY_W];
    end
  end

  assign rd_data = rd_data_q;

  // the read address of a granted pair is its carrier's read pointer
  wire unused_rd_addr = ^rd_addr[REGION_LOG2-1:0];

  // ==========================================================================
  // Bursts in flight and room
  // ==========================================================================
  reg [NC*FLIGHT_W-1:0] flight_q;

  wire start_live = fe_start_valid && live(
      fe_start_car, fe_start_gen, rf_gen, rf_restart_valid, rf_restart_car
  );
  wire bend_live = bend_w1 && live(
      bend_car_w1, bend_gen_w1, rf_gen, rf_restart_valid, rf_restart_car
  );

  wire [NC*FLIGHT_W-1:0] flight_next;

  generate
    for (g = 0; g < NC; g = g + 1) begin : g_flight
      wire up = start_live && (fe_start_car == g);
      wire down = bend_live && (bend_car_w1 == g);
      wire [FLIGHT_W-1:0] now = flight_q[g*FLIGHT_W+:FLIGHT_W];
      assign flight_next[g*FLIGHT_W+:FLIGHT_W] = (up && !down) ? now + 1'b1 :
                                                 (down && !up) ? now - 1'b1 : now;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= {NC * FLIGHT_W{1'b0}};
    end else begin
      flight_q <= flight_next;
      if (rf_restart_valid) begin
        flight_q[rf_restart_car*FLIGHT_W+:FLIGHT_W] <= {FLIGHT_W{1'b0}};
      end
    end
  end

  wire [NC-1:0] room_next;
  reg  [NC-1:0] room_q;

  generate
    for (g = 0; g < NC; g = g + 1) begin : g_room
      wire [PTR_W-1:0] count = wr_ptr_q[g*PTR_W+:PTR_W] - rd_ptr[g*PTR_W+:PTR_W];
      wire [FLIGHT_W-1:0] flight = flight_q[g*FLIGHT_W+:FLIGHT_W];
      wire [9:0] reserved = flight * BURST_SYMS;
      wire [9:0] demand = {{(10 - PTR_W) {1'b0}}, count} + reserved;
      assign room_next[g] = (demand <= ROOM_LIMIT[9:0]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= {NC{1'b0}};
    end else begin
      room_q <= room_next;
    end
  end

  assign room = room_q;

  assign wr_ptr    = wr_ptr_q;
  assign ovf_valid = ovf_valid_q;
  assign ovf_car   = ovf_car_q;

endmodule
