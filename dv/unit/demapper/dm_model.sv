// ============================================================================
// dm_model.sv : demapper arithmetic model, from the demapper datasheet
// ============================================================================

package dm_model_pkg;

  localparam int C_DIAG = 2896;
  localparam int UNIT = 4096;
  localparam int NV_INIT = 16384;
  localparam int NV_FLOOR = 64;
  localparam int SYM_SHIFT = 6;
  localparam int HDR_SHIFT = 2;
  localparam logic [31:0] SOF_WORD = 32'h65D0_2A49;
  localparam logic [31:0] PILOT_WORD = 32'h0000_0000;

  localparam int KIND_NONE = 0;
  localparam int KIND_SOF = 1;
  localparam int KIND_HDR = 2;
  localparam int KIND_DATA = 3;
  localparam int KIND_PILOT = 4;

  // 8PSK table, row k is the point at angle k * pi / 4
  // bits[k] is "b0 b1 b2" read left to right
  localparam string PSK8_BITS[8] = '{"001", "000", "100", "110", "010", "011", "111", "101"};
  localparam int PSK8_I[8] = '{UNIT, C_DIAG, 0, -C_DIAG, -UNIT, -C_DIAG, 0, C_DIAG};
  localparam int PSK8_Q[8] = '{0, C_DIAG, UNIT, C_DIAG, 0, -C_DIAG, -UNIT, -C_DIAG};

  function automatic int psk8_bit(int k, int b);
    return (PSK8_BITS[k][b] == "1") ? 1 : 0;
  endfunction

  function automatic longint lmax(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint labs(longint a);
    return (a < 0) ? -a : a;
  endfunction

  // floor division by 2^n of a signed value
  function automatic longint fshr(longint a, int n);
    return a >>> n;
  endfunction

  // --------------------------------------------------------------------------
  // Section 4: reference points
  // --------------------------------------------------------------------------
  function automatic void bpsk_point(int r, int b, output int pi, output int pq);
    int s;
    s  = b ? -1 : 1;
    pi = (r == 0) ? s * C_DIAG : -s * C_DIAG;
    pq = s * C_DIAG;
  endfunction

  function automatic void data_point(int modulation, int r, int b[3], output int pi, output int pq);
    if (modulation == 0) begin
      bpsk_point(r, b[0], pi, pq);
    end else if (modulation == 1) begin
      pi = b[0] ? -C_DIAG : C_DIAG;
      pq = b[1] ? -C_DIAG : C_DIAG;
    end else begin
      for (int k = 0; k < 8; k++) begin
        if (psk8_bit(k, 0) == b[0] && psk8_bit(k, 1) == b[1] && psk8_bit(k, 2) == b[2]) begin
          pi = PSK8_I[k];
          pq = PSK8_Q[k];
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Section 5: metric differences, by enumeration of the 8PSK points
  // --------------------------------------------------------------------------
  function automatic void metrics(int i, int q, int modulation, int r, output longint d[3]);
    longint a, b, cp, dp;
    longint proj[8];
    a  = 256 * longint'(i);
    b  = 256 * longint'(q);
    cp = 181 * (longint'(i) + q);
    dp = 181 * (longint'(q) - i);
    d  = '{0, 0, 0};
    case (modulation)
      0: d[0] = (r == 0) ? 2 * cp : 2 * dp;
      1: begin
        d[0] = 362 * longint'(i);
        d[1] = 362 * longint'(q);
      end
      default: begin
        proj = '{a, cp, b, dp, -a, -cp, -b, -dp};
        for (int bit_n = 0; bit_n < 3; bit_n++) begin
          longint best0, best1;
          best0 = -(longint'(1) << 40);
          best1 = -(longint'(1) << 40);
          for (int k = 0; k < 8; k++) begin
            if (psk8_bit(k, bit_n) == 0) best0 = lmax(best0, proj[k]);
            else best1 = lmax(best1, proj[k]);
          end
          d[bit_n] = best0 - best1;
        end
      end
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Section 6.1: error energy
  // --------------------------------------------------------------------------
  function automatic int energy(int i, int q, int ri, int rq);
    longint ei, eq, e;
    ei = i - ri;
    eq = q - rq;
    if (ei > 4096) ei = 4096;
    if (ei < -4096) ei = -4096;
    if (eq > 4096) eq = 4096;
    if (eq < -4096) eq = -4096;
    e = (ei * ei + eq * eq) >>> 8;
    return (e > 65535) ? 65535 : int'(e);
  endfunction

  // --------------------------------------------------------------------------
  // Section 7: reciprocal
  // --------------------------------------------------------------------------
  function automatic int seed(int k);
    return ((1 << 19) + 65 + 2 * k) / (130 + 4 * k);
  endfunction

  function automatic void reciprocal(int nv, output longint y1, output int p);
    longint v, m, y0, u, t;
    v = (nv < NV_FLOOR) ? NV_FLOOR : nv;
    p = 0;
    for (int k = 0; k < 16; k++) if (v >= (longint'(1) << k)) p = k;
    m  = v << (15 - p);
    y0 = seed(int'((m >> 10) & 31));
    u  = m * y0;
    t  = ((longint'(1) << 28) - u) >>> 12;
    y1 = (y0 * t) >>> 12;
  endfunction

  // --------------------------------------------------------------------------
  // Section 8: scaling
  // --------------------------------------------------------------------------
  function automatic int llr(longint d, longint y1, int p, int gain);
    longint s, m, prod, mag;
    s    = (gain * y1) >>> 8;
    m    = labs(d) >>> 9;
    prod = m * s;
    mag  = (prod + (longint'(1) << (3 + p))) >>> (4 + p);
    if (mag > 31) mag = 31;
    if (mag < 1) mag = 1;
    return (d < 0) ? -int'(mag) : int'(mag);
  endfunction

endpackage
