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

The datapath is a set of engines (12 in a build with eight antennas, 7 with
four and 4 with two). Each engine holds eight candidate threads and gives
them turns in a fixed order, one operation a cycle, so a thread issues one
operation every eight cycles and its result is written back before its next
turn. Because the turns never collide, there is no scoreboard, stall or
bypass inside an engine, and a thread takes exactly the same time whatever
the other threads do.

Every segment is solved three ways at once, each by a thread of its own:
with the normal loading (pass 0), with the heavier loading (pass 1), and as
MRC (the MRC candidate). The first of these whose pivots pass is used, so a
retry or a fallback never costs a solver slot. A segment record is taken
into a table of 64 entries, its inputs are normalized once, and its
candidate threads are started in any free slots of any engines. A thread
that fails a pivot ends at once and frees its slot.

An operation is one of a small set, applied to one word of eight complex
18-bit mantissas or to one half of it: a multiply-add of a column or row by
a scalar (the sums of the factors, their inverses, Z, V and U), a dot
product of four terms (A and the Gram matrix), a pivot step, a column or row
scaling by a reciprocal square root, and the rounding of a finished set to
its shared exponent. Each engine has four complex multipliers, built as
sixteen real 18 by 18 bit multipliers, which also serve the scalings (eight
real-by-complex products) and the noise products. Each engine has one
reciprocal square root pipeline of six 18 by 18 bit or smaller products,
one a stage.

An engine pipeline has eight stages: the turn with its memory reads and the
sums of the step exponents, operand selection with the range maxima of the
exponents and the smears of the values, the set stage with the leading-one
counts and the maximum of a set, rounding to mantissas, the products with
the identity of a Gram column, the aligned sums, the leading-one counts and
the maximum of the results, and the final rounding with the write-back. No
stage chains a multiply and an add.

Every operation uses the same datapath, with its operands selected ahead of
it. The operand stage forms the range maxima of the exponents that an
operation needs (the alignment shifts of the inverses, Z, U and the noise
sums, and the set exponents of the rows) in one suffix network of 17
comparators. The step exponents that feed the network for the inverses (the
column exponent of a factor plus the row exponent of its inverse) are added
in the turn stage from the context in turn. The operand stage passes one
value of 40-bit parts an entry to the rounders: the column of a factor base,
the raw sums, the scaled pivot column or the running sums. Each component
has one rounder in the rounding stage and one in the final stage, and each
lane has one multiplier, one alignment shifter and one adder in the sums
stage. A dot product adds the aligned terms of the four lanes in one adder
tree of its own rather than the lane sums. The product stage inverts the
partial product that a complex product subtracts (the term taken from the
imaginary part when the second operand is conjugated, and from the real part
otherwise), so the sums stage adds the four parts of a lane with only a
carry in that depends on the operation. The amount of a rounder is a base of
the operation less the entry's own part, both selected in the stage before
it, and is limited to seven bits. The final stage rounds only scalings,
inverse rows and noise variances, so its amounts are limited to six bits.
Each entry has one leading-one counter in the set stage and one in the
result stage. The operand stage forms the smear of each value (every bit at
and below the leading one of its larger magnitude set), and the set stage
encodes the length of the smear less the offset of the set exponent (14 for
a weight row and 17 otherwise) in one step, so it takes the exponent from
its maximum without a subtraction. The diagonal of a Gram column leaves the
rounding stage unlimited, and the product stage adds the identity to it and
limits it to 36 bits. Every amount comes from a leading-one count of the
value, of its set or of the largest diagonal of its matrix, so no rounder of
an engine shifts a significant bit out of its width, and the rounders have
no overflow test. The pipeline carries the position of the thread, its flags
and, from each stage to the next, only the fields that later stages read. An
operation that forms an exponent hands back only that value, and the engine
writes it on a compare of the entry with its own index.

The eight thread contexts of an engine form a ring that turns once a cycle,
with the slot in turn at position 0. The context in turn is therefore read
without a multiplexer, and the next position of its program is written as
it leaves position 0. The write-back, 7 cycles after the turn, lands at
position 1, and a reciprocal square root, 10 cycles after it, at position 6.
Only the start of a thread writes a position given by its slot.

