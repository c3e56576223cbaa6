// ============================================================================
// sir_fe_inbuf.v : per-carrier input buffer regions for CIC pairs
// ============================================================================

module sir_fe_inbuf (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    cic_valid,
    cic_tag,
    cic_data,
    res_valid,
    res_car,
    rd_valid,
    rd_car,
    rd_data,
    avail,
    ovf_valid,
    ovf_car
);

  `include "sir_defs.vh"
  `include "sir_fe_defs.vh"

  localparam integer ADDR_W = SIR_CAR_W + SIR_FE_REGION_LOG2;
  localparam [SIR_FE_PTR_W-1:0] BURST = SIR_FE_BURST[SIR_FE_PTR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [SIR_NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire cic_valid;
  input wire [SIR_TAG_W-1:0] cic_tag;
  input wire [SIR_FE_PAIR_W-1:0] cic_data;
  input wire res_valid;
  input wire [SIR_CAR_W-1:0] res_car;
  input wire rd_valid;
  input wire [SIR_CAR_W-1:0] rd_car;
  output wire [SIR_FE_BUF_W-1:0] rd_data;
  output wire [SIR_NCAR*SIR_FE_PTR_W-1:0] avail;
  output wire ovf_valid;
  output wire [SIR_CAR_W-1:0] ovf_car;

  // ==========================================================================
  // Input register
  // ==========================================================================
  reg                     in_valid_q;
  reg [    SIR_TAG_W-1:0] in_tag_q;
  reg [SIR_FE_PAIR_W-1:0] in_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= cic_valid;
    end
  end

  always @(posedge clk) begin
    in_tag_q  <= cic_tag;
    in_data_q <= cic_data;
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================
  reg [SIR_FE_PTR_W-1:0] wr_ptr_q[0:SIR_NCAR-1];
  reg [SIR_FE_PTR_W-1:0] rd_ptr_q[0:SIR_NCAR-1];
  reg [SIR_FE_PTR_W-1:0] res_ptr_q[0:SIR_NCAR-1];
  reg [SIR_FE_PTR_W-1:0] avail_q[0:SIR_NCAR-1];
  reg [SIR_NCAR-1:0] retune_q;
  reg ovf_valid_q;
  reg [SIR_CAR_W-1:0] ovf_car_q;

  wire [SIR_CAR_W-1:0] in_car = in_tag_q[SIR_TAG_CAR_LSB+:SIR_CAR_W];
  wire [SIR_GEN_W-1:0] in_gen = in_tag_q[SIR_TAG_GEN_LSB+:SIR_GEN_W];
  wire in_current = in_valid_q && (rf_gen[in_car*SIR_GEN_W+:SIR_GEN_W] == in_gen) &&
      !(rf_restart_valid && (rf_restart_car == in_car));
  wire [SIR_FE_PTR_W-1:0] in_fill = wr_ptr_q[in_car] - rd_ptr_q[in_car];
  wire in_full = in_fill[SIR_FE_PTR_W-1];
  wire accept = in_current && !in_full;
  wire drop = in_current && in_full;
  wire in_retune = in_tag_q[SIR_TAG_RETUNE] || retune_q[in_car];
  wire rd_go = rd_valid && !(rf_restart_valid && (rf_restart_car == rd_car));

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < SIR_NCAR; k = k + 1) begin
        wr_ptr_q[k]  <= {SIR_FE_PTR_W{1'b0}};
        rd_ptr_q[k]  <= {SIR_FE_PTR_W{1'b0}};
        res_ptr_q[k] <= {SIR_FE_PTR_W{1'b0}};
        avail_q[k]   <= {SIR_FE_PTR_W{1'b0}};
      end
      retune_q    <= {SIR_NCAR{1'b0}};
      ovf_valid_q <= 1'b0;
      ovf_car_q   <= {SIR_CAR_W{1'b0}};
    end else begin
      for (k = 0; k < SIR_NCAR; k = k + 1) begin
        avail_q[k] <= wr_ptr_q[k] - res_ptr_q[k];
        if (rf_restart_valid && (rf_restart_car == k[SIR_CAR_W-1:0])) begin
          wr_ptr_q[k]  <= {SIR_FE_PTR_W{1'b0}};
          rd_ptr_q[k]  <= {SIR_FE_PTR_W{1'b0}};
          res_ptr_q[k] <= {SIR_FE_PTR_W{1'b0}};
          avail_q[k]   <= {SIR_FE_PTR_W{1'b0}};
          retune_q[k]  <= 1'b0;
        end else begin
          if (accept && (in_car == k[SIR_CAR_W-1:0])) begin
            wr_ptr_q[k] <= wr_ptr_q[k] + 1'b1;
            retune_q[k] <= 1'b0;
          end
          // a dropped retune marker moves to the next stored pair
          if (drop && (in_car == k[SIR_CAR_W-1:0]) && in_tag_q[SIR_TAG_RETUNE]) begin
            retune_q[k] <= 1'b1;
          end
          if (rd_go && (rd_car == k[SIR_CAR_W-1:0])) begin
            rd_ptr_q[k] <= rd_ptr_q[k] + 1'b1;
          end
          if (res_valid && (res_car == k[SIR_CAR_W-1:0])) begin
            res_ptr_q[k] <= res_ptr_q[k] + BURST;
          end
        end
      end
      ovf_valid_q <= drop;
      ovf_car_q   <= in_car;
    end
  end

  genvar c;
  generate
    for (c = 0; c < SIR_NCAR; c = c + 1) begin : g_avail
      assign avail[c*SIR_FE_PTR_W+:SIR_FE_PTR_W] = avail_q[c];
    end
  endgenerate

  assign ovf_valid = ovf_valid_q;
  assign ovf_car   = ovf_car_q;

  // ==========================================================================
  // Buffer RAM, address and data registered in front of the RAM
  // ==========================================================================
  // The write lands one clock after the pointer moves. A pair becomes
  // available to the scheduler only through avail_q, one clock later still,
  // so no read can reach a pair before its write.
  wire [SIR_FE_REGION_LOG2-1:0] wr_slot = wr_ptr_q[in_car][SIR_FE_REGION_LOG2-1:0];
  wire [SIR_FE_REGION_LOG2-1:0] rd_slot = rd_ptr_q[rd_car][SIR_FE_REGION_LOG2-1:0];
  reg                           wr_en_s1;
  reg  [            ADDR_W-1:0] wr_addr_s1;
  reg  [      SIR_FE_BUF_W-1:0] wr_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_s1 <= 1'b0;
    end else begin
      wr_en_s1 <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      wr_addr_s1 <= {in_car, wr_slot};
      wr_data_s1 <= {in_retune, in_tag_q[SIR_TAG_SAT], in_data_q};
    end
  end

  sir_ram_1r1w #(
      .DATA_W(SIR_FE_BUF_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en_s1),
      .wr_addr(wr_addr_s1),
      .wr_data(wr_data_s1),
      .rd_en  (rd_go),
      .rd_addr({rd_car, rd_slot}),
      .rd_data(rd_data)
  );

  wire unused_tag = ^in_tag_q[SIR_TAG_W-1:SIR_TAG_RETUNE+1];

endmodule
