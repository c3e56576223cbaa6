// ============================================================================
// sir_out_buf_formal_sva.sv : simulation copy of the output buffer proof
// ============================================================================

module sir_out_buf_formal_sva (
    clk,
    rst_n,
    rf_restart_valid,
    rf_restart_car,
    wr_store,
    beat_car,
    beat_data,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tdest,
    m_axis_tuser,
    m_axis_tlast
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer LLR_BITS = SIR_LLR_PER_BEAT * SIR_LLR_W;

  input wire clk;
  input wire rst_n;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire wr_store;
  input wire [SIR_CAR_W-1:0] beat_car;
  input wire [LLR_BITS-1:0] beat_data;
  input wire m_axis_tvalid;
  input wire m_axis_tready;
  input wire [SIR_AXIS_W-1:0] m_axis_tdata;
  input wire [SIR_CAR_W-1:0] m_axis_tdest;
  input wire [SIR_TUSER_W-1:0] m_axis_tuser;
  input wire m_axis_tlast;

  wire accept = m_axis_tvalid && m_axis_tready;
  wire beat_sof = m_axis_tuser[SIR_TUSER_SOF];
  wire beat_term = m_axis_tuser[SIR_TUSER_TRUNC];

  // --------------------------------------------------------------------------
  // Frames open on the stream, stored beats per carrier
  // --------------------------------------------------------------------------
  logic [NC-1:0] open_q;
  logic [LLR_BITS-1:0] stored_q[NC][$];
  logic [LLR_BITS-1:0] head_q[NC];
  logic [NC-1:0] head_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= '0;
      head_valid_q <= '0;
      for (int k = 0; k < NC; k++) begin
        stored_q[k].delete();
        head_q[k] <= '0;
      end
    end else begin
      if (accept) begin
        open_q[m_axis_tdest] <= !m_axis_tlast;
        if (!beat_term && stored_q[m_axis_tdest].size() != 0) begin
          void'(stored_q[m_axis_tdest].pop_front());
        end
      end

      // A restart drops the stored beats, except one already on the bus.
      if (rf_restart_valid) begin
        if (m_axis_tvalid && !m_axis_tready && !beat_term && m_axis_tdest == rf_restart_car &&
            stored_q[rf_restart_car].size() != 0) begin
          stored_q[rf_restart_car] = stored_q[rf_restart_car][0:0];
        end else begin
          stored_q[rf_restart_car].delete();
        end
      end

      if (wr_store) begin
        stored_q[beat_car].push_back(beat_data);
      end

      // heads go to flops, so the checks below see the state before the edge
      for (int k = 0; k < NC; k++) begin
        head_valid_q[k] <= stored_q[k].size() != 0;
        head_q[k]       <= (stored_q[k].size() != 0) ? stored_q[k][0] : '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=>
      $stable(m_axis_tdata) && $stable(m_axis_tdest) && $stable(m_axis_tuser) &&
      $stable(m_axis_tlast));
  a_sof_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && beat_sof |-> !open_q[m_axis_tdest]);
  a_frame_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !beat_sof |-> open_q[m_axis_tdest]);
  a_term_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && beat_term |-> m_axis_tlast && m_axis_tdata == '0);
  a_tdest_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !beat_term |->
      head_valid_q[m_axis_tdest] && m_axis_tdata[LLR_BITS-1:0] == head_q[m_axis_tdest]);

endmodule

bind sir_out_buf sir_out_buf_formal_sva u_sir_out_buf_formal_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .wr_store        (wr_store),
    .beat_car        (beat_car),
    .beat_data       (beat_data),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tdest    (m_axis_tdest),
    .m_axis_tuser    (m_axis_tuser),
    .m_axis_tlast    (m_axis_tlast)
);
