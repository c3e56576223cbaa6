// ============================================================================
// sir_fs_trace.sv : detection and expectation trace of the flywheel
// ============================================================================

module sir_fs_trace (
    clk,
    rst_n,
    live,
    sym_car,
    sym_seq,
    acq,
    hst,
    corr_peak_score,
    corr_score,
    sn_score,
    sn_part,
    sn_exp_act,
    sn_exp_left,
    sn_held_act,
    sn_held_left,
    cur_o_det,
    cur_pos,
    o_det,
    o_evt,
    o_confirm,
    lock_confirm,
    n_exp_act,
    n_exp_left,
    n_held_act,
    n_held_left
);

  `include "sir_defs.vh"
  `include "sir_fs_defs.vh"

  localparam integer CNT_W = 16;
  localparam integer SCORE_W = 11;

  input wire clk;
  input wire rst_n;
  input wire live;
  input wire [SIR_CAR_W-1:0] sym_car;
  input wire [SIR_SEQ_W-1:0] sym_seq;
  input wire [SIR_ACQ_W-1:0] acq;
  input wire [1:0] hst;
  input wire [SCORE_W-1:0] corr_peak_score;
  input wire [SCORE_W-1:0] corr_score;
  input wire [SCORE_W-1:0] sn_score;
  input wire [2:0] sn_part;
  input wire sn_exp_act;
  input wire [CNT_W-1:0] sn_exp_left;
  input wire sn_held_act;
  input wire [CNT_W-1:0] sn_held_left;
  input wire cur_o_det;
  input wire [CNT_W-1:0] cur_pos;
  input wire o_det;
  input wire [SIR_FSE_W-1:0] o_evt;
  input wire o_confirm;
  input wire lock_confirm;
  input wire n_exp_act;
  input wire [CNT_W-1:0] n_exp_left;
  input wire n_held_act;
  input wire [CNT_W-1:0] n_held_left;

  // The plusarg +sir_acq_trace=<carrier> also prints every detection, header
  // outcome and expectation change of that carrier, with the carrier's symbol
  // count since reset. Scores are in 1/16 octave.
  int          carrier;
  bit          on;
  longint      symbols;

  initial begin
    on = $value$plusargs("sir_acq_trace=%d", carrier);
  end

  wire mine = live && (sym_car == carrier[SIR_CAR_W-1:0]);
  wire exp_set = n_exp_act && (!sn_exp_act || (n_exp_left != sn_exp_left - 1'b1));
  wire held_set = n_held_act && (!sn_held_act || (n_held_left != sn_held_left - 1'b1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbols <= 0;
    end else if (mine) begin
      symbols <= symbols + 1;
      if (on) begin
        if (o_det && cur_o_det) begin
          $display("SIR_FS_TRACE sym %0d seq=%0d acq %0d hit score %0d confirm %0b", symbols, sym_seq,
                   acq, $signed(corr_score), o_confirm || lock_confirm);
        end else if (o_det && (sn_part == P_HDR)) begin
          $display("SIR_FS_TRACE sym %0d seq=%0d acq %0d replace pos %0d score %0d over %0d confirm %0b",
                   symbols, sym_seq, acq, cur_pos, $signed(corr_peak_score), $signed(sn_score),
                   lock_confirm);
        end else if (o_det) begin
          $display("SIR_FS_TRACE sym %0d seq=%0d acq %0d det score %0d", symbols, sym_seq, acq,
                   $signed(corr_peak_score));
        end
        if (sn_part == P_FIRST) begin
          $display("SIR_FS_TRACE sym %0d seq=%0d acq %0d header %0d score %0d", symbols, sym_seq, acq,
                   hst, $signed(sn_score));
        end
        if (exp_set) begin
          $display("SIR_FS_TRACE sym %0d latest E in %0d", symbols, n_exp_left);
        end else if (sn_exp_act && !n_exp_act) begin
          $display("SIR_FS_TRACE sym %0d latest dropped", symbols);
        end
        if (held_set) begin
          $display("SIR_FS_TRACE sym %0d held E in %0d", symbols, n_held_left);
        end else if (sn_held_act && !n_held_act) begin
          $display("SIR_FS_TRACE sym %0d held dropped", symbols);
        end
        if (o_evt != {SIR_FSE_W{1'b0}}) begin
          $display("SIR_FS_TRACE sym %0d evt %b", symbols, o_evt);
        end
      end
    end
  end

endmodule

bind sir_fs_fly sir_fs_trace u_sir_fs_trace (
    .clk            (clk),
    .rst_n          (rst_n),
    .live           (live),
    .sym_car        (sym_car),
    .sym_seq        (sym_seq),
    .acq            (acq),
    .hst            (hst),
    .corr_peak_score(corr_peak_score),
    .corr_score     (corr_score),
    .sn_score       (sn_score),
    .sn_part        (sn_part),
    .sn_exp_act     (sn_exp_act),
    .sn_exp_left    (sn_exp_left),
    .sn_held_act    (sn_held_act),
    .sn_held_left   (sn_held_left),
    .cur_o_det      (cur_o_det),
    .cur_pos        (cur_pos),
    .o_det          (o_det),
    .o_evt          (o_evt),
    .o_confirm      (o_confirm),
    .lock_confirm   (lock_confirm),
    .n_exp_act      (n_exp_act),
    .n_exp_left     (n_exp_left),
    .n_held_act     (n_held_act),
    .n_held_left    (n_held_left)
);
