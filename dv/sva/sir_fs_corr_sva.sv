// ============================================================================
// sir_fs_corr_sva.sv : SOF correlator gain and threshold checker
// ============================================================================

module sir_fs_corr_sva (
    clk,
    rst_n,
    gain,
    c7_valid,
    c7_car,
    c7_armed,
    c7_above,
    c7_near,
    c7_peak,
    c7_energy,
    c7_ref
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer GAIN_W = 4;
  localparam integer GAIN_MAX = 12;
  localparam integer ENERGY_MAX = 31 * 98;  // 31 lags of 7^2 + 7^2

  input wire clk;
  input wire rst_n;
  input wire [NC*GAIN_W-1:0] gain;
  input wire c7_valid;
  input wire [SIR_CAR_W-1:0] c7_car;
  input wire c7_armed;
  input wire c7_above;
  input wire c7_near;
  input wire c7_peak;
  input wire [11:0] c7_energy;
  input wire [15:0] c7_ref;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Gain and thresholds
  // ==========================================================================
  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_car
      a_gain_range :
      assert property (gain[g*GAIN_W+:GAIN_W] <= GAIN_MAX)
      else $error("correlator gain of carrier %0d above %0d", g, GAIN_MAX);

      a_gain_step :
      assert property ((gain[g*GAIN_W+:GAIN_W] != $past(gain[g*GAIN_W+:GAIN_W])) |->
                       ((gain[g*GAIN_W+:GAIN_W] == $past(gain[g*GAIN_W+:GAIN_W]) + 1) ||
                        (gain[g*GAIN_W+:GAIN_W] + 1 == $past(gain[g*GAIN_W+:GAIN_W])) ||
                        (gain[g*GAIN_W+:GAIN_W] == 0)))
      else $error("correlator gain of carrier %0d moved by more than one step", g);
    end
  endgenerate

  a_near_covers_above :
  assert property (c7_valid && c7_above |-> c7_near)
  else $error("metric above the threshold but not above half of it");

  a_energy_range :
  assert property (c7_valid |-> c7_energy <= ENERGY_MAX)
  else $error("window energy %0d above %0d", c7_energy, ENERGY_MAX);

  a_above_needs_reference :
  assert property (c7_valid && c7_near |-> (c7_ref != 0) && (c7_energy != 0))
  else $error("metric above half the threshold with no energy reference");

  a_armed_only :
  assert property (c7_valid && (c7_near || c7_peak) |-> c7_armed)
  else $error("threshold decision before the correlator is armed");

  // ==========================================================================
  // Probe
  // ==========================================================================
  bit     probe_on;
  longint armed [NC];
  longint above [NC];
  longint near  [NC];
  longint peaks [NC];

  initial begin
    probe_on = $test$plusargs("sir_probe");
    for (int k = 0; k < NC; k++) begin
      armed[k] = 0;
      above[k] = 0;
      near[k]  = 0;
      peaks[k] = 0;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_on && rst_n && c7_valid && c7_armed) begin
      armed[c7_car] <= armed[c7_car] + 1;
      if (c7_above) above[c7_car] <= above[c7_car] + 1;
      if (c7_near) near[c7_car] <= near[c7_car] + 1;
      if (c7_peak) peaks[c7_car] <= peaks[c7_car] + 1;
    end
  end

  final begin
    if (probe_on) begin
      for (int k = 0; k < NC; k++) begin
        $display("SIR_PROBE corr carrier=%0d armed=%0d above=%0d near=%0d peaks=%0d", k, armed[k],
                 above[k], near[k], peaks[k]);
      end
    end
  end

endmodule

bind sir_fs_corr sir_fs_corr_sva u_sir_fs_corr_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .gain     ({u_window.gain_r[15], u_window.gain_r[14], u_window.gain_r[13],
                u_window.gain_r[12], u_window.gain_r[11], u_window.gain_r[10],
                u_window.gain_r[9], u_window.gain_r[8], u_window.gain_r[7], u_window.gain_r[6],
                u_window.gain_r[5], u_window.gain_r[4], u_window.gain_r[3], u_window.gain_r[2],
                u_window.gain_r[1], u_window.gain_r[0]}),
    .c7_valid (u_detect.c7_write),
    .c7_car   (u_detect.c7_car),
    .c7_armed (u_detect.c7_armed),
    .c7_above (u_detect.c7_above),
    .c7_near  (u_detect.c7_near),
    .c7_peak  (u_detect.c7_peak),
    .c7_energy(u_detect.c7_energy),
    .c7_ref   (u_detect.c7_ref)
);
