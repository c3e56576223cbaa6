// ============================================================================
// sir_reset_sync.v : asynchronous assert, synchronous release
// ============================================================================

module sir_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  reg [1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[1];

endmodule
