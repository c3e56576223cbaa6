// ============================================================================
// sir_fs_slot.v : one carrier's estimator job slot
// ============================================================================

module sir_fs_slot (
    clk,
    rst_n,
    gen,
    restart,
    det,
    det_base,
    det_refine,
    det_search,
    det_cr_freq,
    hend,
    hend_base,
    nvreq,
    nvreq_code,
    count,
    iss_now,
    ramp_gnt,
    ramp_ack,
    ramp_value,
    tail_gnt,
    upd_ack,
    upd_freq,
    upd_phase,
    upd_ref,
    p1_sat,
    slice_we,
    slice_index,
    slice_bit,
    fin_gnt,
    iss_req,
    ramp_req,
    tail_req,
    fin_req,
    fin_kind,
    clear,
    busy,
    kill_q,
    gen_q,
    job_q,
    step_q,
    pass_q,
    n_q,
    n_first_q,
    n_last_q,
    bshift_q,
    base_q,
    search_q,
    freq_q,
    phase_q,
    ref_q,
    ramp_q,
    hbits_q
);

  `include "sir_defs.vh"

  localparam integer CNT_W = 16;
  localparam integer SLOT_W = 7;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer PH_W = 21;  // phase ramp, 2^-21 cycle
  localparam integer REF_W = 8;  // twice the reference symbol index
  localparam integer FIN_W = 6;
  localparam [4:0] DRAIN = 5'd22;  // last issue to the last accumulate, with margin
  localparam integer NV_GUARD = 140;  // symbols after the SOF that keep the header intact

  // jobs
  localparam [1:0] JOB_EST = 2'd0;
  localparam [1:0] JOB_HDR = 2'd1;
  localparam [1:0] JOB_NV = 2'd2;

  // passes
  localparam [1:0] PASS_FREQ = 2'd0;
  localparam [1:0] PASS_SLICE = 2'd1;
  localparam [1:0] PASS_NV = 2'd2;
  localparam [1:0] PASS_FOLD = 2'd3;  // slicing and a frequency pass in one

  // results handed to the commit stage, one bit each
  localparam integer FIN_HDR = 0;
  localparam integer FIN_NV = 1;
  localparam integer FIN_HFAIL = 2;
  localparam integer FIN_SKIP = 3;
  localparam integer FIN_EST = 4;
  localparam integer FIN_NV_END = 5;

  // slot states
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_START = 4'd1;
  localparam [3:0] S_SETUP = 4'd2;
  localparam [3:0] S_RAMP = 4'd3;
  localparam [3:0] S_RAMPW = 4'd4;
  localparam [3:0] S_RUN = 4'd5;
  localparam [3:0] S_DRAIN = 4'd6;
  localparam [3:0] S_TAIL = 4'd7;
  localparam [3:0] S_VWAIT = 4'd8;
  localparam [3:0] S_NEXT = 4'd9;
  localparam [3:0] S_FIN = 4'd10;

  input wire clk;
  input wire rst_n;
  input wire [SIR_GEN_W-1:0] gen;
  input wire restart;
  input wire det;
  input wire [CNT_W-1:0] det_base;
  input wire det_refine;
  input wire det_search;
  input wire [SIR_FREQ_W-1:0] det_cr_freq;
  input wire hend;
  input wire [CNT_W-1:0] hend_base;
  input wire nvreq;
  input wire [SIR_HDR_LEN-1:0] nvreq_code;
  input wire [CNT_W-1:0] count;
  input wire iss_now;
  input wire ramp_gnt;
  input wire ramp_ack;
  input wire [PH_W-1:0] ramp_value;
  input wire tail_gnt;
  input wire upd_ack;
  input wire [SIR_FREQ_W-1:0] upd_freq;
  input wire [PH_W-1:0] upd_phase;
  input wire [REF_W-1:0] upd_ref;
  input wire p1_sat;
  input wire slice_we;
  input wire [5:0] slice_index;
  input wire slice_bit;
  input wire fin_gnt;
  output wire iss_req;
  output wire ramp_req;
  output wire tail_req;
  output wire fin_req;
  output reg [FIN_W-1:0] fin_kind;
  output wire clear;
  output wire busy;
  output reg kill_q;
  output reg [SIR_GEN_W-1:0] gen_q;
  output reg [1:0] job_q;
  output reg [1:0] step_q;
  output reg [1:0] pass_q;
  output reg [6:0] n_q;
  output reg [6:0] n_first_q;
  output reg [6:0] n_last_q;
  output reg [2:0] bshift_q;
  output reg [SLOT_W-1:0] base_q;
  output reg search_q;
  output reg [SIR_FREQ_W-1:0] freq_q;
  output reg [PH_W-1:0] phase_q;
  output reg [REF_W-1:0] ref_q;
  output reg [PH_W-1:0] ramp_q;
  output reg [SIR_HDR_LEN-1:0] hbits_q;

  function automatic [SIR_HDR_LEN-1:0] code_reversed(input [SIR_HDR_LEN-1:0] code);
    integer i;
    begin
      for (i = 0; i < SIR_HDR_LEN; i = i + 1) begin
        code_reversed[i] = code[SIR_HDR_LEN-1-i];
      end
    end
  endfunction

  // ==========================================================================
  // Requests and detection values
  // ==========================================================================
  reg est_pend_q;
  reg hdr_pend_q;
  reg hend_seen_q;
  reg nv_pend_q;
  reg est_ok_q;
  reg refine_r;
  reg search_r;
  reg [CNT_W-1:0] base_r;
  reg [SIR_FREQ_W-1:0] cr_freq_r;
  reg [SIR_HDR_LEN-1:0] code_r;

  reg [3:0] state_q;
  reg refine_q;
  reg sat_q;
  reg [4:0] drain_q;
  reg [CNT_W-1:0] base_job_q;

  // A detection on the last header symbol of an earlier one comes with that
  // one's header end, so a header end is taken only with its own SOF index.
  wire [CNT_W-1:0] own_base = det ? det_base : base_r;
  wire hend_own = hend && (hend_base == own_base);

  wire start_job = (state_q == S_IDLE) && (nv_pend_q || est_pend_q || hdr_pend_q);
  wire [1:0] pick_job = nv_pend_q ? JOB_NV : (est_pend_q ? JOB_EST : JOB_HDR);
  wire live = !kill_q && (gen_q == gen) && !restart;
  wire est_end = fin_gnt && fin_kind[FIN_EST] && live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_pend_q  <= 1'b0;
      hdr_pend_q  <= 1'b0;
      hend_seen_q <= 1'b0;
      nv_pend_q   <= 1'b0;
      est_ok_q    <= 1'b0;
      refine_r    <= 1'b0;
      search_r    <= 1'b0;
      base_r      <= {CNT_W{1'b0}};
      cr_freq_r   <= {SIR_FREQ_W{1'b0}};
      code_r      <= {SIR_HDR_LEN{1'b0}};
    end else if (restart) begin
      est_pend_q  <= 1'b0;
      hdr_pend_q  <= 1'b0;
      hend_seen_q <= 1'b0;
      nv_pend_q   <= 1'b0;
      est_ok_q    <= 1'b0;
    end else begin
      if (start_job) begin
        case (pick_job)
          JOB_EST: est_pend_q <= 1'b0;
          JOB_HDR: hdr_pend_q <= 1'b0;
          default: nv_pend_q <= 1'b0;
        endcase
      end
      if (est_end && !det) begin
        est_ok_q <= (step_q == 2'd2);
      end
      if (det) begin
        est_pend_q  <= 1'b1;
        hdr_pend_q  <= 1'b1;
        hend_seen_q <= 1'b0;
        est_ok_q    <= 1'b0;
        refine_r    <= det_refine;
        search_r    <= det_search;
        base_r      <= det_base;
        cr_freq_r   <= det_cr_freq;
      end
      if (hend_own) begin
        hend_seen_q <= 1'b1;
      end
      if (nvreq) begin
        nv_pend_q <= 1'b1;
        code_r    <= nvreq_code;
      end
    end
  end

  // ==========================================================================
  // Pass program
  // ==========================================================================
  reg [1:0] prog_pass;
  reg [6:0] prog_first;
  reg [6:0] prog_last;
  reg [2:0] prog_bshift;

  always @(*) begin
    prog_pass   = PASS_FREQ;
    prog_first  = 7'd0;
    prog_last   = 7'd31;
    prog_bshift = 3'd0;
    case (job_q)
      JOB_EST: begin
        prog_bshift = (step_q == 2'd0) ? 3'd0 : ((step_q == 2'd1) ? 3'd2 : 3'd4);
      end
      JOB_HDR: begin
        if (refine_q && (step_q == 2'd0)) begin
          prog_pass   = PASS_FOLD;
          prog_first  = 7'd4;
          prog_last   = 7'd67;
          prog_bshift = 3'd5;
        end else begin
          prog_pass  = PASS_SLICE;
          prog_first = 7'd32;
          prog_last  = 7'd67;
        end
      end
      default: begin
        prog_pass  = PASS_NV;
        prog_first = 7'd32;
        prog_last  = 7'd67;
      end
    endcase
  end

  // ==========================================================================
  // Slot sequencer
  // ==========================================================================
  wire [CNT_W-1:0] job_dist = count - base_r;
  wire nv_late = (job_dist > NV_GUARD[CNT_W-1:0]);
  wire last_op = (n_q == n_last_q);
  wire [6:0] n_next = iss_now ? (n_q + 7'd1) : n_q;
  wire [CNT_W-1:0] stored = count - base_job_q;
  // symbol n of the job is in the store once the count has passed it
  wire arrived = (stored > {{(CNT_W - 7) {1'b0}}, n_next});
  wire hdr_wait = (job_q == JOB_HDR) && !hend_seen_q && !kill_q;

  assign busy     = (state_q != S_IDLE);
  assign iss_req  = (state_q == S_RUN) && arrived && !kill_q && !(iss_now && last_op);
  assign ramp_req = (state_q == S_RAMP);
  assign tail_req = (state_q == S_TAIL);
  assign fin_req  = (state_q == S_FIN) && !hdr_wait;
  assign clear    = (state_q == S_SETUP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= S_IDLE;
      job_q      <= JOB_EST;
      step_q     <= 2'd0;
      gen_q      <= {SIR_GEN_W{1'b0}};
      kill_q     <= 1'b0;
      refine_q   <= 1'b0;
      search_q   <= 1'b0;
      base_q     <= {SLOT_W{1'b0}};
      base_job_q <= {CNT_W{1'b0}};
      freq_q     <= {SIR_FREQ_W{1'b0}};
      phase_q    <= {PH_W{1'b0}};
      ref_q      <= {REF_W{1'b0}};
      pass_q     <= PASS_FREQ;
      n_q        <= 7'd0;
      n_first_q  <= 7'd0;
      n_last_q   <= 7'd0;
      bshift_q   <= 3'd0;
      ramp_q     <= {PH_W{1'b0}};
      drain_q    <= 5'd0;
      sat_q      <= 1'b0;
      hbits_q    <= {SIR_HDR_LEN{1'b0}};
      fin_kind   <= {FIN_W{1'b0}};
    end else begin
      // A detection ends the carrier's EST or HDR job, whose results would be
      // stale, so a carrier never owes its lane more than the jobs of its
      // latest detection and the noise job of a decoded header.
      if ((restart || (det && (job_q != JOB_NV))) && busy) begin
        kill_q <= 1'b1;
      end
      if (p1_sat) begin
        sat_q <= 1'b1;
      end
      if (slice_we) begin
        hbits_q[slice_index] <= slice_bit;
      end

      case (state_q)
        S_IDLE: begin
          if (start_job) begin
            state_q <= S_START;
            job_q   <= pick_job;
            step_q  <= 2'd0;
            gen_q   <= gen;
            kill_q  <= det && (pick_job != JOB_NV);
          end
        end

        S_START: begin
          base_q <= base_r[SLOT_W-1:0];
          base_job_q <= base_r;
          refine_q <= refine_r;
          search_q <= search_r;
          hbits_q <= (job_q == JOB_NV) ? code_reversed(code_r) : {SIR_HDR_LEN{1'b0}};
          fin_kind <= {FIN_W{1'b0}};
          fin_kind[FIN_NV_END] <= (job_q == JOB_NV);
          if (job_q == JOB_EST) begin
            freq_q  <= {SIR_FREQ_W{1'b0}};
            phase_q <= {PH_W{1'b0}};
            ref_q   <= {REF_W{1'b0}};
          end else if ((job_q == JOB_HDR) && !refine_r) begin
            freq_q <= cr_freq_r;
          end
          if ((job_q == JOB_HDR) && !est_ok_q) begin
            fin_kind[FIN_HFAIL] <= 1'b1;
            state_q             <= S_FIN;
          end else if ((job_q == JOB_NV) && nv_late) begin
            state_q <= S_FIN;
          end else begin
            state_q <= S_SETUP;
          end
        end

        S_SETUP: begin
          pass_q    <= prog_pass;
          n_first_q <= prog_first;
          n_last_q  <= prog_last;
          bshift_q  <= prog_bshift;
          n_q       <= prog_first;
          sat_q     <= 1'b0;
          state_q   <= S_RAMP;
        end

        S_RAMP: begin
          if (ramp_gnt) begin
            state_q <= S_RAMPW;
          end
        end

        S_RAMPW: begin
          if (ramp_ack) begin
            ramp_q  <= ramp_value;
            state_q <= S_RUN;
          end
        end

        S_RUN: begin
          if (kill_q) begin
            drain_q <= DRAIN;
            state_q <= S_DRAIN;
          end else if (iss_now) begin
            ramp_q <= ramp_q + {freq_q, 1'b0};
            if (last_op) begin
              drain_q <= DRAIN;
              state_q <= S_DRAIN;
            end else begin
              n_q <= n_q + 7'd1;
            end
          end
        end

        S_DRAIN: begin
          if (drain_q != 5'd0) begin
            drain_q <= drain_q - 5'd1;
          end else if (kill_q) begin
            state_q <= S_FIN;
          end else if ((pass_q == PASS_FREQ) || ((pass_q == PASS_FOLD) && !sat_q)) begin
            state_q <= S_TAIL;
          end else begin
            state_q <= S_NEXT;
          end
        end

        S_TAIL: begin
          if (tail_gnt) begin
            state_q <= S_VWAIT;
          end
        end

        S_VWAIT: begin
          if (upd_ack) begin
            freq_q  <= upd_freq;
            phase_q <= upd_phase;
            ref_q   <= upd_ref;
            state_q <= S_NEXT;
          end
        end

        S_NEXT: begin
          state_q <= S_FIN;
          if (!kill_q) begin
            case (job_q)
              JOB_EST: begin
                fin_kind[FIN_EST] <= 1'b1;
                if ((step_q == 2'd0) && sat_q) begin
                  fin_kind[FIN_SKIP] <= 1'b1;
                end else if (step_q != 2'd2) begin
                  fin_kind[FIN_EST] <= 1'b0;
                  step_q            <= step_q + 2'd1;
                  state_q           <= S_SETUP;
                end
              end
              JOB_HDR: begin
                if (refine_q && (step_q == 2'd0) && !sat_q) begin
                  step_q  <= 2'd1;
                  state_q <= S_SETUP;
                end else if (sat_q) begin
                  // Lost like a saturated SOF in every state. Decisions taken
                  // under a burst can decode to a word never sent, which would
                  // set a false frame length or become a frame.
                  fin_kind[FIN_HFAIL] <= 1'b1;
                  fin_kind[FIN_SKIP]  <= 1'b1;
                end else begin
                  fin_kind[FIN_HDR] <= 1'b1;
                end
              end
              default: begin
                fin_kind[FIN_NV]   <= !sat_q;
                fin_kind[FIN_SKIP] <= sat_q;
              end
            endcase
          end
        end

        S_FIN: begin
          if (fin_gnt) begin
            state_q <= S_IDLE;
          end
        end

        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  wire unused_bits = &{1'b0, PASS_SLICE, PASS_NV};

endmodule
