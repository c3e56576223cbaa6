// ============================================================================
// sir_fifo_formal.sv : tracked-item proof harness for sir_fifo
// ============================================================================

module sir_fifo_formal #(
    parameter integer DATA_W = 4,
    parameter integer DEPTH_LOG2 = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              flush,
    input wire              wr_en,
    input wire [DATA_W-1:0] wr_data,
    input wire              rd_en,
    input wire              track_pick
);

  localparam integer DEPTH = 1 << DEPTH_LOG2;
  localparam integer CNT_W = DEPTH_LOG2 + 1;

  wire [DATA_W-1:0] rd_data;
  wire              empty;
  wire              full;
  wire [ CNT_W-1:0] count;

  sir_fifo #(
      .DATA_W    (DATA_W),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .wr_en  (wr_en),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_data(rd_data),
      .empty  (empty),
      .full   (full),
      .count  (count)
  );

  // --------------------------------------------------------------------------
  // Reset at the start of every trace
  // --------------------------------------------------------------------------
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  wire live = rst_n && !flush;
  wire push = wr_en && !full;
  wire pop = rd_en && !empty;

  // --------------------------------------------------------------------------
  // Reference occupancy
  // --------------------------------------------------------------------------
  reg [CNT_W-1:0] level_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= {CNT_W{1'b0}};
    end else if (flush) begin
      level_q <= {CNT_W{1'b0}};
    end else begin
      level_q <= level_q + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  // --------------------------------------------------------------------------
  // Tracked item
  // --------------------------------------------------------------------------
  // One write, chosen by the solver, is followed through the FIFO. The items
  // ahead of it are counted down as they are read.
  reg              track_q;
  reg              track_done_q;
  reg [DATA_W-1:0] track_data_q;
  reg [ CNT_W-1:0] track_ahead_q;

  wire track_out = track_q && pop && (track_ahead_q == {CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q       <= 1'b0;
      track_done_q  <= 1'b0;
      track_data_q  <= {DATA_W{1'b0}};
      track_ahead_q <= {CNT_W{1'b0}};
    end else if (flush) begin
      track_q      <= 1'b0;
      track_done_q <= 1'b0;
    end else begin
      if (track_out) begin
        track_q      <= 1'b0;
        track_done_q <= 1'b1;
      end else if (track_q && pop) begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
      if (!track_q && !track_done_q && push && track_pick) begin
        track_q       <= 1'b1;
        track_data_q  <= wr_data;
        track_ahead_q <= level_q - {{(CNT_W - 1) {1'b0}}, pop};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      a_count_ref : assert (count == level_q);
      a_count_bound : assert (count <= DEPTH[CNT_W-1:0]);
      a_empty : assert (empty == (level_q == {CNT_W{1'b0}}));
      a_full : assert (full == (level_q == DEPTH[CNT_W-1:0]));
      a_track_inside : assert (!track_q || (track_ahead_q < level_q));
    end
    if (live && track_out) begin
      a_track_data : assert (rd_data == track_data_q);
    end
  end

endmodule
