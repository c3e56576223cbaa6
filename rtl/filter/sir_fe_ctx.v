// ============================================================================
// sir_fe_ctx.v : delay-line context store with shadow register
// ============================================================================

module sir_fe_ctx #(
    parameter integer CTX_W = 256,
    parameter integer WORD_LOG2 = 0
) (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    want_valid,
    want_car,
    want_gen,
    commit,
    ready,
    engine_ready,
    engine_valid,
    in_valid,
    in_car,
    in_gen,
    old_valid,
    old_car,
    old_gen,
    old_ctx,
    shadow_ctx,
    locked,
    pending
);

  `include "sir_defs.vh"

  localparam integer WORDS = 1 << WORD_LOG2;
  localparam integer WORD_W = (CTX_W + WORDS - 1) / WORDS;
  localparam integer SH_W = WORDS * WORD_W;
  localparam integer ADDR_W = SIR_CAR_W + WORD_LOG2;
  localparam integer CNT_W = WORD_LOG2 + 1;
  localparam integer LAST_WORD_I = WORDS - 1;
  localparam [CNT_W-1:0] LAST_WORD = LAST_WORD_I[CNT_W-1:0];

  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_FULL = 3'd2;
  localparam [2:0] ST_LOCK = 3'd3;
  localparam [2:0] ST_STORE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire [SIR_NCAR*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire want_valid;
  input wire [SIR_CAR_W-1:0] want_car;
  input wire [SIR_GEN_W-1:0] want_gen;
  input wire commit;
  output wire ready;
  input wire engine_ready;
  input wire engine_valid;
  input wire in_valid;
  input wire [SIR_CAR_W-1:0] in_car;
  input wire [SIR_GEN_W-1:0] in_gen;
  input wire old_valid;
  input wire [SIR_CAR_W-1:0] old_car;
  input wire [SIR_GEN_W-1:0] old_gen;
  input wire [CTX_W-1:0] old_ctx;
  output wire [CTX_W-1:0] shadow_ctx;
  output wire locked;
  output wire pending;

  reg [2:0] state_q;
  reg [CNT_W-1:0] cnt_q;
  reg [SIR_CAR_W-1:0] key_car_q;
  reg [SIR_GEN_W-1:0] key_gen_q;
  reg store_cur_q;
  reg [SIR_NCAR-1:0] store_sel_q;
  reg zero_q;
  reg ret_valid_q;
  reg [CNT_W-1:0] ret_word_q;
  reg [SIR_NCAR-1:0] ctx_ok_q;
  reg [SH_W-1:0] shadow_q;
  reg pend_q;
  reg [SIR_CAR_W-1:0] pend_car_q;
  reg [SIR_GEN_W-1:0] pend_gen_q;

  wire [WORD_W-1:0] rd_data;

  // ==========================================================================
  // Conditions
  // ==========================================================================
  // A sample of another owner enters the filter's delay line as the engine
  // steps. The store compares it here, and the filter does the same.
  wire swap = (engine_ready || !engine_valid) && in_valid &&
      (!old_valid || (old_car != in_car) || (old_gen != in_gen));

  wire key_restart = rf_restart_valid && (rf_restart_car == key_car_q);
  wire want_restart = rf_restart_valid && (rf_restart_car == want_car);
  wire want_match = want_valid && (want_car == key_car_q) && (want_gen == key_gen_q);
  wire store_ok = (state_q == ST_STORE) && store_cur_q && !key_restart;
  wire word_last = (cnt_q == LAST_WORD);
  wire loading = (state_q == ST_LOAD) || (state_q == ST_FULL);

  // A commit is taken in any state. Unless the wanted line is already loaded,
  // it is kept as pending and loaded next, ahead of any other want.
  wire commit_now = commit && (state_q == ST_FULL) && want_match;
  wire commit_keep = commit && !commit_now;
  wire load_pend = pend_q || commit_keep;
  wire [SIR_CAR_W-1:0] load_car = pend_q ? pend_car_q : want_car;
  wire [SIR_GEN_W-1:0] load_gen = pend_q ? pend_gen_q : want_gen;
  wire load_match = (key_car_q == load_car) && (key_gen_q == load_gen);

  assign ready   = loading && want_match && !pend_q;
  assign locked  = (state_q == ST_LOCK);
  assign pending = pend_q;

  // ==========================================================================
  // Shadow state
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_FREE;
      cnt_q       <= {CNT_W{1'b0}};
      key_car_q   <= {SIR_CAR_W{1'b0}};
      key_gen_q   <= {SIR_GEN_W{1'b0}};
      zero_q      <= 1'b0;
      ret_valid_q <= 1'b0;
      ret_word_q  <= {CNT_W{1'b0}};
      pend_q      <= 1'b0;
      pend_car_q  <= {SIR_CAR_W{1'b0}};
      pend_gen_q  <= {SIR_GEN_W{1'b0}};
    end else begin
      ret_valid_q <= (state_q == ST_LOAD);
      ret_word_q  <= cnt_q;
      if (commit_keep) begin
        pend_q     <= 1'b1;
        pend_car_q <= want_car;
        pend_gen_q <= want_gen;
      end
      if (swap) begin
        state_q   <= old_valid ? ST_STORE : ST_FREE;
        cnt_q     <= {CNT_W{1'b0}};
        key_car_q <= old_car;
        key_gen_q <= old_gen;
      end else begin
        case (state_q)
          ST_FREE: begin
            if (pend_q || (want_valid && !want_restart)) begin
              state_q   <= ST_LOAD;
              cnt_q     <= {CNT_W{1'b0}};
              key_car_q <= load_car;
              key_gen_q <= load_gen;
              zero_q    <= !ctx_ok_q[load_car];
            end
          end
          // a pending load ignores restarts, its samples are dropped anyway
          ST_LOAD: begin
            if (load_pend ? !load_match : (!want_match || key_restart)) begin
              state_q <= ST_FREE;
            end else if (word_last) begin
              state_q <= load_pend ? ST_LOCK : ST_FULL;
              pend_q  <= 1'b0;
            end else begin
              cnt_q <= cnt_q + 1'b1;
            end
          end
          ST_FULL: begin
            if (commit_now) begin
              state_q <= ST_LOCK;
            end else if (load_pend || !want_match || key_restart) begin
              state_q <= ST_FREE;
            end
          end
          ST_STORE: begin
            if (word_last) begin
              state_q <= ST_FREE;
            end else begin
              cnt_q <= cnt_q + 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Valid bits
  // ==========================================================================
  wire store_cur_swap = (rf_gen[old_car*SIR_GEN_W+:SIR_GEN_W] == old_gen) &&
      !(rf_restart_valid && (rf_restart_car == old_car));

  // The carrier test of a store is taken at the swap that enters it and then
  // cleared by a restart of the carrier, because a generation changes only
  // with a restart. The key's one-hot select sets the ok bit, so the write
  // needs no decode of the key. A restart in the store clock is checked
  // directly, and the restart clear below overrides the set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_cur_q <= 1'b0;
      store_sel_q <= {SIR_NCAR{1'b0}};
      ctx_ok_q    <= {SIR_NCAR{1'b0}};
    end else begin
      if (swap) begin
        store_cur_q <= store_cur_swap;
        store_sel_q <= {{(SIR_NCAR - 1) {1'b0}}, 1'b1} << old_car;
      end else if (key_restart) begin
        store_cur_q <= 1'b0;
      end
      if ((state_q == ST_STORE) && store_cur_q && word_last) begin
        ctx_ok_q <= ctx_ok_q | store_sel_q;
      end
      if (rf_restart_valid) begin
        ctx_ok_q[rf_restart_car] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Shadow data
  // ==========================================================================
  integer w;
  always @(posedge clk) begin
    if (swap) begin
      shadow_q <= {{(SH_W - CTX_W) {1'b0}}, old_ctx};
    end else if (ret_valid_q && (state_q != ST_STORE)) begin
      for (w = 0; w < WORDS; w = w + 1) begin
        if (ret_word_q == w[CNT_W-1:0]) begin
          shadow_q[w*WORD_W+:WORD_W] <= zero_q ? {WORD_W{1'b0}} : rd_data;
        end
      end
    end
  end

  assign shadow_ctx = shadow_q[CTX_W-1:0];

  // ==========================================================================
  // Context RAM
  // ==========================================================================
  wire [ADDR_W-1:0] ram_addr;
  wire [WORD_W-1:0] wr_word;

  generate
    if (WORD_LOG2 == 0) begin : g_one
      assign ram_addr = key_car_q;
      assign wr_word  = shadow_q;
    end else begin : g_many
      assign ram_addr = {key_car_q, cnt_q[WORD_LOG2-1:0]};
      assign wr_word  = shadow_q[cnt_q[WORD_LOG2-1:0]*WORD_W+:WORD_W];
    end
  endgenerate

  sir_ram_1r1w #(
      .DATA_W(WORD_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (store_ok),
      .wr_addr(ram_addr),
      .wr_data(wr_word),
      .rd_en  (state_q == ST_LOAD),
      .rd_addr(ram_addr),
      .rd_data(rd_data)
  );

endmodule
