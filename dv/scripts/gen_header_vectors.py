#!/usr/bin/env python3
# ============================================================================
# gen_header_vectors.py : BCH (36,18) header decoder vectors from galois
# ============================================================================
"""Writes dv/tests/cases/header_vectors.txt for the header decoder testbench.

Every line holds one received word and the expected decoder result:

    <received> <ok> <ncorr> <code> <class>

received and code are 36-bit words in hex, bit i the coefficient c_i. The
expected result comes from the galois BCH decoder over the same field. A word
that galois decodes is expected with its correction count whatever its
modulation field, and a failed word is expected back unchanged with a count of
zero.
"""

import argparse
import itertools
import pathlib
import random

import galois
import numpy as np

N_FULL = 63
K_FULL = 45
N = 36
K = 18
PARITY = N - K
MOD_LSB = 16  # modulation field within the 18 header bits
SEED = 20260612

GF = galois.GF(2**6, irreducible_poly="x^6 + x + 1")
GF2 = galois.GF2
ALPHA = GF.primitive_element


# ----------------------------------------------------------------------------
# Code construction
# ----------------------------------------------------------------------------
def generator_poly():
    g = galois.Poly.One(GF2)
    for power in (1, 3, 5):
        g = galois.lcm(g, (ALPHA**power).minimal_poly())
    assert g.degree == PARITY
    return g


G_POLY = generator_poly()
BCH = galois.BCH(N_FULL, K_FULL, extension_field=GF)
assert BCH.generator_poly == G_POLY
assert BCH.t == 3


def encode(header):
    """Systematic codeword c_0..c_35 of the 18 header bits h_0..h_17."""
    h = galois.Poly(list(reversed(header)), field=GF2)
    shifted = h * galois.Poly.Degrees([PARITY], field=GF2)
    parity = shifted % G_POLY
    word = shifted + parity
    coeffs = [0] * N
    for degree, value in zip(word.nonzero_degrees, word.nonzero_coeffs):
        coeffs[int(degree)] = int(value)
    return coeffs


def to_int(bits):
    return sum(bit << i for i, bit in enumerate(bits))


def from_int(value):
    return [(value >> i) & 1 for i in range(N)]


# ----------------------------------------------------------------------------
# Reference decoding
# ----------------------------------------------------------------------------
def decode(received):
    """Expected (ok, ncorr, code) of one received word c_0..c_35."""
    descending = GF2(list(reversed(received)))
    word, nerr = BCH.decode(descending, output="codeword", errors=True)
    if nerr < 0:
        return 0, 0, received
    code = [int(bit) for bit in reversed(word)]
    distance = sum(a ^ b for a, b in zip(code, received))
    assert distance == nerr <= 3
    return 1, nerr, code


# ----------------------------------------------------------------------------
# Error patterns
# ----------------------------------------------------------------------------
def random_header(rng, reserved=False):
    header = [rng.randrange(2) for _ in range(K)]
    if not reserved:
        while header[MOD_LSB] & header[MOD_LSB + 1]:
            header[MOD_LSB] = rng.randrange(2)
            header[MOD_LSB + 1] = rng.randrange(2)
    else:
        header[MOD_LSB] = 1
        header[MOD_LSB + 1] = 1
    return header


def with_errors(code, positions):
    received = list(code)
    for position in positions:
        received[position] ^= 1
    return received


def weight5_s1_s3_zero():
    """Weight-5 words in the kept positions with S1 = S3 = 0 and S5 != 0."""
    powers = np.array([int(ALPHA**i) for i in range(N_FULL)], dtype=np.int64)
    words = []
    for subset in itertools.combinations(range(N), 5):
        s1 = 0
        s3 = 0
        for i in subset:
            s1 ^= powers[i]
            s3 ^= powers[(3 * i) % N_FULL]
        if s1 == 0 and s3 == 0:
            s5 = 0
            for i in subset:
                s5 ^= powers[(5 * i) % N_FULL]
            if s5 != 0:
                words.append(subset)
    return words


def build(rng):
    cases = []

    def add(received, label):
        ok, ncorr, code = decode(received)
        cases.append((to_int(received), ok, ncorr, to_int(code), label))

    # weight 0
    add([0] * N, "w0")
    for _ in range(200):
        add(encode(random_header(rng)), "w0")

    # weight 1, every position
    for _ in range(4):
        code = encode(random_header(rng))
        for position in range(N):
            add(with_errors(code, [position]), "w1")

    # weight 2, every pair
    for pair in itertools.combinations(range(N), 2):
        add(with_errors(encode(random_header(rng)), pair), "w2")

    # weights 3 to 6, random
    for weight, count in ((3, 2500), (4, 2500), (5, 1000), (6, 1000)):
        for _ in range(count):
            code = encode(random_header(rng))
            add(with_errors(code, rng.sample(range(N), weight)), f"w{weight}")

    # weight 4 that looks like one error to S1 and S3
    for subset in weight5_s1_s3_zero():
        for drop in subset:
            code = encode(random_header(rng))
            positions = [i for i in subset if i != drop]
            add(with_errors(code, positions), "r3")

    # uniformly random words
    for _ in range(1000):
        add([rng.randrange(2) for _ in range(N)], "rand")

    # reserved modulation with 0 to 3 errors
    for weight in range(4):
        for _ in range(50):
            code = encode(random_header(rng, reserved=True))
            add(with_errors(code, rng.sample(range(N), weight)), f"rsvd{weight}")

    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases/header_vectors.txt")
    args = parser.parse_args()

    rng = random.Random(SEED)
    for _ in range(20):
        header = random_header(rng)
        ref = BCH.encode(GF2(list(reversed(header))))
        assert [int(bit) for bit in reversed(ref)] == encode(header)

    cases = build(rng)
    path = pathlib.Path(args.out)
    with path.open("w") as out:
        out.write("# generated by dv/scripts/gen_header_vectors.py, do not edit\n")
        out.write(f"# g(x) = {G_POLY}\n")
        out.write("# received ok ncorr code class\n")
        for received, ok, ncorr, word, label in cases:
            out.write(f"{received:09x} {ok} {ncorr} {word:09x} {label}\n")
    counts = {}
    for case in cases:
        counts[case[4]] = counts.get(case[4], 0) + 1
    print(f"{len(cases)} vectors: " + ", ".join(f"{k} {v}" for k, v in counts.items()))


if __name__ == "__main__":
    main()
