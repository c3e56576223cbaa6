#!/usr/bin/env python3
# ============================================================================
# gen_filter_tables.py : filter engine coefficient tables and loss report
# ============================================================================
"""Writes rtl/filter/sir_fe_tables.vh and prints the loss figures.

Usage: tools/gen_filter_tables.py [--report] [--out PATH]
"""

import argparse
import os
import sys

import numpy as np
from scipy import signal, special
from scipy.optimize import brentq

# ----------------------------------------------------------------------------
# Sizes
# ----------------------------------------------------------------------------
HB_TAPS = 19
COMP_TAPS = 9
RRC_TAPS = 127
COEF_W = 16
HB_FRAC = 15
COMP_FRAC = 14
RRC_FRAC = 15
ROLLOFFS = (0.05, 0.10, 0.20, 0.35)
# RRC length per roll-off, centred in the RRC_TAPS delay line with zero
# outer taps; the search filter has WIDE_LEN taps at every roll-off
ROLLOFF_LEN = (127, 63, 63, 63)
WIDE_LEN = 63
# Search filter that replaces the wide lowpass: an RRC of a wider roll-off,
# which still times a carrier offset by WIDE_MARGIN at roll-off 0.05
SEARCH_RRC = {0.05: 0.35}
# representative ratio of every compensator class: 2, 3, 4 to 7, 8 or more
COMP_CLASSES = ((2,), (3,), (4, 5, 6, 7), (8, 12, 16, 32, 64, 128))
CIC_STAGES = 4
WIDE_MARGIN = 0.10  # extra passband on each side, symbol-rate units
WIDE_TRANS = 0.12   # transition width of the search filter, symbol-rate units
NEIGHBOUR_DB = 20.0
GRID_LOSS_MAX = 0.05
SPS_MIN = 2.0
SPS_MAX = 3.0

# ----------------------------------------------------------------------------
# Pulse shapes
# ----------------------------------------------------------------------------


def rrc(t, a):
    t = np.atleast_1d(np.asarray(t, float))
    h = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    sing = np.abs(np.abs(t) - 1.0 / (4 * a)) < 1e-9
    rest = ~(zero | sing)
    h[zero] = 1 - a + 4 * a / np.pi
    h[sing] = a / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * a)) +
                                (1 - 2 / np.pi) * np.cos(np.pi / (4 * a)))
    x = t[rest]
    h[rest] = (np.sin(np.pi * x * (1 - a)) + 4 * a * x * np.cos(np.pi * x * (1 + a))) / \
        (np.pi * x * (1 - (4 * a * x) ** 2))
    return h


def rc_psd(f, a):
    f = np.abs(f)
    p = np.zeros_like(f)
    f1 = (1 - a) / 2
    f2 = (1 + a) / 2
    p[f <= f1] = 1
    m = (f > f1) & (f < f2)
    p[m] = 0.5 * (1 + np.cos(np.pi / a * (f[m] - f1)))
    return p


def freq_resp(h, f):
    n = np.arange(len(h))
    return np.exp(-2j * np.pi * np.outer(f, n)) @ h


def quantize(h, frac, total=None):
    q = np.round(np.asarray(h) * (1 << frac)).astype(int)
    if total is not None:
        c = len(q) // 2
        q[c] += total - int(np.sum(q))
    return q

# ----------------------------------------------------------------------------
# Loss model: 8PSK at BER 1e-3, Gaussian ISI and interference
# ----------------------------------------------------------------------------


def qfunc(x):
    return 0.5 * special.erfc(x / np.sqrt(2))


def ber_8psk(esn0):
    return 2 * qfunc(np.sqrt(2 * esn0) * np.sin(np.pi / 8)) / 3


ESN0_DB = brentq(lambda d: ber_8psk(10 ** (d / 10)) - 1e-3, 5, 25)
ESN0 = 10 ** (ESN0_DB / 10)


def isi_loss(h, sps, a, span=40):
    """SNR loss in dB of taps h behind an ideal RRC transmitter at the best phase."""
    n_taps = len(h)
    centre = (n_taps - 1) / 2
    k = np.arange(-span, span + 1)
    best = None
    for tau in np.linspace(-0.5, 0.5, 21) / sps:
        t = k[:, None] + tau - (np.arange(n_taps)[None, :] - centre) / sps
        p = rrc(t.ravel(), a).reshape(t.shape) @ h
        p0 = p[span]
        isi = np.sum(p ** 2) - p0 ** 2
        noise = np.sum(h ** 2) * sps
        loss = 10 * np.log10(ESN0 * (noise / ESN0 + isi) / p0 ** 2)
        best = loss if best is None else min(best, loss)
    return best


