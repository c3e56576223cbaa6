#!/usr/bin/env python3
# ============================================================================
# eq_mmse_loss.py : two-ray loss of the best 8-tap T/2 equalizer
# ============================================================================
"""Prints, for the multipath cases of the test plan, the Es/N0 of the main
ray at which the MMSE 8-tap T/2 equalizer of the block reaches a given SINR
on a two-ray channel behind the RRC matched filter, and the loss there. The
taps sit at -1.5 to +2 symbols around the on-time sample.
"""

import argparse

import numpy as np

TAPS = np.arange(-3, 5) / 2.0  # symbols


def raised_cosine(t, beta):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t) * np.cos(np.pi * beta * t)
    den = 1 - (2 * beta * t) ** 2
    near = np.abs(den) < 1e-9
    out = np.where(near, np.pi / 4 * np.sinc(1 / (2 * beta)), out / np.where(near, 1, den))
    return out


def mmse_loss_db(esn0_db, delay, level_db, phase, beta, span=40):
    gain = 10 ** (-level_db / 20) * np.exp(1j * phase)
    n0 = 10 ** (-esn0_db / 10)
    k = np.arange(-span, span + 1)
    # response of symbol s - k at tap i
    g = raised_cosine(TAPS[:, None] + k[None, :], beta) + gain * raised_cosine(TAPS[:, None] + k[None, :] - delay, beta)
    noise = n0 * raised_cosine(TAPS[:, None] - TAPS[None, :], beta)
    r = g @ g.conj().T + noise
    p = g[:, k == 0][:, 0]
    q = np.real(p.conj() @ np.linalg.solve(r, p))
    sinr = q / (1 - q)
    return esn0_db - 10 * np.log10(sinr)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sinr", type=float, default=9.80, help="equalizer output SINR, dB")
    parser.add_argument("--rolloff", type=float, default=0.35)
    parser.add_argument("--phase", type=float, default=0.7, help="echo phase, rad")
    args = parser.parse_args()
    print("delay  level  esn0_dB  loss_dB")
    for delay in (0.5, 1.5):
        for level in (6, 10):
            esn0 = args.sinr
            for _ in range(30):
                esn0 = args.sinr + mmse_loss_db(esn0, delay, level, args.phase, args.rolloff)
            loss = mmse_loss_db(esn0, delay, level, args.phase, args.rolloff)
            print(f"{delay:5.1f}  {level:5d}  {esn0:7.2f}  {loss:7.2f}")


if __name__ == "__main__":
    main()
