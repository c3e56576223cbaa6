// ============================================================================
// sir_demod_cover.sv : register port cover points and coverage file
// ============================================================================

module sir_demod_cover (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pready
);

  `include "sir_defs.vh"
  `include "sir_regmap.vh"

  // clocks after the release of reset that count as the first access
  localparam integer EARLY = 4;
  // a restart waits 8 clocks, longer only while the guard holds it
  localparam integer GUARD_WAITS = 32;

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire pready;

  wire access = psel && penable;

  logic [2:0] since_reset_q;
  logic [5:0] waits_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
      waits_q       <= '0;
    end else begin
      if (since_reset_q != 3'(EARLY)) since_reset_q <= since_reset_q + 1'b1;
      if (access && !pready) begin
        if (waits_q != '1) waits_q <= waits_q + 1'b1;
      end else begin
        waits_q <= '0;
      end
    end
  end

  c_apb_wait_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      since_reset_q < 3'(EARLY) && access && !pready);
  c_apb_restart_held_by_guard :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && paddr == 12'(SIR_RF_RESTART) && pwdata[SIR_RF_RESTART_GO] &&
      waits_q == 6'(GUARD_WAITS));

  // Each model writes its coverage file when it is finalized, so that the
  // child runs of a test are counted as well.
  import "DPI-C" function void sir_coverage_write();
  final sir_coverage_write();

endmodule

bind sir_demod sir_demod_cover u_sir_demod_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pready (pready)
);
