// ============================================================================
// sir_out_buf_sva.sv : output buffer AXI and page checker
// ============================================================================

module sir_out_buf_sva #(
    parameter int NC = 16,
    parameter int PAGES = 64,
    parameter int PAGE_BEATS = 32
) (
    input wire          clk,
    input wire          rst_n,
    input wire          dm_valid,
    input wire          m_axis_tvalid,
    input wire          m_axis_tready,
    input wire [  63:0] m_axis_tdata,
    input wire [   3:0] m_axis_tdest,
    input wire [  31:0] m_axis_tuser,
    input wire          m_axis_tlast,
    input wire          rf_restart_valid,
    input wire [   3:0] rf_restart_car,
    input wire [   6:0] free_cnt_q,
    input wire [   6:0] npages_q        [NC],
    input wire [  11:0] nbeats_q        [NC],
    input wire [   6:0] ret_cnt_q       [NC],
    input wire [NC-1:0] ret_pend_q,
    input wire          page_flight,
    input wire          wr_store,
    input wire          beat_last,
    input wire [   3:0] beat_nllr,
    input wire [  63:0] desc_used,
    input wire [   6:0] desc_cnt        [NC],
    input wire          desc_alloc,
    input wire [   3:0] desc_alloc_car,
    input wire          desc_mark,
    input wire [   3:0] desc_mark_car,
    input wire          trunc_now,
    input wire          trunc_extra_q,
    input wire          pack_b_pend,
    input wire          pack_act,
    input wire          pack_valid,
    input wire [   3:0] pack_car,
    input wire [  59:0] pack_data,
    input wire [   3:0] pack_nllr,
    input wire          pack_sof,
    input wire          pack_last,
    input wire          pack_tail,
    input wire [NC-1:0] hold_q,
    input wire [NC-1:0] wr_open_q,
    input wire [NC-1:0] wr_drop_q
);

  // --------------------------------------------------------------------------
  // AXI4-Stream rules
  // --------------------------------------------------------------------------
  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_payload_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tdest
  ) && $stable(
      m_axis_tlast
  ));
  a_terminator_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser[24] |-> m_axis_tlast && (m_axis_tuser[28:25] == 4'd0) &&
      !m_axis_tuser[29] && (m_axis_tdata == 64'd0));
  a_tuser_spare :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tuser[31:30] == 2'd0);
  a_nllr_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> (m_axis_tuser[28:25] <= 4'd10) && (m_axis_tdata[63:60] == 4'd0));
  a_full_unless_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tuser[28:25] == 4'd10);
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  // --------------------------------------------------------------------------
  // Range flag, once set, stays up to the end of the frame
  // --------------------------------------------------------------------------
  logic [NC-1:0] range_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_open_q <= '0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        range_open_q[m_axis_tdest] <= m_axis_tuser[29] && !m_axis_tlast;
      end
      if (rf_restart_valid) begin
        range_open_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  a_range_to_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tuser[24] && !m_axis_tuser[0] && range_open_q[m_axis_tdest] |->
      m_axis_tuser[29]);

  // --------------------------------------------------------------------------
  // Input contract
  // --------------------------------------------------------------------------
  a_dm_rate :
  assert property (@(posedge clk) disable iff (!rst_n) dm_valid |=> !dm_valid);
  a_straddle_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(pack_b_pend && pack_act));
  a_trunc_one_per_clock :
  assert property (@(posedge clk) disable iff (!rst_n) !(trunc_now && trunc_extra_q));

  // --------------------------------------------------------------------------
  // Held tails: at most two LLRs, the last beat of an open frame, and the
  // carrier's next beat starts a frame
  // --------------------------------------------------------------------------
  a_tail_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_valid && pack_tail |->
      pack_last && !pack_sof && (pack_nllr <= 4'd2) && (pack_data[59:12] == '0));
  a_hold_open_frame :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_q & ~(wr_open_q & ~wr_drop_q)) == '0);
  a_hold_then_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) pack_valid && hold_q[pack_car] |-> pack_sof);

  // --------------------------------------------------------------------------
  // Pages are never lost or duplicated
  // --------------------------------------------------------------------------
  function automatic int held_pages();
    int sum = page_flight ? 1 : 0;
    for (int c = 0; c < NC; c++) begin
      sum += npages_q[c];
      if (ret_pend_q[c]) sum += ret_cnt_q[c];
    end
    return sum;
  endfunction

  function automatic bit beats_fit();
    for (int c = 0; c < NC; c++) begin
      if (nbeats_q[c] > npages_q[c] * PAGE_BEATS) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_page_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) free_cnt_q + held_pages() == PAGES);
  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_cnt_q <= PAGES);
  a_beats_fit :
  assert property (@(posedge clk) disable iff (!rst_n) beats_fit());

  // --------------------------------------------------------------------------
  // Descriptors: one per stored frame, and only the last beat is short
  // --------------------------------------------------------------------------
  function automatic int desc_held();
    int sum = 0;
    for (int c = 0; c < NC; c++) sum += desc_cnt[c];
    return sum;
  endfunction

  a_desc_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(desc_used) == desc_held());
  a_stored_full_unless_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_store && !beat_last |-> beat_nllr == 4'd10);

  // The descriptor writes a range flag raised with an allocation into the
  // new descriptor, which is only right when both are for one carrier.
  a_desc_mark_alloc_one_car :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_alloc && desc_mark |-> desc_mark_car == desc_alloc_car);

endmodule

bind sir_out_buf sir_out_buf_sva u_sir_out_buf_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .dm_valid        (dm_valid),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tdest    (m_axis_tdest),
    .m_axis_tuser    (m_axis_tuser),
    .m_axis_tlast    (m_axis_tlast),
    .rf_restart_valid(rf_restart_valid),
    .rf_restart_car  (rf_restart_car),
    .free_cnt_q      (free_cnt_q),
    .npages_q        (npages_q),
    .nbeats_q        (nbeats_q),
    .ret_cnt_q       (ret_cnt_q),
    .ret_pend_q      (ret_pend_q),
    .page_flight     (rd_valid_s1 && rd_free_s1),
    .wr_store        (wr_store),
    .beat_last       (beat_last),
    .beat_nllr       (beat_nllr),
    .desc_used       (u_desc.used_q),
    .desc_cnt        (u_desc.cnt_q),
    .desc_alloc      (u_desc.alloc_valid),
    .desc_alloc_car  (u_desc.alloc_car),
    .desc_mark       (u_desc.mark_valid),
    .desc_mark_car   (u_desc.mark_car),
    .trunc_now       (trunc_now),
    .trunc_extra_q   (trunc_extra_q),
    .pack_b_pend     (u_pack.b_pend_q),
    .pack_act        (u_pack.act_s1),
    .pack_valid      (pack_valid),
    .pack_car        (pack_car),
    .pack_data       (pack_data),
    .pack_nllr       (pack_nllr),
    .pack_sof        (pack_side[0]),
    .pack_last       (pack_side[24]),
    .pack_tail       (pack_tail),
    .hold_q          (hold_q),
    .wr_open_q       (wr_open_q),
    .wr_drop_q       (wr_drop_q)
);
