// ============================================================================
// sir_fe_ref_pkg.sv : bit-exact reference model of one engine carrier
// ============================================================================

package sir_fe_ref_pkg;

  `include "sir_defs.vh"
  `include "sir_fe_tables.vh"

  localparam int SPAN = 80;
  localparam int LAG = 32;
  localparam int NT = SIR_FE_RRC_TAPS;
  localparam int NU = SIR_FE_RRC_UNIQUE;
  localparam int WORD_W = NU * 16;

  typedef struct packed {
    logic signed [15:0] q1;
    logic signed [15:0] i1;
    logic signed [15:0] q0;
    logic signed [15:0] i0;
    logic sat;
    logic retune;
  } pair_t;

  function automatic int sat16(longint v);
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return int'(v);
  endfunction

  function automatic int round_shift(longint acc, int sh);
    return sat16((acc + (longint'(1) <<< (sh - 1))) >>> sh);
  endfunction

  function automatic int hb_tap(int n);
    if (n == 9) return 16384;
    if (n % 2 != 0) return 0;
    if (n > 9) n = 18 - n;
    return int'($signed(SIR_FE_HB_COEF[(n/2)*16+:16]));
  endfunction

  function automatic int comp_tap(int cls, int n);
    if (n > 4) n = 8 - n;
    return int'($signed(SIR_FE_COMP_COEF[(cls*5+n)*16+:16]));
  endfunction

  function automatic int rom_tap(int word, int u);
    return int'($signed(SIR_FE_RRC_ROM[word*WORD_W+u*16+:16]));
  endfunction

  function automatic int ratio_class(int r);
    if (r >= 8) return 3;
    if (r >= 4) return 2;
    if (r == 3) return 1;
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // One carrier: half-band, compensator, RRC and search filter
  // --------------------------------------------------------------------------
  class sir_fe_ref;
    int satth;
    int cls;
    int taps[2][NU];
    int hb_i[19];
    int hb_q[19];
    bit hist[SPAN+LAG];
    int cp_i[9];
    int cp_q[9];
    int rr_i[NT];
    int rr_q[NT];

    // taps at the exact sps: linear interpolation between two grid tables
    function void form_taps(int roll, int spsfrac);
      int g, f, lo, hi;
      g = spsfrac / 16;
      f = spsfrac % 16;
      for (int s = 0; s < 2; s++) begin
        for (int u = 0; u < NU; u++) begin
          lo = rom_tap((roll * 2 + s) * 17 + g, u);
          hi = rom_tap((roll * 2 + s) * 17 + g + 1, u);
          taps[s][u] = lo + (((hi - lo) * f + 8) >>> 4);
        end
      end
    endfunction

    function void restart(logic [SIR_CFG_W-1:0] cfg);
      satth = int'(cfg[SIR_CFG_SATTH_LSB+:8]);
      cls   = ratio_class(int'(cfg[SIR_CFG_RATIO_LSB+:8]));
      form_taps(int'(cfg[SIR_CFG_ROLLOFF_LSB+:2]), int'(cfg[SIR_CFG_SPSFRAC_LSB+:8]));
      foreach (hb_i[j]) begin
        hb_i[j] = 0;
        hb_q[j] = 0;
      end
      foreach (hist[j]) hist[j] = 0;
      foreach (cp_i[j]) begin
        cp_i[j] = 0;
        cp_q[j] = 0;
      end
      foreach (rr_i[j]) begin
        rr_i[j] = 0;
        rr_q[j] = 0;
      end
    endfunction

    // one pair in, one output of each filter choice out
    function void step(pair_t p, output int yi[2], output int yq[2], output bit sat,
                       output bit retune);
      longint ai, aq;
      int hbo_i, hbo_q, cpo_i, cpo_q, cnt, n;

      // half-band, newer sample of the pair in the newest slot
      for (int j = 18; j >= 2; j--) begin
        hb_i[j] = hb_i[j-2];
        hb_q[j] = hb_q[j-2];
      end
      hb_i[1] = p.i0;
      hb_q[1] = p.q0;
      hb_i[0] = p.i1;
      hb_q[0] = p.q1;
      ai = 0;
      aq = 0;
      for (int j = 0; j < 19; j++) begin
        ai += longint'(hb_tap(j)) * hb_i[j];
        aq += longint'(hb_tap(j)) * hb_q[j];
      end
      hbo_i = round_shift(ai, 15);
      hbo_q = round_shift(aq, 15);

      // saturation share over the span
      for (int j = SPAN + LAG - 1; j >= 1; j--) hist[j] = hist[j-1];
      hist[0] = p.sat;
      cnt = 0;
      for (int j = LAG; j < SPAN + LAG; j++) cnt += hist[j];
      sat = (cnt * 256) > (satth * SPAN);
      retune = p.retune;

      // compensator
      for (int j = 8; j >= 1; j--) begin
        cp_i[j] = cp_i[j-1];
        cp_q[j] = cp_q[j-1];
      end
      cp_i[0] = hbo_i;
      cp_q[0] = hbo_q;
      ai = 0;
      aq = 0;
      for (int j = 0; j < 9; j++) begin
        ai += longint'(comp_tap(cls, j)) * cp_i[j];
        aq += longint'(comp_tap(cls, j)) * cp_q[j];
      end
      cpo_i = round_shift(ai, 14);
      cpo_q = round_shift(aq, 14);

      // RRC and search filter on one delay line
      for (int j = NT - 1; j >= 1; j--) begin
        rr_i[j] = rr_i[j-1];
        rr_q[j] = rr_q[j-1];
      end
      rr_i[0] = cpo_i;
      rr_q[0] = cpo_q;
      for (int s = 0; s < 2; s++) begin
        ai = 0;
        aq = 0;
        for (int j = 0; j < NT; j++) begin
          n = (j > NU - 1) ? NT - 1 - j : j;
          ai += longint'(taps[s][n]) * rr_i[j];
          aq += longint'(taps[s][n]) * rr_q[j];
        end
        yi[s] = round_shift(ai, 15);
        yq[s] = round_shift(aq, 15);
      end
    endfunction
  endclass

endpackage
