// ============================================================================
// sir_ram_1r1w.v : one-read one-write RAM wrapper with registered read
// ============================================================================
// A read of the address written in the same clock returns the old word. The
// read data holds until the next enabled read.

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

`ifdef SIR_ASAP7_MACROS
  // arrays past 4096 bits map to macros, smaller ones stay in flops
  localparam integer USE_MACRO = (DATA_W * (1 << ADDR_W) > 4096) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO == 1) begin : g_macro
      // ----------------------------------------------------------------------
      // ASAP7 fakeregfile tiles
      // ----------------------------------------------------------------------
      localparam integer MACRO_AW = (ADDR_W <= 5) ? 5 : ((ADDR_W == 6) ? 6 : 7);
      localparam integer MACRO_DW = (ADDR_W <= 5) ? 46 : 64;
      localparam integer COLS = (DATA_W + MACRO_DW - 1) / MACRO_DW;
      localparam integer BANK_W = (ADDR_W > MACRO_AW) ? (ADDR_W - MACRO_AW) : 0;
      localparam integer BANKS = 1 << BANK_W;
      localparam integer ROW_W = COLS * MACRO_DW;

      wire [      ROW_W-1:0] wr_row = {{(ROW_W - DATA_W) {1'b0}}, wr_data};
      wire [BANKS*ROW_W-1:0] rd_rows;
      wire [   MACRO_AW-1:0] wr_local;
      wire [   MACRO_AW-1:0] rd_local;
      wire [       BANK_W:0] wr_bank;
      wire [       BANK_W:0] rd_bank;
      reg  [       BANK_W:0] rd_bank_q;
      reg                    rd_en_q;
      reg  [     DATA_W-1:0] hold_q;

      if (ADDR_W > MACRO_AW) begin : g_banked
        assign wr_local = wr_addr[MACRO_AW-1:0];
        assign rd_local = rd_addr[MACRO_AW-1:0];
        assign wr_bank  = {1'b0, wr_addr[ADDR_W-1:MACRO_AW]};
        assign rd_bank  = {1'b0, rd_addr[ADDR_W-1:MACRO_AW]};
      end else begin : g_single
        assign wr_local = {{(MACRO_AW - ADDR_W) {1'b0}}, wr_addr};
        assign rd_local = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
        assign wr_bank  = {(BANK_W + 1) {1'b0}};
        assign rd_bank  = {(BANK_W + 1) {1'b0}};
      end

      genvar bank;
      genvar col;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_wr = wr_en && (wr_bank == bank);
        wire bank_rd = rd_en && (rd_bank == bank);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_DW-1:0] tile_out;
          if (MACRO_AW == 5) begin : g_32x46
            fakeregfile_32x46 u_tile (
                .rdata_out(tile_out),
                .raddr_in (rd_local),
                .ren_in   (bank_rd),
                .wdata_in (wr_row[col*MACRO_DW+:MACRO_DW]),
                .waddr_in (wr_local),
                .wen_in   (bank_wr),
                .wmask_in ({MACRO_DW{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end else if (MACRO_AW == 6) begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rdata_out(tile_out),
                .raddr_in (rd_local),
                .ren_in   (bank_rd),
                .wdata_in (wr_row[col*MACRO_DW+:MACRO_DW]),
                .waddr_in (wr_local),
                .wen_in   (bank_wr),
                .wmask_in ({MACRO_DW{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_tile (
                .rdata_out(tile_out),
                .raddr_in (rd_local),
                .ren_in   (bank_rd),
                .wdata_in (wr_row[col*MACRO_DW+:MACRO_DW]),
                .waddr_in (wr_local),
                .wen_in   (bank_wr),
                .wmask_in ({MACRO_DW{1'b1}}),
                .rclk     (clk),
                .wclk     (clk)
            );
          end
          assign rd_rows[bank*ROW_W+col*MACRO_DW+:MACRO_DW] = tile_out;
        end
      end

      // The macros drive X after a clock without a read, so the last read
      // word is held here to keep the wrapper's behaviour.
      always @(posedge clk) begin
        rd_en_q <= rd_en;
        if (rd_en) begin
          rd_bank_q <= rd_bank;
        end
        if (rd_en_q) begin
          hold_q <= rd_rows[rd_bank_q*ROW_W+:DATA_W];
        end
      end

      assign rd_data = rd_en_q ? rd_rows[rd_bank_q*ROW_W+:DATA_W] : hold_q;
    end else begin : g_model
      // ----------------------------------------------------------------------
      // Simulation model
      // ----------------------------------------------------------------------
      reg [DATA_W-1:0] mem_r     [0:(1<<ADDR_W)-1];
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
    end
  endgenerate

endmodule
