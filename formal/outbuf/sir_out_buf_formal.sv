// ============================================================================
// sir_out_buf_formal.sv : stream rules, order and page proof harness
// ============================================================================

module sir_out_buf_formal (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    m_axis_tready
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer USED_CARS = 2;
  localparam integer SEQ_W = 5;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire m_axis_tready;

  wire m_axis_tvalid;
  wire [SIR_AXIS_W-1:0] m_axis_tdata;
  wire [SIR_CAR_W-1:0] m_axis_tdest;
  wire [SIR_TUSER_W-1:0] m_axis_tuser;
  wire m_axis_tlast;

  sir_out_buf u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .dm_valid        (1'b0),
      .dm_tag          ({SIR_TAG_W{1'b0}}),
      .dm_llr          ({(3 * SIR_LLR_W) {1'b0}}),
      .dm_nllr         (2'd0),
      .dm_last         (1'b0),
      .dm_slip         (1'b0),
      .dm_lost         (1'b0),
      .hd_out_valid    (1'b0),
      .hd_out_car      ({SIR_CAR_W{1'b0}}),
      .hd_out_gen      ({SIR_GEN_W{1'b0}}),
      .hd_out_ok       (1'b0),
      .hd_out_bits     ({SIR_HDR_K{1'b0}}),
      .hd_out_ncorr    (2'd0),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tdest    (m_axis_tdest),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tlast    (m_axis_tlast),
      .ob_frame_valid  (),
      .ob_frame_car    (),
      .ob_trunc_valid  (),
      .ob_trunc_car    ()
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  reg started_q = 1'b0;
  reg [NC*SIR_CFG_W-1:0] cfg_q;

  always @(posedge clk) begin
    started_q <= 1'b1;
    cfg_q     <= rf_cfg;
  end

  integer k;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (rf_restart_valid) begin
      assume (rf_restart_car < USED_CARS);
    end
    for (k = 0; k < NC; k = k + 1) begin
      if (started_q && !(rf_restart_valid && rf_restart_car == k)) begin
        assume (rf_cfg[k*SIR_CFG_W+SIR_CFG_CREDIT_LSB+:8] == cfg_q[k*SIR_CFG_W+SIR_CFG_CREDIT_LSB+:8]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stream bookkeeping per TDEST
  // --------------------------------------------------------------------------
  wire accept = m_axis_tvalid && m_axis_tready;
  wire beat_sof = m_axis_tuser[SIR_TUSER_SOF];
  wire beat_term = m_axis_tuser[SIR_TUSER_TRUNC];
  wire [SEQ_W-1:0] beat_seq = m_axis_tdata[SEQ_W-1:0];

  reg stall_q;
  reg [SIR_AXIS_W-1:0] tdata_q;
  reg [SIR_CAR_W-1:0] tdest_q;
  reg [SIR_TUSER_W-1:0] tuser_q;
  reg tlast_q;
  reg [USED_CARS-1:0] open_q;
  reg [USED_CARS-1:0] seen_q;
  reg [SEQ_W-1:0] last_seq_q[0:USED_CARS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
      tdata_q <= {SIR_AXIS_W{1'b0}};
      tdest_q <= {SIR_CAR_W{1'b0}};
      tuser_q <= {SIR_TUSER_W{1'b0}};
      tlast_q <= 1'b0;
      open_q  <= {USED_CARS{1'b0}};
      seen_q  <= {USED_CARS{1'b0}};
      for (k = 0; k < USED_CARS; k = k + 1) begin
        last_seq_q[k] <= {SEQ_W{1'b0}};
      end
    end else begin
      stall_q <= m_axis_tvalid && !m_axis_tready;
      tdata_q <= m_axis_tdata;
      tdest_q <= m_axis_tdest;
      tuser_q <= m_axis_tuser;
      tlast_q <= m_axis_tlast;
      if (accept && m_axis_tdest < USED_CARS) begin
        open_q[m_axis_tdest] <= !m_axis_tlast;
        if (!beat_term) begin
          seen_q[m_axis_tdest]     <= 1'b1;
          last_seq_q[m_axis_tdest] <= beat_seq;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Page owners
  // --------------------------------------------------------------------------
  // Every chain is walked through the page table: the free list, each
  // carrier's pages, each chain waiting to return after a restart, and the
  // page whose last beat is in the read stage.
  localparam integer PAGES = SIR_OB_PAGES;
  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer OWNERS = 2 + 2 * NC;

  reg [PAGES-1:0] owned[0:OWNERS-1];
  reg [PAGES-1:0] pages_union;
  reg pages_twice;
  reg [PAGE_W-1:0] walk_page;
  reg [PAGE_W:0] walk_len;
  integer o;
  integer n;

  always @(*) begin
    pages_union = {PAGES{1'b0}};
    pages_twice = 1'b0;
    for (o = 0; o < OWNERS; o = o + 1) begin
      if (o == 0) begin
        walk_page = u_dut.free_head_q;
        walk_len  = u_dut.free_cnt_q;
      end else if (o <= NC) begin
        walk_page = u_dut.head_q[o-1];
        walk_len  = u_dut.npages_q[o-1];
      end else if (o == OWNERS - 1) begin
        walk_page = u_dut.rd_page_s1;
        walk_len  = {{PAGE_W{1'b0}}, u_dut.rd_valid_s1 && u_dut.rd_free_s1};
      end else begin
        walk_page = u_dut.ret_head_q[o-1-NC];
        walk_len  = u_dut.ret_pend_q[o-1-NC] ? u_dut.ret_cnt_q[o-1-NC] : {(PAGE_W + 1) {1'b0}};
      end
      owned[o] = {PAGES{1'b0}};
      for (n = 0; n < PAGES; n = n + 1) begin
        if (n < walk_len) begin
          if (owned[o][walk_page] || pages_union[walk_page]) begin
            pages_twice = 1'b1;
          end
          owned[o][walk_page] = 1'b1;
          walk_page = u_dut.next_q[walk_page];
        end
      end
      if (walk_len > PAGES) begin
        pages_twice = 1'b1;
      end
      pages_union = pages_union | owned[o];
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef FORMAL_PAGES
      a_page_owned_once : assert (!pages_twice);
      a_page_none_lost : assert (pages_union == {PAGES{1'b1}});
`elsif FORMAL_FRAMES
      if (accept && m_axis_tdest < USED_CARS) begin
        if (beat_sof) begin
          a_sof_after_last : assert (!open_q[m_axis_tdest]);
        end else begin
          a_frame_continues : assert (open_q[m_axis_tdest]);
        end
        if (!beat_term) begin
          a_tdest_order : assert (!seen_q[m_axis_tdest] || beat_seq > last_seq_q[m_axis_tdest]);
        end
        if (!beat_term && !beat_sof) begin
          a_frame_contiguous : assert (beat_seq == last_seq_q[m_axis_tdest] + 1'b1);
        end
      end
`else
      if (stall_q) begin
        a_valid_held : assert (m_axis_tvalid);
        a_payload_held : assert (m_axis_tdata == tdata_q && m_axis_tdest == tdest_q &&
                                 m_axis_tuser == tuser_q && m_axis_tlast == tlast_q);
      end
      if (m_axis_tvalid) begin
        a_tdest_used : assert (m_axis_tdest < USED_CARS);
      end
      if (accept && beat_term) begin
        a_term_clean : assert (m_axis_tlast && m_axis_tdata == {SIR_AXIS_W{1'b0}});
      end
`endif
    end
  end

endmodule
