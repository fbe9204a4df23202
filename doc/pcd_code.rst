Product code
============

The product-code decoder ``kpf_pc_decoder`` corrects blocks of a product of
two identical extended Hamming codes. This note gives the code, the soft
value format, the information layout and the decoding arithmetic exactly, so
that a model written from it predicts every decoded bit, flag and count. The
code is our own choice of a common construction and claims conformance to no
ITU-T recommendation.

Line code
---------

The line code is the extended Hamming code eH(N, K) with ``N = 2^r`` and
``K = N - r - 1``. The shipped size is r = 7, eH(128, 120). The parameter
``CODE_R`` of the RTL sets r, and only the values 3, 5 and 7 are supported,
because the output carries two information rows per beat and K is even only
for odd r.

.. list-table::
   :header-rows: 1

   * - r
     - N
     - K
     - Lines per cycle (N / 8)
     - Input beats (N / 2)
     - Output beats (K / 2)
   * - 3
     - 8
     - 4
     - 1
     - 4
     - 2
   * - 5
     - 32
     - 26
     - 4
     - 16
     - 13
   * - 7
     - 128
     - 120
     - 16
     - 64
     - 60

The positions of a line are numbered 0 to N - 1.

- Position 0 is the overall parity bit.
- Positions 1, 2, 4, ..., N/2 are the Hamming parity bits.
- Every other position carries information. The information positions, in
  increasing order, hold information bits 0 to K - 1. At r = 7 information
  bit 0 is at position 3 and bit 119 at position 127.

The syndrome of a line ``x`` is the XOR of the indices of its ones, an r-bit
value, and its parity is the XOR of all its bits. A line is a codeword when
both are zero. To encode K information bits, place them at their positions,
set parity bit ``2^i`` to the XOR of the information bits whose position has
bit i set, and then set position 0 to the XOR of all other bits.

Block
-----

A block is an N x N array of bits ``c[i][j]`` with row i and column j, in
which every row and every column is a codeword. It carries K x K information
bits ``u[a][b]`` at ``c[p(a)][p(b)]``, where ``p(k)`` is the position of
information bit k. A block is encoded by encoding the K rows at information
positions and then every column. At r = 7 a block holds 16,384 code bits and
14,400 information bits.

Soft values
-----------

Each code bit arrives as a 4-bit soft value ``{h, q}``: bit 3 is the hard
decision h, where 1 stands for code bit 1, and bits 2:0 are the reliability q.
The decoder works on the signed channel value

``R = (1 - 2h) * (2q + 1)``

so that R is odd, lies in -15 to 15 and is never zero. Code bit 0 maps to
positive values.

The tests and the coding performance run use BPSK with amplitude 1 (bit 0 as
+1, bit 1 as -1) over AWGN and quantize a received value y to
``h = (y < 0)`` and ``q = min(7, floor(4 |y|))``. This quantizer belongs to
the channel, not to the decoder, and any other one can be used.

Decoding a block
----------------

A block is decoded in 8 half-iterations, m = 0 to 7. Even m decode every row
and odd m every column, so the last half-iteration is on columns. Each
position has an extrinsic value W, a signed integer that is 0 before
half-iteration 0. A half-iteration decodes each line of its dimension from R
and W of the line's positions, with ``alpha(m)`` and ``beta(m)`` of the
block, and replaces W of every position. No line reads W written in its own
half-iteration.

The decisions D of the columns in half-iteration 7 are the decoded block
``d[i][j]``. The decoder delivers ``d[p(a)][p(b)]`` as information bit
``u[a][b]``.

- The block is uncorrectable when any of its N rows ``d[i][*]`` has a nonzero
  syndrome or parity. The columns of d are codewords by construction.
- The corrected-bit count of the block is the number of its N x N positions
  where ``d`` differs from h of the soft value.

alpha and beta
--------------

``alpha(m)`` is a 4-bit unsigned value A that stands for A / 8, and
``beta(m)`` a 4-bit unsigned value B, the extrinsic value given to a position
that has no competitor. Both come from register
tables of 8 entries, one per half-iteration. Their reset values are:

.. list-table::
   :header-rows: 1

   * - m
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - alpha(m)
     - 0
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - beta(m)
     - 4
     - 6
     - 8
     - 10
     - 12
     - 13
     - 14
     - 15

alpha(0) has no effect, because W is 0 in half-iteration 0.

Decoding a line
---------------

One line is decoded as follows. Index j runs over the N positions. Division
by a power of two rounds toward minus infinity (an arithmetic shift), and
``clamp(v, lo, hi)`` saturates v to the range.

