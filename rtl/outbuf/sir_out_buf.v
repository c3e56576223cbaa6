// ============================================================================
// sir_out_buf.v : paged output buffer and AXI4-Stream master
// ============================================================================

module sir_out_buf (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    dm_valid,
    dm_tag,
    dm_llr,
    dm_nllr,
    dm_last,
    dm_slip,
    dm_lost,
    hd_out_valid,
    hd_out_car,
    hd_out_gen,
    hd_out_ok,
    hd_out_bits,
    hd_out_ncorr,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tdest,
    m_axis_tuser,
    m_axis_tlast,
    ob_frame_valid,
    ob_frame_car,
    ob_trunc_valid,
    ob_trunc_car
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer LLR_BITS = SIR_LLR_PER_BEAT * SIR_LLR_W;
  localparam integer NLLR_W = 4;
  localparam integer SIDE_LAST = SIR_TUSER_TRUNC;
  localparam integer SIDE_W = SIDE_LAST + 1;
  localparam integer PAGE_W = $clog2(SIR_OB_PAGES);
  localparam integer OFF_W = $clog2(SIR_OB_PAGE);
  localparam integer ADDR_W = PAGE_W + OFF_W;
  localparam integer NPG_W = PAGE_W + 1;
  localparam integer NBEAT_W = ADDR_W + 1;
  localparam integer CRED_W = 8;
  localparam integer HDR_W = SIR_HDR_K + 2;
  localparam integer TAIL_W = 2 * SIR_LLR_W;
  localparam [NLLR_W-1:0] FULL_NLLR = SIR_LLR_PER_BEAT[NLLR_W-1:0];

  // beat word: LLRs, then the last and quality flags
  localparam integer WORD_LAST = LLR_BITS;
  localparam integer WORD_SAT = LLR_BITS + 1;
  localparam integer WORD_SLIP = LLR_BITS + 2;
  localparam integer WORD_LOST = LLR_BITS + 3;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire dm_valid;
  input wire [SIR_TAG_W-1:0] dm_tag;
  input wire [3*SIR_LLR_W-1:0] dm_llr;
  input wire [1:0] dm_nllr;
  input wire dm_last;
  input wire dm_slip;
  input wire dm_lost;
  input wire hd_out_valid;
  input wire [SIR_CAR_W-1:0] hd_out_car;
  input wire [SIR_GEN_W-1:0] hd_out_gen;
  input wire hd_out_ok;
  input wire [SIR_HDR_K-1:0] hd_out_bits;
  input wire [1:0] hd_out_ncorr;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [SIR_AXIS_W-1:0] m_axis_tdata;
  output wire [SIR_CAR_W-1:0] m_axis_tdest;
  output wire [SIR_TUSER_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;
  output wire ob_frame_valid;
  output wire [SIR_CAR_W-1:0] ob_frame_car;
  output wire ob_trunc_valid;
  output wire [SIR_CAR_W-1:0] ob_trunc_car;

  // ==========================================================================
  // Beat assembly
  // ==========================================================================
  wire                 pack_valid;
  wire [SIR_CAR_W-1:0] pack_car;
  wire [ LLR_BITS-1:0] pack_data;
  wire [   NLLR_W-1:0] pack_nllr;
  wire [   SIDE_W-1:0] pack_side;
  wire                 pack_range;
  wire                 pack_tail;

  sir_ob_pack u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .dm_valid        (dm_valid),
      .dm_tag          (dm_tag),
      .dm_llr          (dm_llr),
      .dm_nllr         (dm_nllr),
      .dm_last         (dm_last),
      .dm_slip         (dm_slip),
      .dm_lost         (dm_lost),
      .hd_out_valid    (hd_out_valid),
      .hd_out_car      (hd_out_car),
      .hd_out_gen      (hd_out_gen),
      .hd_out_ok       (hd_out_ok),
      .hd_out_bits     (hd_out_bits),
      .hd_out_ncorr    (hd_out_ncorr),
      .beat_valid      (pack_valid),
      .beat_car        (pack_car),
      .beat_data       (pack_data),
      .beat_nllr       (pack_nllr),
      .beat_side       (pack_side),
      .beat_range      (pack_range),
      .beat_tail       (pack_tail)
  );

  // ==========================================================================
  // State
  // ==========================================================================
  // page chains
  reg [PAGE_W-1:0] next_q[0:SIR_OB_PAGES-1];
  reg [PAGE_W-1:0] free_head_q;
  reg [PAGE_W-1:0] free_tail_q;
  reg [NPG_W-1:0] free_cnt_q;

  // carrier queues
  reg [PAGE_W-1:0] head_q[0:NC-1];
  reg [PAGE_W-1:0] tail_q[0:NC-1];
  reg [OFF_W-1:0] rd_off_q[0:NC-1];
  reg [OFF_W-1:0] wr_off_q[0:NC-1];
  reg [NPG_W-1:0] npages_q[0:NC-1];
  reg [NBEAT_W-1:0] nbeats_q[0:NC-1];

  // pages of restarted carriers waiting to return
  reg [NC-1:0] ret_pend_q;
  reg [NC-1:0] ret_wait_q;
  reg [PAGE_W-1:0] ret_head_q[0:NC-1];
  reg [PAGE_W-1:0] ret_tail_q[0:NC-1];
  reg [NPG_W-1:0] ret_cnt_q[0:NC-1];

  // tail beats waiting for a page
  reg [NC-1:0] hold_q;
  reg [TAIL_W-1:0] hold_data_q[0:NC-1];
  reg [NLLR_W-1:0] hold_nllr_q[0:NC-1];
  reg [NC-1:0] hold_sat_q;
  reg [NC-1:0] hold_slip_q;
  reg [NC-1:0] hold_lost_q;
  reg retry_q;
  reg [SIR_CAR_W-1:0] retry_car_q;

  // frame state
  reg [NC-1:0] wr_open_q;
  reg [NC-1:0] wr_drop_q;
  reg [NC-1:0] term_pend_q;
  reg [NC-1:0] out_open_q;
  reg [NC-1:0] term_old_q;
  reg [NC-1:0] rd_sof_q;

  // read stage, registered in front of the RAM
  reg rd_valid_s1;
  reg [SIR_CAR_W-1:0] rd_car_s1;
  reg [ADDR_W-1:0] rd_addr_s1;
  reg rd_term_s1;
  reg rd_old_s1;
  reg rd_free_s1;
  reg [PAGE_W-1:0] rd_page_s1;

  // output register
  reg tvalid_q;
  reg [SIR_CAR_W-1:0] tdest_q;
  reg term_q;
  reg old_q;
  reg sof_q;
  reg [HDR_W-1:0] hdr_q;
  reg [NLLR_W-1:0] nllr_q;
  reg [SIR_CAR_W-1:0] rr_q;

  wire [SIR_AXIS_W-1:0] ram_rdata;
  wire ram_last = ram_rdata[WORD_LAST];
  wire out_last = term_q || ram_last;

  // port register
  reg                   axis_valid_q;
  reg [ SIR_AXIS_W-1:0] axis_data_q;
  reg [  SIR_CAR_W-1:0] axis_dest_q;
  reg [SIR_TUSER_W-1:0] axis_user_q;
  reg                   axis_last_q;
  reg                   axis_frame_end_q;

  wire out_ready = !axis_valid_q || m_axis_tready;
  wire accept = tvalid_q && out_ready;
  wire out_adv = !tvalid_q || out_ready;

  // ==========================================================================
  // Write side: beat from the assembly or a held tail
  // ==========================================================================
  // A held tail is retried in a clock without a new beat, once its carrier
  // can take a page.
  wire retry_go = retry_q && hold_q[retry_car_q] && !pack_valid;

  wire beat_valid = pack_valid || retry_go;
  wire [SIR_CAR_W-1:0] beat_car = pack_valid ? pack_car : retry_car_q;
  wire beat_range = pack_valid && pack_range;
  wire beat_tail = !pack_valid || pack_tail;
  wire [LLR_BITS-1:0] beat_data = pack_valid ? pack_data :
      {{(LLR_BITS - TAIL_W) {1'b0}}, hold_data_q[retry_car_q]};
  wire [NLLR_W-1:0] beat_nllr = pack_valid ? pack_nllr : hold_nllr_q[retry_car_q];
  wire [SIDE_W-1:0] beat_side = pack_valid ? pack_side : {
    1'b1,
    hold_lost_q[retry_car_q],
    hold_slip_q[retry_car_q],
    hold_sat_q[retry_car_q],
    {HDR_W{1'b0}},
    1'b0
  };

  // ==========================================================================
  // Write side: frame policy and page allocation
  // ==========================================================================
  wire beat_kill = rf_restart_valid && (rf_restart_car == beat_car);
  wire beat_in = beat_valid && !beat_kill;
  wire beat_sof = beat_side[SIR_TUSER_SOF];
  wire beat_last = beat_side[SIDE_LAST];
  wire [CRED_W-1:0] beat_credit = rf_cfg[beat_car*SIR_CFG_W+SIR_CFG_CREDIT_LSB+:CRED_W];

  wire term_busy = (rd_valid_s1 && rd_term_s1 && (rd_car_s1 == beat_car)) ||
      (tvalid_q && term_q && (tdest_q == beat_car));
  wire close_old = beat_sof && wr_open_q[beat_car];
  wire blocked = term_pend_q[beat_car] || term_busy || close_old;
  wire need_page = (wr_off_q[beat_car] == {OFF_W{1'b0}});
  wire                 can_alloc = ({{(CRED_W - NPG_W) {1'b0}}, npages_q[beat_car]} < beat_credit) &&
      (free_cnt_q != {NPG_W{1'b0}});
  wire desc_any;
  wire slot_ok = (!need_page || can_alloc) && (!beat_sof || desc_any);

  // A new beat of a carrier whose tail is held follows the frame's last beat,
  // so only a frame start is taken, and it closes the held frame.
  wire hold_hit = pack_valid && hold_q[beat_car];
  wire in_frame = beat_sof ? !blocked : (wr_open_q[beat_car] && !wr_drop_q[beat_car] && !hold_hit);

  wire wr_store = beat_in && in_frame && slot_ok;
  wire wr_alloc = wr_store && need_page;
  wire wr_fail = beat_in && in_frame && !slot_ok;

  // The tail of a frame ending in a straddled symbol comes one clock after
  // the beat before it, which may have filled the last page of the credit.
  // Such a tail is held until a page can be taken, not cut.
  wire tail_wait = wr_fail && beat_tail && !beat_sof;

  wire [PAGE_W-1:0] wr_page = need_page ? free_head_q : tail_q[beat_car];
  wire [ADDR_W-1:0] wr_addr = {wr_page, wr_off_q[beat_car]};

  // a frame dropped whole counts once, a frame cut after stored beats needs a terminator
  wire drop_whole = beat_in && beat_sof && (blocked || !slot_ok);
  wire cut = wr_fail && !beat_sof && !tail_wait;
  wire trunc_now = drop_whole || cut || (beat_in && close_old);
  reg trunc_extra_q;
  reg [SIR_CAR_W-1:0] trunc_extra_car_q;

  // ==========================================================================
  // Read side: round robin over carriers
  // ==========================================================================
  reg [NC-1:0] has_beat;
  reg [NC-1:0] elig;
  integer e;

  always @(*) begin
    for (e = 0; e < NC; e = e + 1) begin
      has_beat[e] = (nbeats_q[e] != {NBEAT_W{1'b0}});
      elig[e] = (has_beat[e] || term_pend_q[e]) &&
          !(rf_restart_valid && (rf_restart_car == e[SIR_CAR_W-1:0]));
    end
  end

  reg     [SIR_CAR_W-1:0] grant;
  reg                     grant_any;
  reg                     grant_hi;
  integer                 a;

  always @(*) begin
    grant     = {SIR_CAR_W{1'b0}};
    grant_any = 1'b0;
    grant_hi  = 1'b0;
    for (a = NC - 1; a >= 0; a = a - 1) begin
      if (elig[a]) begin
        grant_any = 1'b1;
        if (a[SIR_CAR_W-1:0] >= rr_q) begin
          grant    = a[SIR_CAR_W-1:0];
          grant_hi = 1'b1;
        end else if (!grant_hi) begin
          grant = a[SIR_CAR_W-1:0];
        end
      end
    end
  end

  // A beat of a restarted carrier still in the read stage is dropped there.
  wire rd_kill_s1 = rd_valid_s1 && rf_restart_valid && (rd_car_s1 == rf_restart_car);
  wire rd_move_s1 = rd_valid_s1 && out_adv && !rd_kill_s1;
  wire can_issue = !rd_valid_s1 || out_adv;
  wire issue = can_issue && grant_any;
  wire rd_data = issue && has_beat[grant];
  wire rd_term = issue && !has_beat[grant];
  wire [PAGE_W-1:0] rd_page = head_q[grant];
  wire [ADDR_W-1:0] rd_addr = {rd_page, rd_off_q[grant]};
  wire rd_free = rd_data && (rd_off_q[grant] == {OFF_W{1'b1}});
  wire [PAGE_W-1:0] rd_next = next_q[rd_page];

  // A page read to its end returns when its last beat leaves the read stage,
  // so it cannot be written again before that read.
  wire page_back = rd_valid_s1 && rd_free_s1 && (out_adv || rd_kill_s1);

  // ==========================================================================
  // Page return: a finished page, or the chain of a restarted carrier
  // ==========================================================================
  reg [SIR_CAR_W-1:0] ret_sel;
  reg ret_sel_any;
  integer r;

  always @(*) begin
    ret_sel     = {SIR_CAR_W{1'b0}};
    ret_sel_any = 1'b0;
    for (r = NC - 1; r >= 0; r = r - 1) begin
      if (ret_pend_q[r] && !ret_wait_q[r] &&
          !(rf_restart_valid && (rf_restart_car == r[SIR_CAR_W-1:0]))) begin
        ret_sel     = r[SIR_CAR_W-1:0];
        ret_sel_any = 1'b1;
      end
    end
  end

  wire                    ret_chain = ret_sel_any && !page_back;
  wire                    ret_any = page_back || ret_chain;
  wire    [   PAGE_W-1:0] ret_head = page_back ? rd_page_s1 : ret_head_q[ret_sel];
  wire    [   PAGE_W-1:0] ret_tail = page_back ? rd_page_s1 : ret_tail_q[ret_sel];
  wire    [    NPG_W-1:0] ret_cnt = page_back ? {{(NPG_W - 1) {1'b0}}, 1'b1} : ret_cnt_q[ret_sel];

  // free list after this clock
  wire                    free_one = (free_cnt_q == {{(NPG_W - 1) {1'b0}}, 1'b1});
  wire                    free_none = (free_cnt_q == {NPG_W{1'b0}});
  wire                    ret_link = ret_any && !free_none && !(wr_alloc && free_one);

  // ==========================================================================
  // Restart of a carrier
  // ==========================================================================
  wire    [SIR_CAR_W-1:0] rs_car = rf_restart_car;
  wire                    rs_bus = tvalid_q && (tdest_q == rs_car);
  wire                    rs_open = rs_bus ? !out_last : out_open_q[rs_car];
  wire                    rs_has = rf_restart_valid && (npages_q[rs_car] != {NPG_W{1'b0}});
  wire                    rs_merge = rs_has && ret_pend_q[rs_car];

  // ==========================================================================
  // Page table and free list
  // ==========================================================================
  integer                 p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < SIR_OB_PAGES; p = p + 1) begin
        next_q[p] <= p[PAGE_W-1:0] + 1'b1;
      end
      free_head_q <= {PAGE_W{1'b0}};
      free_tail_q <= {PAGE_W{1'b1}};
      free_cnt_q  <= SIR_OB_PAGES[NPG_W-1:0];
    end else begin
      // carrier chain link
      if (wr_alloc && (npages_q[beat_car] != {NPG_W{1'b0}})) begin
        next_q[tail_q[beat_car]] <= free_head_q;
      end
      // free list link
      if (ret_link) begin
        next_q[free_tail_q] <= ret_head;
      end
      // merge of two restarted chains
      if (rs_merge) begin
        next_q[ret_tail_q[rs_car]] <= head_q[rs_car];
      end

      if (wr_alloc) begin
        free_head_q <= (free_one && ret_any) ? ret_head : next_q[free_head_q];
      end else if (free_none && ret_any) begin
        free_head_q <= ret_head;
      end
      if (ret_any) begin
        free_tail_q <= ret_tail;
      end
      free_cnt_q <= free_cnt_q - {{(NPG_W - 1) {1'b0}}, wr_alloc} +
          (ret_any ? ret_cnt : {NPG_W{1'b0}});
    end
  end

  // ==========================================================================
  // Carrier queues
  // ==========================================================================
  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < NC; q = q + 1) begin
        head_q[q]     <= {PAGE_W{1'b0}};
        tail_q[q]     <= {PAGE_W{1'b0}};
        rd_off_q[q]   <= {OFF_W{1'b0}};
        wr_off_q[q]   <= {OFF_W{1'b0}};
        npages_q[q]   <= {NPG_W{1'b0}};
        nbeats_q[q]   <= {NBEAT_W{1'b0}};
        ret_head_q[q] <= {PAGE_W{1'b0}};
        ret_tail_q[q] <= {PAGE_W{1'b0}};
        ret_cnt_q[q]  <= {NPG_W{1'b0}};
      end
      ret_pend_q <= {NC{1'b0}};
      ret_wait_q <= {NC{1'b0}};
    end else begin
      for (q = 0; q < NC; q = q + 1) begin
        if (rf_restart_valid && (rs_car == q[SIR_CAR_W-1:0])) begin
          // the old chain waits for the beat on the bus, then returns whole
          if (rs_has) begin
            ret_pend_q[q] <= 1'b1;
            ret_tail_q[q] <= tail_q[q];
            if (rs_merge) begin
              ret_cnt_q[q] <= ret_cnt_q[q] + npages_q[q];
            end else begin
              ret_head_q[q] <= head_q[q];
              ret_cnt_q[q]  <= npages_q[q];
            end
          end
          ret_wait_q[q] <= ret_wait_q[q] || (rs_bus && !out_ready);
          head_q[q]     <= {PAGE_W{1'b0}};
          tail_q[q]     <= {PAGE_W{1'b0}};
          rd_off_q[q]   <= {OFF_W{1'b0}};
          wr_off_q[q]   <= {OFF_W{1'b0}};
          npages_q[q]   <= {NPG_W{1'b0}};
          nbeats_q[q]   <= {NBEAT_W{1'b0}};
        end else begin
          if (ret_chain && (ret_sel == q[SIR_CAR_W-1:0])) begin
            ret_pend_q[q] <= 1'b0;
          end
          if (accept && (tdest_q == q[SIR_CAR_W-1:0])) begin
            ret_wait_q[q] <= 1'b0;
          end

          // head follows the reader, or takes the first page of an empty chain
          if (wr_alloc && (beat_car == q[SIR_CAR_W-1:0]) &&
              ((npages_q[q] == {NPG_W{1'b0}}) ||
               (rd_free && (grant == q[SIR_CAR_W-1:0]) &&
                (npages_q[q] == {{(NPG_W - 1) {1'b0}}, 1'b1})))) begin
            head_q[q] <= free_head_q;
          end else if (rd_free && (grant == q[SIR_CAR_W-1:0])) begin
            head_q[q] <= rd_next;
          end
          if (rd_data && (grant == q[SIR_CAR_W-1:0])) begin
            rd_off_q[q] <= rd_off_q[q] + 1'b1;
          end

          if (wr_store && (beat_car == q[SIR_CAR_W-1:0])) begin
            wr_off_q[q] <= wr_off_q[q] + 1'b1;
            if (need_page) begin
              tail_q[q] <= free_head_q;
            end
          end

          npages_q[q] <= npages_q[q] +
              {{(NPG_W - 1) {1'b0}}, wr_alloc && (beat_car == q[SIR_CAR_W-1:0])} -
              {{(NPG_W - 1) {1'b0}}, rd_free && (grant == q[SIR_CAR_W-1:0])};
          nbeats_q[q] <= nbeats_q[q] +
              {{(NBEAT_W - 1) {1'b0}}, wr_store && (beat_car == q[SIR_CAR_W-1:0])} -
              {{(NBEAT_W - 1) {1'b0}}, rd_data && (grant == q[SIR_CAR_W-1:0])};
        end
      end
    end
  end

  // ==========================================================================
  // Frame state
  // ==========================================================================
  integer f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open_q         <= {NC{1'b0}};
      wr_drop_q         <= {NC{1'b0}};
      term_pend_q       <= {NC{1'b0}};
      term_old_q        <= {NC{1'b0}};
      out_open_q        <= {NC{1'b0}};
      rd_sof_q          <= {NC{1'b1}};
      trunc_extra_q     <= 1'b0;
      trunc_extra_car_q <= {SIR_CAR_W{1'b0}};
    end else begin
      // write side
      if (beat_in) begin
        if (beat_sof) begin
          wr_open_q[beat_car] <= wr_store && !beat_last;
          wr_drop_q[beat_car] <= !wr_store && !beat_last;
        end else if (wr_open_q[beat_car] && !wr_drop_q[beat_car] && !hold_hit && !tail_wait) begin
          wr_open_q[beat_car] <= wr_store && !beat_last;
          wr_drop_q[beat_car] <= !wr_store && !beat_last;
        end else if (beat_last) begin
          wr_drop_q[beat_car] <= 1'b0;
        end
      end

      // terminators: set by a cut or a frame left open, cleared when issued
      for (f = 0; f < NC; f = f + 1) begin
        if (beat_in && (beat_car == f[SIR_CAR_W-1:0]) && (cut || close_old)) begin
          term_pend_q[f] <= 1'b1;
        end else if (rd_term && (grant == f[SIR_CAR_W-1:0])) begin
          term_pend_q[f] <= 1'b0;
          term_old_q[f]  <= 1'b0;
        end
      end
      trunc_extra_q     <= beat_in && close_old;
      trunc_extra_car_q <= beat_car;

      // output side, the next beat after a frame end starts a frame
      if (accept) begin
        out_open_q[tdest_q] <= !out_last;
        if (!old_q) begin
          rd_sof_q[tdest_q] <= out_last;
        end
      end

      // restart wins over both sides
      if (rf_restart_valid) begin
        wr_open_q[rs_car]   <= 1'b0;
        wr_drop_q[rs_car]   <= 1'b0;
        term_pend_q[rs_car] <= rs_open;
        term_old_q[rs_car]  <= rs_open;
        out_open_q[rs_car]  <= rs_open;
        rd_sof_q[rs_car]    <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Held tails
  // ==========================================================================
  // A held tail is dropped with its frame when the carrier's next frame
  // starts first, or at a restart.
  reg     [       NC-1:0] hold_ready;
  reg     [SIR_CAR_W-1:0] hold_pick;
  reg                     hold_pick_any;
  integer                 h;

  always @(*) begin
    hold_pick     = {SIR_CAR_W{1'b0}};
    hold_pick_any = 1'b0;
    for (h = NC - 1; h >= 0; h = h - 1) begin
      hold_ready[h] = hold_q[h] &&
          ({{(CRED_W - NPG_W) {1'b0}}, npages_q[h]} < rf_cfg[h*SIR_CFG_W+SIR_CFG_CREDIT_LSB+:CRED_W]) &&
          !(rf_restart_valid && (rf_restart_car == h[SIR_CAR_W-1:0]));
      if (hold_ready[h]) begin
        hold_pick     = h[SIR_CAR_W-1:0];
        hold_pick_any = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= {NC{1'b0}};
      retry_q     <= 1'b0;
      retry_car_q <= {SIR_CAR_W{1'b0}};
    end else begin
      if (tail_wait) begin
        hold_q[beat_car] <= 1'b1;
      end else if ((retry_go && wr_store) || (hold_hit && beat_in && beat_sof)) begin
        hold_q[beat_car] <= 1'b0;
      end
      if (rf_restart_valid) begin
        hold_q[rs_car] <= 1'b0;
      end
      retry_q     <= hold_pick_any && !free_none;
      retry_car_q <= hold_pick;
    end
  end

  always @(posedge clk) begin
    if (tail_wait && pack_valid) begin
      hold_data_q[beat_car] <= beat_data[TAIL_W-1:0];
      hold_nllr_q[beat_car] <= beat_nllr;
      hold_sat_q[beat_car]  <= beat_side[SIR_TUSER_SAT];
      hold_slip_q[beat_car] <= beat_side[SIR_TUSER_SLIP];
      hold_lost_q[beat_car] <= beat_side[SIR_TUSER_LOCKLOST];
    end
  end

  // ==========================================================================
  // Frame descriptors
  // ==========================================================================
  // The header and correction count are kept once per frame, with the valid
  // LLR count of the frame's last beat. A stored beat that is not the last
  // always carries ten LLRs.
  wire desc_alloc = wr_store && beat_sof;
  wire desc_end = wr_store && beat_last;
  wire desc_release = accept && out_last && !old_q && !(rf_restart_valid && (rs_car == tdest_q));
  wire [HDR_W-1:0] desc_hdr;
  wire [NLLR_W-1:0] desc_nllr;
  wire desc_mark;

  sir_ob_desc u_desc (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (desc_alloc),
      .alloc_car    (beat_car),
      .alloc_hdr    (beat_side[SIR_TUSER_HDR_LSB+:HDR_W]),
      .end_valid    (desc_end),
      .end_car      (beat_car),
      .end_nllr     (beat_nllr),
      .mark_valid   (wr_store && beat_range),
      .mark_car     (beat_car),
      .mark_addr    (wr_addr),
      .free_any     (desc_any),
      .release_valid(desc_release),
      .release_car  (tdest_q),
      .restart_valid(rf_restart_valid),
      .restart_car  (rs_car),
      .look_car     (rd_car_s1),
      .look_addr    (rd_addr_s1),
      .look_hdr     (desc_hdr),
      .look_nllr    (desc_nllr),
      .look_mark    (desc_mark)
  );

  // ==========================================================================
  // Beat storage, address and data registered in front of the RAM
  // ==========================================================================
  reg                  wr_en_s1;
  reg [    ADDR_W-1:0] wr_addr_s1;
  reg [SIR_AXIS_W-1:0] wr_word_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_s1 <= 1'b0;
    end else begin
      wr_en_s1 <= wr_store;
    end
  end

  always @(posedge clk) begin
    if (wr_store) begin
      wr_addr_s1 <= wr_addr;
      wr_word_s1 <= {
        beat_side[SIR_TUSER_LOCKLOST],
        beat_side[SIR_TUSER_SLIP],
        beat_side[SIR_TUSER_SAT],
        beat_last,
        beat_data
      };
    end
  end

  sir_ram_1r1w #(
      .DATA_W(SIR_AXIS_W),
      .ADDR_W(ADDR_W)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (wr_en_s1),
      .wr_addr(wr_addr_s1),
      .wr_data(wr_word_s1),
      .rd_en  (rd_move_s1 && !rd_term_s1),
      .rd_addr(rd_addr_s1),
      .rd_data(ram_rdata)
  );

  // ==========================================================================
  // Read stage
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_car_s1   <= {SIR_CAR_W{1'b0}};
      rd_addr_s1  <= {ADDR_W{1'b0}};
      rd_term_s1  <= 1'b0;
      rd_old_s1   <= 1'b0;
      rd_free_s1  <= 1'b0;
      rd_page_s1  <= {PAGE_W{1'b0}};
    end else if (can_issue) begin
      rd_valid_s1 <= issue;
      if (issue) begin
        rd_car_s1  <= grant;
        rd_addr_s1 <= rd_addr;
        rd_term_s1 <= rd_term;
        rd_old_s1  <= rd_term && term_old_q[grant];
        rd_free_s1 <= rd_free;
        rd_page_s1 <= rd_page;
      end
    end else if (rd_kill_s1) begin
      rd_valid_s1 <= 1'b0;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  // The beat ahead of the read stage in the output register may be the end
  // of the frame of the same carrier, so the frame start is taken from it.
  wire ahead_same = tvalid_q && !old_q && (tdest_q == rd_car_s1);
  wire next_sof = ahead_same ? out_last : rd_sof_q[rd_car_s1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      tdest_q  <= {SIR_CAR_W{1'b0}};
      term_q   <= 1'b0;
      old_q    <= 1'b0;
      rr_q     <= {SIR_CAR_W{1'b0}};
    end else begin
      if (out_adv) begin
        tvalid_q <= rd_move_s1;
        if (rd_move_s1) begin
          tdest_q <= rd_car_s1;
          term_q  <= rd_term_s1;
          old_q   <= rd_old_s1;
        end
      end else if (rf_restart_valid && (rs_car == tdest_q)) begin
        old_q <= 1'b1;
      end
      if (issue) begin
        rr_q <= grant + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_move_s1) begin
      sof_q  <= next_sof && !rd_term_s1;
      hdr_q  <= desc_hdr;
      nllr_q <= desc_nllr;
    end
  end

  reg                 frame_valid_q;
  reg [SIR_CAR_W-1:0] frame_car_q;
  reg                 trunc_valid_q;
  reg [SIR_CAR_W-1:0] trunc_car_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_q <= 1'b0;
      frame_car_q   <= {SIR_CAR_W{1'b0}};
      trunc_valid_q <= 1'b0;
      trunc_car_q   <= {SIR_CAR_W{1'b0}};
    end else begin
      frame_valid_q <= m_axis_tvalid && m_axis_tready && axis_frame_end_q;
      frame_car_q   <= axis_dest_q;
      trunc_valid_q <= trunc_now || trunc_extra_q;
      trunc_car_q   <= trunc_now ? beat_car : trunc_extra_car_q;
    end
  end

  // ==========================================================================
  // Equalizer range flag
  // ==========================================================================
  // A beat carries the flag from the first flagged beat of its frame, which
  // the descriptor keeps by address, to the end of the frame.
  reg [NC-1:0] range_hold_q;
  reg range_q;

  wire next_range = desc_mark || (ahead_same ? (range_q && !out_last) : range_hold_q[rd_car_s1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_hold_q <= {NC{1'b0}};
      range_q      <= 1'b0;
    end else begin
      if (rd_move_s1) begin
        range_q <= next_range && !rd_term_s1;
      end
      if (accept && !old_q) begin
        range_hold_q[tdest_q] <= range_q && !out_last;
      end
      if (rf_restart_valid) begin
        range_hold_q[rs_car] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire [SIR_TUSER_W-1:0] tuser_data;
  wire [SIR_TUSER_W-1:0] tuser_term;

  assign tuser_data = {
    {(SIR_TUSER_W - SIR_TUSER_EQRANGE - 1) {1'b0}},
    range_q,
    ram_last ? nllr_q : FULL_NLLR,
    1'b0,
    ram_rdata[WORD_LOST],
    ram_rdata[WORD_SLIP],
    ram_rdata[WORD_SAT],
    hdr_q,
    sof_q
  };
  assign tuser_term = {{(SIR_TUSER_W - SIR_TUSER_TRUNC - 1) {1'b0}}, 1'b1, {SIR_TUSER_TRUNC{1'b0}}};

  wire [SIR_AXIS_W-1:0] stream_data = term_q ? {SIR_AXIS_W{1'b0}} :
      {{(SIR_AXIS_W - LLR_BITS) {1'b0}}, ram_rdata[LLR_BITS-1:0]};
  wire [SIR_TUSER_W-1:0] stream_user = term_q ? tuser_term : tuser_data;

  // ==========================================================================
  // Stream port register
  // ==========================================================================
  // The RAM's read mux ends too close to the port budget, so every stream
  // output comes from a flop. A beat taken from the output register is
  // committed and leaves in order, whatever restart follows.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axis_valid_q     <= 1'b0;
      axis_dest_q      <= {SIR_CAR_W{1'b0}};
      axis_last_q      <= 1'b0;
      axis_frame_end_q <= 1'b0;
    end else if (out_ready) begin
      axis_valid_q     <= tvalid_q;
      axis_last_q      <= tvalid_q && out_last;
      axis_frame_end_q <= tvalid_q && !term_q && ram_last;
      if (tvalid_q) begin
        axis_dest_q <= tdest_q;
      end
    end
  end

  always @(posedge clk) begin
    if (out_ready && tvalid_q) begin
      axis_data_q <= stream_data;
      axis_user_q <= stream_user;
    end
  end

  assign m_axis_tvalid = axis_valid_q;
  assign m_axis_tdest = axis_dest_q;
  assign m_axis_tdata = axis_data_q;
  assign m_axis_tuser = axis_user_q;
  assign m_axis_tlast = axis_last_q;
  assign ob_frame_valid = frame_valid_q;
  assign ob_frame_car = frame_car_q;
  assign ob_trunc_valid = trunc_valid_q;
  assign ob_trunc_car = trunc_car_q;

endmodule
