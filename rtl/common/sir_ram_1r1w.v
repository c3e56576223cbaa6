// ============================================================================
// sir_ram_1r1w.v : one-read one-write RAM wrapper with registered read
// ============================================================================
// A read of the address written in the same clock returns the old word.

module sir_ram_1r1w #(
    parameter integer DATA_W = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [DATA_W-1:0] rd_data
);

  // --------------------------------------------------------------------------
  // Simulation model
  // --------------------------------------------------------------------------
  reg [DATA_W-1:0] mem_r[0:(1<<ADDR_W)-1];
  reg [DATA_W-1:0] rd_data_q;

  always @(posedge clk) begin
    if (wr_en) begin
      mem_r[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_q <= mem_r[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

endmodule