The work of one four-layer MMSE-IRC segment at eight antennas, with its
three candidates, is given below. A complex multiply-add is counted where the
formulas of Arithmetic need a product (a square of the noise sums counts as
one), and the operations are those of tce_solve_prog.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Complex multiply-adds of a segment
     - 1,552 (726 for each pass and 100 for the MRC candidate)
   * - Real-by-complex scalings by a reciprocal square root
     - 92 for each pass
   * - Engine operations of pass 0, pass 1 and the MRC candidate
     - 307, 307 and 82
   * - Complex multipliers
     - 48 on 12 engines (192 real 18 by 18 bit multipliers), plus 72 real
       multipliers in the reciprocal square roots
   * - Multiplier use at one segment every 64 cycles
     - 51 percent (1,552 of 48 x 64)
   * - Engine turns used at one segment every 64 cycles
     - 91 percent (696 of 12 x 64)
   * - Time of a pass thread
     - 2,456 cycles (307 turns of 8 cycles)
   * - Segments in flight at one segment every 64 cycles
     - about 38, in 96 thread slots

A pass thread needs 726 multiply-adds as follows: 84 for the factor of Rn,
84 for its inverse, 144 for A, 80 for the Gram matrix, 10 each for the
factor of Mn and its inverse, 144 for Z, 80 each for V and U, and 10 for
the noise sums. The MRC candidate needs 32 each for the Gram diagonal, V and
U, and 4 for the noise sums.

The matrix state of the segments in flight is far above 4,096 bits, so it
is held in RAM wrappers (tce_ram_1r1w) in each engine: the factor columns,
An, Zn and Vn (RAM A, 256 words of 288 bits), the inverse rows and a second
copy of An (RAM B, 128 words of 288 bits), the raw sums (two halves of 128
words of 320 bits) and the thread inputs (128 words of 576 bits). The
weights, candidate status and tags of the segment table are held in RAM
wrappers too. Only the thread contexts (position in the program, exponents,
flags and the noise of the input) and the reciprocal square roots are held
in flops, each under 4,096 bits an engine.

A slot has 16 words of thread input, of which 12 are used: the columns of
the loaded covariance Rn of the pass (entries 0 to 7, column j holding the
entries j to 7 of the lower triangle) and the channel rows of the layers
(entries 8 to 11). The dispatch forms each column of Rn as it loads it, from
the covariance and the loading of the pass, with one rounder a component
for all engines, so an engine reads Rn already rounded to the frame and
limited to 36 bits. It writes the words into the engine one a cycle, through
a register, after it has taken the slot, the MRC candidate only the channel
rows, and then starts the thread. A pass
candidate thus takes one cycle per antenna plus six to start, and the MRC
candidate six. A turn reads column j for a factor of Rn and row j
otherwise.
The results of each candidate go over a shared bus, one word a cycle, to the
weight and status memories of the segment table, and weight records leave
in the order the segment records arrived. The bus grants one engine a cycle
round robin. The granted word is registered, and the memories and the
candidate status of the table are written from that register in the next
cycle, because its segment index drives every result memory and the
decode of the table.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - tce_solve
     - Mode of the segment, segment table, thread dispatch with the rounding
       of the loaded covariance, result bus, selection, emission in order,
       fallback events, flush and busy
   * - tce_solve_front
     - Channel normalization, noise floor and the loading and shift of each
       pass
   * - tce_solve_engine
     - The ring of eight thread contexts, their turns, the memories and the
       write-back
   * - tce_solve_prog
     - The program of a candidate: the operation of a turn and the next
       position
   * - tce_solve_alu
     - The engine datapath, a chain of the four modules below
   * - tce_solve_operand
     - Operand selection, the range maxima of the exponents, the values
       of the rounders and sums and their smears
   * - tce_solve_round
     - The leading-one counts and maximum of a set, the rounding to
       mantissas and the base of a factor column
   * - tce_solve_mac
     - The products, the identity of a Gram column and the aligned sums
   * - tce_solve_result
     - The maximum of the results, the final rounding and the write-back
   * - tce_solve_rsq
     - Reciprocal square root by seed table and two Newton steps
   * - tce_solve_pkg
     - Widths, word layouts, thread context and result types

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
build with CFG.en_irc = 0, cov and cov_exp are not read and a user in
RX_MMSE_IRC mode is solved as RX_MMSE.

Arithmetic
----------

Notation
~~~~~~~~

