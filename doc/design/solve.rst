tce_solve
=========

tce_solve turns each segment record from tce_stats into a weight record for
tce_eq. It computes the MMSE-IRC weights of all layers of a segment jointly,

  W = (H^H R^-1 H + I)^-1 H^H R^-1,

where H is the segment mean channel (antennas by layers) and R is the
interference-plus-noise covariance, loaded on its diagonal in proportion to
the noise variance. The solve is done by a Cholesky factor of R, its
triangular inverse, the whitened channel, the layer Gram matrix plus
identity and its Cholesky factor, in block floating point. Diagonal-noise
MMSE is the same computation with R = noise I, and MRC is the same
computation without whitening and with the Gram matrix cut to its diagonal.
Reciprocals and reciprocal square roots come from a constant seed table and
Newton steps.

Every segment is solved three ways side by side: with the normal loading
(pass 0), with the heavier loading (pass 1), and as MRC (the MRC candidate).
The first of these whose pivots pass is used, so a retry or a fallback
never costs a solver slot.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Function
   * - ctx_flush
     - in
     - NUM_CTX
     - drop every segment of the context
   * - seg_rec_valid, seg_rec_ready, seg_rec
     - in, out, in
     - seg_rec_t
     - segment records from tce_stats
   * - wt_rec_valid, wt_rec_ready, wt_rec
     - out, in, out
     - wt_rec_t
     - weight records to tce_eq
   * - ctx_cfg
     - in
     - ctx_cfg_t per context
     - slot number and the rx_mode of each user
   * - rec_valid, rec_ready, rec_event
     - out, in, out
     - rec_event_t
     - REC_FALLBACK events to tce_ras
   * - sat_event
     - out
     - 1
     - high in a cycle in which a result saturated
   * - busy
     - out
     - NUM_CTX
     - a segment of the context is held

Operation
---------

The unit holds a number of solver lanes (14 in a build with eight antennas,
8 with four and 6 with two). Only the eight-antenna count has been
measured: back-to-back four-layer records take 55.8 cycles a segment with
IRC (rate phase of solve_seed1) and 43.1 without it (solve_reduced_seed3).
Segment records are dealt to the lanes in
turn, and a record is accepted when the next lane in turn is free. Each
lane solves its segment alone, so the lanes together start one segment
every SEG_CYCLES (64) cycles as long as a lane finishes within the number
of lanes times 64 cycles. Weight records leave in the order the segment
records arrived, because the lanes are read out in the same turn.

A lane runs its three candidates (pass 0, pass 1 and the MRC candidate) at
the same time, each on a sequencer of its own with its own reciprocal
square root pipeline. The three sequencers share the lane's dot product
pipeline, which takes one dot product of up to eight complex terms a cycle,
by fixed priority (pass 0 first). Every segment runs all three candidates
to their end or to their first failing pivot, so the time a lane takes does
not grow when a segment retries or falls back.

Every step is pipelined for the 2,712 ps clock (doc/synthesis.rst gives
the timing of a lane), and the pipelining changes no result, only the time
a lane takes. The dot product pipeline has five
stages (operands, products, sum, scaling and rounding), and a conjugated
operand is formed inside the product stage. The reciprocal square root
takes nine cycles. The channel normalization, the loaded covariance, the
Gram matrix, the row normalization and the noise variance each find a
largest value or its leading one in a cycle of their own, ahead of the
shift that uses it.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - tce_solve
     - Mode of the segment, dispatch to the lanes, collection in order,
       fallback events, flush and busy
   * - tce_solve_lane
     - Channel normalization and noise floor, the three candidates, their
       arbitration and the selection
   * - tce_solve_pass
     - Sequencer and matrices of one candidate: both Cholesky factors and
       inverses, and the matrix products (whitening, Gram matrix, Z, V and U)
   * - tce_solve_cov
     - Loaded covariance of pass 0 or pass 1
   * - tce_solve_gram
     - Gram matrix plus identity, its normalization and the dead layers
   * - tce_solve_norm
     - Scratch rows of a product, their normalization and the weight exponent
   * - tce_solve_nv
     - Noise variance of each layer
   * - tce_solve_dot
     - Dot product pipeline with the division by a square root
   * - tce_solve_rsq
     - Reciprocal square root by seed table and two Newton steps
   * - tce_solve_pkg
     - Widths, request and result types, rounding functions