1. Scaled extrinsic: ``E[j] = 2 * floor((A * W[j] + 8) / 16)``. E is even and
   lies in -28 to 28.
2. Input: ``R'[j] = clamp(R[j] + E[j], -31, 31)``. R' is odd and never zero,
   and fits 6 bits.
3. Hard decision ``y[j] = 1`` when ``R'[j] < 0``, else 0. Reliability
   ``a[j] = |R'[j]|``, odd, 1 to 31.
4. Syndrome S and parity P of y.
5. Least reliable positions: the key of position j is ``a[j] * N + j``. L0 to
   L3 are the positions of the four smallest keys, L0 the smallest. Among
   equal reliabilities the lower position comes first.
6. Test patterns ``t = 0`` to 15 with bits t0 to t3. Pattern t flips the set
   ``F(t) = {Lb : tb = 1}``. Its syndrome is ``S(t) = S XOR Lb`` over the
   b in t, and its parity ``P(t) = P XOR (t0 XOR t1 XOR t2 XOR t3)``.

   - ``P(t) = 1``: the candidate is valid and corrects position
     ``c(t) = S(t)`` (position 0 when ``S(t) = 0``). The candidate is y with
     the positions of F(t) and c(t) inverted. When c(t) is in F(t), the two
     inversions cancel.
   - ``P(t) = 0`` and ``S(t) = 0``: the candidate is valid and is y with F(t)
     inverted.
   - ``P(t) = 0`` and ``S(t) != 0``: the candidate is invalid.

   Exactly the 8 patterns with ``P(t) = 1`` are always valid.
7. Metric of a valid candidate: the sum of ``a[j]`` over the positions where
   it differs from y. In terms of the pattern this is the sum of ``a[Lb]``
   over F(t), plus ``a[c(t)]`` when ``P(t) = 1`` and c(t) is not in F(t), or
   minus ``a[c(t)]`` when it is. A metric lies in 0 to 155 and fits 8 bits.
8. Decision: D is the valid candidate of least metric ``MD``. Among equal
   metrics the lower pattern number wins.
9. Competitor at position j: the least metric ``MC[j]`` among the valid
   candidates whose bit j differs from ``D[j]``. Only the positions L0 to L3
   and the corrected positions of the 8 patterns with ``P(t) = 1`` can have
   one, at most 12 positions of a line.
10. Soft output: ``F[j] = (1 - 2 D[j]) * (MC[j] - MD)`` where position j has
    a competitor.
11. New extrinsic: ``W[j] = clamp(F[j] - R'[j], -15, 15)`` where position j
    has a competitor, and ``W[j] = (1 - 2 D[j]) * B`` where it has none. W
    fits 5 bits.
12. Corrected count of the line: the number of positions where ``D[j]``
    differs from h. The block's count is the sum over the columns of
    half-iteration 7.

Worked example
--------------

At r = 3 (N = 8), with ``alpha(m) = 0`` and ``beta(m) = 4``, take soft values
that give ``R = (+7, -5, +3, +1, -3, +9, +11, +13)`` and W = 0. Then R' = R,
y = ``(0, 1, 0, 0, 1, 0, 0, 0)``, the syndrome is ``1 XOR 4 = 5`` and the
parity is 0. The keys sort as position 3 (a = 1), 2 (3), 4 (3), 1 (5), so
L0 = 3, L1 = 2, L2 = 4, L3 = 1.

- t = 0: ``P(t) = 0``, ``S(t) = 5``, invalid.
- t = 1: flips 3, ``S(t) = 6``, ``P(t) = 1``, corrects 6. Metric
  ``1 + 11 = 12``.
- t = 4: flips 4, ``S(t) = 1``, ``P(t) = 1``, corrects 1. Metric
  ``3 + 5 = 8``.
- t = 12: flips 4 and 1, ``S(t) = 0``, ``P(t) = 0``, valid. Metric
  ``3 + 5 = 8``. It is the same codeword as t = 4.
- t = 8: flips 1, ``S(t) = 4``, ``P(t) = 1``, corrects 4. Metric 8, again the
  same codeword.

No candidate has a metric below 8, so D is the candidate of t = 4, y with
positions 1 and 4 inverted: all zeros, with ``MD = 8``. The other valid
candidates are t = 1 (metric 12), 2 (16), 7 (14) and 11 (18), and patterns
8, 12, 13 and 14 give the decision's codeword again. Every position has a
competitor here. The competitor metrics are ``(14, 12, 14, 12, 12, 18, 12,
16)``, so ``F = (6, 4, 6, 4, 4, 10, 4, 8)`` and the new
``W = (-1, 9, 3, 3, 7, 1, -7, -5)``. The corrected count of the line is 2.
The model's own tests check this example.
