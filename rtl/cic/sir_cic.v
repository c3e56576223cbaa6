// ============================================================================
// sir_cic.v : one carrier four-stage CIC decimator and pair FIFO
// ============================================================================

module sir_cic (
    clk,
    rst_n,
    car,
    restart_valid,
    restart_car,
    enable,
    ratio,
    shift,
    gen,
    in_valid,
    in_i,
    in_q,
    in_sat,
    in_retune,
    in_gen,
    pair_push,
    pop_first,
    pop_second,
    pop_first_car,
    pair_empty,
    pair_head,
    pair_count
);

  `include "sir_defs.vh"

  localparam integer RATIO_W = SIR_CFG_RATIO_W;
  localparam integer SHIFT_W = SIR_CFG_SHIFT_W;
  localparam integer ACC_W = SIR_CIC_ACC_W;
  localparam integer STAGES = 4;
  localparam integer FIFO_DEPTH_LOG2 = 3;
  // pair word: {gen, retune, sat, q1, i1, q0, i0}
  localparam integer PAIR_DATA_W = 4 * SIR_CIC_W;
  localparam integer PAIR_W = PAIR_DATA_W + 2 + SIR_GEN_W;
  localparam signed [ACC_W:0] OUT_MAX = (1 <<< (SIR_CIC_W - 1)) - 1;
  localparam signed [ACC_W:0] OUT_MIN = -(1 <<< (SIR_CIC_W - 1));

  input wire clk;
  input wire rst_n;
  input wire [SIR_CAR_W-1:0] car;
  input wire restart_valid;
  input wire [SIR_CAR_W-1:0] restart_car;
  input wire enable;
  input wire [RATIO_W-1:0] ratio;
  input wire [SHIFT_W-1:0] shift;
  input wire [SIR_GEN_W-1:0] gen;
  input wire in_valid;
  input wire [SIR_MIX_W-1:0] in_i;
  input wire [SIR_MIX_W-1:0] in_q;
  input wire in_sat;
  input wire in_retune;
  input wire [SIR_GEN_W-1:0] in_gen;
  output wire pair_push;
  input wire pop_first;
  input wire pop_second;
  input wire [SIR_CAR_W-1:0] pop_first_car;
  output wire pair_empty;
  output wire [PAIR_W-1:0] pair_head;
  output wire [FIFO_DEPTH_LOG2:0] pair_count;

  // ==========================================================================
  // Restart and pop
  // ==========================================================================
  // The bank's pop leaves from flops, so it names the first and second lane
  // of its oldest entry. The second lane takes the pop when the first one
  // restarts in this clock.
  wire clear = restart_valid && (restart_car == car);
  wire pair_pop = (pop_first && !clear) ||
      (pop_second && restart_valid && (restart_car == pop_first_car));

  // ==========================================================================
  // Input and decimation window
  // ==========================================================================
  wire accept = in_valid && enable && (in_gen == gen) && !clear;

  reg [RATIO_W-1:0] count_q;
  reg win_sat_q;
  reg win_retune_q;
  wire window_end = (count_q + 1'b1) == ratio;
  wire win_sat = win_sat_q | in_sat;
  wire win_retune = win_retune_q | in_retune;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= {RATIO_W{1'b0}};
      win_sat_q    <= 1'b0;
      win_retune_q <= 1'b0;
    end else if (clear) begin
      count_q      <= {RATIO_W{1'b0}};
      win_sat_q    <= 1'b0;
      win_retune_q <= 1'b0;
    end else if (accept) begin
      count_q      <= window_end ? {RATIO_W{1'b0}} : count_q + 1'b1;
      win_sat_q    <= win_sat & !window_end;
      win_retune_q <= win_retune & !window_end;
    end
  end

  // ==========================================================================
  // Integrator pipeline control
  // ==========================================================================
  // Each 40-bit integrator adds its low half in one clock and its high half,
  // with the registered carry, in the next. Stage j low and stage j-1 high
  // share a clock, so valid[d] marks the sample at depth d.
  reg     [STAGES:0] valid_q;
  reg     [STAGES:0] last_q;
  reg                flag_sat_q   [0:STAGES];
  reg                flag_retune_q[0:STAGES];

  integer            d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {(STAGES + 1) {1'b0}};
    end else if (clear) begin
      valid_q <= {(STAGES + 1) {1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-1:0], accept};
    end
  end

  always @(posedge clk) begin
    last_q           <= {last_q[STAGES-1:0], window_end};
    flag_sat_q[0]    <= win_sat;
    flag_retune_q[0] <= win_retune;
    for (d = 1; d <= STAGES; d = d + 1) begin
      flag_sat_q[d]    <= flag_sat_q[d-1];
      flag_retune_q[d] <= flag_retune_q[d-1];
    end
  end

  // ==========================================================================
  // Integrators
  // ==========================================================================
  reg [SIR_MIX_W-1:0] x_i_q;
  reg [SIR_MIX_W-1:0] x_q_q;

  always @(posedge clk) begin
    if (accept) begin
      x_i_q <= in_i;
      x_q_q <= in_q;
    end
  end

  wire [ACC_W-1:0] x_i_ext = {{(ACC_W - SIR_MIX_W) {x_i_q[SIR_MIX_W-1]}}, x_i_q};
  wire [ACC_W-1:0] x_q_ext = {{(ACC_W - SIR_MIX_W) {x_q_q[SIR_MIX_W-1]}}, x_q_q};
  wire [ACC_W-1:0] y_i;
  wire [ACC_W-1:0] y_q;

  sir_cic_integ u_integ_i (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .valid(valid_q),
      .x    (x_i_ext),
      .y    (y_i)
  );

  sir_cic_integ u_integ_q (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .valid(valid_q),
      .x    (x_q_ext),
      .y    (y_q)
  );

  // ==========================================================================
  // Decimation
  // ==========================================================================
  wire             dec_valid = valid_q[STAGES] && last_q[STAGES];
  reg  [ACC_W-1:0] dec_i_q;
  reg  [ACC_W-1:0] dec_q_q;
  reg              dec_valid_q;
  reg              dec_sat_q;
  reg              dec_retune_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
    end else if (clear) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= dec_valid;
    end
  end

  always @(posedge clk) begin
    if (dec_valid) begin
      dec_i_q      <= y_i;
      dec_q_q      <= y_q;
      dec_sat_q    <= flag_sat_q[STAGES];
      dec_retune_q <= flag_retune_q[STAGES];
    end
  end

  // ==========================================================================
  // Combs
  // ==========================================================================
  wire [ACC_W-1:0] comb_in_i    [1:STAGES];
  wire [ACC_W-1:0] comb_in_q    [1:STAGES];
  wire             comb_in_valid[1:STAGES];
  wire [      1:0] comb_in_flags[1:STAGES];
  reg  [ACC_W-1:0] comb_i_q     [1:STAGES];
  reg  [ACC_W-1:0] comb_q_q     [1:STAGES];
  reg  [ACC_W-1:0] delay_i_q    [1:STAGES];
  reg  [ACC_W-1:0] delay_q_q    [1:STAGES];
  reg              comb_valid_q [1:STAGES];
  reg  [      1:0] comb_flags_q [1:STAGES];

  genvar c;
  generate
    for (c = 1; c <= STAGES; c = c + 1) begin : g_comb
      if (c == 1) begin : g_first
        assign comb_in_i[c]     = dec_i_q;
        assign comb_in_q[c]     = dec_q_q;
        assign comb_in_valid[c] = dec_valid_q;
        assign comb_in_flags[c] = {dec_retune_q, dec_sat_q};
      end else begin : g_next
        assign comb_in_i[c]     = comb_i_q[c-1];
        assign comb_in_q[c]     = comb_q_q[c-1];
        assign comb_in_valid[c] = comb_valid_q[c-1];
        assign comb_in_flags[c] = comb_flags_q[c-1];
      end

      // The delays are state, so they are cleared with the integrators.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          comb_valid_q[c] <= 1'b0;
          delay_i_q[c]    <= {ACC_W{1'b0}};
          delay_q_q[c]    <= {ACC_W{1'b0}};
        end else if (clear) begin
          comb_valid_q[c] <= 1'b0;
          delay_i_q[c]    <= {ACC_W{1'b0}};
          delay_q_q[c]    <= {ACC_W{1'b0}};
        end else begin
          comb_valid_q[c] <= comb_in_valid[c];
          if (comb_in_valid[c]) begin
            delay_i_q[c] <= comb_in_i[c];
            delay_q_q[c] <= comb_in_q[c];
          end
        end
      end

      always @(posedge clk) begin
        if (comb_in_valid[c]) begin
          comb_i_q[c]     <= comb_in_i[c] - delay_i_q[c];
          comb_q_q[c]     <= comb_in_q[c] - delay_q_q[c];
          comb_flags_q[c] <= comb_in_flags[c];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Scale, round and saturate
  // ==========================================================================
  // Rounding half up by shift s is done as a shift by s-1, an increment and
  // a shift by one, which needs no variable rounding constant.
  wire                 scale_in_valid = comb_valid_q[STAGES];
  reg                  shift_valid_q;
  reg                  round_valid_q;
  reg                  out_valid_q;
  reg  [    ACC_W-1:0] shifted_i_q;
  reg  [    ACC_W-1:0] shifted_q_q;
  reg                  shift_zero_q;
  reg  [      ACC_W:0] rounded_i_q;
  reg  [      ACC_W:0] rounded_q_q;
  reg  [SIR_CIC_W-1:0] out_i_q;
  reg  [SIR_CIC_W-1:0] out_q_q;
  reg  [          1:0] shift_flags_q;
  reg  [          1:0] round_flags_q;
  reg  [          1:0] out_flags_q;
  wire [  SHIFT_W-1:0] shift_less = (shift == {SHIFT_W{1'b0}}) ? {SHIFT_W{1'b0}} : shift - 1'b1;
  wire [      ACC_W:0] shifted_i_ext = {shifted_i_q[ACC_W-1], shifted_i_q};
  wire [      ACC_W:0] shifted_q_ext = {shifted_q_q[ACC_W-1], shifted_q_q};
  wire [      ACC_W:0] bumped_i = shifted_i_ext + 1'b1;
  wire [      ACC_W:0] bumped_q = shifted_q_ext + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_q <= 1'b0;
      round_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else if (clear) begin
      shift_valid_q <= 1'b0;
      round_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      shift_valid_q <= scale_in_valid;
      round_valid_q <= shift_valid_q;
      out_valid_q   <= round_valid_q;
    end
  end

  always @(posedge clk) begin
    shifted_i_q   <= $signed(comb_i_q[STAGES]) >>> shift_less;
    shifted_q_q   <= $signed(comb_q_q[STAGES]) >>> shift_less;
    shift_zero_q  <= (shift == {SHIFT_W{1'b0}});
    shift_flags_q <= comb_flags_q[STAGES];

    rounded_i_q   <= shift_zero_q ? shifted_i_ext : {bumped_i[ACC_W], bumped_i[ACC_W:1]};
    rounded_q_q   <= shift_zero_q ? shifted_q_ext : {bumped_q[ACC_W], bumped_q[ACC_W:1]};
    round_flags_q <= shift_flags_q;

    out_i_q       <= saturate(rounded_i_q);
    out_q_q       <= saturate(rounded_q_q);
    out_flags_q   <= round_flags_q;
  end

  function automatic [SIR_CIC_W-1:0] saturate;
    input [ACC_W:0] value;
    begin
      if ($signed(value) > OUT_MAX) begin
        saturate = OUT_MAX[SIR_CIC_W-1:0];
      end else if ($signed(value) < OUT_MIN) begin
        saturate = OUT_MIN[SIR_CIC_W-1:0];
      end else begin
        saturate = value[SIR_CIC_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Pair collection
  // ==========================================================================
  reg                  half_q;
  reg  [SIR_CIC_W-1:0] first_i_q;
  reg  [SIR_CIC_W-1:0] first_q_q;
  reg  [          1:0] first_flags_q;
  wire [   PAIR_W-1:0] pair_word;
  wire                 pair_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
    end else if (clear) begin
      half_q <= 1'b0;
    end else if (out_valid_q) begin
      half_q <= !half_q;
    end
  end

  always @(posedge clk) begin
    if (out_valid_q && !half_q) begin
      first_i_q     <= out_i_q;
      first_q_q     <= out_q_q;
      first_flags_q <= out_flags_q;
    end
  end

  // The push leaves from flops, and the bank drops it in a restart clock.
  assign pair_push  = out_valid_q && half_q;
  assign pair_write = pair_push && !clear;
  assign pair_word  = {gen, first_flags_q | out_flags_q, out_q_q, out_i_q, first_q_q, first_i_q};

  // ==========================================================================
  // Pair FIFO
  // ==========================================================================
  wire pair_full;

  sir_fifo #(
      .DATA_W    (PAIR_W),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (clear),
      .wr_en  (pair_write),
      .wr_data(pair_word),
      .rd_en  (pair_pop),
      .rd_data(pair_head),
      .empty  (pair_empty),
      .full   (pair_full),
      .count  (pair_count)
  );

endmodule