The tags ctx, pidx, sym, seg, the segment entry, phase_step, layer_fault
and last are copied unchanged from seg_rec to wt_rec. Every other field of
wt_rec is defined under Arithmetic.

The segment's mode comes from ctx_cfg of its context, through the rx_mode
of the user of each valid layer (entry.layer_user[l] for each l with
entry.layer_valid[l]). The strongest mode present decides for the whole
segment:

1. IRC when any valid layer's user has RX_MMSE_IRC and CFG.en_irc is 1.
2. Otherwise MMSE when any valid layer's user has RX_MMSE or RX_MMSE_IRC.
3. Otherwise MRC (the rx_mode value 3 counts as RX_MRC).

Every layer of a segment therefore gets a row of the same joint solve. The
strongest mode is used because a joint MMSE solve needs every layer of the
segment, and a user that asked for MRC loses nothing by sharing it. In a
build with CFG.en_irc = 0 the covariance path is removed by generate (the
covariance factor becomes a single pivot of the diagonal noise matrix), cov
and cov_exp are not read, and a user in RX_MMSE_IRC mode is solved as
RX_MMSE.

Arithmetic
----------

Notation
~~~~~~~~

All values are integers, and complex values are pairs of integers whose
real and imaginary parts are rounded, shifted and limited separately.

* rnd(x, n) adds 2^(n-1) and shifts right arithmetically by n for n >= 1,
  is x for n = 0, and is x 2^-n for n < 0. A right shift by more than 126
  gives the same result as 126.
* bitlen(x) is the position of the leading one of x >= 0 plus one (0 for
  x = 0). For a complex or matrix value, mag(X) is the largest of |re| and
  |im| over the entries named.
* sat(x, w) limits x to -2^(w-1) .. 2^(w-1) - 1.
* Products and sums are exact. Only the steps below round or limit.

NA = CFG.num_antennas. Antennas a < NA are used, and every row or column of
an antenna a >= NA is left out of every matrix below (its weights are
zero). A layer l is valid when entry.layer_valid[l] is set. An invalid
layer has a zero channel column and is handled as given under each step.

The inputs are H[a][l] = h_mean[l][a] (signed 16-bit parts) with exponent
Eh = h_exp, the noise Nm = noise_mant with exponent Ne = noise_exp, and
for IRC the covariance entries X[i][j] of cov (signed 24-bit parts) with
exponent Ec = cov_exp, in the index order and units of the segment record.
The channel is H 2^Eh, the noise variance Nm 2^Ne and the covariance
X 2^Ec.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

rsq(d) of an integer d > 0 gives a pair (Y, h) with 1/sqrt(d) close to
Y 2^(-23-h).

1. b = bitlen(d). e = b - 1 when b - 1 is even, otherwise e = b - 2, so
   d lies in [2^e, 2^(e+2)). h = e / 2.
2. x = rnd(d, e - 22), limited to 2^24 - 1. x is d 2^-e in Q2.22.
3. Y = SEED[x >> 18], where x >> 18 is 16 to 63 and
   SEED[i] = floor(sqrt(floor(2^51 / (2 i + 1)))), the integer square root.
   SEED[i] is 1 / sqrt((i + 1/2) / 16) in Q1.23. The table is a constant
   computed at elaboration.
4. Two Newton steps, each
   S = rnd(Y Y, 23), Q = rnd(x S, 22), T = 3 2^23 - Q, Y = rnd(Y T, 24),
   with Y limited to 0 .. 2^24 - 1 after each step.