def neighbour_isr(h, sps, a, spacing=None):
    """Interference-to-signal ratio in dB of a neighbour 20 dB stronger at the band edge."""
    spacing = (1 + a) if spacing is None else spacing
    f = np.linspace(-sps / 2, sps / 2, 8001)
    n = np.arange(len(h)) - (len(h) - 1) / 2
    hh = np.abs(np.exp(-2j * np.pi * np.outer(f / sps, n)) @ h) ** 2
    ps = rc_psd(f, a)
    pn = 10 ** (NEIGHBOUR_DB / 10) * (rc_psd(f - spacing, a) + rc_psd(f + spacing, a))
    return 10 * np.log10(np.trapezoid(pn * hh, f) / np.trapezoid(ps * hh, f))


def total_loss(h, sps, a):
    isi = isi_loss(h, sps, a)
    isr = 10 ** (neighbour_isr(h, sps, a) / 10)
    return isi, 10 * np.log10(10 ** (isi / 10) + isr * ESN0)

# ----------------------------------------------------------------------------
# Half-band decimator
# ----------------------------------------------------------------------------


def design_hb():
    edge = (1 + max(ROLLOFFS)) / (2 * SPS_MIN) / 2
    h = signal.remez(HB_TAPS, [0, edge, 0.5 - edge, 0.5], [1, 0])
    c = HB_TAPS // 2
    side = h[0:c:2]
    side = side * 0.25 / np.sum(side)
    unique = np.round(side * (1 << HB_FRAC)).astype(int)
    unique[-1] += (1 << (HB_FRAC - 2)) - int(np.sum(unique))
    q = np.zeros(HB_TAPS, dtype=int)
    q[0:c:2] = unique
    q[c] = 1 << (HB_FRAC - 1)
    for n in range(c):
        q[HB_TAPS - 1 - n] = q[n]
    return q, edge


# ----------------------------------------------------------------------------
# CIC compensator
# ----------------------------------------------------------------------------


def cic_resp(f_out, r):
    """CIC gain at frequency f_out in cycles per engine output sample."""
    f_in = np.asarray(f_out) / (2 * r)
    num = np.sin(np.pi * f_in * r)
    den = r * np.sin(np.pi * f_in)
    g = np.ones_like(f_in)
    nz = np.abs(f_in) > 1e-12
    g[nz] = num[nz] / den[nz]
    return np.abs(g) ** CIC_STAGES


def design_comp(hb_q):
    edge = (1 + max(ROLLOFFS)) / (2 * SPS_MIN)
    f = np.linspace(0, edge, 200)
    hb = np.abs(freq_resp(hb_q / (1 << HB_FRAC), f / 2))
    sets = []
    ripple = []
    c = COMP_TAPS // 2
    for ratios in COMP_CLASSES:
        target = np.mean([1 / (cic_resp(f, r) * hb) for r in ratios], axis=0)
        basis = np.array([np.ones_like(f)] + [2 * np.cos(2 * np.pi * f * k) for k in range(1, c + 1)]).T
        coef, *_ = np.linalg.lstsq(basis, target, rcond=None)
        coef = coef / (coef[0] + 2 * np.sum(coef[1:]))
        h = np.concatenate([coef[:0:-1], coef])
        q = quantize(h, COMP_FRAC, total=1 << COMP_FRAC)
        sets.append(q)
        worst = 0
        for r in ratios:
            g = np.abs(freq_resp(q / (1 << COMP_FRAC), f)) * cic_resp(f, r) * hb
            worst = max(worst, np.max(np.abs(20 * np.log10(g))))
        ripple.append(worst)
    return sets, ripple, edge

# ----------------------------------------------------------------------------
# RRC and search filters on the sps grid
# ----------------------------------------------------------------------------


def pad(h):
    side = (RRC_TAPS - len(h)) // 2
    return np.concatenate([np.zeros(side), h, np.zeros(side)])


def rrc_taps(sps, a, beta, length):
    n = np.arange(length) - (length - 1) / 2
    h = rrc(n / sps, a) / sps * signal.windows.kaiser(length, beta)
    return pad(h / np.sum(h))


