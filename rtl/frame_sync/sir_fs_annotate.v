// ============================================================================
// sir_fs_annotate.v : symbol annotation and flywheel requests
// ============================================================================

module sir_fs_annotate (
    clk,
    rst_n,
    live,
    sym_car,
    sym_gen,
    sym_seq,
    acq,
    cr_freq,
    load_phase,
    load_freq,
    o_kind,
    o_index,
    o_mod,
    o_first,
    o_last,
    o_discard,
    o_det,
    o_coast,
    o_base,
    o_bar_seq,
    o_hend,
    o_hend_base,
    o_evt,
    o_confirm,
    n_crload,
    n_bar_free,
    ann_valid,
    ann_kind,
    ann_index,
    ann_mod,
    ann_first,
    ann_last,
    ann_discard,
    ann_load_phase,
    ann_load_freq,
    det_valid,
    det_coast,
    det_car,
    det_base,
    det_refine,
    det_search,
    det_cr_freq,
    hend_valid,
    hend_car,
    hend_base,
    evt_req_valid,
    evt_req_car,
    evt_req,
    evt_req_seq,
    det_seq,
    fs_bar_valid,
    fs_bar_car,
    fs_bar_gen,
    fs_bar_seq,
    fs_bar_free
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer CNT_W = 16;

  input wire clk;
  input wire rst_n;
  input wire live;
  input wire [SIR_CAR_W-1:0] sym_car;
  input wire [SIR_GEN_W-1:0] sym_gen;
  input wire [SIR_SEQ_W-1:0] sym_seq;
  input wire [SIR_ACQ_W-1:0] acq;
  input wire [NC*SIR_FREQ_W-1:0] cr_freq;
  input wire [NC*SIR_PHASE_W-1:0] load_phase;
  input wire [NC*SIR_FREQ_W-1:0] load_freq;
  input wire [SIR_KIND_W-1:0] o_kind;
  input wire [SIR_INDEX_W-1:0] o_index;
  input wire [1:0] o_mod;
  input wire o_first;
  input wire o_last;
  input wire o_discard;
  input wire o_det;
  input wire o_coast;
  input wire [CNT_W-1:0] o_base;
  input wire [SIR_SEQ_W-1:0] o_bar_seq;
  input wire o_hend;
  input wire [CNT_W-1:0] o_hend_base;
  input wire [SIR_FSE_W-1:0] o_evt;
  input wire o_confirm;
  input wire n_crload;
  input wire n_bar_free;
  output reg ann_valid;
  output reg [SIR_KIND_W-1:0] ann_kind;
  output reg [SIR_INDEX_W-1:0] ann_index;
  output reg [1:0] ann_mod;
  output reg ann_first;
  output reg ann_last;
  output reg ann_discard;
  output reg [SIR_PHASE_W-1:0] ann_load_phase;
  output reg [SIR_FREQ_W-1:0] ann_load_freq;
  output reg det_valid;
  output reg det_coast;
  output reg [SIR_CAR_W-1:0] det_car;
  output reg [CNT_W-1:0] det_base;
  output reg det_refine;
  output reg det_search;
  output reg [SIR_FREQ_W-1:0] det_cr_freq;
  output reg hend_valid;
  output reg [SIR_CAR_W-1:0] hend_car;
  output reg [CNT_W-1:0] hend_base;
  output reg evt_req_valid;
  output reg [SIR_CAR_W-1:0] evt_req_car;
  output reg [SIR_FSE_W-1:0] evt_req;
  output reg [SIR_SEQ_W-1:0] evt_req_seq;
  output reg [SIR_SEQ_W-1:0] det_seq;
  output reg fs_bar_valid;
  output reg [SIR_CAR_W-1:0] fs_bar_car;
  output reg [SIR_GEN_W-1:0] fs_bar_gen;
  output reg [SIR_SEQ_W-1:0] fs_bar_seq;
  output reg fs_bar_free;

  wire [SIR_CAR_W-1:0] c = sym_car;
  wire acq_locked = (acq == SIR_ACQ_FRAMELOCK) || (acq == SIR_ACQ_TRACK) || (acq == SIR_ACQ_HOLD);
  localparam [SIR_SEQ_W-1:0] LOOKAHEAD = SIR_EQ_LOOKAHEAD[SIR_SEQ_W-1:0];

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ann_valid      <= 1'b0;
      ann_kind       <= SIR_KIND_NONE;
      ann_index      <= {SIR_INDEX_W{1'b0}};
      ann_mod        <= 2'd0;
      ann_first      <= 1'b0;
      ann_last       <= 1'b0;
      ann_discard    <= 1'b0;
      ann_load_phase <= {SIR_PHASE_W{1'b0}};
      ann_load_freq  <= {SIR_FREQ_W{1'b0}};
      det_valid      <= 1'b0;
      det_coast      <= 1'b0;
      det_car        <= {SIR_CAR_W{1'b0}};
      det_base       <= {CNT_W{1'b0}};
      det_refine     <= 1'b0;
      det_search     <= 1'b0;
      det_cr_freq    <= {SIR_FREQ_W{1'b0}};
      hend_valid     <= 1'b0;
      hend_car       <= {SIR_CAR_W{1'b0}};
      hend_base      <= {CNT_W{1'b0}};
      evt_req_valid  <= 1'b0;
      evt_req_car    <= {SIR_CAR_W{1'b0}};
      evt_req        <= {SIR_FSE_W{1'b0}};
      evt_req_seq    <= {SIR_SEQ_W{1'b0}};
      det_seq        <= {SIR_SEQ_W{1'b0}};
      fs_bar_valid   <= 1'b0;
      fs_bar_car     <= {SIR_CAR_W{1'b0}};
      fs_bar_gen     <= {SIR_GEN_W{1'b0}};
      fs_bar_seq     <= {SIR_SEQ_W{1'b0}};
      fs_bar_free    <= 1'b0;
    end else begin
      ann_valid      <= live;
      ann_kind       <= o_kind;
      ann_index      <= o_index;
      ann_mod        <= o_mod;
      ann_first      <= o_first;
      ann_last       <= o_last;
      ann_discard    <= o_discard;
      ann_load_phase <= o_first ? load_phase[c*SIR_PHASE_W+:SIR_PHASE_W] : {SIR_PHASE_W{1'b0}};
      ann_load_freq  <= o_first ? load_freq[c*SIR_FREQ_W+:SIR_FREQ_W] : {SIR_FREQ_W{1'b0}};
      det_valid      <= live && o_det;
      det_coast      <= o_coast;
      det_car        <= c;
      det_base       <= o_base;
      det_refine     <= !acq_locked || ((acq == SIR_ACQ_FRAMELOCK) && !n_crload);
      // the retune is kept for the frame that confirms a pending header
      det_search     <= o_confirm;
      det_cr_freq    <= cr_freq[c*SIR_FREQ_W+:SIR_FREQ_W];
      hend_valid     <= live && o_hend;
      hend_car       <= c;
      hend_base      <= o_hend_base;
      evt_req_valid  <= live && (o_evt != {SIR_FSE_W{1'b0}});
      evt_req_car    <= c;
      evt_req        <= o_evt;
      evt_req_seq    <= sym_seq;
      det_seq        <= o_bar_seq - LOOKAHEAD;
      fs_bar_valid   <= live && o_det;
      fs_bar_car     <= c;
      fs_bar_gen     <= sym_gen;
      fs_bar_seq     <= o_bar_seq;
      fs_bar_free    <= n_bar_free;
    end
  end


endmodule
