// ============================================================================
// sir_fs_seq.v : estimator job sequencer and pass program
// ============================================================================

module sir_fs_seq (
    clk,
    rst_n,
    rf_gen,
    rf_restart_valid,
    rf_restart_car,
    sym_count,
    start_job,
    pick_job,
    pick_car,
    car_base,
    car_est_ok,
    car_refine,
    car_search,
    car_cr_freq,
    car_freq,
    car_phase,
    car_ref,
    sat_q,
    norm_done,
    cd_vec,
    cd_out_tag,
    freq_step,
    ang_sum_q,
    hbits_q,
    nv_prod_q,
    state_q,
    job_q,
    step_q,
    job_car_q,
    job_live,
    rr_q,
    job_base_q,
    job_search_q,
    job_freq_q,
    job_phase_q,
    job_ref_q,
    pass_q,
    n_first_q,
    bshift_q,
    n_q,
    ramp_cur,
    theta_68,
    hd_in_valid,
    hd_in_car,
    hd_in_gen,
    hd_in_bits,
    hfail_valid,
    hfail_car,
    nv_valid,
    nv_car,
    nv_gen,
    nv_value,
    skip_valid,
    skip_car
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer CNT_W = 16;
  localparam integer SLOT_W = 7;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer PH_W = 21;  // phase ramp, 2^-21 cycle
  localparam integer REF_W = 8;  // twice the reference symbol index
  localparam integer ANG_W = 18;  // CORDIC angle, 2^-18 cycle
  localparam integer CTAG_W = 8;
  localparam integer DRAIN = 26;
  localparam integer NV_GUARD = 140;  // symbols after the SOF that keep the header intact
  localparam [SIR_PHASE_W-1:0] QUARTER_PI = 16'd8192;

  // jobs
  localparam [1:0] JOB_EST = 2'd0;
  localparam [1:0] JOB_HDR = 2'd1;
  localparam [1:0] JOB_NV = 2'd2;

  // passes
  localparam [1:0] PASS_FREQ = 2'd0;
  localparam [1:0] PASS_SLICE = 2'd1;
  localparam [1:0] PASS_NV = 2'd2;

  // sequencer states
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_START = 5'd1;
  localparam [4:0] S_SETUP = 5'd2;
  localparam [4:0] S_RAMP = 5'd3;
  localparam [4:0] S_RUN = 5'd4;
  localparam [4:0] S_DRAIN = 5'd5;
  localparam [4:0] S_NORM = 5'd6;
  localparam [4:0] S_VEC_ACC = 5'd7;
  localparam [4:0] S_VEC_SUM = 5'd8;
  localparam [4:0] S_VWAIT = 5'd9;
  localparam [4:0] S_UPD = 5'd10;
  localparam [4:0] S_UPD2 = 5'd11;
  localparam [4:0] S_NEXT = 5'd12;
  localparam [4:0] S_FIN = 5'd13;
  localparam [4:0] S_FIN2 = 5'd14;
  localparam [4:0] S_FIN3 = 5'd15;
  localparam [4:0] S_FIN4 = 5'd16;
  localparam [4:0] S_NVFIN = 5'd17;
  localparam [4:0] S_NVFIN2 = 5'd18;
  localparam [4:0] S_DONE = 5'd19;

  input wire clk;
  input wire rst_n;
  input wire [NC*SIR_GEN_W-1:0] rf_gen;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire [NC*CNT_W-1:0] sym_count;
  input wire start_job;
  input wire [1:0] pick_job;
  input wire [SIR_CAR_W-1:0] pick_car;
  input wire [CNT_W-1:0] car_base;
  input wire car_est_ok;
  input wire car_refine;
  input wire car_search;
  input wire [SIR_FREQ_W-1:0] car_cr_freq;
  input wire [SIR_FREQ_W-1:0] car_freq;
  input wire [PH_W-1:0] car_phase;
  input wire [REF_W-1:0] car_ref;
  input wire sat_q;
  input wire norm_done;
  input wire cd_vec;
  input wire [CTAG_W-1:0] cd_out_tag;
  input wire [SIR_FREQ_W-1:0] freq_step;
  input wire [ANG_W-1:0] ang_sum_q;
  input wire [SIR_HDR_LEN-1:0] hbits_q;
  input wire [42:0] nv_prod_q;
  output reg [4:0] state_q;
  output reg [1:0] job_q;
  output reg [1:0] step_q;
  output reg [SIR_CAR_W-1:0] job_car_q;
  output wire job_live;
  output reg [SIR_CAR_W-1:0] rr_q;
  output reg [SLOT_W-1:0] job_base_q;
  output reg job_search_q;
  output reg [SIR_FREQ_W-1:0] job_freq_q;
  output reg [PH_W-1:0] job_phase_q;
  output reg [REF_W-1:0] job_ref_q;
  output reg [1:0] pass_q;
  output reg [6:0] n_first_q;
  output reg [2:0] bshift_q;
  output reg [6:0] n_q;
  output wire [PH_W-1:0] ramp_cur;
  output wire [SIR_PHASE_W-1:0] theta_68;
  output reg hd_in_valid;
  output reg [SIR_CAR_W-1:0] hd_in_car;
  output reg [SIR_GEN_W-1:0] hd_in_gen;
  output reg [SIR_HDR_LEN-1:0] hd_in_bits;
  output reg hfail_valid;
  output reg [SIR_CAR_W-1:0] hfail_car;
  output reg nv_valid;
  output reg [SIR_CAR_W-1:0] nv_car;
  output reg [SIR_GEN_W-1:0] nv_gen;
  output reg [SIR_NV_W-1:0] nv_value;
  output reg skip_valid;
  output reg [SIR_CAR_W-1:0] skip_car;

  function automatic [SIR_GEN_W-1:0] gen_of(input [SIR_CAR_W-1:0] car);
    gen_of = rf_gen[car*SIR_GEN_W+:SIR_GEN_W];
  endfunction

  function automatic [SIR_HDR_LEN-1:0] code_reversed(input [SIR_HDR_LEN-1:0] code);
    integer i;
    begin
      for (i = 0; i < SIR_HDR_LEN; i = i + 1) begin
        code_reversed[i] = code[SIR_HDR_LEN-1-i];
      end
    end
  endfunction

  // ==========================================================================
  // Job registers
  // ==========================================================================
  reg [SIR_GEN_W-1:0] job_gen_q;
  reg job_kill_q;
  reg job_refine_q;
  reg [6:0] n_last_q;
  reg [PH_W-1:0] ramp_q;
  reg [5:0] wait_q;
  reg [PH_W-1:0] mul_ramp_q;
  reg got_acc_q;
  reg got_sum_q;

  assign job_live = !job_kill_q && (job_gen_q == gen_of(
      job_car_q
  )) && !(rf_restart_valid && (rf_restart_car == job_car_q));

  // pass program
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
        if (step_q == 2'd1) begin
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

  // ramp phase of the symbol being read
  assign ramp_cur = (n_q == n_first_q) ? (job_phase_q + mul_ramp_q) : ramp_q;

  // ==========================================================================
  // Ramp and reference update
  // ==========================================================================
  wire [REF_W-1:0] pass_ref = {1'b0, n_first_q} + {1'b0, n_last_q};
  wire [REF_W-1:0] ramp_start_ofs = {n_first_q, 1'b0} - job_ref_q;
  wire [REF_W-1:0] load_ofs = 8'd136 - job_ref_q;
  reg  [REF_W-1:0] mul_ofs;

  always @(*) begin
    case (state_q)
      S_RAMP:  mul_ofs = ramp_start_ofs;
      S_UPD:   mul_ofs = pass_ref - job_ref_q;
      default: mul_ofs = load_ofs;
    endcase
  end

  always @(posedge clk) begin
    mul_ramp_q <= $signed(job_freq_q) * $signed(mul_ofs);
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  wire [CNT_W-1:0] job_count = sym_count[job_car_q*CNT_W+:CNT_W];
  wire [CNT_W-1:0] job_dist = job_count - car_base;
  wire nv_late = (job_dist > NV_GUARD[CNT_W-1:0]);
  wire [PH_W-1:0] phase_68 = job_phase_q + mul_ramp_q;
  assign theta_68 = phase_68[PH_W-1:PH_W-SIR_PHASE_W] - QUARTER_PI;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= S_IDLE;
      job_q        <= JOB_EST;
      step_q       <= 2'd0;
      job_car_q    <= {SIR_CAR_W{1'b0}};
      job_gen_q    <= {SIR_GEN_W{1'b0}};
      job_kill_q   <= 1'b0;
      rr_q         <= {SIR_CAR_W{1'b0}};
      job_base_q   <= {SLOT_W{1'b0}};
      job_refine_q <= 1'b0;
      job_search_q <= 1'b0;
      job_freq_q   <= {SIR_FREQ_W{1'b0}};
      job_phase_q  <= {PH_W{1'b0}};
      job_ref_q    <= {REF_W{1'b0}};
      pass_q       <= PASS_FREQ;
      n_first_q    <= 7'd0;
      n_last_q     <= 7'd0;
      bshift_q     <= 3'd0;
      n_q          <= 7'd0;
      ramp_q       <= {PH_W{1'b0}};
      wait_q       <= 6'd0;
      got_acc_q    <= 1'b0;
      got_sum_q    <= 1'b0;
      hd_in_valid  <= 1'b0;
      hd_in_car    <= {SIR_CAR_W{1'b0}};
      hd_in_gen    <= {SIR_GEN_W{1'b0}};
      hd_in_bits   <= {SIR_HDR_LEN{1'b0}};
      hfail_valid  <= 1'b0;
      hfail_car    <= {SIR_CAR_W{1'b0}};
      nv_valid     <= 1'b0;
      nv_car       <= {SIR_CAR_W{1'b0}};
      nv_gen       <= {SIR_GEN_W{1'b0}};
      nv_value     <= {SIR_NV_W{1'b0}};
      skip_valid   <= 1'b0;
      skip_car     <= {SIR_CAR_W{1'b0}};
    end else begin
      hd_in_valid <= 1'b0;
      hfail_valid <= 1'b0;
      nv_valid    <= 1'b0;
      skip_valid  <= 1'b0;
      if (rf_restart_valid && (rf_restart_car == job_car_q) && (state_q != S_IDLE)) begin
        job_kill_q <= 1'b1;
      end
      if (cd_vec && !cd_out_tag[0]) begin
        got_acc_q <= 1'b1;
      end
      if (cd_vec && cd_out_tag[0]) begin
        got_sum_q <= 1'b1;
      end

      case (state_q)
        S_IDLE: begin
          if (start_job) begin
            state_q    <= S_START;
            job_q      <= pick_job;
            step_q     <= 2'd0;
            job_car_q  <= pick_car;
            job_gen_q  <= gen_of(pick_car);
            job_kill_q <= 1'b0;
            rr_q       <= pick_car + 1'b1;
          end
        end

        S_START: begin
          job_base_q   <= car_base[SLOT_W-1:0];
          job_refine_q <= car_refine;
          job_search_q <= car_search;
          if (job_q == JOB_EST) begin
            job_freq_q  <= {SIR_FREQ_W{1'b0}};
            job_phase_q <= {PH_W{1'b0}};
            job_ref_q   <= {REF_W{1'b0}};
          end else begin
            job_freq_q  <= car_freq;
            job_phase_q <= car_phase;
            job_ref_q   <= car_ref;
          end
          if ((job_q == JOB_HDR) && !car_refine) begin
            job_freq_q <= car_cr_freq;
          end
          if ((job_q == JOB_HDR) && !car_est_ok) begin
            hfail_valid <= job_live;
            hfail_car   <= job_car_q;
            state_q     <= S_DONE;
          end else if ((job_q == JOB_NV) && nv_late) begin
            state_q <= S_DONE;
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
          got_acc_q <= 1'b0;
          got_sum_q <= 1'b0;
          state_q   <= S_RAMP;
        end

        S_RAMP: begin
          state_q <= S_RUN;
        end

        S_RUN: begin
          ramp_q <= ramp_cur + {job_freq_q, 1'b0};
          if (n_q == n_last_q) begin
            wait_q  <= DRAIN[5:0];
            state_q <= S_DRAIN;
          end else begin
            n_q <= n_q + 7'd1;
          end
        end

        S_DRAIN: begin
          if (wait_q != 6'd0) begin
            wait_q <= wait_q - 6'd1;
          end else if (pass_q == PASS_FREQ) begin
            state_q <= S_NORM;
          end else begin
            state_q <= S_NEXT;
          end
        end

        S_NORM: begin
          if (norm_done) begin
            state_q <= S_VEC_ACC;
          end
        end

        S_VEC_ACC: state_q <= S_VEC_SUM;

        S_VEC_SUM: state_q <= S_VWAIT;

        S_VWAIT: begin
          if (got_acc_q && got_sum_q) begin
            state_q <= S_UPD;
          end
        end

        S_UPD: begin
          state_q <= S_UPD2;
        end

        S_UPD2: begin
          job_freq_q  <= job_freq_q + freq_step;
          job_phase_q <= job_phase_q + mul_ramp_q + {ang_sum_q, 3'd0};
          job_ref_q   <= pass_ref;
          state_q     <= S_NEXT;
        end

        S_NEXT: begin
          case (job_q)
            JOB_EST: begin
              if ((step_q == 2'd0) && sat_q) begin
                skip_valid <= job_live;
                skip_car   <= job_car_q;
                state_q    <= S_DONE;
              end else if (step_q == 2'd2) begin
                state_q <= S_DONE;
              end else begin
                step_q  <= step_q + 2'd1;
                state_q <= S_SETUP;
              end
            end
            JOB_HDR: begin
              if (job_refine_q && (step_q == 2'd0)) begin
                if (sat_q) begin
                  skip_valid <= job_live;
                  skip_car   <= job_car_q;
                  state_q    <= S_FIN;
                end else begin
                  step_q  <= 2'd1;
                  state_q <= S_SETUP;
                end
              end else if (job_refine_q && (step_q == 2'd1)) begin
                step_q  <= 2'd2;
                state_q <= S_SETUP;
              end else begin
                state_q <= S_FIN;
              end
            end
            default: begin
              if (sat_q) begin
                skip_valid <= job_live;
                skip_car   <= job_car_q;
                state_q    <= S_DONE;
              end else begin
                state_q <= S_NVFIN;
              end
            end
          endcase
        end

        // header to the decoder, load values
        S_FIN: begin
          hd_in_valid <= job_live;
          hd_in_car   <= job_car_q;
          hd_in_gen   <= job_gen_q;
          hd_in_bits  <= code_reversed(hbits_q);
          state_q     <= S_FIN2;
        end

        S_FIN2: state_q <= S_FIN3;

        S_FIN3: state_q <= S_FIN4;

        S_FIN4: state_q <= S_DONE;

        S_NVFIN: state_q <= S_NVFIN2;

        S_NVFIN2: begin
          nv_valid <= job_live;
          nv_car   <= job_car_q;
          nv_gen   <= job_gen_q;
          nv_value <= (nv_prod_q[42:32] != 11'd0) ? {SIR_NV_W{1'b1}} : nv_prod_q[31:16];
          state_q  <= S_DONE;
        end

        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  wire unused_bits = &{1'b0, cd_out_tag[CTAG_W-1:1], nv_prod_q[15:0], phase_68[PH_W-SIR_PHASE_W-1:0]};

endmodule
