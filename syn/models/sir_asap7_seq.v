// ============================================================================
// sir_asap7_seq.v : ASAP7 sequential cells for Verilator
// ============================================================================
// The PDK's models build their flops from UDP tables, which Verilator does
// not schedule as registers, so a gate netlist loses a clock on every flop.
// These models give the Liberty functions with nonblocking updates. Icarus
// runs the PDK's own models.

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) Q <= D;
endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input  wire D,
    input  wire RESETN,
    input  wire SETN,
    input  wire CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end
endmodule

module DHLx1_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);
  always @(CLK or D) if (CLK) Q <= D;
endmodule

module DLLx1_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);
  always @(CLK or D) if (!CLK) Q <= D;
endmodule

module DHLx2_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);
  always @(CLK or D) if (CLK) Q <= D;
endmodule

module DLLx2_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);
  always @(CLK or D) if (!CLK) Q <= D;
endmodule

module DHLx3_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);
  always @(CLK or D) if (CLK) Q <= D;
endmodule

module DLLx3_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);
  always @(CLK or D) if (!CLK) Q <= D;
endmodule