Y is within 3 LSB of 2^(23+h) / sqrt(d) for every d below 2^60. Dividing a value p by
the square root of a pivot d with rsq(d) = (Y, h) is written
div(p, d) = rnd(p Y, 23 + h) below.

Channel normalization
~~~~~~~~~~~~~~~~~~~~~

1. hm = mag(H) over used antennas and valid layers. sH = 15 - bitlen(hm)
   when hm > 0 and that is positive, otherwise sH = 0.
2. Hn[a][l] = H[a][l] 2^sH for valid layers and 0 for invalid ones, so
   |Hn| <= 2^15. eH = Eh - sH, and the channel is Hn 2^eH.
3. Noise floor. With F = 2 eH - 10 (2^-40 of the channel's full scale),
   the noise is replaced by Nm = 1, Ne = F when Nm 2^Ne < 2^F, that is
   when Nm = 0, or when F - Ne > 0 and bitlen(Nm) <= F - Ne. Every later
   use of Nm and Ne is of these values.

A segment with no valid layer gives zero weights, w_exp = 0, nv_mant = 0,
nv_exp = 0 and no fallback.

Loaded covariance (passes 0 and 1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Pass p uses the loading lambda_p times the noise variance:

.. list-table::
   :header-rows: 1

   * - Mode
     - lambda_0 (pass 0)
     - lambda_1 (pass 1)
   * - IRC
     - 2^-4
     - 2^3
   * - MMSE
     - 0
     - 2^3

For IRC the frame exponent is Ef = Ec, the off-diagonal entries are
C[i][j] = X[k] for i < j and conj(X[k]) for i > j with k = 8 i - i (i - 1) / 2
+ (j - i) (i < j), and the diagonal is C[i][i] = max(X[k].re, 0) with k for
(i, i). The loading is N0 = rnd(Nm, Ec - Ne + 4) and N1 = rnd(Nm, Ec - Ne - 3),
each limited to 2^40.

For MMSE the frame exponent is Ef = Ne, C = Nm I, N0 = 0 and N1 = 8 Nm.

R_p = C + N_p I. Then:

1. q = bitlen(max_i R_p[i][i]). When it is 0 the pass fails.
2. kR = q - 44 when Ef + q is even, otherwise kR = q - 43.
3. Rn[i][j] = sat(rnd(R_p[i][j], kR), 48). The largest diagonal entry lies
   in [2^42, 2^44]. ER = Ef + kR + 44 is even, and the covariance is
   (Rn / 2^44) 2^ER.

Cholesky factor
~~~~~~~~~~~~~~~

The factor of a Hermitian matrix Mx of n rows (Rn with n = NA, or Mn below
with n = 4) is the lower triangular Lx with Lx Lx^H = Mx, in Q.22 (Mx in
Q.44), taken column by column, j = 0 to n - 1:

1. P[i][j] = Mx[i][j] - sum over k < j of Lx[i][k] conj(Lx[j][k]), for
   i >= j.
2. The pivot is d_j = P[j][j].re. It passes when d_j >= 2^14 and
   d_j 2^14 >= Mx[j][j].re, that is when it is at least 2^-30 of full scale
   and at least 2^-14 of its own diagonal entry. A pivot that fails fails
   the factor, and the rest of the factor is then of no consequence.
3. (Y_j, h_j) = rsq(d_j).
4. Lx[i][j] = sat(div(P[i][j], d_j), 24) for i >= j. The diagonal entries
   are real.

Triangular inverse
~~~~~~~~~~~~~~~~~~

The inverse Kx = Lx^-1 is lower triangular in Q.16, 32-bit parts:

1. Kx[i][i] = sat(rnd(Y_i, h_i - 15), 32).
2. For i > j, row by row: N = sum over k = j to i - 1 of Lx[i][k] Kx[k][j],
   and Kx[i][j] = sat(rnd(-(N Y_i), 23 + h_i), 32).

For the MRC candidate there is no covariance factor, the inverse is
Kr = 2^16 I and ER = 0.

Whitened channel
~~~~~~~~~~~~~~~~

1. A[a][l] = sum over k <= a of Kr[a][k] Hn[k][l], with Kr the inverse of
   the factor of Rn.
2. sA = max(0, bitlen(mag(A)) - 23), An = sat(rnd(A, sA), 24).
3. eA = sA - 16 + eH - ER / 2. The whitened channel is An 2^eA.

Gram matrix
~~~~~~~~~~~

1. G[l][m] = sum over a of conj(An[a][l]) An[a][m].
2. g = 2 eA. For passes 0 and 1, when g < -40, G' = rnd(G, -40 - g) and
   g' = -40. Otherwise (and always for the MRC candidate) G' = G and g' = g.
   The limit keeps the identity below 2^57 and only drops bits of a Gram
   matrix that is far below the identity.
3. For passes 0 and 1, Mw = G' 2^16 + ONE I with ONE = rnd(2^16, g'). For
   the MRC candidate, Mw[l][l] = G'[l][l] 2^16 and every off-diagonal entry
   is 0. In both, Mw is G + I (or diag(G)) in units of 2^(g' - 16).
4. q = bitlen of the largest Mw[l][l].re over valid layers. kM = q - 44
   when g' + q is even, otherwise q - 43. Mn = sat(rnd(Mw, kM), 48) and
   EM = g' - 16 + kM + 44, so the matrix is (Mn / 2^44) 2^EM. When q is 0
   the pass fails.
5. Every row and column of an invalid layer is replaced by Mn[l][l] = 2^43
   with zero off-diagonal entries.
6. For the MRC candidate, a valid layer with Mn[l][l] < 2^14 (including a
   zero channel, and every valid layer when q is 0) is dead. Its row and
   column are replaced as for an invalid layer.

The 4x4 factor Lm of Mn and its inverse Km are taken as above. In the MRC
candidate every pivot passes, because the remaining diagonal entries are at
least 2^14 and have no off-diagonal part.

Weights
~~~~~~~

1. Z[l][a] = sum over i >= a of conj(An[i][l]) Kr[i][a] (this is An^H Kr).
   sZ = max(0, bitlen(mag(Z)) - 23), Zn = sat(rnd(Z, sZ), 24).
2. V[l][a] = sum over k <= l of Km[l][k] Zn[k][a].
   sV = max(0, bitlen(mag(V)) - 23), Vn = sat(rnd(V, sV), 24).
3. U[l][a] = sum over k >= l of conj(Km[k][l]) Vn[k][a].
4. eU = sZ + sV - 48 - EM + eA - ER / 2. The weights are U 2^eU.
5. mU = mag(U) over valid, not dead layers and used antennas. When mU is 0,
   every weight is 0 and w_exp = 0. Otherwise Ew = eU + bitlen(mU) - 14,
   limited to -64 .. 63, with a saturation event when the upper limit acts.
6. w[l][a] = sat(rnd(U[l][a], Ew - eU), 16) for valid, not dead layers and
   used antennas, and 0 otherwise, with w_exp = Ew. sat16 raises a
   saturation event when it acts. The headroom of step 5 keeps the largest
   mantissa at or below 2^14 unless Ew was limited.

Because every layer shares w_exp, a layer whose weights are 2^k times
smaller than the largest of the segment keeps about 14 - k bits.

Noise variance and SINR
~~~~~~~~~~~~~~~~~~~~~~~

The nv_mant and nv_exp fields keep their meaning, the post-equalization
noise variance of the layer relative to unit symbol power, which tce_eq
turns into the noise scale. For MMSE and IRC this is the mean square error
of the biased estimate, nv = [(H^H R^-1 H + I)^-1]_ll, so the SINR of the
unbiased output is 1 / nv - 1. For MRC it is noise / ||h_l||^2, and the
SINR is 1 / nv.

1. S[l] = sum over k >= l of |Km[k][l]|^2.
2. For passes 0 and 1, V = S[l] and ev = -32 - EM. For the MRC candidate,
   s1 = max(0, bitlen(S[l]) - 16), V = rnd(S[l], s1) Nm and
   ev = s1 - 32 - EM + Ne.
3. When V = 0, nv_mant = 0 and nv_exp = 0. Otherwise s = bitlen(V) - 16,
   m = rnd(V, s), and when m = 2^16, m = 2^15 and s grows by one. The
   exponent is ev + s. An exponent above 63 gives nv_mant = 65535 and
   nv_exp = 63 with a saturation event. An exponent below -64 gives
   nv_mant = 0 and nv_exp = 0. Otherwise nv_mant = m and nv_exp = ev + s.
4. A dead layer reports nv_mant = 65535 and nv_exp = 63 with no saturation
   event. An invalid layer reports 0 and 0.

Selection and fallback
~~~~~~~~~~~~~~~~~~~~~~

A pass fails when a pivot of its covariance factor or of its Gram factor
fails, or when step 1 of the loaded covariance finds no diagonal. The
segment's result is chosen as follows.

.. list-table::
   :header-rows: 1

   * - Mode
     - Result
     - fallback
   * - MRC
     - MRC candidate
     - set when a valid layer is dead
   * - MMSE or IRC, pass 0 passes
     - pass 0
     - clear
   * - MMSE or IRC, pass 0 fails, pass 1 passes
     - pass 1
     - clear
   * - MMSE or IRC, both fail
     - MRC candidate
     - set

A layer falls back when it is dead, or when it is valid and the segment
fell back from MMSE or IRC to the MRC candidate. When any layer falls back,
one REC_FALLBACK event goes to tce_ras with the context's slot number, the
user of the lowest layer that fell back, the record's symbol, all_users
low and count equal to the number of layers that fell back. The event
enters a four-entry queue when the segment's weights are formed, and the
segment waits while the queue is full. A queued event is never dropped by
a flush, because a record holds no context.

Accuracy
--------

The unit testbench compares each weight record with a double-precision
solve of the same formula with the loading of the chosen pass (or the MRC
formula), written in the testbench independently of this page. For a
segment solved by pass 0 or 1, or by the MRC candidate with no dead layer,
the bounds are:

* the error of each weight row, as a vector norm, is at most 2^-11 of the
  largest weight row norm of the segment when every relative pivot
  (pivot over its own diagonal entry) of the double-precision covariance and
  Gram factors is at least 2^-6, and at most 2^-3 of it otherwise, and
* nv of each layer, with that row's norm at least 2^-6 of the largest,
  is within 0.1 dB of the double-precision value.

The testbench also checks the selection against the pivots of the double
solve, except where a double-precision pivot lies within a factor of four of
a threshold, because the fixed-point pivots may fall on either side there.
Segments are not compared with the double solve when a result saturated,
when w_exp sits at a limit, when the loading reaches its 2^40 limit or a
channel or noise exponent lies beyond 55 in magnitude, or when a pivot of
the double solve is below 2^-20 of the largest diagonal entry. In that last
case the fixed-point pivot is below the resolution of the 24-bit factor, so
the pivot test cannot tell such a matrix from a well-conditioned one, and
the segment may be solved by pass 0 although it is close to singular. These
segments are still checked bit for bit where they come from the vector
file. Near the pivot threshold the weights keep only about four bits, which
is what the 2^-3 bound reflects (worst 2^-3.9 seen).

Flush and busy
--------------

On ctx_flush[c], every segment of context c held anywhere in the unit is
dropped, and no weight record of context c is sent after the flush cycle.
busy[c] is high while any stage holds a segment of context c.

Reset
-----

Every control register is reset by rst_n. The datapath registers are not
reset, and their contents are ignored until a valid flag marks them.
seg_rec_ready is low while rst_n is asserted.
