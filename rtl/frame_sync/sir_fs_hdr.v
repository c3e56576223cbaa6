// ============================================================================
// sir_fs_hdr.v : header wait, results, barrier release and events
// ============================================================================

module sir_fs_hdr (
    clk,
    rst_n,
    rf_cfg,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    det_valid,
    det_coast,
    det_car,
    det_seq,
    sym_valid,
    sym_car,
    sym_gen,
    sym_seq,
    hd_in_valid,
    hd_in_car,
    hd_reg_valid,
    hd_reg_car,
    hfail_valid,
    hfail_car,
    pass_valid,
    pass_car,
    pass_gen,
    pass_seq,
    nv_done_valid,
    nv_done_car,
    hd_out_valid,
    hd_out_car,
    hd_out_gen,
    hd_out_ok,
    hd_out_bits,
    hd_out_ncorr,
    hd_out_code,
    evt_req_valid,
    evt_req_car,
    evt_req,
    evt_req_seq,
    hdr_state,
    hdr_mod,
    hdr_length,
    hdr_pilot,
    nv_req_valid,
    nv_req_car,
    nv_req_code,
    fs_rel_valid,
    fs_rel_car,
    fs_rel_gen,
    fs_evt_valid,
    fs_evt_car,
    fs_evt_gen,
    fs_evt,
    fs_evt_seq
);

  `include "sir_defs.vh"
  `include "sir_fs_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer TO_W = 16;
  localparam [1:0] COAST_NCORR_MAX = 2'd1;  // corrections allowed in a coasted header

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_CFG_W-1:0] rf_cfg;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire det_valid;
  input wire det_coast;
  input wire [SIR_CAR_W-1:0] det_car;
  input wire [SIR_SEQ_W-1:0] det_seq;
  input wire sym_valid;
  input wire [SIR_CAR_W-1:0] sym_car;
  input wire [SIR_GEN_W-1:0] sym_gen;
  input wire [SIR_SEQ_W-1:0] sym_seq;
  input wire hd_in_valid;
  input wire [SIR_CAR_W-1:0] hd_in_car;
  input wire hd_reg_valid;
  input wire [SIR_CAR_W-1:0] hd_reg_car;
  input wire hfail_valid;
  input wire [SIR_CAR_W-1:0] hfail_car;
  input wire pass_valid;
  input wire [SIR_CAR_W-1:0] pass_car;
  input wire [SIR_GEN_W-1:0] pass_gen;
  input wire [SIR_SEQ_W-1:0] pass_seq;
  input wire nv_done_valid;
  input wire [SIR_CAR_W-1:0] nv_done_car;
  input wire hd_out_valid;
  input wire [SIR_CAR_W-1:0] hd_out_car;
  input wire [SIR_GEN_W-1:0] hd_out_gen;
  input wire hd_out_ok;
  input wire [SIR_HDR_K-1:0] hd_out_bits;
  input wire [1:0] hd_out_ncorr;
  input wire [SIR_HDR_LEN-1:0] hd_out_code;
  input wire evt_req_valid;
  input wire [SIR_CAR_W-1:0] evt_req_car;
  input wire [SIR_FSE_W-1:0] evt_req;
  input wire [SIR_SEQ_W-1:0] evt_req_seq;
  output wire [NC*2-1:0] hdr_state;
  output wire [NC*2-1:0] hdr_mod;
  output wire [NC*SIR_LEN_FIELD_W-1:0] hdr_length;
  output wire [NC-1:0] hdr_pilot;
  output reg nv_req_valid;
  output reg [SIR_CAR_W-1:0] nv_req_car;
  output reg [SIR_HDR_LEN-1:0] nv_req_code;
  output reg fs_rel_valid;
  output reg [SIR_CAR_W-1:0] fs_rel_car;
  output reg [SIR_GEN_W-1:0] fs_rel_gen;
  output reg fs_evt_valid;
  output reg [SIR_CAR_W-1:0] fs_evt_car;
  output reg [SIR_GEN_W-1:0] fs_evt_gen;
  output reg [SIR_FSE_W-1:0] fs_evt;
  output reg [SIR_SEQ_W-1:0] fs_evt_seq;

  function automatic [SIR_GEN_W-1:0] gen_of(input [SIR_CAR_W-1:0] car);
    gen_of = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
  endfunction

  // the later of two symbol indices, modulo 4096 over half the range
  function automatic [SIR_SEQ_W-1:0] later(input [SIR_SEQ_W-1:0] a, input [SIR_SEQ_W-1:0] b);
    reg [SIR_SEQ_W-1:0] ahead;
    begin
      ahead = b - a;
      later = ahead[SIR_SEQ_W-1] ? a : b;
    end
  endfunction

  function automatic [SIR_CAR_W:0] pick(input [NC-1:0] req, input [SIR_CAR_W-1:0] ptr);
    integer i;
    reg [SIR_CAR_W-1:0] idx;
    begin
      pick = {1'b0, {SIR_CAR_W{1'b0}}};
      for (i = NC - 1; i >= 0; i = i - 1) begin
        idx = ptr + i[SIR_CAR_W-1:0];
        if (req[idx]) begin
          pick = {1'b1, idx};
        end
      end
    end
  endfunction

  // ==========================================================================
  // Per-carrier header state and wait timer
  // ==========================================================================
  reg [1:0] state_r[0:NC-1];
  reg [1:0] mod_r[0:NC-1];
  reg [SIR_LEN_FIELD_W-1:0] length_r[0:NC-1];
  reg [NC-1:0] pilot_r;
  reg [NC-1:0] sent_r;
  reg [NC-1:0] coast_r;
  reg [TO_W-1:0] timer_r[0:NC-1];
  reg [SIR_FSE_W-1:0] evt_pend_r[0:NC-1];
  reg [SIR_SEQ_W-1:0] evt_seq_r[0:NC-1];
  reg [SIR_SEQ_W-1:0] hdr_seq_r[0:NC-1];
  reg [NC-1:0] rel_pend_r;
  reg [NC-1:0] nv_wait_r;
  reg [SIR_CAR_W-1:0] evt_rr_q;
  reg [SIR_CAR_W-1:0] rel_rr_q;

  wire [1:0] out_mod = hd_out_bits[SIR_HDR_MOD_LSB+:2];
  wire out_live = hd_out_valid && (hd_out_gen == gen_of(
      hd_out_car
  )) && (state_r[hd_out_car] == HST_WAIT) && sent_r[hd_out_car];
  wire [SIR_LEN_FIELD_W-1:0] out_length = hd_out_bits[SIR_HDR_LENGTH_LSB+:SIR_LEN_FIELD_W];
  wire out_pilot = hd_out_bits[SIR_HDR_PILOT];

  // A coasted header is sliced where no SOF was found, over noise when the
  // carrier is gone or over the data of a longer lost frame, and either
  // decodes by chance. It is taken only when it names the grid it was coasted
  // on, the last decoded length and pilot flag, with at most one correction,
  // because a word sliced from noise or data that decodes lies at distance 2
  // or 3 from its codeword in 99.5% of cases.
  wire out_fits = (out_length == length_r[hd_out_car]) && (out_pilot == pilot_r[hd_out_car]) &&
       (hd_out_ncorr <= COAST_NCORR_MAX);
  wire out_good = hd_out_ok && (out_mod != SIR_MOD_RSVD) && (!coast_r[hd_out_car] || out_fits);

  // The flywheel step takes the header outcome at the frame's first data
  // symbol. A header still waiting there is lost, so it ends as a failure in
  // that clock, and a later result is dropped. The acquisition controller
  // then sees the same outcome as the flywheel, whichever way the wait ended.
  wire sym_live = sym_valid && (sym_gen == gen_of(
      sym_car
  )) && !(rf_restart_valid && (rf_restart_car == sym_car));

  // A header whose barrier the acquisition controller passed is failed at
  // its first data symbol, and its decoder result is dropped. Without the
  // hold that result can come before or after the first data symbol,
  // depending on when the carrier's samples arrive.
  wire [SIR_SEQ_W-1:0] pass_first = pass_seq - SIR_EQ_LOOKAHEAD[SIR_SEQ_W-1:0];
  wire pass_live = pass_valid && (pass_gen == gen_of(
      pass_car
  ));
  reg [NC-1:0] pass_r;

  // header outcome per carrier
  reg [NC-1:0] lost;
  reg [NC-1:0] passed;
  reg [NC-1:0] unheld;
  reg [NC-1:0] done_ok;
  reg [NC-1:0] done_fail;
  reg [NC-1:0] loaded;
  reg [NC-1:0] expired;
  reg [NC-1:0] evt_any;
  reg [SIR_FSE_W-1:0] evt_next[0:NC-1];
  reg [SIR_SEQ_W-1:0] seq_next[0:NC-1];
  reg held_any;
  integer c;
  integer ca;
  integer cb;

  always @(*) begin
    for (ca = 0; ca < NC; ca = ca + 1) begin
      loaded[ca] = sent_r[ca] && hd_reg_valid && (hd_reg_car == ca[SIR_CAR_W-1:0]);
      expired[ca] = sent_r[ca] && !loaded[ca] && (timer_r[ca] <= {{(TO_W - 1) {1'b0}}, 1'b1});
      lost[ca] = (state_r[ca] == HST_WAIT) && sym_live && (sym_car == ca[SIR_CAR_W-1:0]) &&
          (sym_seq == hdr_seq_r[ca]);
      passed[ca] = (state_r[ca] == HST_WAIT) && pass_live && (pass_car == ca[SIR_CAR_W-1:0]) &&
          (pass_first == hdr_seq_r[ca]);
      unheld[ca] = pass_r[ca] || passed[ca];
      done_ok[ca] = (state_r[ca] == HST_WAIT) && out_live && out_good &&
          (hd_out_car == ca[SIR_CAR_W-1:0]) && !lost[ca] && !unheld[ca];
      done_fail[ca] = (state_r[ca] == HST_WAIT) && !done_ok[ca] &&
          ((out_live && (hd_out_car == ca[SIR_CAR_W-1:0]) && !unheld[ca]) ||
           (hfail_valid && (hfail_car == ca[SIR_CAR_W-1:0])) || expired[ca] || lost[ca]);
      evt_any[ca] = (evt_pend_r[ca] != {SIR_FSE_W{1'b0}});
    end
  end

  wire [SIR_CAR_W:0] evt_pick = pick(evt_any, evt_rr_q);
  wire [SIR_CAR_W:0] rel_pick = pick(rel_pend_r, rel_rr_q);

  // Merged events carry the later of their symbol indices. A header result
  // carries the first data symbol of its frame.
  always @(*) begin
    held_any = 1'b0;
    for (cb = 0; cb < NC; cb = cb + 1) begin
      evt_next[cb] = evt_pend_r[cb];
      seq_next[cb] = evt_seq_r[cb];
      if (evt_pick[SIR_CAR_W] && (evt_pick[SIR_CAR_W-1:0] == cb[SIR_CAR_W-1:0])) begin
        evt_next[cb] = {SIR_FSE_W{1'b0}};
      end
      held_any = (evt_next[cb] != {SIR_FSE_W{1'b0}});
      if (done_ok[cb] || done_fail[cb]) begin
        seq_next[cb] = held_any ? later(seq_next[cb], hdr_seq_r[cb]) : hdr_seq_r[cb];
        held_any     = 1'b1;
      end
      if (done_ok[cb]) begin
        evt_next[cb][SIR_FSE_HDR_OK] = 1'b1;
      end
      if (done_fail[cb]) begin
        evt_next[cb][SIR_FSE_HDR_FAIL] = 1'b1;
      end
      if (evt_req_valid && (evt_req_car == cb[SIR_CAR_W-1:0])) begin
        evt_next[cb] = evt_next[cb] | evt_req;
        seq_next[cb] = held_any ? later(seq_next[cb], evt_req_seq) : evt_req_seq;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NC; c = c + 1) begin
        state_r[c]    <= HST_IDLE;
        mod_r[c]      <= 2'd0;
        length_r[c]   <= {SIR_LEN_FIELD_W{1'b0}};
        timer_r[c]    <= {TO_W{1'b0}};
        evt_pend_r[c] <= {SIR_FSE_W{1'b0}};
        evt_seq_r[c]  <= {SIR_SEQ_W{1'b0}};
        hdr_seq_r[c]  <= {SIR_SEQ_W{1'b0}};
      end
      pilot_r      <= {NC{1'b0}};
      sent_r       <= {NC{1'b0}};
      coast_r      <= {NC{1'b0}};
      pass_r       <= {NC{1'b0}};
      rel_pend_r   <= {NC{1'b0}};
      nv_wait_r    <= {NC{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (rf_restart_valid && (rf_restart_car == c[SIR_CAR_W-1:0])) begin
          state_r[c]    <= HST_IDLE;
          sent_r[c]     <= 1'b0;
          pass_r[c]     <= 1'b0;
          evt_pend_r[c] <= {SIR_FSE_W{1'b0}};
          rel_pend_r[c] <= 1'b0;
          nv_wait_r[c]  <= 1'b0;
        end else begin
          evt_pend_r[c] <= evt_next[c];
          evt_seq_r[c]  <= seq_next[c];
          if (rel_pick[SIR_CAR_W] && (rel_pick[SIR_CAR_W-1:0] == c[SIR_CAR_W-1:0])) begin
            rel_pend_r[c] <= 1'b0;
          end

          // A decoded header is released once its noise value has gone to
          // the demapper, which applies it only ahead of the first data
          // symbol.
          if (nv_wait_r[c] && nv_done_valid && (nv_done_car == c[SIR_CAR_W-1:0])) begin
            nv_wait_r[c]  <= 1'b0;
            rel_pend_r[c] <= 1'b1;
          end

          // A detection replaces the open barrier with its own, so a release
          // still queued for the older header is dropped. It would otherwise
          // lift the new barrier before the new header's result.
          if (det_valid && (det_car == c[SIR_CAR_W-1:0])) begin
            state_r[c]    <= HST_WAIT;
            sent_r[c]     <= 1'b0;
            coast_r[c]    <= det_coast;
            pass_r[c]     <= 1'b0;
            hdr_seq_r[c]  <= det_seq;
            rel_pend_r[c] <= 1'b0;
            nv_wait_r[c]  <= 1'b0;
          end else if (done_ok[c] || done_fail[c]) begin
            state_r[c]    <= done_ok[c] ? HST_OK : HST_FAIL;
            sent_r[c]     <= 1'b0;
            pass_r[c]     <= 1'b0;
            rel_pend_r[c] <= !done_ok[c];
            nv_wait_r[c]  <= done_ok[c];
            if (done_ok[c]) begin
              mod_r[c]    <= out_mod;
              length_r[c] <= hd_out_bits[SIR_HDR_LENGTH_LSB+:SIR_LEN_FIELD_W];
              pilot_r[c]  <= hd_out_bits[SIR_HDR_PILOT];
            end
          end else begin
            if (passed[c]) begin
              pass_r[c] <= 1'b1;
            end
            if ((state_r[c] == HST_WAIT) && hd_in_valid && (hd_in_car == c[SIR_CAR_W-1:0])) begin
              sent_r[c] <= 1'b1;
            end

            // The timer starts when the header reaches the decoder port, one
            // clock after it was sent, so HDRTO counts from the port.
            if (loaded[c]) begin
              timer_r[c] <= rf_cfg[c*SIR_CFG_W+SIR_CFG_HDRTO_LSB+:TO_W];
            end else if (sent_r[c]) begin
              timer_r[c] <= timer_r[c] - 1'b1;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_rr_q     <= {SIR_CAR_W{1'b0}};
      rel_rr_q     <= {SIR_CAR_W{1'b0}};
      fs_evt_valid <= 1'b0;
      fs_evt_car   <= {SIR_CAR_W{1'b0}};
      fs_evt_gen   <= {SIR_GEN_W{1'b0}};
      fs_evt       <= {SIR_FSE_W{1'b0}};
      fs_evt_seq   <= {SIR_SEQ_W{1'b0}};
      fs_rel_valid <= 1'b0;
      fs_rel_car   <= {SIR_CAR_W{1'b0}};
      fs_rel_gen   <= {SIR_GEN_W{1'b0}};
      nv_req_valid <= 1'b0;
      nv_req_car   <= {SIR_CAR_W{1'b0}};
      nv_req_code  <= {SIR_HDR_LEN{1'b0}};
    end else begin
      fs_evt_valid <= evt_pick[SIR_CAR_W] &&
          !(rf_restart_valid && (rf_restart_car == evt_pick[SIR_CAR_W-1:0]));
      fs_evt_car <= evt_pick[SIR_CAR_W-1:0];
      fs_evt_gen <= gen_of(evt_pick[SIR_CAR_W-1:0]);
      fs_evt <= evt_pend_r[evt_pick[SIR_CAR_W-1:0]];
      fs_evt_seq <= evt_seq_r[evt_pick[SIR_CAR_W-1:0]];
      if (evt_pick[SIR_CAR_W]) begin
        evt_rr_q <= evt_pick[SIR_CAR_W-1:0] + 1'b1;
      end

      fs_rel_valid <= rel_pick[SIR_CAR_W] &&
          !(rf_restart_valid && (rf_restart_car == rel_pick[SIR_CAR_W-1:0])) &&
          !(det_valid && (det_car == rel_pick[SIR_CAR_W-1:0]));
      fs_rel_car <= rel_pick[SIR_CAR_W-1:0];
      fs_rel_gen <= gen_of(rel_pick[SIR_CAR_W-1:0]);
      if (rel_pick[SIR_CAR_W]) begin
        rel_rr_q <= rel_pick[SIR_CAR_W-1:0] + 1'b1;
      end

      nv_req_valid <= out_live && out_good && !lost[hd_out_car] && !unheld[hd_out_car] &&
          !(rf_restart_valid && (rf_restart_car == hd_out_car));
      nv_req_car <= hd_out_car;
      nv_req_code <= hd_out_code;
    end
  end

  genvar k;
  generate
    for (k = 0; k < NC; k = k + 1) begin : g_state
      assign hdr_state[k*2+:2]                              = state_r[k];
      assign hdr_mod[k*2+:2]                                = mod_r[k];
      assign hdr_length[k*SIR_LEN_FIELD_W+:SIR_LEN_FIELD_W] = length_r[k];
      assign hdr_pilot[k]                                   = pilot_r[k];
    end
  endgenerate

endmodule
