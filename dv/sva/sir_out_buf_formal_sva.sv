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
    m_axis_tlast,
    out_valid,
    out_dest,
    out_term,
    beat_sof,
    free_head_q,
    free_cnt_q,
    chain_head,
    npages_q,
    ret_pend_q,
    ret_head_q,
    ret_cnt_q,
    rd_valid_s1,
    rd_free_s1,
    rd_page_s1,
    next_q
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer LLR_BITS = SIR_LLR_PER_BEAT * SIR_LLR_W;
  localparam integer PAGES = SIR_OB_PAGES;
  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer NPG_W = PAGE_W + 1;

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
  input wire out_valid;
  input wire [SIR_CAR_W-1:0] out_dest;
  input wire out_term;
  input wire beat_sof;
  input wire [PAGE_W-1:0] free_head_q;
  input wire [NPG_W-1:0] free_cnt_q;
  input wire [PAGE_W-1:0] chain_head[NC];
  input wire [NPG_W-1:0] npages_q[NC];
  input wire [NC-1:0] ret_pend_q;
  input wire [PAGE_W-1:0] ret_head_q[NC];
  input wire [NPG_W-1:0] ret_cnt_q[NC];
  input wire rd_valid_s1;
  input wire rd_free_s1;
  input wire [PAGE_W-1:0] rd_page_s1;
  input wire [PAGE_W-1:0] next_q[PAGES];

  wire accept = m_axis_tvalid && m_axis_tready;
  wire out_sof = m_axis_tuser[SIR_TUSER_SOF];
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

      // A restart drops the stored beats, except those already on the bus or
      // in the output register behind it.
      if (rf_restart_valid) begin
        int keep;
        keep = int'(m_axis_tvalid && !m_axis_tready && !beat_term &&
                    m_axis_tdest == rf_restart_car) +
            int'(out_valid && !out_term && out_dest == rf_restart_car);
        if (keep > stored_q[rf_restart_car].size()) keep = stored_q[rf_restart_car].size();
        if (keep > 0) begin
          stored_q[rf_restart_car] = stored_q[rf_restart_car][0:keep-1];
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
  // Beats stored and sent per frame
  // --------------------------------------------------------------------------
  // The beats stored for each frame are counted into a queue per carrier. A
  // frame that leaves whole must have sent exactly that many data beats. A
  // restart drops the stored beats, so its carrier's open frame is not
  // counted.
  int frame_stored[NC][$];
  int frame_sent[NC];
  bit frame_cut[NC];
  logic [NC-1:0] count_ok_q;
  logic [NC-1:0] count_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_ok_q   <= '0;
      count_done_q <= '0;
      for (int k = 0; k < NC; k++) begin
        frame_stored[k].delete();
        frame_sent[k] = 0;
        frame_cut[k]  = 1'b0;
      end
    end else begin
      count_done_q <= '0;
      count_ok_q   <= '0;
      if (accept) begin
        if (!beat_term) frame_sent[m_axis_tdest]++;
        if (m_axis_tlast) begin
          count_done_q[m_axis_tdest] <= !frame_cut[m_axis_tdest] &&
              frame_stored[m_axis_tdest].size() != 0;
          count_ok_q[m_axis_tdest] <= frame_stored[m_axis_tdest].size() != 0 &&
              frame_stored[m_axis_tdest][0] == frame_sent[m_axis_tdest];
          if (frame_stored[m_axis_tdest].size() != 0) void'(frame_stored[m_axis_tdest].pop_front());
          frame_sent[m_axis_tdest] = 0;
          frame_cut[m_axis_tdest]  = 1'b0;
        end
      end
      if (rf_restart_valid) begin
        frame_cut[rf_restart_car] = 1'b1;
        frame_stored[rf_restart_car].delete();
      end
      if (wr_store) begin
        if (beat_sof || frame_stored[beat_car].size() == 0) frame_stored[beat_car].push_back(1);
        else frame_stored[beat_car][$]++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Page owners
  // --------------------------------------------------------------------------
  // Every chain is walked through the page table, as in the proof: the free
  // list, each carrier's pages, each chain waiting to return after a restart,
  // and the page whose last beat is in the read stage.
  localparam integer OWNERS = 2 + 2 * NC;

  logic [PAGES-1:0] pages_union;
  logic pages_twice;

  always_comb begin
    logic [PAGES-1:0] owned;
    logic [PAGE_W-1:0] walk_page;
    int walk_len;
    pages_union = '0;
    pages_twice = 1'b0;
    for (int o = 0; o < OWNERS; o++) begin
      if (o == 0) begin
        walk_page = free_head_q;
        walk_len  = int'(free_cnt_q);
      end else if (o <= NC) begin
        walk_page = chain_head[o-1];
        walk_len  = int'(npages_q[o-1]);
      end else if (o == OWNERS - 1) begin
        walk_page = rd_page_s1;
        walk_len  = int'(rd_valid_s1 && rd_free_s1);
      end else begin
        walk_page = ret_head_q[o-1-NC];
        walk_len  = ret_pend_q[o-1-NC] ? int'(ret_cnt_q[o-1-NC]) : 0;
      end
      if (walk_len > PAGES) begin
        pages_twice = 1'b1;
        walk_len    = PAGES;
      end
      owned = '0;
      for (int n = 0; n < walk_len; n++) begin
        if (owned[walk_page] || pages_union[walk_page]) pages_twice = 1'b1;
        owned[walk_page] = 1'b1;
        walk_page = next_q[walk_page];
      end
      pages_union = pages_union | owned;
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
      accept && out_sof |-> !open_q[m_axis_tdest]);
  a_frame_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !out_sof |-> open_q[m_axis_tdest]);
  a_term_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && beat_term |-> m_axis_tlast && m_axis_tdata == '0);
  a_tdest_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !beat_term |->
      head_valid_q[m_axis_tdest] && m_axis_tdata[LLR_BITS-1:0] == head_q[m_axis_tdest]);
  a_frame_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (count_done_q & ~count_ok_q) == '0);
  a_page_owned_once :
  assert property (@(posedge clk) disable iff (!rst_n) !pages_twice);
  a_page_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) pages_union == {PAGES{1'b1}});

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
    .m_axis_tlast    (m_axis_tlast),
    .out_valid       (tvalid_q),
    .out_dest        (tdest_q),
    .out_term        (term_q),
    .beat_sof        (beat_sof),
    .free_head_q     (free_head_q),
    .free_cnt_q      (free_cnt_q),
    .chain_head      (head_q),
    .npages_q        (npages_q),
    .ret_pend_q      (ret_pend_q),
    .ret_head_q      (ret_head_q),
    .ret_cnt_q       (ret_cnt_q),
    .rd_valid_s1     (rd_valid_s1),
    .rd_free_s1      (rd_free_s1),
    .rd_page_s1      (rd_page_s1),
    .next_q          (next_q)
);
