// ============================================================================
// gate_x_tb.v : reset of the gate netlist from unknown state
// ============================================================================
`timescale 1ns / 1ps

module gate_x_tb;

  localparam integer RESET_CLOCKS = 16;
  localparam integer AFTER_CLOCKS = 64;

  reg clk;
  reg rst_n;

  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire m_axis_tvalid;
  wire [63:0] m_axis_tdata;
  wire [3:0] m_axis_tdest;
  wire [31:0] m_axis_tuser;
  wire m_axis_tlast;
  wire irq;

  integer errors;
  integer cycle;

  // Inputs are idle and known. Every flop of the netlist starts unknown.
  sir_demod u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .smp_valid    (1'b0),
      .smp_i        (12'd0),
      .smp_q        (12'd0),
      .smp_sat      (1'b0),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        (12'd0),
      .pwdata       (32'd0),
      .pstrb        (4'd0),
      .pprot        (3'd0),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .irq          (irq)
  );

  // 425 MHz
  initial begin
    clk = 1'b0;
    forever #1.176 clk = ~clk;
  end

  task check_known;
    input held;
    begin
      if (^{m_axis_tvalid, m_axis_tlast, pready, pslverr, irq} === 1'bx) begin
        $display("gate-x: cycle %0d unknown control output tvalid=%b tlast=%b pready=%b pslverr=%b irq=%b",
                 cycle, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq);
        errors = errors + 1;
      end
      if (held && (m_axis_tvalid !== 1'b0 || pready !== 1'b0)) begin
        $display("gate-x: cycle %0d in reset with tvalid=%b pready=%b", cycle, m_axis_tvalid, pready);
        errors = errors + 1;
      end
    end
  endtask

  // Reset is asserted at time zero and held, then released between edges.
  // Outputs are sampled before every rising edge from the second clock on.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CLOCKS; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle >= 1) begin
        check_known(1'b1);
      end
    end
    rst_n = 1'b1;
    for (cycle = RESET_CLOCKS; cycle < RESET_CLOCKS + AFTER_CLOCKS; cycle = cycle + 1) begin
      @(negedge clk);
      check_known(1'b0);
    end
    if (errors == 0) begin
      $display("gate-x: PASS, control outputs known from cycle 1 to %0d", cycle - 1);
    end else begin
      $display("gate-x: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
