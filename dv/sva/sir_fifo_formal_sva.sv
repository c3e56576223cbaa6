// ============================================================================
// sir_fifo_formal_sva.sv : simulation copy of the FIFO proof
// ============================================================================

module sir_fifo_formal_sva #(
    parameter integer DATA_W = 32,
    parameter integer DEPTH_LOG2 = 2
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  flush,
    input wire                  wr_en,
    input wire [    DATA_W-1:0] wr_data,
    input wire                  rd_en,
    input wire [    DATA_W-1:0] rd_data,
    input wire                  empty,
    input wire                  full,
    input wire [DEPTH_LOG2:0]   count
);

  localparam integer DEPTH = 1 << DEPTH_LOG2;
  localparam integer CNT_W = DEPTH_LOG2 + 1;

  wire push = wr_en && !full;
  wire pop = rd_en && !empty;

  // --------------------------------------------------------------------------
  // Reference contents
  // --------------------------------------------------------------------------
  logic [DATA_W-1:0] model_q[$];
  logic [ CNT_W-1:0] level_q;
  logic [DATA_W-1:0] head_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
      level_q <= '0;
      head_q  <= '0;
    end else if (flush) begin
      model_q.delete();
      level_q <= '0;
      head_q  <= '0;
    end else begin
      if (pop && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (push) begin
        model_q.push_back(wr_data);
      end
      level_q <= level_q + CNT_W'(push) - CNT_W'(pop);
      // the head goes to a flop, so the check below sees the state before the edge
      head_q  <= (model_q.size() != 0) ? model_q[0] : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_count_ref :
  assert property (@(posedge clk) disable iff (!rst_n) count == level_q);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (level_q == 0));
  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (level_q == DEPTH));
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pop |-> rd_data == head_q);

endmodule

bind sir_fifo sir_fifo_formal_sva #(
    .DATA_W    (DATA_W),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_sir_fifo_formal_sva (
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
