// ============================================================================
// sir_ob_desc.v : per-frame descriptor pool of the output buffer
// ============================================================================

module sir_ob_desc (
    clk,
    rst_n,
    alloc_valid,
    alloc_car,
    alloc_hdr,
    end_valid,
    end_car,
    end_nllr,
    mark_valid,
    mark_car,
    mark_addr,
    free_any,
    release_valid,
    release_car,
    restart_valid,
    restart_car,
    look_car,
    look_addr,
    look_hdr,
    look_nllr,
    look_mark
);

  `include "sir_defs.vh"

  localparam integer NC = SIR_NCAR;
  localparam integer NLLR_W = 4;
  localparam integer HDR_W = SIR_HDR_K + 2;
  localparam integer DESCS = SIR_OB_PAGES;
  localparam integer DESC_W = $clog2(DESCS);
  localparam integer CNT_W = DESC_W + 1;
  localparam integer ADDR_W = $clog2(SIR_OB_PAGES) + $clog2(SIR_OB_PAGE);

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;
  input wire [SIR_CAR_W-1:0] alloc_car;
  input wire [HDR_W-1:0] alloc_hdr;
  input wire end_valid;
  input wire [SIR_CAR_W-1:0] end_car;
  input wire [NLLR_W-1:0] end_nllr;
  input wire mark_valid;
  input wire [SIR_CAR_W-1:0] mark_car;
  input wire [ADDR_W-1:0] mark_addr;
  output reg free_any;
  input wire release_valid;
  input wire [SIR_CAR_W-1:0] release_car;
  input wire restart_valid;
  input wire [SIR_CAR_W-1:0] restart_car;
  input wire [SIR_CAR_W-1:0] look_car;
  input wire [ADDR_W-1:0] look_addr;
  output wire [HDR_W-1:0] look_hdr;
  output wire [NLLR_W-1:0] look_nllr;
  output wire look_mark;

  // ==========================================================================
  // Pool state
  // ==========================================================================
  reg     [    DESCS-1:0] used_q;
  reg     [SIR_CAR_W-1:0] owner_q    [0:DESCS-1];
  reg     [   DESC_W-1:0] next_q     [0:DESCS-1];
  reg     [    HDR_W-1:0] hdr_q      [0:DESCS-1];
  reg     [   NLLR_W-1:0] nllr_q     [0:DESCS-1];
  reg     [    DESCS-1:0] mark_q;
  reg     [   ADDR_W-1:0] mark_addr_q[0:DESCS-1];

  // carrier chains, oldest frame at the head
  reg     [   DESC_W-1:0] head_q     [   0:NC-1];
  reg     [   DESC_W-1:0] tail_q     [   0:NC-1];
  reg     [    CNT_W-1:0] cnt_q      [   0:NC-1];
  reg     [       NC-1:0] marked_q;

  // ==========================================================================
  // Lowest free descriptor
  // ==========================================================================
  reg     [   DESC_W-1:0] free_idx;
  integer                 s;

  always @(*) begin
    free_idx = {DESC_W{1'b0}};
    free_any = 1'b0;
    for (s = DESCS - 1; s >= 0; s = s - 1) begin
      if (!used_q[s]) begin
        free_idx = s[DESC_W-1:0];
        free_any = 1'b1;
      end
    end
  end

  wire [DESC_W-1:0] end_idx = alloc_valid ? free_idx : tail_q[end_car];
  wire [DESC_W-1:0] rel_idx = head_q[release_car];
  wire rel_alloc_same = release_valid && alloc_valid && (release_car == alloc_car);
  wire one_left = (cnt_q[alloc_car] == {{(CNT_W - 1) {1'b0}}, 1'b1});

  // only the first flagged beat of a frame is kept
  wire [DESC_W-1:0] mark_idx = alloc_valid ? free_idx : tail_q[mark_car];
  wire mark_first = mark_valid && (alloc_valid || !marked_q[mark_car]);

  // ==========================================================================
  // Chains and pool
  // ==========================================================================
  integer d;
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q   <= {DESCS{1'b0}};
      mark_q   <= {DESCS{1'b0}};
      marked_q <= {NC{1'b0}};
      for (c = 0; c < NC; c = c + 1) begin
        head_q[c] <= {DESC_W{1'b0}};
        tail_q[c] <= {DESC_W{1'b0}};
        cnt_q[c]  <= {CNT_W{1'b0}};
      end
    end else begin
      // restart frees every descriptor of the carrier at once
      if (restart_valid) begin
        for (d = 0; d < DESCS; d = d + 1) begin
          if (owner_q[d] == restart_car) begin
            used_q[d] <= 1'b0;
          end
        end
      end

      if (release_valid) begin
        used_q[rel_idx] <= 1'b0;
        head_q[release_car] <= next_q[rel_idx];
      end

      if (alloc_valid) begin
        used_q[free_idx]  <= 1'b1;
        tail_q[alloc_car] <= free_idx;
        if ((cnt_q[alloc_car] == {CNT_W{1'b0}}) || (rel_alloc_same && one_left)) begin
          head_q[alloc_car] <= free_idx;
        end
      end

      // range flag of the frame being written
      if (alloc_valid) begin
        mark_q[free_idx]    <= mark_valid;
        marked_q[alloc_car] <= mark_valid;
      end else if (mark_first) begin
        mark_q[mark_idx]   <= 1'b1;
        marked_q[mark_car] <= 1'b1;
      end
      if (restart_valid) begin
        marked_q[restart_car] <= 1'b0;
      end

      for (c = 0; c < NC; c = c + 1) begin
        if (restart_valid && (restart_car == c[SIR_CAR_W-1:0])) begin
          cnt_q[c] <= {CNT_W{1'b0}};
        end else begin
          cnt_q[c] <= cnt_q[c] +
              {{(CNT_W - 1) {1'b0}}, alloc_valid && (alloc_car == c[SIR_CAR_W-1:0])} -
              {{(CNT_W - 1) {1'b0}}, release_valid && (release_car == c[SIR_CAR_W-1:0])};
        end
      end
    end
  end

  // ==========================================================================
  // Descriptor contents
  // ==========================================================================
  always @(posedge clk) begin
    if (alloc_valid) begin
      owner_q[free_idx] <= alloc_car;
      hdr_q[free_idx]   <= alloc_hdr;
      if (cnt_q[alloc_car] != {CNT_W{1'b0}}) begin
        next_q[tail_q[alloc_car]] <= free_idx;
      end
    end
    if (end_valid) begin
      nllr_q[end_idx] <= end_nllr;
    end
    if (mark_first) begin
      mark_addr_q[mark_idx] <= mark_addr;
    end
  end

  // ==========================================================================
  // Lookup of the frame at the read head
  // ==========================================================================
  // The head frame may end on the stream in this clock, and the next beat of
  // the carrier then belongs to the following frame.
  wire [DESC_W-1:0] look_head = head_q[look_car];
  wire look_skip = release_valid && (release_car == look_car);
  wire [DESC_W-1:0] look_idx = look_skip ? next_q[look_head] : look_head;

  assign look_hdr  = hdr_q[look_idx];
  assign look_nllr = nllr_q[look_idx];

  // Earlier beats of a flagged frame may still be stored, so the flag is
  // matched to its first beat by address.
  assign look_mark = mark_q[look_idx] && (mark_addr_q[look_idx] == look_addr);

endmodule
