tce_solve
=========

tce_solve turns each segment record from tce_stats into a weight record for
tce_eq. In this release it builds the diagonal-noise path: for every layer of
a segment it forms the channel energy, loads it with the noise for MMSE,
takes the reciprocal of that pivot by a seed table and two Newton steps, and
scales the conjugate channel by it. Layers are solved one at a time, so a
segment with several layers gets per-layer MRC or MMSE weights without
inter-layer suppression. The covariance whitening and the layer Gram
factorization of MMSE-IRC are not built (en_irc has no effect yet), and a
user in RX_MMSE_IRC mode is solved as RX_MMSE.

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

The fields cov and cov_exp of seg_rec are not read in this build.

Operation
---------

A record is accepted into one of two segment slots. Its four layers then
enter a pipeline one per cycle, which computes each layer's reciprocal pivot,
noise variance and weight exponent. When the last layer leaves the pipeline,
the common weight exponent of the segment is chosen and the weights are
formed one layer per cycle into the output register. The output register
holds the weight record until tce_eq takes it, and the slot is free again
once its weights are in the output register.

The two slots overlap, so a new segment starts about every 15 cycles, well
inside the 64 cycles allowed per segment. The latency from the accepted
record to a valid weight record is about 33 cycles when the output is free.
Records leave in the order they arrive. The tags ctx, pidx, sym, seg, the
segment entry, phase_step, layer_fault and last are copied unchanged.

Arithmetic
----------

In this section H[l][a] is the h_mean mantissa of layer l and antenna a
(signed 16-bit real and imaginary parts), Eh is h_exp, Nm is noise_mant and
Ne is noise_exp, so the channel is H 2^Eh and the noise variance is
Nm 2^Ne. Only antennas below the build's antenna count are used. All values
are integers, and rnd(x, n) is the team rounding: add 2^(n-1), shift right
arithmetically by n (for n <= 0 it is a left shift by -n). bitlen(x) is the
position of the leading one plus one, and 0 for x = 0.

Every valid layer (entry.layer_valid[l]) goes through these steps.

1. Channel energy. G is the sum over antennas of re^2 + im^2 of H[l][a],
   an unsigned value of up to 35 bits.
2. Noise in pivot units. Pivots carry 16 fraction bits below the squared
   mantissa, so the noise is not lost when the mantissas are small. With
   k = Ne - 2 Eh + 16, S = Nm 2^k when k >= 0 and S = rnd(Nm, -k) when
   k < 0. S is limited to 2^56 - 1.
3. Pivots. alpha is 1 when the user's rx_mode is RX_MMSE or RX_MMSE_IRC and
   0 for RX_MRC. The normal pivot is D0 = G 2^16 + alpha S, and the loaded
   pivot of the retry is D1 = G 2^16 + (alpha + 8) S. Both are limited to
   2^56 - 1.
4. Pivot test. A pivot D passes when D > 0 and
   bitlen(D) - 17 + 2 Eh >= PIVOT_MIN_LOG2, with PIVOT_MIN_LOG2 = -40, that
   is when the pivot is at least 2^-40 in channel units. The layer uses D0 if
   it passes, otherwise D1 if it passes, otherwise it falls back. Both pivots
   are computed side by side, so the retry costs no time.
5. Normalization. With p = bitlen(D) - 1, M = rnd(D, p - 17). When that
   rounding gives 2^18, M becomes 2^17 and p grows by one. M lies in
   [2^17, 2^18) and stands for D / 2^p in Q1.17.
6. Seed. With i = M[16:11], Y0 = SEED[i], where
   SEED[i] = floor((2^25 + 129 + 2i) / (2 (129 + 2i))), which is 2^24 / (129 + 2i)
   rounded half up.
7. Newton steps, twice: E = rnd(M Y, 17), T = 2^18 - E, Y = rnd(Y T, 17).
   The result R = Y2 stands for 2^17 / M, so the reciprocal of the pivot is
   R 2^(-1 - p - 2 Eh) in channel units.
