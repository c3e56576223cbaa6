// ============================================================================
// sir_frame_sync_sva.sv : frame synchronizer bus and barrier checker
// ============================================================================

module sir_frame_sync_sva (
    clk,
    rst_n,
    rf_restart_valid,
    rf_restart_car,
    rf_steer_en,
    acq_state,
    eq_valid,
    fs_valid,
    fs_tag,
    fs_kind,
    fs_index,
    fs_mod,
    fs_last,
    hd_in_valid,
    hd_in_car,
    hd_out_valid,
    hd_out_car,
    hd_out_gen,
    hd_out_ok,
    fs_bar_valid,
    fs_bar_car,
    fs_rel_valid,
    fs_rel_car,
    fs_evt_valid,
    fs_evt,
    fs_ret_valid,
    fs_ret_car,
    fs_ret_gen,
    det_valid,
    det_car,
    det_confirm
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer LATENCY = 10;

  input wire clk;
  input wire rst_n;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire rf_steer_en;
  input wire [NC*SIR_ACQ_W-1:0] acq_state;
  input wire eq_valid;
  input wire fs_valid;
  input wire [SIR_TAG_W-1:0] fs_tag;
  input wire [SIR_KIND_W-1:0] fs_kind;
  input wire [SIR_INDEX_W-1:0] fs_index;
  input wire [1:0] fs_mod;
  input wire fs_last;
  input wire hd_in_valid;
  input wire [SIR_CAR_W-1:0] hd_in_car;
  input wire hd_out_valid;
  input wire [SIR_CAR_W-1:0] hd_out_car;
  input wire [SIR_GEN_W-1:0] hd_out_gen;
  input wire hd_out_ok;
  input wire fs_bar_valid;
  input wire [SIR_CAR_W-1:0] fs_bar_car;
  input wire fs_rel_valid;
  input wire [SIR_CAR_W-1:0] fs_rel_car;
  input wire fs_evt_valid;
  input wire [SIR_FSE_W-1:0] fs_evt;
  input wire fs_ret_valid;
  input wire [SIR_CAR_W-1:0] fs_ret_car;
  input wire [SIR_GEN_W-1:0] fs_ret_gen;
  input wire det_valid;
  input wire [SIR_CAR_W-1:0] det_car;
  input wire det_confirm;

  // barrier and header tracking per carrier
  logic [NC-1:0] bar_open;
  logic [NC-1:0] hd_sent;
  logic [NC-1:0] ret_armed;
  logic [NC-1:0] confirmed;
  logic [NC-1:0] unlocked_q;

  // The flywheel decides a detection on the state one clock before its barrier.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlocked_q <= '0;
    end else begin
      for (int k = 0; k < NC; k++) begin
        unlocked_q[k] <= (acq_state[k*SIR_ACQ_W+:SIR_ACQ_W] == SIR_ACQ_SEARCH) ||
                         (acq_state[k*SIR_ACQ_W+:SIR_ACQ_W] == SIR_ACQ_ACQUIRE) ||
                         (acq_state[k*SIR_ACQ_W+:SIR_ACQ_W] == SIR_ACQ_REACQ);
      end
    end
  end

  // A barrier set in search, acquire or reacquire replaces an open barrier
  // of its carrier, because a later detection takes over the header wait.
  wire bar_replace = fs_bar_valid && unlocked_q[fs_bar_car];

  // The header port is registered. A header that left the engine in the
  // clock of a new barrier or a restart of its carrier belongs to the wait
  // that ended there, so it reaches the port unmatched and is not tracked.
  logic [NC-1:0] wait_end_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_end_q <= '0;
    end else begin
      for (int k = 0; k < NC; k++) begin
        wait_end_q[k] <= (fs_bar_valid && (fs_bar_car == k[SIR_CAR_W-1:0])) ||
                         (rf_restart_valid && (rf_restart_car == k[SIR_CAR_W-1:0]));
      end
    end
  end
  wire hd_live = hd_in_valid && !wait_end_q[hd_in_car];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_open  <= '0;
      hd_sent   <= '0;
      ret_armed <= '0;
      confirmed <= '0;
    end else begin
      for (int k = 0; k < NC; k++) begin
        if (rf_restart_valid && (rf_restart_car == k[SIR_CAR_W-1:0])) begin
          bar_open[k]  <= 1'b0;
          hd_sent[k]   <= 1'b0;
          ret_armed[k] <= 1'b0;
          confirmed[k] <= 1'b0;
        end else begin
          if (det_valid && (det_car == k[SIR_CAR_W-1:0])) confirmed[k] <= det_confirm;
          if (fs_ret_valid && (fs_ret_car == k[SIR_CAR_W-1:0])) ret_armed[k] <= 1'b0;
          if (hd_live && (hd_in_car == k[SIR_CAR_W-1:0])) ret_armed[k] <= 1'b1;
          if (fs_rel_valid && (fs_rel_car == k[SIR_CAR_W-1:0])) begin
            bar_open[k] <= 1'b0;
            hd_sent[k]  <= 1'b0;
          end
          if (hd_live && (hd_in_car == k[SIR_CAR_W-1:0])) hd_sent[k] <= 1'b1;

          // the symbol issue lets a new barrier win over a release in the same clock
          if (fs_bar_valid && (fs_bar_car == k[SIR_CAR_W-1:0])) begin
            bar_open[k] <= 1'b1;
            hd_sent[k]  <= 1'b0;
          end
        end
      end
    end
  end

  // input contract: one symbol every two clocks at most
  a_input_rate :
  assert property (@(posedge clk) disable iff (!rst_n) eq_valid |=> !eq_valid);

  // fixed latency from eq to fs
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fs_valid |-> $past(eq_valid, LATENCY));

  // annotation invariants
  a_first_on_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fs_valid && fs_tag[SIR_TAG_FIRST] |-> fs_kind == SIR_KIND_DATA);
  a_last_on_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fs_valid && fs_last |-> fs_kind == SIR_KIND_DATA);
  a_mod_on_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fs_valid && (fs_kind != SIR_KIND_DATA) |-> fs_mod == SIR_MOD_BPSK);
  a_sof_index :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fs_valid && (fs_kind == SIR_KIND_SOF) |-> fs_index < SIR_SOF_LEN);
  a_hdr_index :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fs_valid && (fs_kind == SIR_KIND_HDR) |-> fs_index < SIR_HDR_LEN);
  a_pilot_index :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fs_valid && (fs_kind == SIR_KIND_PILOT) |-> fs_index < SIR_PILOT_LEN);
  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n) fs_valid |-> fs_kind <= SIR_KIND_PILOT);

  // events carry at least one bit
  a_event_bits :
  assert property (@(posedge clk) disable iff (!rst_n) fs_evt_valid |-> fs_evt != '0);

  // Barrier pairing and one header per barrier. Outside search and acquire a
  // barrier is set only once the previous one has been released.
  a_bar_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fs_bar_valid && !bar_replace &&
                   !(rf_restart_valid && (rf_restart_car == fs_bar_car)) &&
                   !(fs_rel_valid && (fs_rel_car == fs_bar_car))
                   |-> !bar_open[fs_bar_car]);
  // Every barrier is released or replaced. The longest wait is the header
  // of the slowest carrier (39 periods of 767 clocks), the job and HDRTO at
  // its largest value, well below 2^17 clocks.
  localparam integer BAR_OPEN_MAX = 131072;
  int bar_clocks[NC];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < NC; k++) bar_clocks[k] <= 0;
    end else begin
      for (int k = 0; k < NC; k++) begin
        if (!bar_open[k] || (fs_bar_valid && (fs_bar_car == k[SIR_CAR_W-1:0]))) bar_clocks[k] <= 0;
        else bar_clocks[k] <= bar_clocks[k] + 1;
      end
    end
  end
  generate
    for (genvar k = 0; k < NC; k++) begin : g_bar_open
      a_bar_released :
      assert property (@(posedge clk) disable iff (!rst_n) bar_clocks[k] < BAR_OPEN_MAX);
    end
  endgenerate

  a_rel_after_bar :
  assert property (@(posedge clk) disable iff (!rst_n) fs_rel_valid |-> bar_open[fs_rel_car]);
  a_hd_in_in_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hd_live |-> bar_open[hd_in_car] && !hd_sent[hd_in_car]);

  // a retune needs a decoded header of its carrier and generation, at most one per header
  a_ret_after_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fs_ret_valid |-> $past(hd_out_valid && hd_out_ok, 2) &&
                   ($past(hd_out_car, 2) == fs_ret_car) && ($past(hd_out_gen, 2) == fs_ret_gen));
  a_ret_once :
  assert property (@(posedge clk) disable iff (!rst_n) fs_ret_valid |-> ret_armed[fs_ret_car]);
  a_ret_steer :
  assert property (@(posedge clk) disable iff (!rst_n) fs_ret_valid |-> $past(rf_steer_en));

  // only the frame that confirms a pending header retunes its carrier
  a_ret_confirmed :
  assert property (@(posedge clk) disable iff (!rst_n) fs_ret_valid |-> confirmed[fs_ret_car]);

