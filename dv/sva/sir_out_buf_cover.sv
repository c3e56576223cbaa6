// ============================================================================
// sir_out_buf_cover.sv : stream, frame and truncation cover points
// ============================================================================

module sir_out_buf_cover (
    clk,
    rst_n,
    rf_cfg,
    rf_restart_valid,
    rf_restart_car,
    wr_fail,
    tail_wait,
    tail_late,
    need_page,
    free_cnt_q,
    desc_alloc,
    desc_mark,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdest,
    m_axis_tuser,
    m_axis_tlast
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer NPG_W = $clog2(SIR_OB_PAGES) + 1;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire wr_fail;
  input wire tail_wait;
  input wire tail_late;
  input wire need_page;
  input wire [NPG_W-1:0] free_cnt_q;
  input wire desc_alloc;
  input wire desc_mark;
  input wire m_axis_tvalid;
  input wire m_axis_tready;
  input wire [SIR_CAR_W-1:0] m_axis_tdest;
  input wire [SIR_TUSER_W-1:0] m_axis_tuser;
  input wire m_axis_tlast;

  // --------------------------------------------------------------------------
  // Accepted beat
  // --------------------------------------------------------------------------
  wire accept = m_axis_tvalid && m_axis_tready;
  wire beat_sof = m_axis_tuser[SIR_TUSER_SOF];
  wire beat_term = m_axis_tuser[SIR_TUSER_TRUNC];
  wire [1:0] beat_mod = m_axis_tuser[SIR_TUSER_HDR_LSB+SIR_HDR_MOD_LSB+:2];
  wire beat_pilots = m_axis_tuser[SIR_TUSER_HDR_LSB+SIR_HDR_PILOT];
  wire [3:0] beat_nllr = m_axis_tuser[SIR_TUSER_NLLR_LSB+:4];
  wire frame_start = accept && beat_sof && !beat_term;
  wire frame_end = accept && m_axis_tlast && !beat_term;

  // carrier settings of the beat
  wire [SIR_CFG_W-1:0] beat_cfg = rf_cfg[m_axis_tdest*SIR_CFG_W+:SIR_CFG_W];
  wire [1:0] beat_rolloff = beat_cfg[SIR_CFG_ROLLOFF_LSB+:2];
  wire [7:0] beat_ratio = beat_cfg[SIR_CFG_RATIO_LSB+:SIR_CFG_RATIO_W];
  wire [7:0] beat_spsfrac = beat_cfg[SIR_CFG_SPSFRAC_LSB+:8];

  // symbol rate in kHz from R and the samples per symbol at the engine output
  function automatic integer rate_khz(input [7:0] ratio, input [7:0] spsfrac);
    if (ratio == 8'd0) return 0;
    return (425000 * 256) / (2 * ratio * (512 + spsfrac));
  endfunction

  function automatic logic near(input integer value, input integer nominal);
    return (value * 100 >= nominal * 97) && (value * 100 <= nominal * 103);
  endfunction

  wire [31:0] beat_rate = rate_khz(beat_ratio, beat_spsfrac);

  // --------------------------------------------------------------------------
  // Stream state per TDEST
  // --------------------------------------------------------------------------
  logic [NC-1:0] open_q;
  logic [NC-1:0] seen_q;
  logic [1:0] last_mod_q[NC];
  logic last_data_q;
  logic [SIR_CAR_W-1:0] last_dest_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      seen_q      <= '0;
      last_data_q <= 1'b0;
      last_dest_q <= '0;
      for (int c = 0; c < NC; c++) last_mod_q[c] <= '0;
    end else begin
      if (accept) begin
        open_q[m_axis_tdest] <= !m_axis_tlast;
        last_data_q          <= !beat_term;
        last_dest_q          <= m_axis_tdest;
      end
      if (frame_start) begin
        seen_q[m_axis_tdest]     <= 1'b1;
        last_mod_q[m_axis_tdest] <= beat_mod;
      end
      if (rf_restart_valid) begin
        seen_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  // Frames open at a reset are kept in associative arrays, which start empty
  // and are not touched by the reset, because a flop here would start with a
  // random value under random initial state.
  bit open_at_reset[int];
  bit running[int];

  always @(posedge clk) begin
    if (!rst_n && running.exists(0) && open_at_reset.num() != 0) begin
      c_ob_reset_frame_open : cover (1'b1);
    end
    if (!rst_n) begin
      running.delete();
      open_at_reset.delete();
    end else begin
      running[0] = 1'b1;
      if (accept && m_axis_tlast) open_at_reset.delete(int'(m_axis_tdest));
      else if (accept) open_at_reset[int'(m_axis_tdest)] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Frames by modulation, pilots, roll-off and rate
  // --------------------------------------------------------------------------
  c_ob_bpsk_pilots :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_BPSK && beat_pilots);
  c_ob_bpsk_no_pilots :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_BPSK && !beat_pilots);
  c_ob_qpsk_pilots :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_QPSK && beat_pilots);
  c_ob_qpsk_no_pilots :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_QPSK && !beat_pilots);
  c_ob_8psk_pilots :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_8PSK && beat_pilots);
  c_ob_8psk_no_pilots :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_8PSK && !beat_pilots);

  // every modulation at every roll-off
  c_ob_bpsk_rolloff_0p05 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_BPSK && beat_rolloff == 2'd0);
  c_ob_bpsk_rolloff_0p10 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_BPSK && beat_rolloff == 2'd1);
  c_ob_bpsk_rolloff_0p20 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_BPSK && beat_rolloff == 2'd2);
  c_ob_bpsk_rolloff_0p35 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_BPSK && beat_rolloff == 2'd3);
  c_ob_qpsk_rolloff_0p05 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_QPSK && beat_rolloff == 2'd0);
  c_ob_qpsk_rolloff_0p10 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_QPSK && beat_rolloff == 2'd1);
  c_ob_qpsk_rolloff_0p20 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_QPSK && beat_rolloff == 2'd2);
  c_ob_qpsk_rolloff_0p35 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_QPSK && beat_rolloff == 2'd3);
  c_ob_8psk_rolloff_0p05 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_8PSK && beat_rolloff == 2'd0);
  c_ob_8psk_rolloff_0p10 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_8PSK && beat_rolloff == 2'd1);
  c_ob_8psk_rolloff_0p20 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_8PSK && beat_rolloff == 2'd2);
  c_ob_8psk_rolloff_0p35 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && beat_mod == SIR_MOD_8PSK && beat_rolloff == 2'd3);

  c_ob_rate_1m :
  cover property (@(posedge clk) disable iff (!rst_n) frame_start && near(beat_rate, 1000));
  c_ob_rate_10m :
  cover property (@(posedge clk) disable iff (!rst_n) frame_start && near(beat_rate, 10000));
  c_ob_rate_25m :
  cover property (@(posedge clk) disable iff (!rst_n) frame_start && near(beat_rate, 25000));
  c_ob_rate_50m :
  cover property (@(posedge clk) disable iff (!rst_n) frame_start && near(beat_rate, 50000));

  c_ob_mod_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && seen_q[m_axis_tdest] && last_mod_q[m_axis_tdest] != beat_mod);

  // --------------------------------------------------------------------------
  // Last beats and TUSER flags
  // --------------------------------------------------------------------------
  // A frame holds a whole number of 1024-symbol blocks, so the last beat of a
  // whole frame carries an even number of LLRs.
  c_ob_last_nllr_2 :
  cover property (@(posedge clk) disable iff (!rst_n) frame_end && beat_nllr == 4'd2);
  c_ob_last_nllr_4 :
  cover property (@(posedge clk) disable iff (!rst_n) frame_end && beat_nllr == 4'd4);
  c_ob_last_nllr_6 :
  cover property (@(posedge clk) disable iff (!rst_n) frame_end && beat_nllr == 4'd6);
  c_ob_last_nllr_8 :
  cover property (@(posedge clk) disable iff (!rst_n) frame_end && beat_nllr == 4'd8);
  c_ob_last_nllr_10 :
  cover property (@(posedge clk) disable iff (!rst_n) frame_end && beat_nllr == 4'd10);

  c_ob_sat_flag :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !beat_term && m_axis_tuser[SIR_TUSER_SAT]);
  c_ob_slip_flag :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !beat_term && m_axis_tuser[SIR_TUSER_SLIP]);
  c_ob_lostlock_flag :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !beat_term && m_axis_tuser[SIR_TUSER_LOCKLOST]);

  // --------------------------------------------------------------------------
  // Backpressure, interleaving, truncation, restart and reset
  // --------------------------------------------------------------------------
  c_ob_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);
  c_ob_tdest_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && !beat_term && last_data_q && last_dest_q != m_axis_tdest &&
      open_q[m_axis_tdest] && open_q[last_dest_q]);
  c_ob_terminator :
  cover property (@(posedge clk) disable iff (!rst_n) accept && beat_term && m_axis_tlast);
  c_ob_trunc_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_fail && !tail_wait && need_page && free_cnt_q != '0);
  c_ob_trunc_free_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_fail && !tail_wait && need_page && free_cnt_q == '0);
  c_ob_tail_held :
  cover property (@(posedge clk) disable iff (!rst_n) tail_wait);
  c_ob_tail_stored_late :
  cover property (@(posedge clk) disable iff (!rst_n) tail_late);
  c_ob_restart_while_others_stream :
  cover property (@(posedge clk) disable iff (!rst_n)
      rf_restart_valid && (open_q & ~(NC'(1) << rf_restart_car)) != '0);
  c_ob_range_with_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) desc_alloc && desc_mark);
  c_ob_restart_frame_open :
  cover property (@(posedge clk) disable iff (!rst_n)
      rf_restart_valid && open_q[rf_restart_car]);

endmodule

bind sir_out_buf sir_out_buf_cover u_sir_out_buf_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .rf_cfg          (rf_cfg),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .wr_fail         (wr_fail),
    .tail_wait       (tail_wait),
    .tail_late       (retry_go && wr_store),
    .need_page       (need_page),
    .free_cnt_q      (free_cnt_q),
    .desc_alloc      (desc_alloc),
    .desc_mark       (wr_store && beat_range),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdest    (m_axis_tdest),
    .m_axis_tuser    (m_axis_tuser),
    .m_axis_tlast    (m_axis_tlast)
);