def wide_taps(sps, a):
    edge = (0.5 * (1 + a) + WIDE_MARGIN) / sps
    cut = edge + 0.5 * WIDE_TRANS / sps
    h = signal.firwin(WIDE_LEN, 2 * cut, window=('kaiser', 5.0))
    return pad(h / np.sum(h))


def search_taps(sps, r, betas):
    a = ROLLOFFS[r]
    if a in SEARCH_RRC:
        wider = ROLLOFFS.index(SEARCH_RRC[a])
        return rrc_taps(sps, SEARCH_RRC[a], betas[wider], WIDE_LEN)
    return wide_taps(sps, a)


def pick_beta(a, length):
    best = None
    for beta in (0.0, 1.0, 2.0, 3.0, 4.0):
        worst = max(total_loss(rrc_taps(s, a, beta, length), s, a)[1] for s in (2.0, 2.5, 3.0))
        if best is None or worst < best[1]:
            best = (beta, worst)
    return best[0]


def grid_tables(points, betas):
    sps = SPS_MIN + np.arange(points) * (SPS_MAX - SPS_MIN) / (points - 1)
    table = np.zeros((len(ROLLOFFS), 2, points, RRC_TAPS // 2 + 1), dtype=int)
    for r, a in enumerate(ROLLOFFS):
        for g, s in enumerate(sps):
            table[r, 0, g] = quantize(rrc_taps(s, a, betas[r], ROLLOFF_LEN[r]),
                                      RRC_FRAC)[:RRC_TAPS // 2 + 1]
            table[r, 1, g] = quantize(search_taps(s, r, betas), RRC_FRAC)[:RRC_TAPS // 2 + 1]
    return table


def interp(table, r, s, spsfrac, grid_log2):
    fb = 8 - grid_log2
    g = spsfrac >> fb
    f = spsfrac & ((1 << fb) - 1)
    t0 = table[r, s, g].astype(int)
    t1 = table[r, s, g + 1].astype(int)
    return t0 + (((t1 - t0) * f + (1 << (fb - 1))) >> fb)


def full_taps(unique):
    return np.concatenate([unique, unique[-2::-1]]) / (1 << RRC_FRAC)


def grid_mismatch(table, grid_log2, betas):
    """Worst loss of the interpolated taps against exact taps, midway between points."""
    fb = 8 - grid_log2
    worst = []
    for r, a in enumerate(ROLLOFFS):
        w = 0.0
        for g in range(1 << grid_log2):
            frac = (g << fb) + (1 << (fb - 1))
            sps = SPS_MIN + frac / 256
            ti = full_taps(interp(table, r, 0, frac, grid_log2))
            te = full_taps(quantize(rrc_taps(sps, a, betas[r], ROLLOFF_LEN[r]),
                                    RRC_FRAC)[:RRC_TAPS // 2 + 1])
            w = max(w, isi_loss(ti, sps, a) - isi_loss(te, sps, a))
        worst.append(w)
    return worst

# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------


def hexword(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (int(v) & ((1 << width) - 1)) << (i * width)
    return word


def write_vh(path, hb_q, comp_sets, table, grid_log2):
    c_hb = HB_TAPS // 2
    hb_unique = hb_q[0:c_hb:2]
    lines = []
    lines.append('// ' + '=' * 76)
    lines.append('// sir_fe_tables.vh : filter engine coefficient tables')
    lines.append('// ' + '=' * 76)
    lines.append('// Generated by tools/gen_filter_tables.py, do not edit.')
    lines.append('')
    lines.append('localparam integer SIR_FE_COEF_W      = %d;' % COEF_W)
    lines.append('localparam integer SIR_FE_HB_TAPS     = %d;' % HB_TAPS)
    lines.append('localparam integer SIR_FE_HB_UNIQUE   = %d;' % len(hb_unique))
    lines.append('localparam integer SIR_FE_HB_FRAC     = %d;' % HB_FRAC)
    lines.append('localparam integer SIR_FE_COMP_TAPS   = %d;' % COMP_TAPS)
    lines.append('localparam integer SIR_FE_COMP_UNIQUE = %d;' % (COMP_TAPS // 2 + 1))
    lines.append('localparam integer SIR_FE_COMP_FRAC   = %d;' % COMP_FRAC)
    lines.append('localparam integer SIR_FE_RRC_TAPS    = %d;' % RRC_TAPS)
    lines.append('localparam integer SIR_FE_RRC_UNIQUE  = %d;' % (RRC_TAPS // 2 + 1))
    lines.append('localparam integer SIR_FE_RRC_FRAC    = %d;' % RRC_FRAC)
    lines.append('localparam integer SIR_FE_GRID_LOG2   = %d;' % grid_log2)
    lines.append('localparam integer SIR_FE_GRID_PTS    = %d;' % ((1 << grid_log2) + 1))
    lines.append('')
    lines.append('// half-band side taps h[0], h[2], ..., centre tap is one half')
    lines.append("localparam [%d:0] SIR_FE_HB_COEF = %d'h%0*x;" % (
        len(hb_unique) * COEF_W - 1, len(hb_unique) * COEF_W,
        len(hb_unique) * COEF_W // 4, hexword(hb_unique, COEF_W)))
    lines.append('')
    lines.append('// compensator taps h[0] to h[centre], one set per ratio class')
    cu = COMP_TAPS // 2 + 1
    words = [hexword(s[:cu], COEF_W) for s in comp_sets]
    total = 0
    for i, w in enumerate(words):
        total |= w << (i * cu * COEF_W)
    lines.append("localparam [%d:0] SIR_FE_COMP_COEF = %d'h%0*x;" % (
        4 * cu * COEF_W - 1, 4 * cu * COEF_W, cu * COEF_W, total))
    lines.append('')
    lines.append('// RRC and search taps h[0] to h[centre] on the sps grid,')
    lines.append('// word ((rolloff * 2 + search) * SIR_FE_GRID_PTS + point)')
    ru = RRC_TAPS // 2 + 1
    pts = (1 << grid_log2) + 1
    nwords = len(ROLLOFFS) * 2 * pts
    wbits = ru * COEF_W
    lines.append('localparam integer SIR_FE_ROM_WORDS = %d;' % nwords)
    lines.append('localparam [%d:0] SIR_FE_RRC_ROM = {' % (nwords * wbits - 1))
    entries = []
    for r in range(len(ROLLOFFS)):
        for s in range(2):
            for g in range(pts):
                entries.append(hexword(table[r, s, g], COEF_W))
    for i in reversed(range(nwords)):
        sep = ',' if i else ''
        lines.append("  %d'h%0*x%s" % (wbits, wbits // 4, entries[i], sep))
    lines.append('};')
    with open(path, 'w') as fh:
        fh.write('\n'.join(lines) + '\n')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--report', action='store_true')
    parser.add_argument('--out', default=os.path.join(
        os.path.dirname(os.path.abspath(__file__)), '..', 'rtl', 'filter', 'sir_fe_tables.vh'))
    args = parser.parse_args()

    hb_q, hb_edge = design_hb()
    comp_sets, comp_ripple, comp_edge = design_comp(hb_q)
    betas = [pick_beta(a, n) for a, n in zip(ROLLOFFS, ROLLOFF_LEN)]

    grid_log2 = None
    for log2 in (1, 2, 3, 4):
        table = grid_tables((1 << log2) + 1, betas)
        mis = grid_mismatch(table, log2, betas)
        if args.report:
            print('grid %2d intervals: worst mismatch %s dB' % (
                1 << log2, ' '.join('%.4f' % m for m in mis)))
        if max(mis) <= GRID_LOSS_MAX / 2:
            grid_log2 = log2
            break
    write_vh(args.out, hb_q, comp_sets, table, grid_log2)

    if not args.report:
        return 0
    print('8PSK Es/N0 at BER 1e-3: %.2f dB' % ESN0_DB)
    f = np.linspace(0.5 - hb_edge, 0.5, 400)
    stop = -20 * np.log10(np.max(np.abs(freq_resp(hb_q / (1 << HB_FRAC), f))))
    f = np.linspace(0, hb_edge, 400)
    pass_dev = np.max(np.abs(20 * np.log10(np.abs(freq_resp(hb_q / (1 << HB_FRAC), f)))))
    print('half-band %d taps: passband %.4f, deviation %.4f dB, stopband %.1f dB' % (
        HB_TAPS, hb_edge, pass_dev, stop))
    print('half-band taps', [int(v) for v in hb_q])
    wide_edge = (0.5 * (1 + max(ROLLOFFS)) + WIDE_MARGIN) / SPS_MIN / 2
    print('half-band gain at the search band edge %.4f: %.3f dB' % (
        wide_edge, 20 * np.log10(np.abs(freq_resp(hb_q / (1 << HB_FRAC), [wide_edge])[0]))))
    for i, ratios in enumerate(COMP_CLASSES):
        print('compensator class %d (R %s): residual droop %.3f dB to %.4f, taps %s' % (
            i, ratios, comp_ripple[i], comp_edge, [int(v) for v in comp_sets[i]]))
    for r, a in enumerate(ROLLOFFS):
        print('roll-off %.2f: %d taps, Kaiser beta %.1f' % (a, ROLLOFF_LEN[r], betas[r]))
        for s in (2.0, 2.25, 2.5, 2.75, 3.0):
            h = full_taps(quantize(rrc_taps(s, a, betas[r], ROLLOFF_LEN[r]),
                                   RRC_FRAC)[:RRC_TAPS // 2 + 1])
            isi, tot = total_loss(h, s, a)
            print('  sps %.2f: ISI and noise loss %.3f dB, neighbour ISR %.1f dB, '
                  'total %.3f dB' % (s, isi, neighbour_isr(h, s, a), tot))
    beta63 = pick_beta(0.05, 63)
    for s in (2.0, 2.5, 3.0):
        h = full_taps(quantize(rrc_taps(s, 0.05, beta63, 63), RRC_FRAC)[:RRC_TAPS // 2 + 1])
        isi, tot = total_loss(h, s, 0.05)
        print('roll-off 0.05 sps %.1f with 63 taps (beta %.1f): ISI and noise loss %.3f dB, '
              'neighbour ISR %.1f dB, total %.3f dB' % (s, beta63, isi, neighbour_isr(h, s, 0.05), tot))
    for s in (2.0, 2.5, 3.0):
        h = full_taps(quantize(rrc_taps(s, 0.05, betas[0], ROLLOFF_LEN[0]),
                               RRC_FRAC)[:RRC_TAPS // 2 + 1])
        isr = 10 ** (neighbour_isr(h, s, 0.05, 1.2) / 10)
        print('roll-off 0.05 sps %.1f with spacing 1.2: total %.3f dB' % (
            s, 10 * np.log10(10 ** (isi_loss(h, s, 0.05) / 10) + isr * ESN0)))
    for r, a in enumerate(ROLLOFFS):
        if a in SEARCH_RRC:
            continue
        for s in (2.0, 3.0):
            h = wide_taps(s, a)
            edge = (0.5 * (1 + a) + WIDE_MARGIN) / s
            f = np.linspace(0, edge, 200)
            dev = np.max(np.abs(20 * np.log10(np.abs(freq_resp(h, f)))))
            print('search roll-off %.2f sps %.1f: passband edge %.4f, deviation %.3f dB' % (
                a, s, edge, dev))
    for r, a in enumerate(ROLLOFFS):
        if a not in SEARCH_RRC:
            continue
        edge = 0.5 * (1 + a) + WIDE_MARGIN
        for s in (2.0, 2.5, 3.0):
            for name, h in (('RRC %.2f' % SEARCH_RRC[a], search_taps(s, r, betas)),
                            ('wide lowpass', wide_taps(s, a))):
                h = full_taps(quantize(h, RRC_FRAC)[:RRC_TAPS // 2 + 1])
                gain = 20 * np.log10(np.abs(freq_resp(h, [(edge - a) / s, edge / s])))
                print('search roll-off %.2f sps %.1f, %s: gain %.1f and %.1f dB at %.3f and %.3f, '
                      'noise bandwidth %.3f, ISI and noise loss %.3f dB, neighbour ISR %.1f dB' % (
                          a, s, name, gain[0], gain[1], edge - a, edge, np.sum(h ** 2) * s,
                          isi_loss(h, s, a), neighbour_isr(h, s, a)))
    fb = 8 - grid_log2
    worst = 0.0
    for r, a in enumerate(ROLLOFFS):
        for g in range(1 << grid_log2):
            frac = (g << fb) + (1 << (fb - 1))
            s = SPS_MIN + frac / 256
            ti = full_taps(interp(table, r, 1, frac, grid_log2))
            te = full_taps(quantize(search_taps(s, r, betas), RRC_FRAC)[:RRC_TAPS // 2 + 1])
            f = np.linspace(0, (0.5 * (1 + a) + WIDE_MARGIN) / s, 300)
            d = 20 * np.log10(np.abs(freq_resp(ti, f)) / np.abs(freq_resp(te, f)))
            worst = max(worst, np.max(np.abs(d)))
    print('search filter interpolation: passband change at most %.3f dB' % worst)
    print('grid: %d intervals' % (1 << grid_log2))
    return 0


if __name__ == '__main__':
    sys.exit(main())