endmodule

bind sir_frame_sync sir_frame_sync_sva u_sir_frame_sync_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .rf_steer_en     (rf_steer_en),
    .acq_state       (acq_state),
    .eq_valid        (eq_valid),
    .fs_valid        (fs_valid),
    .fs_tag          (fs_tag),
    .fs_kind         (fs_kind),
    .fs_index        (fs_index),
    .fs_mod          (fs_mod),
    .fs_last         (fs_last),
    .hd_in_valid     (hd_in_valid),
    .hd_in_car       (hd_in_car),
    .hd_out_valid    (hd_out_valid),
    .hd_out_car      (hd_out_car),
    .hd_out_gen      (hd_out_gen),
    .hd_out_ok       (hd_out_ok),
    .fs_bar_valid    (fs_bar_valid),
    .fs_bar_car      (fs_bar_car),
    .fs_rel_valid    (fs_rel_valid),
    .fs_rel_car      (fs_rel_car),
    .fs_evt_valid    (fs_evt_valid),
    .fs_evt          (fs_evt),
    .fs_ret_valid    (fs_ret_valid),
    .fs_ret_car      (fs_ret_car),
    .fs_ret_gen      (fs_ret_gen),
    .det_valid       (det_valid),
    .det_car         (det_car),
    .det_confirm     (det_search)
);
