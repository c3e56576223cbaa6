// ============================================================================
// sir_fs_bar_free_sva.sv : barrier free flag checker
// ============================================================================

module sir_fs_bar_free_sva (
    clk,
    rst_n,
    free_r,
    fs_bar_car,
    fs_bar_free
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;

  input wire clk;
  input wire rst_n;
  input wire [NC-1:0] free_r;
  input wire [SIR_CAR_W-1:0] fs_bar_car;
  input wire fs_bar_free;

  // --------------------------------------------------------------------------
  // Port matches the context store
  // --------------------------------------------------------------------------
  // The flag leaves a register loaded from the next context, and it must
  // equal the carrier's stored flag on every clock, barrier or not.
  a_bar_free_context :
  assert property (@(posedge clk) disable iff (!rst_n) fs_bar_free == free_r[fs_bar_car]);

  c_bar_free :
  cover property (@(posedge clk) disable iff (!rst_n) fs_bar_free);

endmodule

bind sir_fs_fly sir_fs_bar_free_sva u_sir_fs_bar_free_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .free_r     (free_r),
    .fs_bar_car (fs_bar_car),
    .fs_bar_free(fs_bar_free)
);
