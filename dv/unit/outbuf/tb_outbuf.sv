// ============================================================================
// tb_outbuf.sv : output buffer testbench with frame-level reference model
// ============================================================================

module tb_outbuf;

  localparam int NC = 16;
  localparam int CFG_W = 320;
  localparam int CREDIT_LSB = 24;
  localparam int PAGES = 64;
  localparam int WATCHDOG = 2_000_000;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b1;
  logic [NC*CFG_W-1:0] rf_cfg;
  logic [    NC*2-1:0] rf_gen;
  logic                rf_restart_valid;
  logic [         3:0] rf_restart_car;
  logic                dm_valid;
  logic [        23:0] dm_tag;
  logic [        17:0] dm_llr;
  logic [         1:0] dm_nllr;
  logic                dm_last;
  logic                dm_slip;
  logic                dm_lost;
  logic                hd_out_valid;
  logic [         3:0] hd_out_car;
  logic [         1:0] hd_out_gen;
  logic                hd_out_ok;
  logic [        17:0] hd_out_bits;
  logic [         1:0] hd_out_ncorr;
  logic                m_axis_tvalid;
  logic                m_axis_tready;
  logic [        63:0] m_axis_tdata;
  logic [         3:0] m_axis_tdest;
  logic [        31:0] m_axis_tuser;
  logic                m_axis_tlast;
  logic                ob_frame_valid;
  logic [         3:0] ob_frame_car;
  logic                ob_trunc_valid;
  logic [         3:0] ob_trunc_car;

  sir_out_buf u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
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
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tdest    (m_axis_tdest),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tlast    (m_axis_tlast),
      .ob_frame_valid  (ob_frame_valid),
      .ob_frame_car    (ob_frame_car),
      .ob_trunc_valid  (ob_trunc_valid),
      .ob_trunc_car    (ob_trunc_car)
  );

  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Score
  // --------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  function automatic void check(bit cond, string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference frames
  // --------------------------------------------------------------------------
  class Frame;
    int id;
    int gen;
    int hdr;
    int ncorr;
    int nsym;
    int per_sym;
    int llr[$];
    int sym_of_llr[$];
    bit sat_upto[$];
    bit slip_upto[$];
    bit lost_upto[$];
    bit sat[$];
    bit slip[$];
    bit lost[$];
    // equalizer range flags, and the first LLR of the first flagged symbol
    bit rng[$];
    int rng_llr;
    int rng_beats;
    // outcome: 0 none seen, 1 complete, 2 terminated
    int outcome;
  endclass

  Frame frames[NC][int];  // by id
  bit force_long = 1'b0;
  int next_id[NC];
  int tb_gen[NC];
  int restarts[NC];
  int restart_id[NC];
  int chk_gen[NC];
  bit restarting[NC];
  int rng_plan[NC][$];  // start symbol of the flagged run of the next frames, -1 none

  function automatic void set_flags(Frame f, int start);
    f.rng_llr = 1 << 30;
    foreach (f.rng[n]) f.rng[n] = 1'b0;
    if (start < 0 || start >= f.nsym) return;
    // a run as long as the equalizer's, cut at the frame end
    for (int n = start; n < f.nsym && n < start + 69; n++) f.rng[n] = 1'b1;
    f.rng_llr = start * f.per_sym;
  endfunction

  function automatic Frame make_frame(int car, int longest);
    Frame f = new();
    bit s = 0, sl = 0, lo = 0;
    f.id = next_id[car]++;
    f.gen = tb_gen[car];
    f.hdr = (car << 14) | (f.id & 16'h3FFF);
    f.ncorr = $urandom_range(0, 3);
    f.per_sym = force_long ? 3 : $urandom_range(1, 3);
    f.nsym = force_long ?
        longest : ($urandom_range(0, 9) == 0) ? $urandom_range(1, longest) : $urandom_range(1, 40);
    for (int n = 0; n < f.nsym; n++) begin
      f.sat.push_back($urandom_range(0, 60) == 0);
      f.slip.push_back($urandom_range(0, 200) == 0);
      f.lost.push_back($urandom_range(0, 200) == 0);
      f.rng.push_back(1'b0);
      s  = s | f.sat[n];
      sl = sl | f.slip[n];
      lo = lo | f.lost[n];
      f.sat_upto.push_back(s);
      f.slip_upto.push_back(sl);
      f.lost_upto.push_back(lo);
      for (int j = 0; j < f.per_sym; j++) begin
        int v = $urandom_range(1, 31);
        if ($urandom_range(0, 1)) v = -v;
        f.llr.push_back(v);
        f.sym_of_llr.push_back(n);
      end
    end
    if (rng_plan[car].size() != 0) set_flags(f, rng_plan[car].pop_front());
    else set_flags(f, ($urandom_range(0, 3) == 0) ? $urandom_range(0, f.nsym - 1) : -1);
    f.rng_beats = 0;
    f.outcome = 0;
    frames[car][f.id] = f;
    return f;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus state
  // --------------------------------------------------------------------------
  Frame gen_cur[NC];
  int gen_pos[NC];
  bit gen_hd_sent[NC];
  longint gen_hd_time[NC];
  bit car_on[NC];
  int feed_pct = 50;
  int longest = 120;
  int stale_left[NC];
  bit feeding = 1'b0;
  int ready_mode = 0;  // 0 always, 1 random, 2 stall
  int ready_pct = 70;
  bit last_sent = 1'b0;
  bit abandon_on = 1'b0;
  bit abandoned[NC];
  int sym_gap = 0;  // clocks from one symbol of a carrier to its next, at least
  longint sym_time[NC];

  // --------------------------------------------------------------------------
  // Output model state
  // --------------------------------------------------------------------------
  bit out_in_frame[NC];
  Frame out_frame[NC];
  int out_pos[NC];
  int out_last_id[NC];
  int out_bus_old[NC];
  bit out_must_term[NC];
  int cnt_trunc[NC];
  int cnt_frame[NC];
  int seen_complete[NC];
  int seen_term[NC];
  int beats_of[NC];

  function automatic void frame_restart(int car);
    // Beats of car still on the bus or in the output register behind it are
    // accepted later as part of its old frame.
    out_bus_old[car] = int'(m_axis_tvalid && (m_axis_tdest == car) && !m_axis_tready) +
        int'(u_dut.tvalid_q && (u_dut.tdest_q == car));
    if (out_bus_old[car] > 0) cov_bus_old++;
    if (out_bus_old[car] == 0) out_must_term[car] = out_in_frame[car];
    out_last_id[car] = restart_id[car] - 1;
    chk_gen[car] = tb_gen[car];
  endfunction

  function automatic void take_beat();
    int   car = m_axis_tdest;
    bit   sof = m_axis_tuser[0];
    int   hdr = m_axis_tuser[18:1];
    int   ncorr = m_axis_tuser[20:19];
    bit   sat = m_axis_tuser[21];
    bit   slip = m_axis_tuser[22];
    bit   lost = m_axis_tuser[23];
    bit   trunc = m_axis_tuser[24];
    int   nllr = m_axis_tuser[28:25];
    Frame f;
    beats_of[car]++;
    check(m_axis_tuser[31:30] == 0 && m_axis_tdata[63:60] == 0, "spare bits zero");

    if (trunc) begin
      if (out_must_term[car]) cov_term_restart++;
      else cov_term_cut++;
      check(m_axis_tlast && nllr == 0 && m_axis_tdata == 0 && !sof && !m_axis_tuser[29],
            "terminator shape");
      rng_prev_car = -1;
      check(out_in_frame[car], $sformatf("terminator of car %0d closes an open frame", car));
      if (out_in_frame[car]) begin
        out_frame[car].outcome = 2;
        seen_term[car]++;
      end
      out_in_frame[car]  = 1'b0;
      out_must_term[car] = 1'b0;
      out_bus_old[car]   = 0;
      return;
    end

    if (out_must_term[car]) begin
      check(1'b0, $sformatf("car %0d: data beat where a restart terminator is due", car));
      out_must_term[car] = 1'b0;
      out_in_frame[car]  = 1'b0;
    end

    if (sof) begin
      int id = hdr & 16'h3FFF;
      check(!out_in_frame[car], $sformatf("car %0d: frame start inside a frame", car));
      check((hdr >> 14) == car, "header carrier");
      if (!frames[car].exists(id)) begin
        check(1'b0, $sformatf("car %0d: unknown frame id %0d", car, id));
        out_in_frame[car] = 1'b0;
        return;
      end
      f = frames[car][id];
      check(id > out_last_id[car] || out_bus_old[car] > 0, $sformatf(
            "car %0d: frame %0d out of order", car, id));
      check(f.gen == chk_gen[car] || out_bus_old[car] > 0, $sformatf("car %0d: stale frame %0d", car, id
            ));
      out_last_id[car]  = id;
      out_frame[car]    = f;
      out_pos[car]      = 0;
      out_in_frame[car] = 1'b1;
    end else if (!out_in_frame[car]) begin
      check(1'b0, $sformatf("car %0d: data beat outside a frame", car));
      return;
    end

    f = out_frame[car];
    begin
      int remain = f.llr.size() - out_pos[car];
      int want = (remain < 10) ? remain : 10;
      int lastsym;
      check(nllr == want, $sformatf("car %0d frame %0d: nllr %0d want %0d", car, f.id, nllr, want));
      check(m_axis_tlast == (remain <= 10), $sformatf("car %0d frame %0d: tlast", car, f.id));
      check(hdr == f.hdr && ncorr == f.ncorr, "header and correction count");
      for (int j = 0; j < 10; j++) begin
        int got = $signed(m_axis_tdata[6*j+:6]);
        int exp = (j < want) ? f.llr[out_pos[car]+j] : 0;
        check(got == exp, $sformatf(
              "car %0d frame %0d llr %0d: %0d want %0d", car, f.id, out_pos[car] + j, got, exp));
      end
      lastsym = f.sym_of_llr[out_pos[car]+want-1];
      check(
          sat == f.sat_upto[lastsym] && slip == f.slip_upto[lastsym] &&
            lost == f.lost_upto[lastsym],
          $sformatf("car %0d frame %0d: quality flags", car, f.id));
      check(sof == (out_pos[car] == 0), "sof on the first beat only");
      // range flag from the beat with the first flagged symbol to the frame end
      begin
        bit want_rng = f.rng_llr < out_pos[car] + want;
        check(m_axis_tuser[29] == want_rng, $sformatf(
              "car %0d frame %0d llr %0d: range flag %0b want %0b",
              car,
              f.id,
              out_pos[car],
              m_axis_tuser[29],
              want_rng
              ));
        if (m_axis_tuser[29]) begin
          f.rng_beats++;
          cov_rng_beat++;
          if (rng_prev_car >= 0 && rng_prev_car != car) cov_rng_mix++;
          if (out_pos[car] > 0 && f.rng_llr >= out_pos[car]) cov_rng_late++;
          rng_prev_car = car;
        end else begin
          rng_prev_car = -1;
        end
      end
      out_pos[car] += want;
      if (m_axis_tlast) begin
        out_in_frame[car] = 1'b0;
        f.outcome = 1;
        seen_complete[car]++;
      end
    end
    if (out_bus_old[car] > 0) begin
      out_bus_old[car]--;
      if (out_bus_old[car] == 0) out_must_term[car] = out_in_frame[car];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  int cov_term_restart = 0;
  int cov_term_cut = 0;
  int cov_bus_old = 0;
  int cov_free_empty = 0;
  int cov_close_old = 0;
  int cov_free_while_term = 0;
  int cov_merge = 0;
  int cov_stale = 0;
  int cov_desc_ahead = 0;
  int cov_desc_empty = 0;
  int cov_rng_beat = 0;
  int cov_rng_late = 0;
  int cov_rng_mix = 0;
  int cov_rng_alloc = 0;
  int cov_tail_held = 0;
  int cov_tail_stored = 0;
  int cov_tail_closed = 0;
  int rng_prev_car = -1;

  // a beat leaves while a later frame of its carrier already holds a descriptor
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axis_tvalid && m_axis_tready && !m_axis_tuser[24] &&
          u_dut.u_desc.cnt_q[m_axis_tdest] >= 2)
        cov_desc_ahead++;
      if (u_dut.beat_in && u_dut.beat_sof && !u_dut.desc_any) cov_desc_empty++;
      if (u_dut.u_desc.alloc_valid && u_dut.u_desc.mark_valid) cov_rng_alloc++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.free_cnt_q == 0) cov_free_empty++;
      if (u_dut.beat_in && u_dut.close_old) cov_close_old++;
      if (u_dut.rd_free && u_dut.term_pend_q[u_dut.grant]) cov_free_while_term++;
      if (u_dut.rs_merge) cov_merge++;
      if (dm_valid && !u_dut.u_pack.dm_fresh) cov_stale++;
      if (u_dut.tail_wait && u_dut.pack_valid) cov_tail_held++;
      if (u_dut.retry_go && u_dut.wr_store) cov_tail_stored++;
      if (u_dut.hold_hit && u_dut.beat_in && u_dut.beat_sof) cov_tail_closed++;
    end
  end

  // --------------------------------------------------------------------------
  // AXI stability
  // --------------------------------------------------------------------------
  logic        held_valid = 1'b0;
  logic [63:0] held_data;
  logic [31:0] held_user;
  logic [ 3:0] held_dest;
  logic        held_last;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (held_valid) begin
        check(
            m_axis_tvalid && m_axis_tdata == held_data && m_axis_tuser == held_user &&
              m_axis_tdest == held_dest && m_axis_tlast == held_last,
            "AXI hold while stalled");
      end
      held_valid <= m_axis_tvalid && !m_axis_tready;
      held_data  <= m_axis_tdata;
      held_user  <= m_axis_tuser;
      held_dest  <= m_axis_tdest;
      held_last  <= m_axis_tlast;

      if (m_axis_tvalid && m_axis_tready) take_beat();
      if (rf_restart_valid) frame_restart(rf_restart_car);
      if (ob_trunc_valid) cnt_trunc[ob_trunc_car]++;
      if (ob_frame_valid) cnt_frame[ob_frame_car]++;
      if (cycle > WATCHDOG) begin
        $display("watchdog expired");
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog");
      end
    end else begin
      held_valid <= 1'b0;
      check(!m_axis_tvalid, "TVALID low in reset");
    end
  end

  // --------------------------------------------------------------------------
  // TREADY
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    case (ready_mode)
      0: m_axis_tready <= 1'b1;
      1: m_axis_tready <= ($urandom_range(0, 99) < ready_pct);
      2: m_axis_tready <= 1'b0;
      default: m_axis_tready <= 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Input driver: one symbol every two clocks at most
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    dm_valid     <= 1'b0;
    hd_out_valid <= 1'b0;
    if (rst_n && feeding) begin
      int car;
      int hcar;
      car  = $urandom_range(0, NC - 1);
      hcar = $urandom_range(0, NC - 1);

      // header results, some failed or stale
      if (restarting[hcar]) begin
        hd_out_valid <= 1'b0;
      end else if (car_on[hcar] && gen_cur[hcar] != null && !gen_hd_sent[hcar]) begin
        hd_out_valid <= 1'b1;
        hd_out_car   <= hcar[3:0];
        hd_out_gen   <= tb_gen[hcar][1:0];
        hd_out_ok    <= 1'b1;
        hd_out_bits  <= gen_cur[hcar].hdr[17:0];
        hd_out_ncorr <= gen_cur[hcar].ncorr[1:0];
        gen_hd_sent[hcar] = 1'b1;
        gen_hd_time[hcar] = cycle;
      end else if ($urandom_range(0, 30) == 0) begin
        hd_out_valid <= 1'b1;
        hd_out_car   <= hcar[3:0];
        hd_out_gen   <= $urandom_range(0, 1) ? tb_gen[hcar][1:0] : tb_gen[hcar][1:0] + 2'd1;
        hd_out_ok    <= 1'b0;
        hd_out_bits  <= 18'h3FFFF;
        hd_out_ncorr <= 2'd3;
      end else if (gen_cur[hcar] != null && gen_hd_sent[hcar] && $urandom_range(0, 30) == 0) begin
        hd_out_valid <= 1'b1;
        hd_out_car   <= hcar[3:0];
        hd_out_gen   <= tb_gen[hcar][1:0] - 2'd1;
        hd_out_ok    <= 1'b1;
        hd_out_bits  <= 18'h3FFFF;
        hd_out_ncorr <= 2'd3;
      end

      if (!last_sent && !restarting[car] && $urandom_range(0, 99) < feed_pct) begin
        if (stale_left[car] > 0) begin
          // stale generation symbol, must vanish
          stale_left[car]--;
          dm_valid <= 1'b1;
          dm_tag   <= {2'b10, 12'd0, 1'b1, 3'd0, tb_gen[car][1:0] - 2'd1, car[3:0]};
          dm_llr   <= 18'h3FFFF;
          dm_nllr  <= 2'd3;
          dm_last  <= 1'b1;
          dm_slip  <= 1'b1;
          dm_lost  <= 1'b1;
          last_sent = 1'b1;
        end else if (car_on[car] && gen_cur[car] != null && gen_hd_sent[car] &&
                     gen_hd_time[car] < cycle && cycle >= sym_time[car] + sym_gap) begin
          Frame f;
          int n;
          logic [17:0] llrs;
          f = gen_cur[car];
          n = gen_pos[car];
          llrs = '0;
          // now and then a frame stops without its last symbol
          if (abandon_on && n * f.per_sym >= 10 && n < f.nsym - 1 && $urandom_range(
                  0, 599
              ) == 0) begin
            gen_cur[car] = make_frame(car, longest);
            gen_pos[car] = 0;
            gen_hd_sent[car] = 1'b0;
            abandoned[car] = 1'b1;
          end else begin
            if (n == 0) abandoned[car] = 1'b0;
            for (int j = 0; j < f.per_sym; j++) llrs[6*j+:6] = f.llr[n*f.per_sym+j][5:0];
            // garbage above the count must be ignored
            for (int j = f.per_sym; j < 3; j++) llrs[6*j+:6] = 6'h2A;
            dm_valid <= 1'b1;
            dm_tag   <= {f.rng[n], 13'd0, n == 0, 2'd0, f.sat[n], tb_gen[car][1:0], car[3:0]};
            dm_llr   <= llrs;
            dm_nllr  <= f.per_sym[1:0];
            dm_last  <= (n == f.nsym - 1);
            dm_slip  <= f.slip[n];
            dm_lost  <= f.lost[n];
            sym_time[car] = cycle;
            gen_pos[car]++;
            if (gen_pos[car] == f.nsym) begin
              gen_cur[car] = make_frame(car, longest);
              gen_pos[car] = 0;
              gen_hd_sent[car] = 1'b0;
            end
          end
          last_sent = 1'b1;
        end
      end else begin
        last_sent = 1'b0;
      end
    end else begin
      last_sent = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  task automatic set_credit(int car, int credit);
    rf_cfg[car*CFG_W+CREDIT_LSB+:8] = credit[7:0];
    rf_cfg[car*CFG_W] = 1'b1;
  endtask

  // no item of the carrier is driven in the restart clock, as upstream units
  // cannot have produced one of the new generation yet
  task automatic restart(int car);
    restarting[car] = 1'b1;
    @(posedge clk);
    rf_restart_valid <= 1'b1;
    rf_restart_car   <= car[3:0];
    tb_gen[car] = tb_gen[car] + 1;
    rf_gen[car*2+:2] <= tb_gen[car][1:0];
    restarts[car]++;
    restart_id[car] = next_id[car];
    gen_cur[car] = make_frame(car, longest);
    gen_pos[car] = 0;
    gen_hd_sent[car] = 1'b0;
    abandoned[car] = 1'b0;
    stale_left[car] = $urandom_range(0, 3);
    @(posedge clk);
    rf_restart_valid <= 1'b0;
    restarting[car] = 1'b0;
  endtask

  // the next frames of an idle carrier get the planned flags, returns the first id
  function automatic int plan_flags(int car, int plan[$]);
    rng_plan[car] = plan;
    // the frame made for the carrier has not started, so it is made again
    if (gen_cur[car] != null) begin
      check(gen_pos[car] == 0, "planned carrier idle");
      frames[car].delete(gen_cur[car].id);
    end
    gen_cur[car] = make_frame(car, longest);
    gen_pos[car] = 0;
    gen_hd_sent[car] = 1'b0;
    return gen_cur[car].id;
  endfunction

  task automatic run(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // finish the frames in progress, then let the output drain
  task automatic drain();
    bit busy = 1'b1;
    int guard = 0;
    while (busy && guard < 200000) begin
      busy = 1'b0;
      for (int c = 0; c < NC; c++) begin
        if (car_on[c] && gen_cur[c] != null && (gen_pos[c] != 0 || abandoned[c])) busy = 1'b1;
      end
      if (busy) begin
        @(posedge clk);
        guard++;
        // stop new frames once the current ones are done
        for (int c = 0; c < NC; c++) begin
          if (car_on[c] && gen_pos[c] == 0 && !abandoned[c] && gen_cur[c] != null) car_on[c] = 1'b0;
        end
      end
    end
    for (int c = 0; c < NC; c++) car_on[c] = 1'b0;
    ready_mode = 0;
    run(6000);
  endtask

  // stop one carrier at the end of its current frame
  task automatic stop_car(int car);
    int guard = 0;
    while (gen_cur[car] != null && (gen_pos[car] != 0 || abandoned[car]) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    car_on[car] = 1'b0;
  endtask

  task automatic all_on();
    for (int c = 0; c < NC; c++) begin
      car_on[c] = 1'b1;
      if (gen_cur[c] == null) begin
        gen_cur[c] = make_frame(c, longest);
        gen_pos[c] = 0;
        gen_hd_sent[c] = 1'b0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Accounting at a quiet point
  // --------------------------------------------------------------------------
  task automatic account(string phase, bit expect_clean);
    int total_trunc = 0;
    for (int c = 0; c < NC; c++) begin
      int dropped = 0;
      int complete = 0;
      int term = 0;
      foreach (frames[c][i]) begin
        Frame f = frames[c][i];
        if (f == gen_cur[c] && gen_pos[c] == 0) continue;
        if (f.outcome == 1) complete++;
        else if (f.outcome == 2) term++;
        else dropped++;
      end
      check(cnt_frame[c] == seen_complete[c], $sformatf(
            "%s car %0d: ob_frame %0d vs complete %0d", phase, c, cnt_frame[c], seen_complete[c]));
      if (restarts[c] == 0) begin
        check(cnt_trunc[c] == term + dropped, $sformatf(
              "%s car %0d: ob_trunc %0d vs terminated %0d + dropped %0d",
              phase,
              c,
              cnt_trunc[c],
              term,
              dropped
              ));
      end else begin
        check(cnt_trunc[c] <= term + dropped, $sformatf("%s car %0d: ob_trunc bound", phase, c));
      end
      check(!out_in_frame[c], $sformatf(
            "%s car %0d: frame %0d left open at llr %0d of %0d",
            phase,
            c,
            out_in_frame[c] ? out_frame[c].id : 0,
            out_pos[c],
            out_in_frame[c] ? out_frame[c].llr.size() : 0
            ));
      total_trunc += cnt_trunc[c];
      if (expect_clean)
        check(cnt_trunc[c] == 0 && dropped == 0 && term == 0, $sformatf(
              "%s car %0d: no truncation without stalls", phase, c));
    end
    // a drained carrier keeps at most its partly written tail page
    begin
      int held = 0;
      for (int c = 0; c < NC; c++) begin
        check(u_dut.nbeats_q[c] == 0 && u_dut.npages_q[c] <= 1 && !u_dut.ret_pend_q[c], $sformatf(
              "%s car %0d: buffer drained", phase, c));
        held += u_dut.npages_q[c];
      end
      check(u_dut.free_cnt_q + held == PAGES, $sformatf("%s: free list whole after drain", phase));
    end
    // every frame has left, so every descriptor is free again
    check(u_dut.u_desc.used_q == '0, $sformatf("%s: descriptors free after drain", phase));
    check(!m_axis_tvalid, $sformatf("%s: output idle after drain", phase));
    $display("%s: %0d checks passed so far, %0d truncations", phase, passed, total_trunc);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed = 20260501;
    #1 rst_n = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rf_cfg = '0;
    rf_gen = '0;
    rf_restart_valid = 1'b0;
    rf_restart_car = 4'd0;
    m_axis_tready = 1'b1;
    for (int c = 0; c < NC; c++) begin
      next_id[c] = 1;
      tb_gen[c] = 0;
      chk_gen[c] = 0;
      restarts[c] = 0;
      out_last_id[c] = 0;
      set_credit(c, 4);
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // 1: sixteen carriers at full credit, no stall
    feeding = 1'b1;
    ready_mode = 0;
    feed_pct = 60;
    all_on();
    run(40000);
    drain();
    account("steady", 1'b1);

    // 2: random TREADY, frames that stop without their last symbol from here on
    abandon_on = 1'b1;
    ready_mode = 1;
    ready_pct  = 40;
    all_on();
    run(60000);
    drain();
    account("random ready", 1'b0);

    // 3: long stalls with sixteen carriers at maximum credits
    for (int round = 0; round < 4; round++) begin
      all_on();
      ready_mode = 0;
      run(2000);
      ready_mode = 2;
      feed_pct   = 100;
      run(30000);
      feed_pct   = 60;
      ready_mode = 1;
      ready_pct  = 50;
      run(8000);
    end
    drain();
    account("long stalls", 1'b0);

    // 4: a stall that frees one page of a carrier while its terminator is pending
    // frames longer than the credit, so the cut frame still has stored beats
    // after one page has left
    for (int c = 0; c < NC; c++) car_on[c] = 1'b0;
    longest = 600;
    force_long = 1'b1;
    begin
      int k = 5;
      int mark;
      car_on[k] = 1'b1;
      ready_mode = 2;
      mark = cnt_trunc[k];
      while (cnt_trunc[k] == mark) @(posedge clk);
      // one page worth of beats leaves, the rest stays stalled
      mark = beats_of[k];
      ready_mode = 0;
      while (beats_of[k] < mark + 33) @(posedge clk);
      ready_mode = 2;
      mark = cnt_trunc[k];
      for (int t = 0; t < 100000 && cnt_trunc[k] == mark; t++) @(posedge clk);
      check(u_dut.term_pend_q[k], "terminator still pending during the stall");
      check(cnt_trunc[k] > mark, "frames starting behind a pending terminator are dropped");
      run(2000);
      ready_mode = 0;
      run(3000);
    end
    drain();
    account("terminator pending", 1'b0);

    // 5: restarts during stalls, with stale inputs afterwards
    longest = 120;
    force_long = 1'b0;
    for (int round = 0; round < 6; round++) begin
      all_on();
      ready_mode = 1;
      ready_pct  = 60;
      run(3000);
      ready_mode = 2;
      run(4000);
      for (int n = 0; n < 4; n++) begin
        restart($urandom_range(0, NC - 1));
        run($urandom_range(1, 50));
      end
      run(3000);
      // restart with a beat of that carrier held in the output register
      // behind the port, twice, so its pages wait for that beat
      if (u_dut.tvalid_q) begin
        int k;
        k = u_dut.tdest_q;
        restart(k);
        run(3000);
        restart(k);
      end
      ready_mode = 1;
      run(6000);
      restart($urandom_range(0, NC - 1));
      restart($urandom_range(0, NC - 1));
    end
    // two restarts while a last beat of that carrier waits in the output
    // register behind the port, so the returned chains have to be joined
    for (int round = 0; round < 4; round++) begin
      int tries;
      tries = 0;
      all_on();
      ready_mode = 1;
      run(2000);
      ready_mode = 2;
      run(500);
      // mode changes on the falling edge, so the TREADY driver never races them
      @(negedge clk);
      while (!(u_dut.tvalid_q && u_dut.out_last && !u_dut.term_q) && tries < 5000) begin
        ready_mode = 0;
        @(negedge clk);
        ready_mode = 2;
        @(negedge clk);
        tries++;
      end
      if (u_dut.tvalid_q) begin
        int k;
        k = u_dut.tdest_q;
        restart(k);
        run(4000);
        restart(k);
        run(100);
      end
    end
    drain();
    account("restarts", 1'b0);

    // 6: credits above the buffer, so the free list runs dry first
    for (int c = 0; c < NC; c++) set_credit(c, 8);
    for (int round = 0; round < 3; round++) begin
      all_on();
      ready_mode = 2;
      feed_pct   = 100;
      run(30000);
      feed_pct   = 60;
      ready_mode = 1;
      ready_pct  = 30;
      run(12000);
    end
    // frames of the longest kind, so the free list runs dry before the descriptors
    force_long = 1'b1;
    for (int round = 0; round < 2; round++) begin
      all_on();
      ready_mode = 2;
      feed_pct   = 100;
      run(30000);
      feed_pct   = 60;
      ready_mode = 1;
      ready_pct  = 30;
      run(12000);
    end
    force_long = 1'b0;
    drain();
    account("free list empty", 1'b0);

    // 7: one carrier with most of the buffer, the rest with one page
    for (int c = 0; c < NC; c++) set_credit(c, 1);
    set_credit(9, 49);
    longest = 600;
    all_on();
    ready_mode = 1;
    ready_pct  = 20;
    run(40000);
    drain();
    account("uneven credits", 1'b0);

    // 8: frame descriptors, one carrier at a time
    for (int c = 0; c < NC; c++) set_credit(c, 4);
    longest = 40;
    force_long = 1'b1;
    feed_pct = 60;
    abandon_on = 1'b0;

    // 8a: the header of a frame comes from its descriptor while later frames
    // of the same carrier are stored
    begin
      int k = 3;
      int mark;
      int guard;
      set_credit(k, 8);
      ready_mode = 2;
      car_on[k] = 1'b1;
      guard = 0;
      while (u_dut.u_desc.cnt_q[k] < 3 && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(u_dut.u_desc.cnt_q[k] >= 3, "three frames of one carrier stored behind a stall");
      stop_car(k);
      run(200);
      mark = cov_desc_ahead;
      ready_mode = 0;
      run(200);
      check(cov_desc_ahead > mark, "beats leave while later frames are stored");
      check(u_dut.u_desc.cnt_q[k] == 0, "descriptors of the carrier released");
    end
    drain();
    account("descriptor ahead", 1'b0);

    // 8b: a frame cut by its credit keeps its descriptor until the terminator
    // has been taken
    begin
      int k = 11;
      int mark;
      int guard;
      set_credit(k, 1);
      ready_mode = 2;
      mark = cnt_trunc[k];
      car_on[k] = 1'b1;
      guard = 0;
      while (!u_dut.term_pend_q[k] && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(u_dut.term_pend_q[k], "frame cut by the credit");
      check(u_dut.u_desc.cnt_q[k] >= 1, "cut frame holds a descriptor");
      stop_car(k);
      ready_mode = 0;
      @(negedge clk);
      guard = 0;
      // the descriptor is released when the terminator leaves the output
      // register for the port register
      while (!(u_dut.tvalid_q && u_dut.term_q && u_dut.tdest_q == k) && guard < 2000) begin
        @(negedge clk);
        guard++;
      end
      check(u_dut.u_desc.cnt_q[k] == 1, "cut frame keeps its descriptor up to the terminator");
      @(negedge clk);
      check(u_dut.u_desc.cnt_q[k] == 0, "terminator releases the descriptor");
      check(cnt_trunc[k] > mark, "cut frame counted");
      set_credit(k, 4);
    end
    drain();
    account("descriptor truncation", 1'b0);

    // 8c: a restart during a stall returns the pages once the beat on the bus
    // has been accepted, and the descriptors at once
    begin
      int k = 6;
      int pages;
      int free_before;
      int guard;
      set_credit(k, 4);
      ready_mode = 2;
      car_on[k] = 1'b1;
      guard = 0;
      while (u_dut.npages_q[k] < 3 && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      stop_car(k);
      run(100);
      check(m_axis_tvalid && m_axis_tdest == k, "beat of the carrier held on the bus");
      pages = u_dut.npages_q[k];
      free_before = u_dut.free_cnt_q;
      check(pages >= 3, $sformatf("carrier holds three pages (%0d, waited %0d)", pages, guard));
      restart(k);
      @(negedge clk);
      check(u_dut.u_desc.cnt_q[k] == 0, "restart frees the descriptors");
      run(100);
      check(u_dut.free_cnt_q == free_before, "pages wait for the beat on the bus");
      ready_mode = 0;
      run(20);
      check(u_dut.free_cnt_q == free_before + pages, "pages returned after the bus beat");
    end
    drain();
    account("restart in a stall", 1'b0);

    // 8d: range flags in two frames of one carrier with an unflagged frame
    // between them, all three stored behind a stall, and the flagged frames
    // of a second carrier read interleaved with them
    begin
      int ka = 2;
      int kb = 7;
      int first_a;
      int first_b;
      int guard;
      int mark_a;
      int mark_b;
      set_credit(ka, 8);
      set_credit(kb, 8);
      ready_mode = 2;
      run(10);
      first_a = plan_flags(ka, '{20, -1, 5});
      first_b = plan_flags(kb, '{8, 33, -1});
      mark_a = beats_of[ka];
      mark_b = beats_of[kb];
      car_on[ka] = 1'b1;
      car_on[kb] = 1'b1;
      guard = 0;
      while (!(u_dut.u_desc.cnt_q[ka] >= 4 && u_dut.u_desc.cnt_q[kb] >= 4) && guard < 40000) begin
        @(posedge clk);
        guard++;
      end
      stop_car(ka);
      stop_car(kb);
      run(100);
      check(beats_of[ka] == mark_a && beats_of[kb] == mark_b,
            "flagged frames stored before any is read");
      check(u_dut.u_desc.cnt_q[ka] >= 4 && u_dut.u_desc.cnt_q[kb] >= 4,
            "four frames of each carrier stored behind the stall");
      ready_mode = 0;
      run(3000);
      for (int i = 0; i < 3; i++) begin
        check(frames[ka][first_a+i].outcome == 1 && frames[kb][first_b+i].outcome == 1, $sformatf(
              "planned frame %0d delivered", i));
      end
      check(frames[ka][first_a].rng_beats == 6, $sformatf(
            "first flagged frame: %0d flagged beats, want 6", frames[ka][first_a].rng_beats));
      check(frames[ka][first_a+1].rng_beats == 0, "frame between two flagged frames unflagged");
      check(frames[ka][first_a+2].rng_beats == 11, $sformatf(
            "second flagged frame: %0d flagged beats, want 11", frames[ka][first_a+2].rng_beats));
      check(
          frames[kb][first_b].rng_beats == 10 && frames[kb][first_b+1].rng_beats == 3 &&
              frames[kb][first_b+2].rng_beats == 0,
          "flagged frames of the second carrier");
      set_credit(ka, 4);
      set_credit(kb, 4);
    end
    drain();
    account("range flags", 1'b0);
    longest = 120;
    force_long = 1'b0;

    // 9: credit 1 with TREADY high. Frames of 14 symbols of three LLRs end in
    // a symbol that straddles two beats, and with five beats a frame the
    // first of the two fills the page once in every 32 frames.
    // the accounting starts afresh, so that it can expect no truncation
    for (int c = 0; c < NC; c++) begin
      set_credit(c, 1);
      car_on[c] = 1'b0;
      frames[c].delete();
      gen_cur[c] = null;
      restarts[c] = 0;
      cnt_trunc[c] = 0;
      cnt_frame[c] = 0;
      seen_complete[c] = 0;
      seen_term[c] = 0;
    end
    longest = 14;
    force_long = 1'b1;
    ready_mode = 0;
    feed_pct = 60;
    sym_gap = 8;

    // 9a: one carrier
    begin
      int k = 4;
      int mark;
      mark = cov_tail_held;
      gen_cur[k] = make_frame(k, longest);
      gen_pos[k] = 0;
      gen_hd_sent[k] = 1'b0;
      car_on[k] = 1'b1;
      run(30000);
      check(cov_tail_held > mark, "credit 1: a tail beat waits for its page");
    end
    drain();
    account("credit 1, one carrier", 1'b1);

    // 9b: sixteen carriers, each at most one symbol in 8 clocks
    all_on();
    run(40000);
    drain();
    account("credit 1, sixteen carriers", 1'b1);
    check(cov_tail_stored > 0, "credit 1: a held tail stored after its page returned");

    // 9c: a stalled stream keeps the tail held until the next frame starts.
    // After a restart the page starts empty, and a frame of 107 symbols fills
    // it with 32 beats before its one-LLR tail.
    longest = 107;
    begin
      int k = 9;
      int mark;
      int guard;
      mark = cov_tail_closed;
      ready_mode = 2;
      restart(k);
      car_on[k] = 1'b1;
      guard = 0;
      while (!u_dut.hold_q[k] && guard < 40000) begin
        @(posedge clk);
        guard++;
      end
      check(u_dut.hold_q[k] && u_dut.npages_q[k] == 1,
            "stalled credit 1: tail held behind a full page");
      guard = 0;
      while (cov_tail_closed == mark && guard < 40000) begin
        @(posedge clk);
        guard++;
      end
      check(cov_tail_closed > mark && u_dut.term_pend_q[k],
            "next frame start closes the held tail's frame");
      stop_car(k);
      ready_mode = 0;
    end
    drain();
    account("credit 1, held tail closed", 1'b0);
    sym_gap = 0;
    longest = 120;
    force_long = 1'b0;
    for (int c = 0; c < NC; c++) begin
      if (gen_cur[c] != null && gen_pos[c] == 0) frames[c].delete(gen_cur[c].id);
      gen_cur[c] = null;
    end

    // 10: reset in mid-traffic, then a clean run from the reset state
    all_on();
    ready_mode = 1;
    ready_pct  = 30;
    run(5000);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    feeding = 1'b0;
    for (int c = 0; c < NC; c++) begin
      frames[c].delete();
      gen_cur[c] = null;
      gen_pos[c] = 0;
      gen_hd_sent[c] = 1'b0;
      abandoned[c] = 1'b0;
      stale_left[c] = 0;
      tb_gen[c] = 0;
      chk_gen[c] = 0;
      restarts[c] = 0;
      out_in_frame[c] = 1'b0;
      out_bus_old[c] = 1'b0;
      out_must_term[c] = 1'b0;
      out_last_id[c] = next_id[c] - 1;
      cnt_trunc[c] = 0;
      cnt_frame[c] = 0;
      seen_complete[c] = 0;
      seen_term[c] = 0;
      set_credit(c, 4);
    end
    rf_gen = '0;
    @(negedge clk);
    rst_n = 1'b1;
    feeding = 1'b1;
    abandon_on = 1'b0;
    ready_mode = 0;
    all_on();
    run(20000);
    drain();
    account("after reset", 1'b1);

    $display("cover: restart terminators %0d, cut terminators %0d, bus beat at restart %0d",
             cov_term_restart, cov_term_cut, cov_bus_old);
    $display(
        "cover: free list empty %0d clocks, open frame closed %0d, page freed behind terminator %0d",
        cov_free_empty, cov_close_old, cov_free_while_term);
    $display("cover: chains merged %0d, stale symbols %0d", cov_merge, cov_stale);
    $display("cover: beats ahead of a stored frame %0d, frames without a descriptor %0d",
             cov_desc_ahead, cov_desc_empty);
    check(cov_term_restart > 0 && cov_term_cut > 0 && cov_bus_old > 0, "cover terminators");
    check(cov_free_empty > 0 && cov_close_old > 0 && cov_free_while_term > 0, "cover pages");
    check(cov_merge > 0 && cov_stale > 0, "cover restarts");
    check(cov_desc_ahead > 0 && cov_desc_empty > 0, "cover descriptors");
    $display("cover: range flagged beats %0d, flag after the first beat %0d, carriers mixed %0d",
             cov_rng_beat, cov_rng_late, cov_rng_mix);
    check(cov_rng_beat > 0 && cov_rng_late > 0 && cov_rng_mix > 0, "cover range flags");
    $display("cover: tails held %0d, stored late %0d, closed by the next frame %0d", cov_tail_held,
             cov_tail_stored, cov_tail_closed);
    $display("cover: range flag stored with its frame's descriptor %0d", cov_rng_alloc);
    check(cov_rng_alloc > 0, "cover range flag on the first stored beat");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_outbuf failed");
    $finish;
  end

endmodule
