// ============================================================================
// sir_fifo.v : small synchronous FIFO in flops, first word fall-through
// ============================================================================

module sir_fifo #(
    parameter integer DATA_W = 32,
    parameter integer DEPTH_LOG2 = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              flush,
    input  wire              wr_en,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_en,
    output wire [DATA_W-1:0] rd_data,
    output wire              empty,
    output wire              full,
    output wire [DEPTH_LOG2:0] count
);

  localparam integer DEPTH = 1 << DEPTH_LOG2;

  reg [    DATA_W-1:0] mem_r   [0:DEPTH-1];
  reg [DEPTH_LOG2-1:0] wr_ptr_q;
  reg [DEPTH_LOG2-1:0] rd_ptr_q;
  reg [  DEPTH_LOG2:0] count_q;

  wire do_wr = wr_en && !full;
  wire do_rd = rd_en && !empty;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {DEPTH_LOG2{1'b0}};
      rd_ptr_q <= {DEPTH_LOG2{1'b0}};
      count_q  <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else if (flush) begin
      wr_ptr_q <= {DEPTH_LOG2{1'b0}};
      rd_ptr_q <= {DEPTH_LOG2{1'b0}};
      count_q  <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (do_wr) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (do_rd) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + {{DEPTH_LOG2{1'b0}}, do_wr} - {{DEPTH_LOG2{1'b0}}, do_rd};
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (do_wr) begin
      mem_r[wr_ptr_q] <= wr_data;
    end
  end

  assign rd_data = mem_r[rd_ptr_q];
  assign empty   = (count_q == {(DEPTH_LOG2 + 1) {1'b0}});
  assign full    = (count_q == DEPTH[DEPTH_LOG2:0]);
  assign count   = count_q;

endmodule
