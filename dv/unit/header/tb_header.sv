// ============================================================================
// tb_header.sv : header decoder against galois vectors
// ============================================================================

module tb_header;

  localparam integer LATENCY = 8;
  localparam integer MAXV = 16384;
  localparam integer NCAR = 16;
  localparam integer WATCHDOG = 200000;
  localparam string VECTORS = "../../tests/cases/header_vectors.txt";

  // --------------------------------------------------------------------------
  // Clock, reset, DUT
  // --------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        hd_in_valid = 1'b0;
  logic [ 3:0] hd_in_car = '0;
  logic [ 1:0] hd_in_gen = '0;
  logic [35:0] hd_in_bits = '0;
  wire         hd_out_valid;
  wire  [ 3:0] hd_out_car;
  wire  [ 1:0] hd_out_gen;
  wire         hd_out_ok;
  wire  [17:0] hd_out_bits;
  wire  [ 1:0] hd_out_ncorr;
  wire  [35:0] hd_out_code;

  always #1 clk = ~clk;

  sir_header_dec u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .hd_in_valid (hd_in_valid),
      .hd_in_car   (hd_in_car),
      .hd_in_gen   (hd_in_gen),
      .hd_in_bits  (hd_in_bits),
      .hd_out_valid(hd_out_valid),
      .hd_out_car  (hd_out_car),
      .hd_out_gen  (hd_out_gen),
      .hd_out_ok   (hd_out_ok),
      .hd_out_bits (hd_out_bits),
      .hd_out_ncorr(hd_out_ncorr),
      .hd_out_code (hd_out_code)
  );

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  logic   [35:0] vec_in   [MAXV];
  logic          vec_ok   [MAXV];
  logic   [ 1:0] vec_ncorr[MAXV];
  logic   [35:0] vec_code [MAXV];
  integer        nvec = 0;

  task automatic load_vectors();
    integer fd;
    integer rc;
    string line;
    string label;
    logic [35:0] rin;
    logic [35:0] rcode;
    integer rok;
    integer rn;
    fd = $fopen(VECTORS, "r");
    if (fd == 0) begin
      $display("cannot open %s", VECTORS);
      $fatal(1);
    end
    while (!$feof(
        fd
    )) begin
      rc = $fgets(line, fd);
      if (rc == 0 || line.len() < 2 || line[0] == "#") continue;
      rc = $sscanf(line, "%h %d %d %h %s", rin, rok, rn, rcode, label);
      if (rc != 5) continue;
      vec_in[nvec]    = rin;
      vec_ok[nvec]    = rok[0];
      vec_ncorr[nvec] = rn[1:0];
      vec_code[nvec]  = rcode;
      nvec++;
    end
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  typedef struct {
    integer     index;
    logic [3:0] car;
    logic [1:0] gen;
    longint     cycle;
  } sent_t;

  sent_t sent_q[$];
  longint cycle = 0;
  integer passed = 0;
  integer failed = 0;
  integer results = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && hd_out_valid) begin
      if (sent_q.size() == 0) begin
        $display("FAIL: output with nothing in flight at cycle %0d", cycle);
        failed++;
      end else begin
        sent_t s;
        logic  good;
        s = sent_q.pop_front();
        good = (hd_out_ok == vec_ok[s.index]) && (hd_out_ncorr == vec_ncorr[s.index]) &&
               (hd_out_code == vec_code[s.index]) && (hd_out_bits == vec_code[s.index][35:18]) &&
               (hd_out_car == s.car) && (hd_out_gen == s.gen) &&
               (cycle - s.cycle == LATENCY);
        results++;
        if (good) begin
          passed++;
        end else begin
          failed++;
          if (failed < 20) begin
            $display("FAIL: vector %0d in %h: got ok %0d n %0d code %h car %0d gen %0d after %0d",
                     s.index, vec_in[s.index], hd_out_ok, hd_out_ncorr, hd_out_code, hd_out_car,
                     hd_out_gen, cycle - s.cycle);
            $display("      expected ok %0d n %0d code %h car %0d gen %0d", vec_ok[s.index],
                     vec_ncorr[s.index], vec_code[s.index], s.car, s.gen);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  task automatic send(input integer index, input logic [3:0] car, input logic [1:0] gen);
    sent_t s;
    hd_in_valid <= 1'b1;
    hd_in_car   <= car;
    hd_in_gen   <= gen;
    hd_in_bits  <= vec_in[index];
    s.index = index;
    s.car   = car;
    s.gen   = gen;
    s.cycle = cycle + 1;
    sent_q.push_back(s);
    @(posedge clk);
  endtask

  task automatic idle(input integer n);
    if (n > 0) begin
      hd_in_valid <= 1'b0;
      hd_in_bits  <= {$urandom(), $urandom()};
      repeat (n) @(posedge clk);
    end
  endtask

  task automatic drain();
    idle(LATENCY + 4);
    if (sent_q.size() != 0) begin
      $display("FAIL: %0d headers never returned", sent_q.size());
      failed += sent_q.size();
      sent_q.delete();
    end
  endtask

  initial begin
    integer expected;
    void'($urandom(7));
    load_vectors();
    $display("%0d vectors", nvec);
    if (nvec < 1000) begin
      $display("FAIL: vector file too short");
      $fatal(1);
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // back to back, 16 carriers round robin
    for (int i = 0; i < nvec; i++) begin
      send(i, 4'(i % NCAR), 2'($urandom_range(0, 3)));
    end
    drain();

    // random gaps, random carriers
    for (int i = 0; i < nvec; i++) begin
      send(i, 4'($urandom_range(0, NCAR - 1)), 2'($urandom_range(0, 3)));
      idle($urandom_range(0, 3));
    end
    drain();

    // reset with headers in flight drops them
    for (int i = 0; i < 6; i++) begin
      send(i * 37, 4'(i), 2'd1);
    end
    rst_n <= 1'b0;
    idle(3);
    sent_q.delete();
    rst_n <= 1'b1;

    // first cycle after reset
    for (int i = 0; i < 32; i++) begin
      send(nvec - 1 - i, 4'(i % NCAR), 2'd2);
    end
    drain();

    expected = 2 * nvec + 32;
    if (results != expected) begin
      $display("FAIL: %0d results, expected %0d", results, expected);
      failed++;
    end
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
