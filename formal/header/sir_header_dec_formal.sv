// ============================================================================
// sir_header_dec_formal.sv : order and latency proof harness, header decoder
// ============================================================================

module sir_header_dec_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        hd_in_valid,
    input wire [ 3:0] hd_in_car,
    input wire [ 1:0] hd_in_gen,
    input wire [35:0] hd_in_bits,
    input wire        track_pick
);

  localparam integer LATENCY = 8;
  localparam integer CAR_W = 4;
  localparam integer GEN_W = 2;
  localparam integer TIME_W = 4;

  wire             hd_out_valid;
  wire [CAR_W-1:0] hd_out_car;
  wire [GEN_W-1:0] hd_out_gen;

  // The result fields are left open, so the decoding logic drops out of
  // the model and only the pipeline control is proved.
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
      .hd_out_ok   (),
      .hd_out_bits (),
      .hd_out_ncorr(),
      .hd_out_code ()
  );

  // --------------------------------------------------------------------------
  // Reset at the start of every trace
  // --------------------------------------------------------------------------
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // --------------------------------------------------------------------------
  // Inputs of the last eight clocks
  // --------------------------------------------------------------------------
  reg [LATENCY-1:0] in_hist_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_hist_q <= {LATENCY{1'b0}};
    end else begin
      in_hist_q <= {in_hist_q[LATENCY-2:0], hd_in_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Tracked header
  // --------------------------------------------------------------------------
  reg              track_q;
  reg [TIME_W-1:0] track_age_q;
  reg [ CAR_W-1:0] track_car_q;
  reg [ GEN_W-1:0] track_gen_q;

  wire track_due = track_q && (track_age_q == LATENCY[TIME_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q     <= 1'b0;
      track_age_q <= {TIME_W{1'b0}};
      track_car_q <= {CAR_W{1'b0}};
      track_gen_q <= {GEN_W{1'b0}};
    end else if (!track_q) begin
      if (hd_in_valid && track_pick) begin
        track_q     <= 1'b1;
        track_age_q <= 1;
        track_car_q <= hd_in_car;
        track_gen_q <= hd_in_gen;
      end
    end else if (track_due) begin
      track_q <= 1'b0;
    end else begin
      track_age_q <= track_age_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      a_one_result_per_input : assert (hd_out_valid == in_hist_q[LATENCY-1]);
      a_track_age : assert (!track_q || (track_age_q != 0 && track_age_q <= LATENCY));
    end
    if (rst_n && track_due) begin
      a_track_out : assert (hd_out_valid);
      a_track_car : assert (hd_out_car == track_car_q);
      a_track_gen : assert (hd_out_gen == track_gen_q);
    end
  end

endmodule
