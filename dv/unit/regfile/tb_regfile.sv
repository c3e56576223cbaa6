// ============================================================================
// tb_regfile.sv : register file testbench
// ============================================================================

module tb_regfile;

  localparam int NC = 16;
  localparam int CFG_W = 320;
  localparam int GUARD = 1024;
  localparam int WATCHDOG = 400_000;

  // register map as published in the interface specification
  localparam int A_ID = 'h000;
  localparam int A_CTRL = 'h004;
  localparam int A_STATUS = 'h008;
  localparam int A_GEN = 'h00C;
  localparam int A_INT_STATUS = 'h010;
  localparam int A_INT_ENABLE = 'h014;
  localparam int A_RESTART = 'h018;
  localparam int C_CFG = 'h000;
  localparam int C_ACT = 'h028;
  localparam int C_CSTATUS = 'h050;
  localparam int C_STICKY = 'h054;
  localparam int C_CNT_CLR = 'h058;
  localparam int C_EQ_RANGE = 'h05C;
  localparam int C_CNT = 'h060;
  localparam int L_FREQ_OFFSET = 'h000;
  localparam int L_RATE_CORR = 'h004;
  localparam int L_NOISE_VAR = 'h008;
  localparam int L_EQ_MAIN = 'h00C;
  localparam int L_HDR_STATUS = 'h010;
  localparam int NOISE_VAR_RESET = 'h4000;
  localparam bit [31:0] CFG4_RESET = 32'h00C0_0000;  // THRESH 12.0
  localparam int SNAP_WAITS = 5;
  localparam bit [31:0] CFG_MASK[10] = '{
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h03FF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h0000_00FF
  };
  localparam int EV_REFUSED = 0;
  localparam int EV_OVF = 1;
  localparam int EV_TRUNC = 2;
  localparam int EV_LOL = 3;
  localparam int EV_HDR_FAIL = 4;
  localparam int EV_SLIP = 5;
  localparam int EV_SOF_MISS = 6;
  localparam int N_FRAMES = 0;
  localparam int N_HDR_FAIL = 1;
  localparam int N_HDR_CORR = 2;
  localparam int N_TRUNC = 3;
  localparam int N_SLIP = 4;
  localparam int N_SOF_MISS = 5;
  localparam int N_OVF = 6;
  localparam int N_SKIP = 7;
  localparam int N_EQ_RANGE = 8;
  localparam int NCNT = 9;
  // acquisition states and header results
  localparam bit [2:0] S_SEARCH = 3'd0;
  localparam bit [2:0] S_ACQUIRE = 3'd1;
  localparam bit [2:0] S_FRAMELOCK = 3'd2;
  localparam bit [2:0] S_TRACK = 3'd3;
  localparam bit [2:0] S_HOLD = 3'd4;
  localparam bit [2:0] S_REACQ = 3'd5;
  localparam bit [5:0] F_SOF = 6'b000001;
  localparam bit [5:0] F_HDR_OK = 6'b000010;
  localparam bit [5:0] F_HDR_FAIL = 6'b000100;
  localparam int R_NONE = 0;
  localparam int R_DECODED = 1;
  localparam int R_FAILED = 2;
  localparam int R_RESERVED = 3;

  function automatic int car_addr(int car, int off);
    return 'h800 + 'h80 * car + off;
  endfunction

  function automatic int loop_addr(int car, int off);
    return 'h100 + 'h20 * car + off;
  endfunction

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b1;
  logic                psel = 1'b0;
  logic                penable = 1'b0;
  logic                pwrite = 1'b0;
  logic [        11:0] paddr = '0;
  logic [        31:0] pwdata = '0;
  logic [         3:0] pstrb = '0;
  logic [         2:0] pprot = '0;
  logic                pready;
  logic [        31:0] prdata;
  logic                pslverr;
  logic [NC*CFG_W-1:0] rf_cfg;
  logic [    NC*2-1:0] rf_gen;
  logic                rf_restart_valid;
  logic [         3:0] rf_restart_car;
  logic                rf_steer_en;
  logic [    NC*3-1:0] acq_state = '0;
  logic [      NC-1:0] cr_lock = '0;
  logic                fs_evt_valid = 1'b0;
  logic [         3:0] fs_evt_car = '0;
  logic [         1:0] fs_evt_gen = '0;
  logic [         5:0] fs_evt = '0;
  logic                hd_out_valid = 1'b0;
  logic [         3:0] hd_out_car = '0;
  logic [         1:0] hd_out_gen = '0;
  logic                hd_out_ok = 1'b0;
  logic [        17:0] hd_out_bits = '0;
  logic [         1:0] hd_out_ncorr = '0;
  logic                ob_frame_valid = 1'b0;
  logic [         3:0] ob_frame_car = '0;
  logic                ob_trunc_valid = 1'b0;
  logic [         3:0] ob_trunc_car = '0;
  logic                cr_slip_valid = 1'b0;
  logic [         3:0] cr_slip_car = '0;
  logic                fe_ovf_valid = 1'b0;
  logic [         3:0] fe_ovf_car = '0;
  logic                acq_ovf_valid = 1'b0;
  logic [         3:0] acq_ovf_car = '0;
  logic                acq_lol_valid = 1'b0;
  logic [         3:0] acq_lol_car = '0;
  logic                fs_skip_valid = 1'b0;
  logic [         3:0] fs_skip_car = '0;
  logic                cr_skip_valid = 1'b0;
  logic [         3:0] cr_skip_car = '0;
  logic                dm_skip_valid = 1'b0;
  logic [         3:0] dm_skip_car = '0;
  logic                eq_range_valid = 1'b0;
  logic [         3:0] eq_range_car = '0;
  logic [         3:0] rf_stat_car;
  logic [        31:0] mix_stat_offset;
  logic [        20:0] tim_stat_corr;
  logic [        15:0] dm_stat_nv;
  logic                irq;

  sir_regfile u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .rf_cfg          (rf_cfg),
      .rf_gen          (rf_gen),
      .rf_restart_valid(rf_restart_valid),
      .rf_restart_car  (rf_restart_car),
      .rf_steer_en     (rf_steer_en),
      .acq_state       (acq_state),
      .cr_lock         (cr_lock),
      .fs_evt_valid    (fs_evt_valid),
      .fs_evt_car      (fs_evt_car),
      .fs_evt_gen      (fs_evt_gen),
      .fs_evt          (fs_evt),
      .hd_out_valid    (hd_out_valid),
      .hd_out_car      (hd_out_car),
      .hd_out_gen      (hd_out_gen),
      .hd_out_ok       (hd_out_ok),
      .hd_out_bits     (hd_out_bits),
      .hd_out_ncorr    (hd_out_ncorr),
      .ob_frame_valid  (ob_frame_valid),
      .ob_frame_car    (ob_frame_car),
      .ob_trunc_valid  (ob_trunc_valid),
      .ob_trunc_car    (ob_trunc_car),
      .cr_slip_valid   (cr_slip_valid),
      .cr_slip_car     (cr_slip_car),
      .fe_ovf_valid    (fe_ovf_valid),
      .fe_ovf_car      (fe_ovf_car),
      .acq_ovf_valid   (acq_ovf_valid),
      .acq_ovf_car     (acq_ovf_car),
      .acq_lol_valid   (acq_lol_valid),
      .acq_lol_car     (acq_lol_car),
      .fs_skip_valid   (fs_skip_valid),
      .fs_skip_car     (fs_skip_car),
      .cr_skip_valid   (cr_skip_valid),
      .cr_skip_car     (cr_skip_car),
      .dm_skip_valid   (dm_skip_valid),
      .dm_skip_car     (dm_skip_car),
      .eq_range_valid  (eq_range_valid),
      .eq_range_car    (eq_range_car),
      .rf_stat_car     (rf_stat_car),
      .mix_stat_offset (mix_stat_offset),
      .tim_stat_corr   (tim_stat_corr),
      .dm_stat_nv      (dm_stat_nv),
      .eq_stat_main    (3'd3),
      .irq             (irq)
  );

  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Score
  // --------------------------------------------------------------------------
  int     passed = 0;
  int     failed = 0;
  longint cycle = 0;

  function automatic void check(bit cond, string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // restart pulses
  longint pulse_cycle   [NC];
  int     pulse_count   [NC];
  int     pulse_len = 0;

  always @(posedge clk) begin
    if (rf_restart_valid) begin
      pulse_cycle[rf_restart_car] <= cycle;
      pulse_count[rf_restart_car] <= pulse_count[rf_restart_car] + 1;
      pulse_len <= pulse_len + 1;
    end else begin
      if (pulse_len > 1) check(1'b0, "restart pulse longer than one clock");
      pulse_len <= 0;
    end
  end

  // --------------------------------------------------------------------------
  // Loop state of mixer bank, timing and demapper
  // --------------------------------------------------------------------------
  // Every value changes in every clock and carries its carrier and the cycle
  // of its last update, so a snapshot shows when each value was sampled.
  // Carriers 8 to 15 have a negative rate correction.
  logic [31:0] loop_offset[NC];
  logic [20:0] loop_corr  [NC];
  logic [15:0] loop_nv    [NC];
  logic [ 3:0] stat_car_q;

  always @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      loop_offset[c] <= {c[3:0], cycle[27:0]};
      loop_corr[c]   <= {c[3:0], cycle[16:0]};
      loop_nv[c]     <= {c[3:0], cycle[11:0]};
    end
    stat_car_q      <= rf_stat_car;
    mix_stat_offset <= loop_offset[stat_car_q];
    tim_stat_corr   <= loop_corr[stat_car_q];
    dm_stat_nv      <= loop_nv[stat_car_q];
  end

  // --------------------------------------------------------------------------
  // APB master
  // --------------------------------------------------------------------------
  int event_at = -1;  // 0 setup clock, 1 first access clock
  int last_waits;
  longint access_cycle;  // cycle counter in the first access clock

  task automatic pulse_events(int car);
    fs_evt_valid   <= 1'b1;
    fs_evt_car     <= car[3:0];
    fs_evt         <= 6'b001100;
    ob_frame_valid <= 1'b1;
    ob_frame_car   <= car[3:0];
    fe_ovf_valid   <= 1'b1;
    fe_ovf_car     <= car[3:0];
    eq_range_valid <= 1'b1;
    eq_range_car   <= car[3:0];
  endtask

  task automatic clear_events();
    fs_evt_valid   <= 1'b0;
    ob_frame_valid <= 1'b0;
    fe_ovf_valid   <= 1'b0;
    eq_range_valid <= 1'b0;
  endtask

  task automatic apb(bit write, int addr, logic [31:0] wdata, logic [3:0] strb,
                     output logic [31:0] rdata, output bit err, input int ev_car = 0);
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr[11:0];
    pwdata  <= wdata;
    pstrb   <= write ? strb : 4'd0;
    pprot   <= $urandom_range(0, 7);
    if (event_at == 0) pulse_events(ev_car);
    @(negedge clk);
    penable <= 1'b1;
    access_cycle = cycle;
    if (event_at == 0) clear_events();
    if (event_at == 1) pulse_events(ev_car);
    last_waits = 0;
    @(posedge clk);
    while (!pready) begin
      if (event_at == 1 && last_waits == 0) begin
        @(negedge clk);
        clear_events();
        @(posedge clk);
      end else begin
        @(posedge clk);
      end
      last_waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    clear_events();
  endtask

  task automatic wr(int addr, logic [31:0] data, output bit err, input logic [3:0] strb = 4'hF,
                    input int ev_car = 0);
    logic [31:0] dummy;
    apb(1'b1, addr, data, strb, dummy, err, ev_car);
  endtask

  task automatic rd(int addr, output logic [31:0] data, output bit err);
    apb(1'b0, addr, 32'd0, 4'd0, data, err);
  endtask

  task automatic expect_rd(int addr, logic [31:0] want, string what);
    logic [31:0] got;
    bit err;
    rd(addr, got, err);
    check(last_waits == 2, $sformatf("%s: two wait states, saw %0d", what, last_waits));
    check(!err && got == want, $sformatf(
          "%s: read 0x%03x = 0x%08x err %0d, want 0x%08x", what, addr, got, err, want));
  endtask

  task automatic expect_wr(int addr, logic [31:0] data, bit want_err, string what,
                           input logic [3:0] strb = 4'hF, input int ev_car = 0);
    bit err;
    wr(addr, data, err, strb, ev_car);
    check(err == want_err, $sformatf("%s: write 0x%03x err %0d want %0d", what, addr, err, want_err
          ));
  endtask

  // --------------------------------------------------------------------------
  // Settings model
  // --------------------------------------------------------------------------
  logic [31:0] shadow[NC] [10];
  logic [31:0] last_refusal = '0;  // STATUS without the lock field
  logic [31:0] active[NC] [10];
  int          gen   [NC];

  function automatic logic [31:0] word0(bit en, int ratio, int credit, int spsfrac = 32);
    return {credit[7:0], spsfrac[7:0], 5'd0, ratio[7:0], 2'd0, en};
  endfunction

  // plan check weights and limits, from the specification
  localparam int RATE_LIMIT = 123361;
  localparam longint SYM_LIMIT = 631636;

  function automatic int rate_entry(int ratio);
    return (65536 + ratio - 1) / ratio;
  endfunction

  function automatic longint sym_entry(int ratio, int spsfrac);
    longint a = ((64'd1 << 20) + ratio - 1) / ratio;
    longint b = ((64'd1 << 28) + 512 + spsfrac - 1) / (512 + spsfrac);
    return (a * b + (64'd1 << 20) - 1) >> 20;
  endfunction

  // refusal reasons in STATUS bit order: rate, credit, range, symbol rate
  function automatic bit plan_ok(int car, logic [31:0] w0, output bit r_rate, output bit r_cred,
                                 output bit r_range, output bit r_sym);
    int rate = 0;
    int cred = 0;
    longint sym = 0;
    r_range = 1'b0;
    for (int c = 0; c < NC; c++) begin
      logic [31:0] w = (c == car) ? w0 : active[c][0];
      if (w[0]) begin
        int ratio = w[10:3];
        int credit = w[31:24];
        if (ratio < 2 || ratio > 128 || credit == 0) begin
          if (c == car) r_range = 1'b1;
        end
        if (ratio >= 2 && ratio <= 128) begin
          rate += rate_entry(ratio);
          sym += sym_entry(ratio, w[23:16]);
        end
        cred += credit;
      end
    end
    r_rate = rate > RATE_LIMIT;
    r_sym  = sym > SYM_LIMIT;
    r_cred = cred > 64;
    return !(r_rate || r_sym || r_cred || r_range);
  endfunction

  // symbol-rate weight of the enabled carriers other than car
  function automatic longint sym_others(int car);
    longint sym = 0;
    for (int c = 0; c < NC; c++) begin
      if (c != car && active[c][0][0]) sym += sym_entry(active[c][0][10:3], active[c][0][23:16]);
    end
    return sym;
  endfunction

  task automatic set_cfg(int car, int w, logic [31:0] value);
    bit err;
    wr(car_addr(car, C_CFG + 4 * w), value, err);
    check(!err, "settings write");
    shadow[car][w] = value & CFG_MASK[w];
  endtask

  // restart through the register, compare with the model
  task automatic restart(int car, output bit err, output int waits);
    bit r_rate, r_cred, r_range, r_sym, ok;
    int mark = pulse_count[car];
    logic [31:0] dummy;
    ok = plan_ok(car, shadow[car][0], r_rate, r_cred, r_range, r_sym);
    apb(1'b1, A_RESTART, 32'h100 | car, 4'h3, dummy, err);
    waits = last_waits;
    check(err == !ok, $sformatf("restart car %0d: pslverr %0d, model accepts %0d", car, err, ok));
    repeat (2) @(posedge clk);
    if (!ok) begin
      last_refusal = {8'd0, r_sym, r_range, r_cred, r_rate, 4'(car), 16'd0};
    end
    if (ok) begin
      for (int w = 0; w < 10; w++) active[car][w] = shadow[car][w];
      gen[car] = (gen[car] + 1) % 4;
      check(pulse_count[car] == mark + 1, $sformatf("restart car %0d: one pulse", car));
    end else begin
      sticky[car][EV_REFUSED] = 1'b1;
      int_status[EV_REFUSED]  = 1'b1;
      check(pulse_count[car] == mark, $sformatf("refused restart car %0d: no pulse", car));
    end
    for (int w = 0; w < 10; w++) begin
      check(rf_cfg[car*CFG_W+32*w+:32] == active[car][w], $sformatf(
            "rf_cfg car %0d word %0d", car, w));
    end
    check(rf_gen[2*car+:2] == gen[car][1:0], $sformatf("rf_gen car %0d", car));
  endtask

  task automatic wait_guard(int car);
    while (cycle < pulse_cycle[car] + GUARD + 2) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Counter and sticky model
  // --------------------------------------------------------------------------
  longint cnt[NC][NCNT];
  logic [6:0] sticky[NC];
  logic [6:0] int_status;

  task automatic random_events(int clocks);
    repeat (clocks) begin
      @(negedge clk);
      fs_evt_valid   <= $urandom_range(0, 3) == 0;
      fs_evt_car     <= $urandom_range(0, NC - 1);
      fs_evt         <= $urandom_range(0, 63);
      hd_out_valid   <= $urandom_range(0, 2) == 0;
      hd_out_car     <= $urandom_range(0, NC - 1);
      hd_out_ok      <= $urandom_range(0, 1);
      hd_out_ncorr   <= $urandom_range(0, 3);
      ob_frame_valid <= $urandom_range(0, 3) == 0;
      ob_frame_car   <= $urandom_range(0, NC - 1);
      ob_trunc_valid <= $urandom_range(0, 5) == 0;
      ob_trunc_car   <= $urandom_range(0, NC - 1);
      cr_slip_valid  <= $urandom_range(0, 5) == 0;
      cr_slip_car    <= $urandom_range(0, NC - 1);
      fe_ovf_valid   <= $urandom_range(0, 3) == 0;
      fe_ovf_car     <= $urandom_range(0, 3);
      acq_ovf_valid  <= $urandom_range(0, 3) == 0;
      acq_ovf_car    <= $urandom_range(0, 3);
      acq_lol_valid  <= $urandom_range(0, 7) == 0;
      acq_lol_car    <= $urandom_range(0, NC - 1);
      fs_skip_valid  <= $urandom_range(0, 2) == 0;
      fs_skip_car    <= $urandom_range(0, 3);
      cr_skip_valid  <= $urandom_range(0, 2) == 0;
      cr_skip_car    <= $urandom_range(0, 3);
      dm_skip_valid  <= $urandom_range(0, 2) == 0;
      dm_skip_car    <= $urandom_range(0, 3);
      eq_range_valid <= $urandom_range(0, 2) == 0;
      eq_range_car   <= $urandom_range(0, 3);
      hd_out_bits    <= $urandom();
    end
    @(negedge clk);
    fs_evt_valid   <= 1'b0;
    hd_out_valid   <= 1'b0;
    ob_frame_valid <= 1'b0;
    ob_trunc_valid <= 1'b0;
    cr_slip_valid  <= 1'b0;
    fe_ovf_valid   <= 1'b0;
    acq_ovf_valid  <= 1'b0;
    acq_lol_valid  <= 1'b0;
    fs_skip_valid  <= 1'b0;
    cr_skip_valid  <= 1'b0;
    dm_skip_valid  <= 1'b0;
    eq_range_valid <= 1'b0;
  endtask

  // model update from the port values of each clock
  always @(posedge clk) begin
    if (rst_n) begin
      if (fs_evt_valid && fs_evt[2]) begin
        cnt[fs_evt_car][N_HDR_FAIL]++;
        sticky[fs_evt_car][EV_HDR_FAIL] = 1'b1;
        int_status[EV_HDR_FAIL] = 1'b1;
      end
      if (fs_evt_valid && fs_evt[3]) begin
        cnt[fs_evt_car][N_SOF_MISS]++;
        sticky[fs_evt_car][EV_SOF_MISS] = 1'b1;
        int_status[EV_SOF_MISS] = 1'b1;
      end
      if (hd_out_valid && hd_out_ok && hd_out_bits[17:16] != 2'd3)
        cnt[hd_out_car][N_HDR_CORR] += hd_out_ncorr;
      if (ob_frame_valid) cnt[ob_frame_car][N_FRAMES]++;
      if (ob_trunc_valid) begin
        cnt[ob_trunc_car][N_TRUNC]++;
        sticky[ob_trunc_car][EV_TRUNC] = 1'b1;
        int_status[EV_TRUNC] = 1'b1;
      end
      if (cr_slip_valid) begin
        cnt[cr_slip_car][N_SLIP]++;
        sticky[cr_slip_car][EV_SLIP] = 1'b1;
        int_status[EV_SLIP] = 1'b1;
      end
      if (fe_ovf_valid) begin
        cnt[fe_ovf_car][N_OVF]++;
        sticky[fe_ovf_car][EV_OVF] = 1'b1;
        int_status[EV_OVF] = 1'b1;
      end
      if (acq_ovf_valid) begin
        cnt[acq_ovf_car][N_OVF]++;
        sticky[acq_ovf_car][EV_OVF] = 1'b1;
        int_status[EV_OVF] = 1'b1;
      end
      if (acq_lol_valid) begin
        sticky[acq_lol_car][EV_LOL] = 1'b1;
        int_status[EV_LOL] = 1'b1;
      end
      if (fs_skip_valid) cnt[fs_skip_car][N_SKIP]++;
      if (cr_skip_valid) cnt[cr_skip_car][N_SKIP]++;
      if (dm_skip_valid) cnt[dm_skip_car][N_SKIP]++;
      if (eq_range_valid) cnt[eq_range_car][N_EQ_RANGE]++;
    end
  end

  task automatic check_counters(string what);
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < 8; i++) begin
        expect_rd(car_addr(c, C_CNT + 4 * i),
                  cnt[c][i] > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : cnt[c][i][31:0], $sformatf(
                  "%s car %0d counter %0d", what, c, i));
      end
      expect_rd(car_addr(c, C_EQ_RANGE), cnt[c][N_EQ_RANGE] > 64'hFFFF_FFFF ? 32'hFFFF_FFFF :
                cnt[c][N_EQ_RANGE][31:0], $sformatf("%s car %0d EQ_RANGE", what, c));
      expect_rd(car_addr(c, C_STICKY), {25'd0, sticky[c]}, $sformatf("%s car %0d sticky", what, c));
    end
    expect_rd(A_INT_STATUS, {25'd0, int_status}, $sformatf("%s interrupt status", what));
  endtask

  task automatic model_reset();
    for (int c = 0; c < NC; c++) begin
      for (int w = 0; w < 10; w++) begin
        shadow[c][w] = (w == 4) ? CFG4_RESET : '0;
        active[c][w] = (w == 4) ? CFG4_RESET : '0;
      end
      gen[c] = 0;
      for (int i = 0; i < NCNT; i++) cnt[c][i] = 0;
      sticky[c] = '0;
      pulse_cycle[c] = -GUARD;
    end
    int_status = '0;
    last_refusal = '0;
  endtask

  task automatic check_reset_values(string what);
    expect_rd(A_ID, 32'h5344_0100, {what, " ID"});
    expect_rd(A_CTRL, 32'h1, {what, " CTRL"});
    expect_rd(A_STATUS, 32'h0, {what, " STATUS"});
    expect_rd(A_GEN, 32'h0, {what, " GEN"});
    expect_rd(A_INT_STATUS, 32'h0, {what, " INT_STATUS"});
    expect_rd(A_INT_ENABLE, 32'h0, {what, " INT_ENABLE"});
    expect_rd(A_RESTART, 32'h0, {what, " RESTART"});
    for (int c = 0; c < NC; c++) begin
      for (int w = 0; w < 10; w++) begin
        expect_rd(car_addr(c, C_CFG + 4 * w), (w == 4) ? CFG4_RESET : 32'h0, {what, " CFG"});
        expect_rd(car_addr(c, C_ACT + 4 * w), (w == 4) ? CFG4_RESET : 32'h0, {what, " ACT"});
      end
      expect_rd(car_addr(c, C_CSTATUS), 32'h0, {what, " CSTATUS"});
      expect_rd(car_addr(c, C_STICKY), 32'h0, {what, " STICKY"});
      for (int i = 0; i < 8; i++) expect_rd(car_addr(c, C_CNT + 4 * i), 32'h0, {what, " CNT"});
      expect_rd(car_addr(c, C_EQ_RANGE), 32'h0, {what, " EQ_RANGE"});
      expect_rd(loop_addr(c, L_RATE_CORR), 32'h0, {what, " RATE_CORR"});
      expect_rd(loop_addr(c, L_NOISE_VAR), NOISE_VAR_RESET, {what, " NOISE_VAR"});
      expect_rd(loop_addr(c, L_HDR_STATUS), 32'h0, {what, " HDR_STATUS"});
    end
    for (int c = 0; c < NC; c++) begin
      check(rf_cfg[c*CFG_W+:CFG_W] == {192'd0, CFG4_RESET, 128'd0}, {what, " rf_cfg"});
    end
    check(rf_gen == '0 && rf_steer_en && !irq, {what, " outputs"});
  endtask

  // --------------------------------------------------------------------------
  // Loop status snapshot
  // --------------------------------------------------------------------------
  // The snapshot holds the values at the end of the third access clock, the
  // update made in that clock included.
  logic [20:0] snap_corr[NC];
  logic [15:0] snap_nv  [NC];

  task automatic snap_model_reset();
    for (int c = 0; c < NC; c++) begin
      snap_corr[c] = '0;
      snap_nv[c]   = 16'(NOISE_VAR_RESET);
    end
  endtask

  task automatic take_snapshot(int car, string what);
    logic [31:0] got;
    logic [31:0] want;
    bit err;
    longint sampled;
    rd(loop_addr(car, L_FREQ_OFFSET), got, err);
    sampled = access_cycle + 2;
    want = {car[3:0], sampled[27:0]};
    check(last_waits == SNAP_WAITS, $sformatf("%s: FREQ_OFFSET wait states %0d", what, last_waits));
    check(!err && got == want, $sformatf(
          "%s: FREQ_OFFSET car %0d = 0x%08x, want 0x%08x", what, car, got, want));
    snap_corr[car] = {car[3:0], sampled[16:0]};
    snap_nv[car]   = {car[3:0], sampled[11:0]};
  endtask

  task automatic check_snapshots(string what);
    for (int c = 0; c < NC; c++) begin
      expect_rd(loop_addr(c, L_RATE_CORR), {{11{snap_corr[c][20]}}, snap_corr[c]}, $sformatf(
                "%s: RATE_CORR car %0d", what, c));
      expect_rd(loop_addr(c, L_NOISE_VAR), {16'd0, snap_nv[c]}, $sformatf(
                "%s: NOISE_VAR car %0d", what, c));
    end
  endtask

  // --------------------------------------------------------------------------
  // Header status
  // --------------------------------------------------------------------------
  // Expected words follow the field layout of the interface specification.
  function automatic logic [31:0] hdr_word(bit confirmed, bit pending, int result, int ncorr,
                                           logic [17:0] bits);
    return {8'd0, confirmed, pending, result[1:0], ncorr[1:0], bits};
  endfunction

  task automatic hd_result(int car, int g, bit ok, logic [17:0] bits, int ncorr);
    @(negedge clk);
    hd_out_valid <= 1'b1;
    hd_out_car   <= car[3:0];
    hd_out_gen   <= g[1:0];
    hd_out_ok    <= ok;
    hd_out_bits  <= bits;
    hd_out_ncorr <= ncorr[1:0];
    @(negedge clk);
    hd_out_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // The state machine shows the state that an event leads to in the next clock.
  task automatic header_event(int car, int g, logic [5:0] flags, logic [2:0] state_from,
                              logic [2:0] state_to);
    @(negedge clk);
    acq_state[3*car+:3] = state_from;
    fs_evt_valid <= 1'b1;
    fs_evt_car   <= car[3:0];
    fs_evt_gen   <= g[1:0];
    fs_evt       <= flags;
    @(negedge clk);
    fs_evt_valid <= 1'b0;
    acq_state[3*car+:3] = state_to;
    repeat (3) @(posedge clk);
  endtask

  // a snapshot, then HDR_STATUS of that snapshot
  task automatic expect_hdr(int car, logic [31:0] want, string what);
    take_snapshot(car, what);
    expect_rd(loop_addr(car, L_HDR_STATUS), want, {what, ": HDR_STATUS"});
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    logic [31:0] data;
    bit err;
    int waits;
    int seed;
    int unmapped[6] = '{'h01C, 'h020, 'h07C, 'h080, 'h400, 'h7FC};
    int bad_values[3] = '{1, 129, 0};
    seed = 20260502;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    #1 rst_n = 1'b0;
    model_reset();
    snap_model_reset();

    // ---- reset: PREADY stays low while held, access in the first clock after
    psel <= 1'b1;
    penable <= 1'b0;
    paddr <= A_ID;
    repeat (2) @(negedge clk);
    penable <= 1'b1;
    repeat (5) begin
      @(posedge clk);
      check(!pready, "PREADY low in reset");
    end
    // the access phase stays up across the release and completes
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    check(prdata == 32'h5344_0100 && !pslverr, "access in the first clock after reset");
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    check_reset_values("reset");

    // ---- every settings word, with byte strobes
    for (int c = 0; c < NC; c++) begin
      for (int w = 0; w < 10; w++) begin
        set_cfg(c, w, $urandom());
      end
    end
    for (int c = 0; c < NC; c++) begin
      for (int w = 0; w < 10; w++) begin
        logic [31:0] v;
        logic [ 3:0] s;
        logic [31:0] m;
        v = $urandom();
        s = $urandom_range(0, 15);
        m = {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}} & CFG_MASK[w];
        expect_wr(car_addr(c, C_CFG + 4 * w), v, 1'b0, "strobed settings write", s);
        shadow[c][w] = (shadow[c][w] & ~m) | (v & m);
      end
    end
    for (int c = 0; c < NC; c++) begin
      for (int w = 0; w < 10; w++) begin
        expect_rd(car_addr(c, C_CFG + 4 * w), shadow[c][w], $sformatf(
                  "shadow car %0d word %0d", c, w));
        expect_rd(car_addr(c, C_ACT + 4 * w), active[c][w], "active untouched by shadow writes");
      end
    end

    // ---- read-only and unmapped addresses
    expect_wr(A_ID, 32'hFFFF_FFFF, 1'b1, "ID is read-only");
    expect_wr(A_STATUS, 32'hFFFF_FFFF, 1'b1, "STATUS is read-only");
    expect_wr(A_GEN, 32'hFFFF_FFFF, 1'b1, "GEN is read-only");
    expect_wr(car_addr(3, C_ACT), 32'hFFFF_FFFF, 1'b1, "ACT is read-only");
    expect_wr(car_addr(3, C_CSTATUS), 32'hFFFF_FFFF, 1'b1, "CSTATUS is read-only");
    expect_wr(car_addr(3, C_CNT + 8), 32'hFFFF_FFFF, 1'b1, "counter is read-only");
    expect_rd(A_ID, 32'h5344_0100, "ID after write attempt");
    expect_rd(car_addr(3, C_ACT), 32'h0, "ACT after write attempt");
    foreach (unmapped[i]) begin
      rd(unmapped[i], data, err);
      check(err, $sformatf("unmapped read 0x%03x", unmapped[i]));
      expect_wr(unmapped[i], 32'h1, 1'b1, "unmapped write");
    end
    expect_wr(car_addr(7, C_EQ_RANGE), 32'h1, 1'b1, "EQ_RANGE is read-only");
    expect_rd(car_addr(7, C_EQ_RANGE), 32'h0, "EQ_RANGE after write attempt");
    // byte address bits are ignored
    expect_rd(A_ID + 2, 32'h5344_0100, "PADDR[1:0] ignored");
    expect_rd(car_addr(7, C_CNT_CLR), 32'h0, "CNT_CLR reads zero");

    // ---- loop status: one coherent snapshot per carrier, later reads hold it
    for (int n = 0; n < 2 * NC; n++) begin
      int c;
      c = $urandom_range(0, NC - 1);
      take_snapshot(c, "random order");
      repeat ($urandom_range(0, 40)) @(posedge clk);
      check_snapshots("after a snapshot");
    end
    for (int c = 0; c < NC; c++) take_snapshot(c, "every carrier");
    repeat (100) @(posedge clk);
    check_snapshots("100 clocks later");
    // back to back: the second read of one carrier replaces its snapshot
    take_snapshot(6, "first of two");
    take_snapshot(6, "second of two");
    check_snapshots("back to back");
    // read-only block and its unmapped words
    expect_wr(loop_addr(2, L_FREQ_OFFSET), 32'hFFFF_FFFF, 1'b1, "FREQ_OFFSET is read-only");
    expect_wr(loop_addr(2, L_RATE_CORR), 32'hFFFF_FFFF, 1'b1, "RATE_CORR is read-only");
    expect_wr(loop_addr(2, L_NOISE_VAR), 32'hFFFF_FFFF, 1'b1, "NOISE_VAR is read-only");
    expect_wr(loop_addr(2, L_HDR_STATUS), 32'hFFFF_FFFF, 1'b1, "HDR_STATUS is read-only");
    check_snapshots("after writes to the loop block");
    begin
      int loop_unmapped[7] = '{'h0FC, 'h114, 'h118, 'h11C, 'h2FC, 'h300, 'h304};
      foreach (loop_unmapped[i]) begin
        rd(loop_unmapped[i], data, err);
        check(err && data == 32'h0, $sformatf("unmapped read 0x%03x", loop_unmapped[i]));
      end
      // the equalizer input is tied to the centre tap
      expect_wr(loop_addr(9, L_EQ_MAIN), 32'hFFFF_FFFF, 1'b1, "EQ_MAIN is read-only");
      for (int c = 0; c < NC; c++) expect_rd(loop_addr(c, L_EQ_MAIN), 32'h3, "EQ_MAIN");
    end

    // ---- control and steering
    expect_wr(A_CTRL, 32'h0, 1'b0, "CTRL write");
    check(!rf_steer_en, "steering disabled");
    expect_wr(A_CTRL, 32'h1, 1'b0, "CTRL write", 4'h2);
    check(!rf_steer_en, "CTRL byte 0 not strobed");
    expect_wr(A_CTRL, 32'h1, 1'b0, "CTRL write");
    check(rf_steer_en, "steering enabled");

    // ---- restart register: no GO without its strobe
    expect_wr(A_RESTART, 32'h105, 1'b0, "RESTART without GO strobe", 4'h1);
    expect_rd(A_RESTART, 32'h5, "RESTART carrier reads back");
    check(pulse_count[5] == 0, "no restart without the GO strobe");

    // ---- sample-rate rule: 300 MS/s, then one carrier at R = 2 takes it to
    // exactly 400 MS/s, which weighs 123368. Below 3 samples per symbol no
    // plan passes the symbol-rate rule and fails this one, so both bits are set.
    for (int c = 0; c < NC; c++) begin
      set_cfg(c, 0, word0(1, c < 2 ? 2 : 34, 4, 255));
      restart(c, err, waits);
      check(!err, $sformatf("plan at 300 MS/s, carrier %0d", c));
    end
    expect_rd(A_GEN, 32'h5555_5555, "GEN after one restart each");
    for (int c = 0; c < NC; c++) begin
      for (int w = 0; w < 10; w++) begin
        expect_rd(car_addr(c, C_ACT + 4 * w), active[c][w], "active read back");
      end
    end
    expect_wr(A_INT_ENABLE, 32'h1, 1'b0, "enable plan interrupt");
    set_cfg(9, 0, word0(1, 2, 4, 0));
    restart(9, err, waits);
    check(err, "plan at 400 MS/s and 151 Msym/s refused");
    expect_rd(A_STATUS, (32'd1 << 23) | (32'd1 << 20) | (32'd9 << 16),
              "STATUS after sample-rate and symbol-rate refusal");
    expect_rd(A_GEN, 32'h5555_5555, "generation unchanged by a refusal");
    repeat (3) @(posedge clk);
    check(irq, "interrupt on refusal");
    expect_wr(A_INT_STATUS, 32'h1, 1'b0, "clear refusal interrupt");
    int_status[EV_REFUSED] = 1'b0;
    repeat (3) @(posedge clk);
    check(!irq, "interrupt cleared");

    // ---- symbol-rate rule: exactly 128 Msym/s, two carriers at 50 Msym/s
    // (R = 2, SPSFRAC 32) and fourteen at 2 Msym/s (R = 50), weighs 631628.
    // The slow carriers go first, so every step stays within the rules.
    for (int n = 0; n < NC; n++) begin
      int c;
      c = (n + 2) % NC;
      wait_guard(c);
      set_cfg(c, 0, word0(1, c < 2 ? 2 : 50, 4, 32));
      restart(c, err, waits);
      check(!err, $sformatf("plan at 128 Msym/s, carrier %0d", c));
    end
    expect_rd(A_GEN, 32'hAAAA_AAAA, "GEN after two restarts each");
    check(sym_others(-1) == 631628, $sformatf("plan weight %0d", sym_others(-1)));

    // just above: one slow carrier from R = 50 to R = 49 (128.04 Msym/s)
    wait_guard(9);
    set_cfg(9, 0, word0(1, 49, 4, 32));
    restart(9, err, waits);
    check(err, "plan above 128 Msym/s refused");
    expect_rd(A_STATUS, (32'd1 << 23) | (32'd9 << 16), "STATUS after symbol-rate refusal");
    expect_rd(A_GEN, 32'hAAAA_AAAA, "generation unchanged by a symbol-rate refusal");
    expect_rd(car_addr(9, C_ACT), word0(1, 50, 4, 32), "active set unchanged by the refusal");
    repeat (3) @(posedge clk);
    check(irq, "interrupt on symbol-rate refusal");
    expect_wr(A_INT_STATUS, 32'h1, 1'b0, "clear refusal interrupt");
    int_status[EV_REFUSED] = 1'b0;

    // a third carrier at 50 Msym/s: 374 MS/s passes the sample-rate rule,
    // 176 Msym/s is refused by the symbol-rate rule alone
    set_cfg(9, 0, word0(1, 2, 4, 32));
    restart(9, err, waits);
    check(err, "third carrier at 50 Msym/s refused");
    expect_rd(A_STATUS, (32'd1 << 23) | (32'd9 << 16), "STATUS after the third fast carrier");

    // credits one page over the buffer
    set_cfg(9, 0, word0(1, 50, 5, 32));
    restart(9, err, waits);
    check(err, "credit sum 65 refused");
    expect_rd(A_STATUS, (32'd1 << 21) | (32'd9 << 16), "STATUS after credit refusal");

    // range: R = 1, R = 129, credit 0
    foreach (bad_values[i]) begin
      int v;
      v = bad_values[i];
      set_cfg(12, 0, (v == 0) ? word0(1, 50, 0, 32) : word0(1, v, 4, 32));
      restart(12, err, waits);
      check(err, $sformatf("out of range value %0d refused", v));
    end
    expect_rd(A_STATUS, (32'd1 << 22) | (32'd12 << 16), "STATUS after range refusal");

    // a disabled carrier is never out of range
    set_cfg(12, 0, word0(0, 0, 0, 0));
    wait_guard(12);
    restart(12, err, waits);
    check(!err, "disabled carrier accepted");
    expect_rd(car_addr(12, C_ACT), 32'h0, "carrier 12 disabled");

    // ---- guard: a second restart of one carrier waits, another does not
    set_cfg(12, 0, word0(1, 50, 4, 32));
    restart(12, err, waits);
    check(!err && waits >= GUARD - 40, $sformatf("restart held by the guard (%0d waits)", waits));
    check(pulse_cycle[12] > 0, "guard pulse seen");
    begin
      longint first;
      first = pulse_cycle[12];
      restart(12, err, waits);
      check(pulse_cycle[12] - first >= GUARD, $sformatf(
            "pulses %0d clocks apart", pulse_cycle[12] - first));
      check(waits <= GUARD + 20, "hold ends with the guard");
      wait_guard(4);
      restart(4, err, waits);
      check(waits == 8, $sformatf("unheld restart takes eight wait states, saw %0d", waits));
    end
    // generation wraps
    for (int n = 0; n < 3; n++) begin
      wait_guard(4);
      restart(4, err, waits);
    end
    expect_rd(car_addr(4, C_CSTATUS), {25'd0, 1'b1, 2'(gen[4]), 4'd0}, "CSTATUS gen and guard");

    // ---- status inputs, once every guard has run out
    repeat (GUARD + 10) @(posedge clk);
    acq_state = $urandom();
    cr_lock   = $urandom();
    for (int c = 0; c < NC; c++) begin
      expect_rd(car_addr(c, C_CSTATUS), {25'd0, 1'b0, 2'(gen[c]), cr_lock[c], acq_state[3*c+:3]},
                $sformatf("CSTATUS car %0d", c));
    end
    expect_rd(A_STATUS, last_refusal | {16'd0, cr_lock}, "STATUS lock field");

    // ---- header status of one carrier, the others untouched
    begin
      int k;
      int g;
      logic [17:0] b_search;
      logic [17:0] b_confirm;
      logic [17:0] b_track;
      logic [17:0] b_reserved;
      logic [31:0] held;
      logic [31:0] corr_before;
      k = 10;
      g = gen[k];
      b_search = 18'h1_2A5C;  // QPSK
      b_confirm = 18'h1_2A5D;
      b_track = 18'h2_0F0F;  // 8PSK
      b_reserved = 18'h3_1234;
      acq_state[3*k+:3] = S_SEARCH;
      for (int c = 0; c < NC; c++) expect_hdr(c, 32'h0, "no header since reset");

      // decoded in search: pending until the confirming SOF
      hd_result(k, g, 1'b1, b_search, 2);
      expect_hdr(k, 32'h0, "decoder result before its event");
      header_event(k, g, F_HDR_OK, S_SEARCH, S_ACQUIRE);
      expect_hdr(k, hdr_word(0, 1, R_DECODED, 2, b_search), "header found in search");
      header_event(k, g, F_SOF, S_ACQUIRE, S_ACQUIRE);
      expect_hdr(k, hdr_word(0, 0, R_DECODED, 2, b_search), "after the confirming SOF");
      hd_result(k, g, 1'b1, b_confirm, 1);
      header_event(k, g, F_HDR_OK, S_ACQUIRE, S_FRAMELOCK);
      expect_hdr(k, hdr_word(1, 0, R_DECODED, 1, b_confirm), "header of the confirming frame");

      // confirmed in track, hold and reacquire
      hd_result(k, g, 1'b1, b_track, 0);
      header_event(k, g, F_HDR_OK, S_TRACK, S_TRACK);
      expect_hdr(k, hdr_word(1, 0, R_DECODED, 0, b_track), "header in track");
      hd_result(k, g, 1'b1, b_search, 3);
      header_event(k, g, F_HDR_OK, S_TRACK, S_HOLD);
      expect_hdr(k, hdr_word(1, 0, R_DECODED, 3, b_search), "header into hold");
      hd_result(k, g, 1'b1, b_confirm, 2);
      header_event(k, g, F_HDR_OK, S_REACQ, S_FRAMELOCK);
      expect_hdr(k, hdr_word(1, 0, R_DECODED, 2, b_confirm), "header in reacquire");

      // decoder failure, reserved modulation, header-wait timeout
      hd_result(k, g, 1'b0, b_track, 3);
      header_event(k, g, F_HDR_FAIL, S_FRAMELOCK, S_FRAMELOCK);
      expect_hdr(k, hdr_word(0, 0, R_FAILED, 0, 18'd0), "failed header");
      rd(car_addr(k, C_CNT + 4 * N_HDR_CORR), corr_before, err);
      hd_result(k, g, 1'b1, b_reserved, 1);
      header_event(k, g, F_HDR_FAIL, S_FRAMELOCK, S_FRAMELOCK);
      expect_hdr(k, hdr_word(0, 0, R_RESERVED, 1, b_reserved), "reserved modulation");
      expect_rd(car_addr(k, C_CNT + 4 * N_HDR_CORR), corr_before,
                "reserved modulation adds nothing to HDR_CORR");
      repeat (40) @(posedge clk);
      header_event(k, g, F_HDR_FAIL, S_FRAMELOCK, S_FRAMELOCK);
      expect_hdr(k, hdr_word(0, 0, R_FAILED, 0, 18'd0), "header-wait timeout");

      // stale generation: neither a result nor an event is taken
      hd_result(k, (g + 3) % 4, 1'b1, b_track, 1);
      header_event(k, (g + 3) % 4, F_HDR_OK, S_FRAMELOCK, S_FRAMELOCK);
      expect_hdr(k, hdr_word(0, 0, R_FAILED, 0, 18'd0), "stale result and event dropped");
      hd_result(k, (g + 1) % 4, 1'b1, b_track, 1);
      hd_result(k, g, 1'b1, b_search, 2);
      hd_result(k, (g + 2) % 4, 1'b1, b_track, 1);
      header_event(k, (g + 1) % 4, F_HDR_FAIL, S_FRAMELOCK, S_FRAMELOCK);
      expect_hdr(k, hdr_word(0, 0, R_FAILED, 0, 18'd0), "stale failure dropped");
      header_event(k, g, F_HDR_OK, S_FRAMELOCK, S_TRACK);
      expect_hdr(k, hdr_word(1, 0, R_DECODED, 2, b_search), "live result between stale ones");

      // pending header whose window passes, then a replacement
      hd_result(k, g, 1'b1, b_search, 0);
      header_event(k, g, F_HDR_OK, S_SEARCH, S_ACQUIRE);
      expect_hdr(k, hdr_word(0, 1, R_DECODED, 0, b_search), "pending again");
      hd_result(k, g, 1'b1, b_confirm, 3);
      header_event(k, g, F_HDR_OK, S_ACQUIRE, S_ACQUIRE);
      expect_hdr(k, hdr_word(0, 1, R_DECODED, 3, b_confirm), "replacement stays pending");
      hd_result(k, g, 1'b0, b_track, 0);
      header_event(k, g, F_HDR_FAIL, S_ACQUIRE, S_ACQUIRE);
      expect_hdr(k, hdr_word(0, 0, R_FAILED, 0, 18'd0), "failed later detection");
      hd_result(k, g, 1'b1, b_search, 1);
      header_event(k, g, F_HDR_OK, S_ACQUIRE, S_ACQUIRE);
      header_event(k, g, 6'b010000, S_ACQUIRE, S_SEARCH);
      expect_hdr(k, hdr_word(0, 0, R_DECODED, 1, b_search), "window passed, back in search");

      // an SOF merged with a header result in acquire confirms the pending header
      hd_result(k, g, 1'b1, b_track, 2);
      header_event(k, g, F_HDR_OK | F_SOF, S_SEARCH, S_ACQUIRE);
      expect_hdr(k, hdr_word(0, 1, R_DECODED, 2, b_track), "SOF and header in search");
      hd_result(k, g, 1'b1, b_confirm, 0);
      header_event(k, g, F_HDR_OK | F_SOF, S_ACQUIRE, S_ACQUIRE);
      expect_hdr(k, hdr_word(0, 0, R_DECODED, 0, b_confirm), "SOF and header in acquire");
      // a header whose event also returns the carrier to search
      hd_result(k, g, 1'b1, b_search, 1);
      header_event(k, g, F_HDR_OK, S_ACQUIRE, S_SEARCH);
      expect_hdr(k, hdr_word(0, 0, R_DECODED, 1, b_search), "header meeting a fall to search");

      // a result waits for its own event while another carrier's passes
      hd_result(k, g, 1'b1, b_track, 3);
      hd_result(11, gen[11], 1'b1, b_reserved, 2);
      header_event(11, gen[11], F_HDR_FAIL, S_TRACK, S_TRACK);
      header_event(k, g, F_HDR_OK, S_TRACK, S_TRACK);
      expect_hdr(k, hdr_word(1, 0, R_DECODED, 3, b_track), "interleaved results, carrier 10");
      expect_hdr(11, hdr_word(0, 0, R_RESERVED, 2, b_reserved), "interleaved results, carrier 11");

      // the snapshot holds until the next FREQ_OFFSET read
      held = hdr_word(1, 0, R_DECODED, 3, b_track);
      hd_result(k, g, 1'b0, b_search, 0);
      header_event(k, g, F_HDR_FAIL, S_TRACK, S_TRACK);
      expect_rd(loop_addr(k, L_HDR_STATUS), held, "HDR_STATUS holds its snapshot");
      expect_hdr(k, hdr_word(0, 0, R_FAILED, 0, 18'd0), "new snapshot");

      // a restart clears the status and the result latch, not the snapshot
      hd_result(k, g, 1'b1, b_confirm, 1);
      header_event(k, g, F_HDR_OK, S_TRACK, S_TRACK);
      expect_hdr(k, hdr_word(1, 0, R_DECODED, 1, b_confirm), "before the restart");
      set_cfg(k, 0, active[k][0]);
      wait_guard(k);
      hd_result(k, g, 1'b1, b_reserved, 2);
      restart(k, err, waits);
      check(!err, "restart of carrier 10");
      acq_state[3*k+:3] = S_SEARCH;
      header_event(k, gen[k], F_HDR_FAIL, S_SEARCH, S_SEARCH);
      expect_rd(loop_addr(k, L_HDR_STATUS), hdr_word(1, 0, R_DECODED, 1, b_confirm),
                "snapshot kept by the restart");
      expect_hdr(k, hdr_word(0, 0, R_FAILED, 0, 18'd0), "result latch cleared by the restart");
      hd_result(k, gen[k], 1'b1, b_search, 2);
      wait_guard(k);
      restart(k, err, waits);
      check(!err, "second restart of carrier 10");
      header_event(k, g, F_HDR_OK, S_SEARCH, S_ACQUIRE);
      expect_hdr(k, 32'h0, "status cleared by the restart, old generation dropped");
      g = gen[k];

      // a failure long after a result that saw no event of its own
      hd_result(k, g, 1'b1, b_reserved, 1);
      repeat (40) @(posedge clk);
      header_event(k, g, F_HDR_FAIL, S_SEARCH, S_SEARCH);
      expect_hdr(k, hdr_word(0, 0, R_FAILED, 0, 18'd0), "failure without a result of its own");
      // A header update that takes effect at the edge ending the third access
      // clock is in the snapshot, one at the next edge is not. The status
      // follows an event at the second edge after it is presented.
      for (int late = 0; late < 2; late++) begin
        hd_result(k, g, 1'b1, b_track, 1);
        header_event(k, g, F_HDR_OK, S_TRACK, S_TRACK);
        fork
          take_snapshot(k, "snapshot meeting a header event");
          begin
            @(posedge penable);
            repeat (1 + late) @(negedge clk);
            fs_evt_valid <= 1'b1;
            fs_evt_car   <= k[3:0];
            fs_evt_gen   <= g[1:0];
            fs_evt       <= F_HDR_FAIL;
            @(negedge clk);
            fs_evt_valid <= 1'b0;
          end
        join
        expect_rd(loop_addr(k, L_HDR_STATUS), late ? hdr_word(1, 0, R_DECODED, 1, b_track) :
                  hdr_word(0, 0, R_FAILED, 0, 18'd0), $sformatf(
                  "event in access clock %0d against the snapshot", 2 + late));
      end
      expect_hdr(k, hdr_word(0, 0, R_FAILED, 0, 18'd0), "late event in the next snapshot");

      for (int c = 0; c < NC; c++) begin
        if (c != 10 && c != 11) expect_hdr(c, 32'h0, "other carriers untouched");
      end
    end

    // ---- counters, sticky bits and interrupt under random events
    expect_wr(A_INT_ENABLE, 32'h7F, 1'b0, "enable all interrupts");
    random_events(3000);
    repeat (3) @(posedge clk);
    check_counters("random events");
    check(irq == |int_status, "irq level");

    // clear vs increment: events in the setup clock are cleared, from the
    // first access clock on they count after the clear
    for (int c = 0; c < 3; c++) begin
      event_at = 0;
      expect_wr(car_addr(c, C_CNT_CLR), 32'h1FF, 1'b0, "counter clear, event in setup clock",
                4'hF, c);
      event_at = -1;
      for (int i = 0; i < NCNT; i++) cnt[c][i] = 0;
      check_counters("clear after setup-clock event");
      event_at = 1;
      expect_wr(car_addr(c, C_CNT_CLR), 32'h1FF, 1'b0, "counter clear, event in access clock",
                4'hF, c);
      event_at = -1;
      for (int i = 0; i < NCNT; i++) cnt[c][i] = 0;
      cnt[c][N_EQ_RANGE] = 1;
      cnt[c][N_HDR_FAIL] = 1;
      cnt[c][N_SOF_MISS] = 1;
      cnt[c][N_FRAMES] = 1;
      cnt[c][N_OVF] = 1;
      check_counters("clear with access-clock event");
    end

    // partial clear by mask and strobe
    expect_wr(car_addr(5, C_CNT_CLR), 32'h41, 1'b0, "clear two counters");
    cnt[5][0] = 0;
    cnt[5][6] = 0;
    expect_wr(car_addr(6, C_CNT_CLR), 32'hFF, 1'b0, "clear without strobe", 4'hE);
    // EQ_RANGE has its clear bit in byte 1
    expect_wr(car_addr(7, C_CNT_CLR), 32'h1FF, 1'b0, "clear of byte 0 only", 4'h1);
    for (int i = 0; i < 8; i++) cnt[7][i] = 0;
    expect_wr(car_addr(8, C_CNT_CLR), 32'h1FF, 1'b0, "clear of EQ_RANGE only", 4'h2);
    cnt[8][N_EQ_RANGE] = 0;
    check_counters("partial clear");

    // W1C vs set: a new set wins
    event_at = 1;
    expect_wr(car_addr(8, C_STICKY), 32'h7F, 1'b0, "sticky clear with a set", 4'hF, 8);
    event_at = -1;
    sticky[8] = 7'd0;
    sticky[8][EV_HDR_FAIL] = 1'b1;
    sticky[8][EV_SOF_MISS] = 1'b1;
    sticky[8][EV_OVF] = 1'b1;
    check_counters("sticky set wins");
    event_at = 1;
    expect_wr(A_INT_STATUS, 32'h7F, 1'b0, "interrupt clear with a set", 4'hF, 8);
    event_at = -1;
    int_status = 7'd0;
    int_status[EV_HDR_FAIL] = 1'b1;
    int_status[EV_SOF_MISS] = 1'b1;
    int_status[EV_OVF] = 1'b1;
    expect_rd(A_INT_STATUS, {25'd0, int_status}, "interrupt set wins");
    for (int c = 0; c < NC; c++) begin
      expect_wr(car_addr(c, C_STICKY), 32'h7F, 1'b0, "sticky clear");
      sticky[c] = '0;
    end
    expect_wr(A_INT_STATUS, 32'h7F, 1'b0, "interrupt clear");
    int_status = '0;
    repeat (3) @(posedge clk);
    check(!irq, "irq low after clear");
    check_counters("after clears");

    // saturation: preload a counter near the top
    u_dut.u_stats.g_car[2].g_cnt[7].count_q = 32'hFFFF_FFFE;
    cnt[2][7] = 64'hFFFF_FFFE;
    @(negedge clk);
    fs_skip_valid <= 1'b1;
    fs_skip_car   <= 4'd2;
    cr_skip_valid <= 1'b1;
    cr_skip_car   <= 4'd2;
    dm_skip_valid <= 1'b1;
    dm_skip_car   <= 4'd2;
    @(negedge clk);
    fs_skip_valid <= 1'b0;
    cr_skip_valid <= 1'b0;
    dm_skip_valid <= 1'b0;
    repeat (3) @(posedge clk);
    expect_rd(car_addr(2, C_CNT + 28), 32'hFFFF_FFFF, "counter saturates");
    u_dut.u_stats.g_car[3].g_cnt[N_EQ_RANGE].count_q = 32'hFFFF_FFFE;
    repeat (2) begin
      @(negedge clk);
      eq_range_valid <= 1'b1;
      eq_range_car   <= 4'd3;
      @(negedge clk);
      eq_range_valid <= 1'b0;
    end
    repeat (3) @(posedge clk);
    expect_rd(car_addr(3, C_EQ_RANGE), 32'hFFFF_FFFF, "EQ_RANGE saturates");
    cnt[3][N_EQ_RANGE] = 64'h1_0000_0000;

    // ---- random plans: one carrier moved at random, then another set to the
    // heaviest accepted and the lightest refused symbol-rate weight
    begin
      int n_edge_ok;
      int n_edge_refused;
      n_edge_ok = 0;
      n_edge_refused = 0;
      for (int round = 0; round < 40; round++) begin
        int k;
        longint budget;
        longint below;
        longint above;
        int below_r, below_f, above_r, above_f;
        k = $urandom_range(0, NC - 1);
        wait_guard(k);
        set_cfg(k, 0, word0($urandom_range(0, 3) != 0, $urandom_range(2, 128), $urandom_range(1, 4),
                             $urandom_range(0, 255)));
        restart(k, err, waits);
        expect_rd(A_STATUS, last_refusal | {16'd0, cr_lock}, "STATUS after a random restart");

        k = $urandom_range(0, NC - 1);
        budget = SYM_LIMIT - sym_others(k);
        below = -1;
        above = -1;
        for (int r = 2; r <= 128; r++) begin
          for (int f = 0; f < 256; f++) begin
            longint t;
            t = sym_entry(r, f);
            if (t <= budget && t > below) begin
              below = t;
              below_r = r;
              below_f = f;
            end
            if (t > budget && (above < 0 || t < above)) begin
              above = t;
              above_r = r;
              above_f = f;
            end
          end
        end
        if (below >= 0) begin
          wait_guard(k);
          set_cfg(k, 0, word0(1, below_r, 1, below_f));
          restart(k, err, waits);
          check(!err, $sformatf("heaviest accepted weight %0d of budget %0d, car %0d R %0d F %0d",
                                below, budget, k, below_r, below_f));
          n_edge_ok++;
        end
        if (above >= 0) begin
          wait_guard(k);
          budget = SYM_LIMIT - sym_others(k);
          set_cfg(k, 0, word0(1, above_r, 1, above_f));
          restart(k, err, waits);
          check(err == (above > budget), $sformatf(
                "lightest refused weight %0d of budget %0d, car %0d R %0d F %0d", above, budget, k,
                above_r, above_f));
          expect_rd(A_STATUS, last_refusal | {16'd0, cr_lock}, "STATUS after an edge restart");
          if (err) n_edge_refused++;
        end
      end
      $display("random plans: %0d heaviest accepted, %0d lightest refused", n_edge_ok,
               n_edge_refused);
      check(n_edge_ok >= 20 && n_edge_refused >= 20, "random plans reach the symbol-rate limit");
    end

    // ---- reset in mid-transfer, then an access in the first clock after
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= car_addr(1, C_CFG);
    pwdata <= 32'hDEAD_BEEF;
    pstrb <= 4'hF;
    @(negedge clk);
    penable <= 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!pready, "PREADY low in mid-transfer reset");
    end
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    acq_state = '0;
    cr_lock = '0;
    rst_n = 1'b1;
    model_reset();
    snap_model_reset();
    check_reset_values("second reset");

    // ---- THRESH reset: a first write to a row merges into the reset value
    expect_wr(car_addr(2, C_CFG + 16), 32'hFFFF_FFFF, 1'b0, "word 4 without byte 2", 4'hB);
    expect_rd(car_addr(2, C_CFG + 16), 32'hFFC0_FFFF, "THRESH kept at reset by the strobe");
    set_cfg(5, 0, word0(1, 8, 2));
    expect_rd(car_addr(5, C_CFG + 16), CFG4_RESET, "word 4 after a write of word 0");
    restart(5, err, waits);
    check(!err, "restart with the reset THRESH");
    expect_rd(car_addr(5, C_ACT + 16), CFG4_RESET, "active THRESH after the restart");
    check(rf_cfg[5*CFG_W+144+:8] == 8'hC0, "rf_cfg THRESH of carrier 5");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_regfile failed");
    $finish;
  end

endmodule
