=====================================
Header Decoder (sir_header_dec)
=====================================

1 Design
========

The header decoder corrects up to three errors in the 36 hard bits of a frame
header and returns the 18 header bits. It is a fixed-latency pipeline with no
per-carrier state. It accepts one header in every clock and never stalls, so
headers of all 16 carriers can be in flight together. Results leave in input
order with the carrier and generation of their input. The decoder does not
check generations itself, because its consumers do.

Decoding follows the usual steps for a binary BCH code: syndromes from XOR
trees, the error locator from the inversionless Berlekamp-Massey algorithm
unrolled over its three iterations, a parallel Chien search over the kept
positions and the failure rules of section 5.

2 Ports
=======

The ports are listed in the following table. Widths come from
``sir_defs.vh``.

==================  ======  ======================================================
Port                Dir     Meaning
==================  ======  ======================================================
``hd_in_valid``     in      one header in this clock
``hd_in_car``       in      carrier, passed through
``hd_in_gen``       in      generation, passed through
``hd_in_bits``      in      received word, bit i is coefficient c_i
``hd_out_valid``    out     result of the header presented 8 clocks earlier
``hd_out_car``      out     carrier of that header
``hd_out_gen``      out     generation of that header
``hd_out_ok``       out     1 when decoded, 0 on failure
``hd_out_bits``     out     c_35 down to c_18 as bits 17 down to 0
``hd_out_ncorr``    out     number of corrected bits, 0 to 3, 0 on failure
``hd_out_code``     out     corrected 36-bit word, bit i is c_i
==================  ======  ======================================================

On failure ``hd_out_code`` and ``hd_out_bits`` carry the received word
unchanged. A word decoded to the reserved modulation is returned as decoded,
with its corrected bits and count. The consumers test the modulation field
themselves. The frame synchronizer fails such a header, so no frame is
delivered with it, ``HDR_STATUS`` shows it as ``RESULT`` 3 and ``HDR_CORR``
leaves its corrections out.

3 Code
======

The code is the binary (63,45) BCH code with t = 3, shortened to (36,18). The
field GF(2^6) is built from x^6 + x + 1 with alpha a root. The generator is
the least common multiple of the minimal polynomials of alpha, alpha^3 and
alpha^5:

::

  g(x) = x^18 + x^17 + x^16 + x^15 + x^9 + x^7 + x^6 + x^3 + x^2 + x + 1

The code is systematic. With h(x) the sum of h_j x^j over the 18 header bits,
the codeword is

::

  c(x) = h(x) x^18 + (h(x) x^18 mod g(x))

so c_18 to c_35 are the header bits h_0 to h_17 and c_0 to c_17 the parity.
Positions 36 to 62 are shortened and always zero. Header symbol n of the
frame carries c_(35-n). The modulation field is h_17 h_16, that is bits
``SIR_HDR_MOD_LSB + 1`` and ``SIR_HDR_MOD_LSB`` of ``hd_out_bits``.

4 Decoding
==========

4.1 Syndromes
-------------

S1, S3 and S5 are the received polynomial evaluated at alpha, alpha^3 and
alpha^5. Each is an XOR tree over the 36 bits. S2 = S1^2 and S4 = S2^2 are
formed by squaring. S6 is not needed: the discrepancy of the last, even
iteration is always zero for a binary code, so the algorithm below stops
after its third step.

4.2 Error locator
-----------------

The locator is formed by the inversionless Berlekamp-Massey algorithm for
binary codes, with coefficients lam_0 to lam_4 kept. The steps are:

::

  lam = 1, aux = 1, gamma = 1, L = 0
  for k = 0, 1, 2
    delta = sum over i = 0..4 of lam_i S_(2k+1-i), with S_j = 0 for j < 1
    next  = gamma lam + delta x aux
    if delta != 0 and L <= k
      aux = x lam, gamma = delta, L = 2k + 1 - L
    else
      aux = x^2 aux
    lam = next

The coefficient of x^4 is kept because a weight-4 error can raise L to 4. A
locator cut to four coefficients could then show a single root and pass as
one correction. A term of x^5 can only appear with S1 = S3 = 0 and S5
nonzero, which gives L = 5, so it is dropped.

4.3 Chien search
----------------

The locator is evaluated at alpha^-i for each kept position i from 0 to 35,
all in parallel. A zero marks an error at position i. The degree of the
locator is the index of its highest nonzero coefficient.

5 Failure Rules
===============

A header is reported as decoded only when all of the following hold:

1. L is 3 or less.
2. The degree of the locator equals L.
3. The number of roots among the 36 kept positions equals the degree.

Rule 3 also catches roots in the shortened positions, which are never
evaluated. A locator whose degree differs from its number of roots is never
reported as a correction. When the rules hold, the bits at the roots are
inverted and ``hd_out_ncorr`` is the number of roots.

6 Pipeline
==========

The stages are listed in the following table. A header presented in clock n
returns in clock n + 8.

=======  ==================================================
Stage    Work
=======  ==================================================
1        S1, S3, S5
2        S2, S4, iteration 0
3        discrepancy of iteration 1
4        locator update of iteration 1
5        discrepancy of iteration 2
6        locator update of iteration 2
7        Chien search, locator degree
8        root count, failure rules, correction
=======  ==================================================

The valid bit of every stage is reset, so a reset drops all headers in
flight.

7 Verification
==============

The testbench (``make unit-header``) checks the decoder bit-exactly against
vectors written by ``dv/scripts/gen_header_vectors.py`` into
``dv/tests/cases/header_vectors.txt``. The script builds GF(2^6) and g(x) with
galois, checks g(x) against the galois BCH code, encodes, and decodes every
received word with the galois BCH decoder. That decoder fails a word whose
locator has roots outside the kept positions. A word that decodes to the
reserved modulation is expected as decoded. The vector classes are listed in
the following table.

============  ======  ===============================================================
Class         Count   Content
============  ======  ===============================================================
w0            201     codewords, no error
w1            144     every single-bit error on four codewords
w2            630     every pair of positions
w3            2500    random triple errors
w4            2500    random weight 4
r3            325     weight 4 with S1 = S3 = 0 in effect: a weight-5 word with
                      S1 = S3 = 0 and S5 nonzero, less one of its bits
w5, w6        2000    random weights 5 and 6
rand          1000    uniformly random words
rsvd0..3      200     reserved modulation with 0 to 3 errors
============  ======  ===============================================================

The vectors are sent once back to back from 16 carriers in turn, once with
random gaps and carriers, and in part again in the first clocks after a reset
applied with headers in flight. Every result is checked for its fields, its
carrier and generation, and its latency. The bound checker asserts the
latency, the pass-through of the tag, an unchanged word on failure, a
distance equal to ``hd_out_ncorr`` on success and the root-count rule. The
last run gave 19032 passed and 0 failed.
