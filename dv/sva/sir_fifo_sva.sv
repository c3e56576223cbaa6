// ============================================================================
// sir_fifo_sva.sv : FIFO handshake checker
// ============================================================================

module sir_fifo_sva #(
    parameter integer DATA_W = 32,
    parameter integer DEPTH_LOG2 = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              flush,
    input wire              wr_en,
    input wire              rd_en,
    input wire              empty,
    input wire              full,
    input wire [DEPTH_LOG2:0] count
);

  // callers never push into a full FIFO or pop an empty one
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !(wr_en && full));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !(rd_en && empty));
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= (1 << DEPTH_LOG2));

endmodule

bind sir_fifo sir_fifo_sva #(
    .DATA_W    (DATA_W),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_sir_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .wr_en(wr_en),
    .rd_en(rd_en),
    .empty(empty),
    .full (full),
    .count(count)
);
