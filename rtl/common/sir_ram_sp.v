// ============================================================================
// sir_ram_sp.v : one-port RAM wrapper with registered read
// ============================================================================

module sir_ram_sp #(
    parameter integer DATA_W = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wdata,
    output wire [DATA_W-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Simulation model
  // --------------------------------------------------------------------------
  reg [DATA_W-1:0] mem_r[0:(1<<ADDR_W)-1];
  reg [DATA_W-1:0] rdata_q;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_r[addr] <= wdata;
      end else begin
        rdata_q <= mem_r[addr];
      end
    end
  end

  assign rdata = rdata_q;

endmodule