All values are integers, and complex values are pairs of integers whose
real and imaginary parts are rounded, shifted and limited separately. Every
matrix is held in block floating point: an entry is a signed mantissa times
2 to the power of an exponent that it shares with its matrix or its row.
The exponents below are those of the true values, so a mantissa m with
exponent e stands for m 2^e.

* rnd(x, n) adds 2^(n-1) and shifts right arithmetically by n for n >= 1,
  is x for n = 0, and is x 2^-n for n < 0. A negated value is negated
  before it is rounded.
* bitlen(x) is the position of the leading one of x >= 0 plus one (0 for
  x = 0). For a complex value, mag(x) is the larger of |re| and |im|, and
  for a set of values the largest of these.
* sat(x, w) limits x to -2^(w-1) .. 2^(w-1) - 1.
* Products and sums are exact. Only the steps below round or limit.

Every multiplier input is a mantissa of at most 18 bits (signed, unless it
is marked unsigned). A complex product of two 18-bit mantissas has parts
below 2^35 in magnitude.

An aligned sum adds terms t_k of exponents f_k. Its exponent is
F = max f_k over every term of the index range named, whatever its value,
and its mantissa is the exact sum of rnd(t_k, F - f_k). Where every f_k is
equal, an aligned sum is an exact sum.

A normalized set takes values x_k of exponents f_k to 18-bit mantissas with
one shared exponent g = max (f_k + bitlen(mag(x_k))) - 17 over the nonzero
x_k, each mantissa being sat(rnd(x_k, g - f_k), 18). When every x_k is 0,
every mantissa is 0 and g = 0.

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
Y 2^(-16-h).

1. b = bitlen(d). e = b - 1 when b - 1 is even, otherwise e = b - 2, so
   d lies in [2^e, 2^(e+2)). h = e / 2.
2. x = rnd(d, e - 15), limited to 2^17 - 1. x is d 2^-e in Q2.15.
3. Y = SEED[x >> 11], where x >> 11 is 16 to 63 and
   SEED[i] = floor(sqrt(floor(2^37 / (2 i + 1)))), the integer square root.
   SEED[i] is 1 / sqrt((i + 1/2) / 16) in Q1.16. The table is a constant
   computed at elaboration.
4. Two Newton steps, each
   S = rnd(Y Y, 16), Q = rnd(x S, 15), T = 3 2^16 - Q limited to
   0 .. 2^18 - 1, Y = rnd(Y T, 17) limited to 0 .. 2^17 - 1. Y, S, x and T
   are unsigned here.

Y is within 2 LSB of 2^(16+h) / sqrt(d) for every d below 2^40.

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

A segment with no valid layer gives zero weights, every w_exp[l] = 0, nv_mant = 0,
nv_exp = 0 and no fallback.