8. Fallback. A layer whose pivots both fail uses R = 2^17 and
   p = PIVOT_MIN_LOG2 - 2 Eh + 16, which is a pivot of exactly 2^-40.
9. Noise variance. V = Nm R. When V = 0, nv_mant = 0 and nv_exp = 0.
   Otherwise s = bitlen(V) - 16, nv_mant = rnd(V, s), and when that rounding
   gives 2^16, nv_mant = 2^15 and s grows by one. The exponent is
   nv_exp = Ne - 1 - p - 2 Eh + s. An exponent above 63 gives
   nv_mant = 65535 and nv_exp = 63 with a saturation event. An exponent below
   -64 gives nv_mant = 0 and nv_exp = 0. A fallback layer reports
   nv_mant = 65535 and nv_exp = 63 instead, with no saturation event.
10. Layer exponent. The layer's weights are conj(H[l][a]) R 2^el with
    el = -Eh - 1 - p. With Hmax the largest of |re| and |im| over the used
    antennas of the layer, the layer asks for the exponent
    cl = el + bitlen(Hmax R) - 14.

The segment's weight exponent is Ew, the largest cl over the valid layers
with Hmax > 0, or 0 when there is none. Ew is limited to -64 to 63 with a
saturation event. Then every used antenna of every valid layer gets

  w[l][a].re = sat16(rnd(H.re R, Ew - el)) and
  w[l][a].im = sat16(rnd(-H.im R, Ew - el)),

with w_exp = Ew. A shift of more than 40 is taken as 40, which gives the same
result. sat16 limits to -32768 to 32767 and raises a saturation event when it
acts. The one bit of headroom in cl means it acts only when Ew was limited.
Invalid layers and unused antennas get zero weights, nv_mant = 0 and
nv_exp = 0. Note that all layers of a segment share w_exp, because the weight
record has one exponent. A layer whose channel is 2^k times stronger than the
weakest layer of its segment keeps about 15 - k bits of weight precision.

Every limit above raises a saturation event when the layer uses the limited
value. The reciprocal R matches 2^34 / M to within 2 LSB, so the weights and
noise variances carry about 16 significant bits.

What the weights mean
---------------------

For MRC the pivot is g = ||h||^2 and the output w h s is the transmitted
symbol with noise variance nv = noise / g. For MMSE the pivot is
g + noise, so the output is the biased MMSE estimate, and nv = noise /
(g + noise) is its mean square error relative to unit symbol power. You get
the unbiased MMSE symbol by dividing by 1 - nv.

Fallback
--------

fallback in the weight record is set when any valid layer fell back. For such
a segment one REC_FALLBACK event goes to tce_ras, with the context's slot
number, the user of the lowest layer that fell back, the record's symbol,
all_users low and count equal to the number of layers that fell back. The
event enters a four-entry queue when the segment starts its weight pass, and
a segment with a fallback waits while that queue is full. A queued event is
never dropped by a flush, because a record does not hold a context, so a
segment flushed during its weight pass can leave an event without a weight
record.

Flush and busy
--------------

On ctx_flush[c], a segment of context c that waits in a slot or in the output
register is dropped. A segment whose layers are still in the pipeline is
marked, drains within 23 cycles and is then discarded. No weight record of
context c is sent after the flush cycle.

busy[c] is high while a slot or the output register holds a segment of
context c, and in the cycle after a weight record of context c has been
taken.

Reset
-----

Every control register is reset by rst_n. The datapath registers are not
reset, and their contents are ignored until a valid flag marks them.

Verification
------------

The unit testbench in dv/unit/solve checks every weight record and fallback
event bit for bit against a model written from this page, over about 5,500
random segments per seed with random layer sets, modes, channel and noise
magnitudes, zero channels and extreme exponents. It also checks the intent
of the arithmetic: on layers that keep at least 12 bits of weight precision,
w h must be 1 for MRC and g / (g + noise) for MMSE, or the loaded value on a
retry, to within 0.2%. Valid gaps and back-pressure on wt_rec and rec are
random, flushes of either context come in mid-operation, and a reset in
mid-traffic is followed by a transfer in the first cycle after it. The
saturation events are not checked against the model.
