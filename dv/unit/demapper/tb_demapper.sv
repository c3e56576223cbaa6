// ============================================================================
// tb_demapper.sv : demapper against the datasheet model
// ============================================================================

module tb_demapper;

  import dm_model_pkg::*;

  localparam int NC = 16;
  localparam int CFG_W = 320;
  localparam int TAG_W = 24;
  localparam int DGAIN_LSB = 136;
  localparam int STEP_AT = 11;
  localparam int OUT_AT = 19;
  localparam int CYCLES = 160000;
  localparam int RESET_AT = 90000;
  localparam int WATCHDOG = CYCLES + 20000;
  localparam int RESTART_GUARD = 200;

  // --------------------------------------------------------------------------
  // Clock, reset, DUT
  // --------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic [NC*CFG_W-1:0] rf_cfg = '0;
  logic [    NC*2-1:0] rf_gen = '0;
  logic                rf_restart_valid = 1'b0;
  logic [         3:0] rf_restart_car = '0;
  logic                cr_valid = 1'b0;
  logic [        21:0] cr_tag = '0;
  logic [        15:0] cr_i = '0;
  logic [        15:0] cr_q = '0;
  logic [         2:0] cr_kind = '0;
  logic [         5:0] cr_index = '0;
  logic [         1:0] cr_mod = '0;
  logic                cr_last = 1'b0;
  logic                cr_discard = 1'b0;
  logic                cr_slip = 1'b0;
  logic                cr_lost = 1'b0;
  logic                fs_nv_valid = 1'b0;
  logic [         3:0] fs_nv_car = '0;
  logic [         1:0] fs_nv_gen = '0;
  logic [        15:0] fs_nv = '0;
  wire                 dm_valid;
  wire  [        21:0] dm_tag;
  wire  [        17:0] dm_llr;
  wire  [         1:0] dm_nllr;
  wire                 dm_last;
  wire                 dm_slip;
  wire                 dm_lost;
  wire                 dm_skip_valid;
  wire  [         3:0] dm_skip_car;

  always #1 clk = ~clk;

  sir_demapper u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .cr_valid        (cr_valid),
      .cr_tag          (cr_tag),
      .cr_i            (cr_i),
      .cr_q            (cr_q),
      .cr_kind         (cr_kind),
      .cr_index        (cr_index),
      .cr_mod          (cr_mod),
      .cr_last         (cr_last),
      .cr_discard      (cr_discard),
      .cr_slip         (cr_slip),
      .cr_lost         (cr_lost),
      .fs_nv_valid     (fs_nv_valid),
      .fs_nv_car       (fs_nv_car),
      .fs_nv_gen       (fs_nv_gen),
      .fs_nv           (fs_nv),
      .dm_valid        (dm_valid),
      .dm_tag          (dm_tag),
      .dm_llr          (dm_llr),
      .dm_nllr         (dm_nllr),
      .dm_last         (dm_last),
      .dm_slip         (dm_slip),
      .dm_lost         (dm_lost),
      .dm_skip_valid   (dm_skip_valid),
      .dm_skip_car     (dm_skip_car)
  );

  // --------------------------------------------------------------------------
  // Reciprocal over every variance value
  // --------------------------------------------------------------------------
  localparam int RECIP_LAT = 5;

  logic   [15:0] sweep_nv = '0;
  wire    [15:0] sweep_recip;
  wire    [ 3:0] sweep_expo;
  int            sweep_pass = 0;
  int            sweep_fail = 0;
  longint        sweep_edge = 0;

  sir_demapper_recip u_recip_sweep (
      .clk  (clk),
      .nv   (sweep_nv),
      .recip(sweep_recip),
      .expo (sweep_expo)
  );

  always @(posedge clk) begin
    sweep_nv   <= sweep_nv + 16'd1;
    sweep_edge <= sweep_edge + 1;
    if (sweep_edge >= RECIP_LAT && sweep_edge < 65536 + RECIP_LAT) begin
      longint y1;
      int     p;
      reciprocal(int'(sweep_edge - RECIP_LAT), y1, p);
      if (longint'(sweep_recip) == y1 && int'(sweep_expo) == p) begin
        sweep_pass++;
      end else begin
        sweep_fail++;
        if (sweep_fail < 5) begin
          $display("FAIL: reciprocal of %0d is %0d, 2^-%0d, expected %0d, 2^-%0d",
                   sweep_edge - RECIP_LAT, sweep_recip, sweep_expo, y1, p);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Model state and queues
  // --------------------------------------------------------------------------
  typedef struct {
    logic [TAG_W-1:0] tag;
    int          i;
    int          q;
    int          kind;
    int          index;
    int          modulation;
    bit          last;
    bit          discard;
    bit          slip;
    bit          lost;
    longint      step_edge;
    longint      out_edge;
    int          nv_after;
    bit          dead;
  } item_t;

  typedef struct {
    longint      due;
    logic [TAG_W-1:0] tag;
    logic [17:0] llr;
    logic [1:0]  nllr;
    bit          last;
    bit          slip;
    bit          lost;
  } out_t;

  typedef struct {
    longint     due;
    logic [3:0] car;
  } skip_t;

  int     m_nv          [NC];
  bit     m_hpend       [NC];
  int     m_hnv         [NC];
  item_t  step_q        [ $];
  item_t  out_q         [ $];
  out_t   exp_q         [ $];
  skip_t  skip_q        [ $];
  longint edge_n = 0;
  int     passed = 0;
  int     failed = 0;
  int     n_out         [ 4];
  int     n_skip = 0;
  int     n_hdr = 0;
  int     n_dead = 0;
  int     n_sat_llr = 0;
  int     n_floor = 0;
  int     n_mag         [32];

  function automatic int gen_of(int car);
    return int'(rf_gen[car*2+:2]);
  endfunction

  function automatic int gain_of(int car);
    return int'(rf_cfg[car*CFG_W+DGAIN_LSB+:8]);
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < NC; c++) begin
      m_nv[c]    = NV_INIT;
      m_hpend[c] = 0;
    end
    step_q.delete();
    out_q.delete();
    exp_q.delete();
    skip_q.delete();
  endfunction

  function automatic bit live(logic [TAG_W-1:0] tag);
    int car;
    car = int'(tag[3:0]);
    return (int'(tag[5:4]) == gen_of(car)) && !(rf_restart_valid && rf_restart_car == tag[3:0]);
  endfunction

  function automatic bit aided(item_t it);
    return (it.kind == KIND_SOF || it.kind == KIND_PILOT) && it.index < 32;
  endfunction

  function automatic bit emits(item_t it);
    return it.kind == KIND_DATA && !it.discard && it.modulation != 3;
  endfunction

  function automatic void hard_bits(item_t it, output int b[3]);
    longint d[3];
    metrics(it.i, it.q, it.modulation, it.index & 1, d);
    for (int k = 0; k < 3; k++) b[k] = (d[k] < 0) ? 1 : 0;
  endfunction

  // section 6.2, one step per item
  function automatic void model_step(ref item_t it);
    int car, x, ri, rq, known, b[3];
    car = int'(it.tag[3:0]);
    if (!live(it.tag)) begin
      it.dead = 1;
      n_dead++;
      return;
    end
    if (it.tag[9] && m_hpend[car]) begin
      m_nv[car]    = m_nv[car] + int'(fshr(longint'(m_hnv[car]) - m_nv[car], HDR_SHIFT));
      m_hpend[car] = 0;
      n_hdr++;
    end else if ((aided(it) || emits(it)) && it.tag[6]) begin
      skip_t s;
      s.due = edge_n + 1;
      s.car = it.tag[3:0];
      skip_q.push_back(s);
    end else if (aided(it) || emits(it)) begin
      if (aided(it)) begin
        known = (it.kind == KIND_SOF) ? SOF_WORD[31-it.index] : PILOT_WORD[31-it.index];
        bpsk_point(it.index & 1, known, ri, rq);
      end else begin
        hard_bits(it, b);
        data_point(it.modulation, it.index & 1, b, ri, rq);
      end
      x = energy(it.i, it.q, ri, rq);
      m_nv[car] = m_nv[car] + int'(fshr(longint'(x) - m_nv[car], SYM_SHIFT));
    end
    it.nv_after = m_nv[car];
  endfunction

  // section 8, LLRs at the output
  function automatic void model_out(item_t it);
    out_t   o;
    longint d  [3];
    longint y1;
    int p, value;
    if (it.dead || !emits(it) || !live(it.tag)) return;
    metrics(it.i, it.q, it.modulation, it.index & 1, d);
    reciprocal(it.nv_after, y1, p);
    if (it.nv_after < NV_FLOOR) n_floor++;
    o.llr = '0;
    for (int k = 0; k <= it.modulation; k++) begin
      value = llr(d[k], y1, p, gain_of(int'(it.tag[3:0])));
      if (value == 31 || value == -31) n_sat_llr++;
      n_mag[(value<0)?-value : value]++;
      o.llr[k*6+:6] = 6'(value);
    end
    o.due  = edge_n + 1;
    o.tag  = it.tag;
    o.nllr = 2'(it.modulation + 1);
    o.last = it.last;
    o.slip = it.slip;
    o.lost = it.lost;
    exp_q.push_back(o);
    n_out[it.modulation]++;
  endfunction

  // --------------------------------------------------------------------------
  // Checker, one call per edge
  // --------------------------------------------------------------------------
  function automatic void report(string what);
    failed++;
    if (failed < 20) $display("FAIL at edge %0d: %s", edge_n, what);
  endfunction

  function automatic void check_outputs();
    if (dm_valid) begin
      if (exp_q.size() == 0 || exp_q[0].due != edge_n) begin
        report($sformatf("unexpected output tag %h llr %h", dm_tag, dm_llr));
      end else begin
        out_t o;
        o = exp_q.pop_front();
        if (dm_tag == o.tag && dm_llr == o.llr && dm_nllr == o.nllr && dm_last == o.last &&
            dm_slip == o.slip && dm_lost == o.lost) begin
          passed++;
        end else begin
          report($sformatf(
                 "output tag %h llr %h n %0d, expected tag %h llr %h n %0d",
                 dm_tag,
                 dm_llr,
                 dm_nllr,
                 o.tag,
                 o.llr,
                 o.nllr
                 ));
        end
      end
    end else if (exp_q.size() != 0 && exp_q[0].due == edge_n) begin
      report($sformatf("missing output tag %h", exp_q[0].tag));
      void'(exp_q.pop_front());
    end
    if (dm_skip_valid) begin
      if (skip_q.size() == 0 || skip_q[0].due != edge_n || skip_q[0].car != dm_skip_car) begin
        report($sformatf("unexpected skip of carrier %0d", dm_skip_car));
      end else begin
        void'(skip_q.pop_front());
        passed++;
        n_skip++;
      end
    end else if (skip_q.size() != 0 && skip_q[0].due == edge_n) begin
      report("missing skip");
      void'(skip_q.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      if (dm_valid || dm_skip_valid) report("output during reset");
    end else begin
      check_outputs();
      if (step_q.size() != 0 && step_q[0].step_edge == edge_n) begin
        item_t it;
        it = step_q.pop_front();
        model_step(it);
        out_q.push_back(it);
      end
      if (fs_nv_valid && int'(fs_nv_gen) == gen_of(int'(fs_nv_car))) begin
        m_hnv[fs_nv_car]   = int'(fs_nv);
        m_hpend[fs_nv_car] = 1;
      end
      if (rf_restart_valid) begin
        m_nv[rf_restart_car]    = NV_INIT;
        m_hpend[rf_restart_car] = 0;
      end
      if (out_q.size() != 0 && out_q[0].out_edge == edge_n) begin
        model_out(out_q.pop_front());
      end
      if (cr_valid && int'(cr_tag[5:4]) == gen_of(int'(cr_tag[3:0]))) begin
        item_t it;
        it.tag        = cr_tag;
        it.i          = int'($signed(cr_i));
        it.q          = int'($signed(cr_q));
        it.kind       = int'(cr_kind);
        it.index      = int'(cr_index);
        it.modulation = int'(cr_mod);
        it.last       = cr_last;
        it.discard    = cr_discard;
        it.slip       = cr_slip;
        it.lost       = cr_lost;
        it.step_edge  = edge_n + STEP_AT;
        it.out_edge   = edge_n + OUT_AT;
        it.dead       = 0;
        it.nv_after   = 0;
        step_q.push_back(it);
      end
    end
    edge_n <= edge_n + 1;
  end

  // --------------------------------------------------------------------------
  // Channel
  // --------------------------------------------------------------------------
  typedef struct {
    int  part;          // 0 SOF, 1 header, 2 data, 3 pilot, 4 idle gap
    int  pos;
    int  data_pos;
    int  data_len;
    int  modulation;
    bit  discard;
    bit  slip;
    bit  lost;
    int  sat_left;
    real amp;
    real sigma;
    int  last_sent;
    int  last_restart;
  } car_t;

  car_t car_st[NC];

  function automatic real uniform();
    return (real'($urandom()) + 1.0) / 4294967297.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
  endfunction

  function automatic int to_q312(real v);
    longint n;
    n = longint'($floor(v * 4096.0 + 0.5));
    if (n > 32767) n = 32767;
    if (n < -32768) n = -32768;
    return int'(n);
  endfunction

  function automatic void new_carrier(int c, bit fresh_gain);
    real esn0_db;
    car_st[c].part     = 0;
    car_st[c].pos      = 0;
    car_st[c].sat_left = 0;
    car_st[c].amp      = 0.7 + 0.6 * uniform();
    esn0_db            = 30.0 * uniform();
    car_st[c].sigma    = $sqrt(0.5 * $pow(10.0, -esn0_db / 10.0));
    // a clean carrier drives the variance below the reciprocal floor
    if ($urandom_range(0, 7) == 0) begin
      car_st[c].amp   = 1.0;
      car_st[c].sigma = 0.0;
    end
    if (fresh_gain) begin
      int gains[8] = '{0, 1, 8, 16, 24, 40, 100, 255};
      rf_cfg[c*CFG_W+DGAIN_LSB+:8] <= 8'(gains[$urandom_range(0, 7)]);
    end
  endfunction

  function automatic void new_frame(int c);
    int r;
    car_st[c].part       = 0;
    car_st[c].pos        = 0;
    car_st[c].data_pos   = 0;
    car_st[c].data_len   = $urandom_range(20, 260);
    r                    = $urandom_range(0, 99);
    car_st[c].modulation = (r < 5) ? 3 : (r % 3);
    car_st[c].discard    = ($urandom_range(0, 99) < 15);
    car_st[c].slip       = ($urandom_range(0, 99) < 10);
    car_st[c].lost       = ($urandom_range(0, 99) < 5);
  endfunction

  // next symbol of carrier c
  task automatic make_symbol(int c);
    real xr, yr, ang;
    int b[3], known, r, pi, pq, kind, index;
    bit first, last;
    logic [TAG_W-1:0] tag;
    car_t s;
    s     = car_st[c];
    first = 0;
    last  = 0;
    case (s.part)
      0: begin
        kind  = KIND_SOF;
        index = s.pos;
        known = SOF_WORD[31-index];
        bpsk_point(index & 1, known, pi, pq);
      end
      1: begin
        kind  = KIND_HDR;
        index = s.pos;
        bpsk_point(index & 1, $urandom_range(0, 1), pi, pq);
      end
      3: begin
        kind  = KIND_PILOT;
        index = s.pos;
        bpsk_point(index & 1, PILOT_WORD[31-index], pi, pq);
      end
      4: begin
        kind  = KIND_NONE;
        index = $urandom_range(0, 63);
        pi    = $urandom_range(0, 8192) - 4096;
        pq    = $urandom_range(0, 8192) - 4096;
      end
      default: begin
        kind  = KIND_DATA;
        index = s.data_pos % 64;
        first = (s.data_pos == 0);
        last  = (s.data_pos == s.data_len - 1);
        for (int k = 0; k < 3; k++) b[k] = $urandom_range(0, 1);
        data_point((s.modulation == 3) ? 1 : s.modulation, index & 1, b, pi, pq);
      end
    endcase

    // an SOF index of 32 or more must not update the variance
    if (kind == KIND_SOF && $urandom_range(0, 199) == 0) index = index + 32;

    xr = s.amp * real'(pi) / 4096.0 + s.sigma * gauss();
    yr = s.amp * real'(pq) / 4096.0 + s.sigma * gauss();
    if ($urandom_range(0, 99) == 0) begin
      xr = (real'($urandom_range(0, 65535)) - 32768.0) / 4096.0;
      yr = (real'($urandom_range(0, 65535)) - 32768.0) / 4096.0;
    end

    if (s.sat_left == 0 && $urandom_range(0, 199) == 0) s.sat_left = $urandom_range(3, 40);
    tag        = '0;
    tag[3:0]   = 4'(c);
    tag[5:4]   = rf_gen[c*2+:2];
    tag[6]     = (s.sat_left != 0);
    tag[7]     = ($urandom_range(0, 1) == 0);
    tag[8]     = 1'b1;
    tag[9]     = first;
    tag[21:10] = 12'($urandom());
    if (s.sat_left != 0) s.sat_left--;
    if ($urandom_range(0, 99) < 2) tag[5:4] = tag[5:4] - 2'd1;

    cr_valid   <= 1'b1;
    cr_tag     <= tag;
    cr_i       <= 16'(to_q312(xr));
    cr_q       <= 16'(to_q312(yr));
    cr_kind    <= 3'(kind);
    cr_index   <= 6'(index);
    cr_mod     <= 2'(s.modulation);
    cr_last    <= last;
    cr_discard <= (kind == KIND_DATA) ? s.discard : ($urandom_range(0, 9) == 0);
    cr_slip    <= s.slip;
    cr_lost    <= s.lost;

    // advance
    s.pos++;
    case (s.part)
      0:
      if (s.pos == 32) begin
        s.part = 1;
        s.pos  = 0;
      end
      1:
      if (s.pos == 36) begin
        s.part = 2;
        s.pos  = 0;
      end
      3:
      if (s.pos == 32) begin
        s.part = 2;
        s.pos  = 0;
      end
      4:
      if (s.pos >= 3) begin
        car_st[c] = s;
        new_frame(c);
        s = car_st[c];
      end
      default: begin
        s.data_pos++;
        if (s.data_pos == s.data_len) begin
          s.part = 4;
          s.pos  = 0;
        end else if (s.data_pos % 100 == 0) begin
          s.part = 3;
          s.pos  = 0;
        end
      end
    endcase
    car_st[c] = s;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  initial begin
    int cycle;
    int c;
    void'($urandom(11));
    for (int k = 0; k < NC; k++) begin
      new_carrier(k, 1);
      new_frame(k);
      car_st[k].last_sent    = -100;
      car_st[k].last_restart = -1000;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      bit stress;
      stress = (cycle % 40000) > 30000;

      // symbol issue: one every two clocks and one per carrier every 8,
      // except in stress windows where any carrier can come every clock
      cr_valid <= 1'b0;
      if (stress || (cycle % 2 == 0)) begin
        c = $urandom_range(0, NC - 1);
        if ((stress || cycle - car_st[c].last_sent >= 8) && $urandom_range(0, 9) < 8) begin
          make_symbol(c);
          car_st[c].last_sent = cycle;
        end
      end

      // header noise
      fs_nv_valid <= 1'b0;
      if ($urandom_range(0, 149) == 0) begin
        c = $urandom_range(0, NC - 1);
        fs_nv_valid <= 1'b1;
        fs_nv_car   <= 4'(c);
        fs_nv_gen   <= rf_gen[c*2+:2] - (($urandom_range(0, 9) == 0) ? 2'd1 : 2'd0);
        fs_nv       <= 16'($urandom());
      end

      // restart, with a new generation and gain in the same clock
      rf_restart_valid <= 1'b0;
      if ($urandom_range(0, 1999) == 0) begin
        c = $urandom_range(0, NC - 1);
        if (cycle - car_st[c].last_restart > RESTART_GUARD) begin
          rf_restart_valid <= 1'b1;
          rf_restart_car   <= 4'(c);
          rf_gen[c*2+:2]   <= rf_gen[c*2+:2] + 2'd1;
          new_carrier(c, 1);
          new_frame(c);
          car_st[c].last_restart = cycle;
        end
      end

      // reset in mid traffic, then traffic again in the first clock after it
      if (cycle == RESET_AT) rst_n <= 1'b0;
      if (cycle == RESET_AT + 5) rst_n <= 1'b1;

      @(posedge clk);
    end

    cr_valid         <= 1'b0;
    fs_nv_valid      <= 1'b0;
    rf_restart_valid <= 1'b0;
    repeat (OUT_AT + 8) @(posedge clk);

    if (exp_q.size() != 0 || skip_q.size() != 0 || step_q.size() != 0) begin
      report($sformatf("%0d outputs, %0d skips still expected", exp_q.size(), skip_q.size()));
    end
    $display("outputs by modulation %0d %0d %0d, skips %0d, header steps %0d, dropped %0d",
             n_out[0], n_out[1], n_out[2], n_skip, n_hdr, n_dead);
    $display("saturated LLRs %0d, variance below floor %0d", n_sat_llr, n_floor);
    $write("LLR magnitudes 1 to 31:");
    for (int k = 1; k < 32; k++) $write(" %0d", n_mag[k]);
    $write("\n");
    if (n_out[0] < 100 || n_out[1] < 100 || n_out[2] < 100 || n_skip < 10 || n_hdr < 10 ||
        n_dead < 10 || n_floor < 10) begin
      report("coverage too low");
    end
    if (sweep_pass != 65536) begin
      report($sformatf("reciprocal sweep: %0d of 65536 right", sweep_pass));
    end
    passed += sweep_pass;
    failed += sweep_fail;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