Loaded covariance (passes 0 and 1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Pass p uses the loading lambda_p times the noise variance, and for IRC
never less than the floor Q_p:

.. list-table::
   :header-rows: 1

   * - Mode
     - lambda_0 (pass 0)
     - lambda_1 (pass 1)
     - Q_0 (pass 0)
     - Q_1 (pass 1)
   * - IRC
     - 2^-4
     - 2^3
     - 2^-30
     - 2^-23
   * - MMSE
     - 0
     - 2^3
     - none
     - none

For IRC the frame exponent is Ef = Ec, the off-diagonal entries are
C[i][j] = X[k] for i < j and conj(X[k]) for i > j with k = 8 i - i (i - 1) / 2
+ (j - i) (i < j), and the diagonal is C[i][i] = max(X[k].re, 0) with k for
(i, i). The loading is

  N0 = max(rnd(Nm, Ec - Ne + 4), rnd(1, Ec + 30)),
  N1 = max(rnd(Nm, Ec - Ne - 3), rnd(1, Ec + 23)),

each limited to 2^40. When every component of X is zero, Ec is taken as
Ne - 4 after the noise floor, for the frame and every later use, so that the
first terms are Nm and 2^7 Nm. A zero covariance has no scale of its own, and
its record exponent would otherwise round the loading of the noise floor to
zero.

Q_0 is 2^-30 of full scale squared, the power of one LSB of the 16-bit
input, and Q_1 is 2^7 times as much. No covariance can be measured below the
rounding of the input, whose power is at most half an LSB squared a sample.
On a noiseless input the covariance sums hold nothing but that rounding,
often from a few REs, so they are small and rank deficient. Loaded with a
fraction of the measured noise alone, such a covariance can raise the
condition of the whitened channel by several octaves. The 18-bit solve of
two nearly collinear layers then misses the EVM target, where MMSE on the
same input meets it. The floor keeps the loaded covariance close to white in
that case. Real noise and interference lie far above it, so that a
covariance measured from them keeps its full rejection.

For MMSE the frame exponent is Ef = Ne, C = Nm I, N0 = 0 and N1 = 8 Nm.

R_p = C + N_p I. Then:

1. q = bitlen(max_i R_p[i][i]). When it is 0 the pass fails.
2. kR = q - 32 when Ef + q is even, otherwise kR = q - 31.
3. Rn[i][j] = sat(rnd(R_p[i][j], kR), 36). The largest diagonal entry lies
   in [2^30, 2^32]. eR = Ef + kR is even, and the covariance is Rn 2^eR.

Rn is never a multiplier input. It is the starting value of the sums of the
factor.

Cholesky factor
~~~~~~~~~~~~~~~

The factor of a Hermitian matrix Mx of n rows with exponent eX (Rn and eR
with n = NA, or Mn and eM below with n = 4) is the lower triangular Lx with
Lx Lx^H = Mx. Column j holds 18-bit mantissas Lx[i][j] with one exponent
eL_j. It is taken column by column, j = 0 to n - 1:

1. P[i][j] = Mx[i][j] - sum over k < j of
   rnd(Lx[i][k] conj(Lx[j][k]), eX - 2 eL_k), for i >= j, so every term is
   rounded to the weight of the last bit of Mx before the exact sum.
2. The pivot is d_j = P[j][j].re. It passes when d_j >= 2^12 and
   d_j 2^14 >= Mx[j][j].re, that is when it is at least 2^-20 of full scale
   and at least 2^-14 of its own diagonal entry. A pivot that fails fails
   the factor, and the rest of the factor is then of no consequence.
3. (Y_j, h_j) = rsq(d_j).
4. sP_j = max(0, bitlen(mag(P[i][j] over i >= j)) - 17), and
   Pn[i][j] = sat(rnd(P[i][j], sP_j), 18). This keeps the division an 18 by
   18 bit product.
5. Column j of Lx is the normalized set of Pn[i][j] Y_j for i >= j, each
   with exponent sP_j - 16 - h_j + eX / 2, and eL_j is its exponent. The
   diagonal entries are real.
6. The factor also fails when eL_j > eX / 2. A Hermitian matrix that is
   positive definite never reaches this, and the rule keeps every term of
   step 1 a right shift.

Triangular inverse
~~~~~~~~~~~~~~~~~~

The inverse Kx = Lx^-1 is lower triangular, with 18-bit mantissas Kx[i][j]
and one exponent eK_i per row, taken row by row, i = 0 to n - 1:

1. For j < i, N[i][j] is the aligned sum over k = j to i - 1 of
   Lx[i][k] Kx[k][j], whose terms have exponents eL_k + eK_k. Its
   exponent is F[i][j].
2. The row is the normalized set of -N[i][j] with exponent F[i][j] for
   j < i and the value 1 with exponent 0 for j = i. Its mantissas are
   Un[i][j] and its exponent g_i.
3. Kx[i][j] = sat(rnd(Un[i][j] Y_i, 17), 18) for j <= i, and
   eK_i = g_i + 1 - h_i - eX / 2.

Row i of Kx is 1 / Lx[i][i] times the row of step 2, so the division by the
pivot is the one product of step 3.

For the MRC candidate there is no covariance factor, Kr[i][i] = 2^16,
every other entry is 0, and eK_i = -16.

Whitened channel
~~~~~~~~~~~~~~~~

1. A[a][l] = sum over k <= a of Kr[a][k] Hn[k][l], with Kr the inverse of
   the factor of Rn. Every term of row a has exponent eK_a + eH, so the sum
   is exact.
2. Column l of An is the normalized set of A[a][l] with exponents
   eK_a + eH over the used antennas, and eA_l is its exponent. For passes 0
   and 1, eA_l is raised to -16 when it is lower or when every A[a][l] is 0,
   and the mantissas are then sat(rnd(A[a][l], -16 - eK_a - eH), 18). The
   whitened channel of layer l is An[a][l] 2^eA_l.

Every layer is scaled by its own exponent, so that a weak layer keeps its
precision beside a strong one in the Gram matrix and its factor. With
D = diag(2^eA_l), the steps below solve the scaled matrix
D^-1 (A^H A + I) D^-1, and row l of the weights and the noise of layer l
take the scaling out again as 2^(-eA_l) and 2^(-2 eA_l). The floor of -16 keeps
the scaled identity of a pass at or below 2^32.

Gram matrix
~~~~~~~~~~~

1. G[l][m] = sum over a of conj(An[a][l]) An[a][m], exact, with exponent
   0.
2. bG = bitlen of the largest G[l][l].re over valid layers. For passes 0
   and 1, t = max(bG, 33). For the MRC candidate, t = bG, and when bG is 0
   every valid layer is dead (step 5).
3. eM = t - 32 when t is even, otherwise eM = t - 31, so eM is even.
4. For passes 0 and 1,
   Mn[l][m] = sat(rnd(G[l][m], eM) + delta_lm rnd(1, eM + 2 eA_l), 36),
   which is D^-1 (A^H A + I) D^-1 with exponent eM. For the MRC candidate,
   Mn[l][l] = sat(rnd(G[l][l], eM), 36) and every off-diagonal entry is 0.
   The largest diagonal entry lies below 2^33.
5. For the MRC candidate, a valid layer with Mn[l][l] < 2^12 is dead. Note
   that with the scaling of An this holds only for a zero channel (and for
   every valid layer when bG is 0).
6. Every row and column of an invalid or dead layer is replaced by
   Mn[l][l] = 2^31 with zero off-diagonal entries.

The 4x4 factor Lm of Mn and its inverse Km (row exponents eKm_l) are taken
as above with eX = eM. In the MRC candidate every pivot passes, because
the remaining diagonal entries are at least 2^12 and have no off-diagonal
part.

Weights
~~~~~~~

1. Z[l][a] is the aligned sum over i = a to NA - 1 of
   conj(An[i][l]) Kr[i][a], with term exponents eK_i (this is
   D^-1 A^H Kr). Zn is the normalized set of Z over all layers and used
   antennas, with exponent eZ.
2. V[l][a] = sum over k <= l of Km[l][k] Zn[k][a], exact, with exponent
   eKm_l + eZ. Vn is the normalized set of V with exponent eV.
3. U[l][a] is the aligned sum over k = l to 3 of conj(Km[k][l]) Vn[k][a],
   with term exponents eKm_k + eV - eA_l, and its exponent is FU[l][a].
4. For each valid, not dead layer l, Ew[l] = max (FU[l][a] +
   bitlen(mag(U[l][a]))) - 14 over the used antennas a with nonzero
   U[l][a], limited to -64 .. 63, with a saturation event when the upper
   limit acts. When every such U[l][a] of the layer is 0, and for invalid
   and dead layers, Ew[l] = 0.
5. w[l][a] = sat(rnd(U[l][a], Ew[l] - FU[l][a]), 16) for valid, not dead
   layers and used antennas, and 0 otherwise, with w_exp[l] = Ew[l]. sat16
   raises a saturation event when it acts. The headroom of step 4 keeps the
   largest mantissa of each layer at or below 2^14 unless Ew[l] was limited.

Each layer has its own exponent in An and in the weights, so every layer's
row keeps close to 15 bits whatever the ratio of the layers' channels.

Noise variance and SINR
~~~~~~~~~~~~~~~~~~~~~~~

The nv_mant and nv_exp fields keep their meaning, the post-equalization
noise variance of the layer relative to unit symbol power, which tce_eq
turns into the noise scale. For MMSE and IRC this is the mean square error
of the biased estimate, nv = [(H^H R^-1 H + I)^-1]_ll, so the SINR of the
unbiased output is 1 / nv - 1. For MRC it is noise / ||h_l||^2, and the
SINR is 1 / nv.

1. S[l] is the aligned sum over k = l to 3 of |Km[k][l]|^2 (re^2 + im^2,
   exact), with term exponents 2 eKm_k - 2 eA_l, and its exponent is FS[l].
2. For passes 0 and 1, V = S[l] and ev = FS[l]. For the MRC candidate,
   s1 = max(0, bitlen(S[l]) - 17), V = rnd(S[l], s1) Nm and
   ev = FS[l] + s1 + Ne.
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

Note that for two nearly collinear layers the pivot of the second is the
difference of two numbers close to its own diagonal entry. The rounding of
the first column, above all the reciprocal square root of the first pivot,
moves it by up to about one relative threshold (2^-14 of the diagonal), so
whether such a segment is solved by pass 0 or by the retry can depend on
that rounding. A test that must reach the retry on every segment needs pass
0 pivots well below the threshold, for example exactly collinear channels.

A layer falls back when it is dead, or when it is valid and the segment
fell back from MMSE or IRC to the MRC candidate. When any layer falls back,
one REC_FALLBACK event goes to tce_ras with the context's slot number, the
user of the lowest layer that fell back, the record's symbol and all_users
low. Each event counts one in the record, whatever the number of layers
that fell back. The event
enters a four-entry queue when the segment's weights are formed, and the
segment waits while the queue is full. A queued event is never dropped by
a flush, because a record holds no context.

Word widths and error budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The widths follow from the rules above. A sum of at most eight products,
or of Rn and seven aligned products, stays below 2^39 in each part, so
every accumulator has 40-bit parts and never wraps. The aligned sums round
each term at 2^-35 of their largest term or at the last bit of Rn, which is
far below the other errors. The errors that count are the roundings to
18-bit mantissas (P, the columns of Lx, the rows of Kx, An, Zn, Vn), each at
most 2^-17 of the largest entry of its set. For a well-conditioned segment
they give a relative weight error near 2^-13, about 38 dB below the -40 dB
EVM target, which is also the rounding of the 16-bit weights themselves. The error grows in inverse proportion to the smallest relative
pivot of the two factors, which is why the pivot must reach 2^-20 of full
scale and 2^-14 of its own diagonal entry, and why the bounds below depend
on that pivot.

Accuracy
--------

The unit testbench compares each weight record with a double-precision
solve of the same formula with the loading of the chosen pass (or the MRC
formula), written in the testbench independently of this page. Its random
segments include layers up to 40 dB below the first, one of them with a
channel correlation of 0.9 to 0.995 to it, IRC segments with an all-zero
covariance, and noiseless IRC segments with a layer pair of correlation 0.99
to 0.999 whose covariance holds only the rounding of the input. For a
segment solved by pass 0 or 1, or by the MRC candidate with no dead layer,
the bounds are:

* the error of each weight row, as a vector norm, is at most 2^-12 / pmin
  of the norm of that row, where pmin is the smallest relative pivot
  (pivot over its own diagonal entry) of the double-precision covariance
  and Gram factors, for pmin >= 2^-10. For a pass the norm is first
  divided by sqrt(g_l) where g_l = h_l^H R^-1 h_l, the whitened energy of
  the layer, is below 1, because the floor of eA_l leaves An a fixed
  resolution there, and
* nv of each layer, with that row's norm at least 2^-6 of the largest,
  is within 0.1 dB of the double-precision value for pmin >= 2^-8.

A segment with pmin below 2^-10 is checked for its selection and bit for
bit only. Its weights keep a few bits, and 2^-0.2 of the largest row was
seen on a segment near the pivot threshold.

The testbench also checks the selection against the pivots of the double
solve, except where a double-precision pivot lies within a factor of four of
a threshold, because the fixed-point pivots may fall on either side there.
Segments are not compared with the double solve when a result saturated,
when a layer's w_exp sits at a limit, when the loading reaches its 2^40
limit or a channel or noise exponent lies beyond 55 in magnitude, or when a
pivot of the double solve is below 2^-16 of the largest diagonal entry. In that last
case the fixed-point factor holds the column to a few bits, so the
segment may be solved by pass 0 although it is close to singular. These
segments are still checked bit for bit where they come from the vector
file.

The testbench also solves 16 noiseless IRC segments of two layers on
antennas 0 and 1 with a channel correlation of about 0.995, whose covariance
is the outer product of one rounding step of the input (up to one LSB a
part) and whose noise is a sixteenth of its trace. For each layer it forms
the EVM from the weights, the channels and the rounding noise of the input
(2^-30 / 6 a sample and antenna), and requires it to be below -40 dB.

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
