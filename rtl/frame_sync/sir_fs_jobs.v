// ============================================================================
// sir_fs_jobs.v : estimator job requests and per-carrier results
// ============================================================================

module sir_fs_jobs (
    clk,
    rst_n,
    rf_restart_valid,
    rf_restart_car,
    det_valid,
    det_car,
    det_base,
    det_refine,
    det_search,
    det_cr_freq,
    hend_valid,
    hend_car,
    nv_req_valid,
    nv_req_car,
    nv_req_code,
    state_q,
    job_q,
    step_q,
    job_car_q,
    job_live,
    job_freq_q,
    job_phase_q,
    job_ref_q,
    theta_68,
    rr_q,
    start_job,
    pick_job,
    pick_car,
    car_base,
    car_est_ok,
    car_refine,
    car_search,
    car_cr_freq,
    car_code,
    car_freq,
    car_phase,
    car_ref,
    load_phase,
    load_freq
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer CNT_W = 16;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer PH_W = 21;  // phase ramp, 2^-21 cycle
  localparam integer REF_W = 8;  // twice the reference symbol index

  // jobs
  localparam [1:0] JOB_EST = 2'd0;
  localparam [1:0] JOB_HDR = 2'd1;
  localparam [1:0] JOB_NV = 2'd2;

  // sequencer states
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_FIN4 = 5'd16;
  localparam [4:0] S_DONE = 5'd19;

  input wire clk;
  input wire rst_n;
  input wire rf_restart_valid;
  input wire [SIR_CAR_W-1:0] rf_restart_car;
  input wire det_valid;
  input wire [SIR_CAR_W-1:0] det_car;
  input wire [CNT_W-1:0] det_base;
  input wire det_refine;
  input wire det_search;
  input wire [SIR_FREQ_W-1:0] det_cr_freq;
  input wire hend_valid;
  input wire [SIR_CAR_W-1:0] hend_car;
  input wire nv_req_valid;
  input wire [SIR_CAR_W-1:0] nv_req_car;
  input wire [SIR_HDR_LEN-1:0] nv_req_code;
  input wire [4:0] state_q;
  input wire [1:0] job_q;
  input wire [1:0] step_q;
  input wire [SIR_CAR_W-1:0] job_car_q;
  input wire job_live;
  input wire [SIR_FREQ_W-1:0] job_freq_q;
  input wire [PH_W-1:0] job_phase_q;
  input wire [REF_W-1:0] job_ref_q;
  input wire [SIR_PHASE_W-1:0] theta_68;
  input wire [SIR_CAR_W-1:0] rr_q;
  output wire start_job;
  output wire [1:0] pick_job;
  output wire [SIR_CAR_W-1:0] pick_car;
  output wire [CNT_W-1:0] car_base;
  output wire car_est_ok;
  output wire car_refine;
  output wire car_search;
  output wire [SIR_FREQ_W-1:0] car_cr_freq;
  output wire [SIR_HDR_LEN-1:0] car_code;
  output wire [SIR_FREQ_W-1:0] car_freq;
  output wire [PH_W-1:0] car_phase;
  output wire [REF_W-1:0] car_ref;
  output wire [NC*SIR_PHASE_W-1:0] load_phase;
  output wire [NC*SIR_FREQ_W-1:0] load_freq;

  // lowest set bit at or after the pointer, wrapping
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
  // Per-carrier requests and results
  // ==========================================================================
  reg [NC-1:0] est_pend_r;
  reg [NC-1:0] hdr_pend_r;
  reg [NC-1:0] nv_pend_r;
  reg [NC-1:0] est_ok_r;
  reg [NC-1:0] refine_r;
  reg [NC-1:0] search_r;
  reg [CNT_W-1:0] base_r[0:NC-1];
  reg [SIR_FREQ_W-1:0] cr_freq_r[0:NC-1];
  reg [SIR_HDR_LEN-1:0] code_r[0:NC-1];
  reg [SIR_FREQ_W-1:0] freq_r[0:NC-1];
  reg [PH_W-1:0] phase_r[0:NC-1];
  reg [REF_W-1:0] ref_r[0:NC-1];
  reg [SIR_PHASE_W-1:0] load_phase_r[0:NC-1];
  reg [SIR_FREQ_W-1:0] load_freq_r[0:NC-1];

  // ==========================================================================
  // Job selection
  // ==========================================================================
  wire [SIR_CAR_W:0] pick_nv = pick(nv_pend_r, rr_q);
  wire [SIR_CAR_W:0] pick_est = pick(est_pend_r, rr_q);
  wire [SIR_CAR_W:0] pick_hdr = pick(hdr_pend_r & ~est_pend_r, rr_q);
  wire pick_any = pick_nv[SIR_CAR_W] || pick_est[SIR_CAR_W] || pick_hdr[SIR_CAR_W];
  assign pick_job = pick_nv[SIR_CAR_W] ? JOB_NV : (pick_est[SIR_CAR_W] ? JOB_EST : JOB_HDR);
  assign pick_car = pick_nv[SIR_CAR_W] ? pick_nv[SIR_CAR_W-1:0] :
       (pick_est[SIR_CAR_W] ? pick_est[SIR_CAR_W-1:0] : pick_hdr[SIR_CAR_W-1:0]);
  assign start_job = (state_q == S_IDLE) && pick_any;

  // ==========================================================================
  // Job carrier lookup
  // ==========================================================================
  assign car_base = base_r[job_car_q];
  assign car_est_ok = est_ok_r[job_car_q];
  assign car_refine = refine_r[job_car_q];
  assign car_search = search_r[job_car_q];
  assign car_cr_freq = cr_freq_r[job_car_q];
  assign car_code = code_r[job_car_q];
  assign car_freq = freq_r[job_car_q];
  assign car_phase = phase_r[job_car_q];
  assign car_ref = ref_r[job_car_q];

  // ==========================================================================
  // Per-carrier registers
  // ==========================================================================
  wire job_end = (state_q == S_DONE);
  wire est_end = job_end && (job_q == JOB_EST) && job_live;
  wire hdr_end = (state_q == S_FIN4) && job_live;
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_pend_r <= {NC{1'b0}};
      hdr_pend_r <= {NC{1'b0}};
      nv_pend_r  <= {NC{1'b0}};
      est_ok_r   <= {NC{1'b0}};
      refine_r   <= {NC{1'b0}};
      search_r   <= {NC{1'b0}};
      for (c = 0; c < NC; c = c + 1) begin
        base_r[c]       <= {CNT_W{1'b0}};
        cr_freq_r[c]    <= {SIR_FREQ_W{1'b0}};
        code_r[c]       <= {SIR_HDR_LEN{1'b0}};
        freq_r[c]       <= {SIR_FREQ_W{1'b0}};
        phase_r[c]      <= {PH_W{1'b0}};
        ref_r[c]        <= {REF_W{1'b0}};
        load_phase_r[c] <= {SIR_PHASE_W{1'b0}};
        load_freq_r[c]  <= {SIR_FREQ_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (rf_restart_valid && (rf_restart_car == c[SIR_CAR_W-1:0])) begin
          est_pend_r[c] <= 1'b0;
          hdr_pend_r[c] <= 1'b0;
          nv_pend_r[c]  <= 1'b0;
          est_ok_r[c]   <= 1'b0;
        end else begin
          // job start consumes the request
          if (start_job && (pick_car == c[SIR_CAR_W-1:0])) begin
            case (pick_job)
              JOB_EST: est_pend_r[c] <= 1'b0;
              JOB_HDR: hdr_pend_r[c] <= 1'b0;
              default: nv_pend_r[c] <= 1'b0;
            endcase
          end
          if (det_valid && (det_car == c[SIR_CAR_W-1:0])) begin
            est_pend_r[c] <= 1'b1;
            est_ok_r[c]   <= 1'b0;
            refine_r[c]   <= det_refine;
            search_r[c]   <= det_search;
            base_r[c]     <= det_base;
            cr_freq_r[c]  <= det_cr_freq;
          end
          if (hend_valid && (hend_car == c[SIR_CAR_W-1:0])) begin
            hdr_pend_r[c] <= 1'b1;
          end
          if (nv_req_valid && (nv_req_car == c[SIR_CAR_W-1:0])) begin
            nv_pend_r[c] <= 1'b1;
            code_r[c]    <= nv_req_code;
          end
          if (est_end && (job_car_q == c[SIR_CAR_W-1:0]) &&
              !(det_valid && (det_car == c[SIR_CAR_W-1:0]))) begin
            est_ok_r[c] <= (step_q == 2'd2);
            freq_r[c]   <= job_freq_q;
            phase_r[c]  <= job_phase_q;
            ref_r[c]    <= job_ref_q;
          end
          if (hdr_end && (job_car_q == c[SIR_CAR_W-1:0])) begin
            freq_r[c]       <= job_freq_q;
            phase_r[c]      <= job_phase_q;
            ref_r[c]        <= job_ref_q;
            load_phase_r[c] <= theta_68;
            load_freq_r[c]  <= job_freq_q;
          end
        end
      end
    end
  end

  genvar k;
  generate
    for (k = 0; k < NC; k = k + 1) begin : g_load
      assign load_phase[k*SIR_PHASE_W+:SIR_PHASE_W] = load_phase_r[k];
      assign load_freq[k*SIR_FREQ_W+:SIR_FREQ_W]    = load_freq_r[k];
    end
  endgenerate

endmodule
