tce_stats
=========

tce_stats measures each user's timing ramp during the measurement pass and
publishes it on port_timing, and builds one segment record per segment and
pilot symbol during the estimation pass. A record holds the segment mean
channel of every layer, the noise variance of the segment, the 8x8
interference-plus-noise covariance, the phase step of every layer and a fault
flag per layer. tce_ls removes each port's ramp from its estimates before
they leave it, so the channel estimates that reach this unit, and the h_ls
lanes of stats_re, carry no ramp. The ramp is put back only where a
reference is compared with a received sample.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Function
   * - ctx_cfg
     - in
     - ctx_cfg_t per context
     - comb, group_multi, sym_first and pilot_mask of the users
   * - ctx_flush
     - in
     - NUM_CTX
     - drop all work of the context
   * - meas_est_valid, meas_est
     - in
     - meas_est_t
     - measurement estimates, never stalled
   * - sym_event_valid, sym_event
     - in
     - sym_event_t
     - not used in this release
   * - stats_re_valid, stats_re_ready, stats_re
     - in, out, in
     - stats_re_t
     - every RE of the estimation pass
   * - chan_est_valid, chan_est_ready, chan_est
     - in, out, in
     - chan_pair_t
     - channel estimates from the estimate merge, one or two a transfer
   * - seg_rd_valid, seg_rd_req, seg_rd_entry
     - out, out, in
     - seg_rd_req_t, seg_entry_t
     - segment table, entry returned in the next cycle
   * - seg_rec_valid, seg_rec_ready, seg_rec
     - out, in, out
     - seg_rec_t
     - segment records to tce_solve
   * - port_timing
     - out
     - port_timing_tab_t
     - timing ramps of both contexts, one phase step per user held on each
       of its ports, to tce_ls
   * - est_meas
     - out
     - est_meas_tab_t
     - per-user SNR and delay spread of the latest pilot symbol, to
       tce_finterp
   * - port_quality_valid, port_quality
     - out
     - port_quality_t
     - SNR and delay spread of each stream, for the sounding report
   * - doppler_valid, doppler
     - out
     - doppler_t
     - rho of each user after every pass, for the sounding report
   * - sat_event
     - out
     - 1
     - high in a cycle in which a result saturated
   * - busy
     - out
     - NUM_CTX
     - work of the context is held

In this section all values are integers. rnd(x, n) is the team rounding (add
2^(n-1), shift right arithmetically by n, and a left shift by -n when
n <= 0), sat16 limits to -32768 to 32767 with a saturation event, and
bitlen(x) is the position of the leading one plus one (0 for x = 0). A
complex product is formed exactly and each component is rounded on its own.
NA is the build's antenna count, and only antennas below NA are used.

Timing ramp
-----------

A user's ports share its timing offset, so the ramp is measured once per
user, over all of its ports, and every port gets the same phase step. Each
(user, port) of the measurement pass is a stream of estimates at increasing
subcarriers. The position spacing S is D for a user whose comb group has one
port and 4D for a multi-port group (group_multi), so
log2(S) = log2(D) + 2 group_multi. The stream keeps an anchor: its
subcarrier and its estimate for each antenna group. For an estimate at
subcarrier sc:

* with first set, the estimate becomes the anchor and the stream's
  correlation sum is cleared;
* when sc - anchor = S, the products h(sc) conj(h(anchor)) over the beat's
  antennas are added to the stream's sum, and the estimate becomes the
  anchor;
* when sc - anchor < S (the last block of a despread group, which overlaps
  the one before), the estimate is ignored;
* when sc - anchor > S, the estimate becomes the anchor without a product.

Both antenna group beats of a position follow the same rule, and the anchor
subcarrier moves on the beat of the last group. The stream sums have 48-bit
signed components. The user's sum C is the sum of the stream sums of its
ports 0 to layers - 1, exact in 48 bits. tce_ls sends the last estimates of
a user's ports on one beat in port order, and when the stream of port
layers - 1 ends (last set on the last group's beat), C goes to a vectoring
CORDIC:

1. If C is zero the angle is zero. Otherwise, with
   k = max(0, bitlen(max(|re|, |im|)) - 22), x = rnd(re, k), y = rnd(im, k).
2. If x < 0, then x = -x, y = -y and z = 2^19, else z = 0.
3. For i = 0 to 15: when y >= 0, x, y, z become x + (y >> i),
   y - (x >> i), z + A[i], and otherwise x - (y >> i), y + (x >> i),
   z - A[i], with arithmetic shifts and A[i] = round(2^20 atan(2^-i) / 2 pi),
   which is 131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326,
   163, 81, 41, 20, 10, 5.
4. The angle is rnd(z, 4) taken modulo 2^16 as a signed 16-bit value, in
   units of 2^-16 turn.

The phase step is rnd(angle, log2(S)), so that h[sc + 1] is close to
h[sc] exp(j 2 pi phase_step / 2^16). When the pass is the user's first pilot
symbol, whose pidx is the number of bits of pilot_mask below sym_first, it
is stored in port_timing[ctx][user][p] with valid set for every port p below
layers, in one cycle, 26 cycles after the last estimate of the user. Entries
of ports at or above layers stay not valid. Later pilot symbols are measured
the same way but do not change the stored value, so every pilot symbol of
the slot uses one ramp.

For one user, the despread estimates of all its ports carry the same ramp,
even where the measurement pass leaks one port into another, so each
stream's products turn by S phase steps and the sum over the ports adds
their energy without changing the angle. A user that shares its comb group
with users of other offsets also takes in their leakage, within the limit of
doc/design/ls.rst (Users of different offsets in one group).

A user with no two estimates S apart on any port leaves C at zero and gets
a phase step of zero, so its ramp stays in its estimates. A one-PRB user at
comb factor 8, whose 12 subcarriers hold one pilot, is such a user. It
cannot have a second port, because a multi-port group needs four pilots, so
measuring over the ports does not help it.

Every entry of context c, valid and phase_step, is cleared in the cycle
after ctx_flush[c], while ctx_cfg[c].valid is low, and in the cycle after
ctx_cfg[c].epoch changes, so a reloaded context starts without ramps. An
entry that is not valid reads as a phase step of zero everywhere in this
unit.

The ramp of a port at carrier subcarrier sc is the angle
theta(sc) = (phase_step sc) mod 2^16 in units of 2^-16 turn, with sc the
absolute subcarrier index. Its cos and sin come from the quarter-wave table
and index rule of the tce_eq page (i = ((theta + 32) >> 6) mod 1024), the
same rule that tce_ls and tce_eq use, so the three units agree bit for bit.

Measurable offsets
~~~~~~~~~~~~~~~~~~

The angle of C covers S subcarriers, so a timing offset tau is measured
without ambiguity only while 2 pi S tau 30 kHz stays within half a turn.
The specified limit is half of that range, |tau| <= 1 / (4 S x 30 kHz),
which leaves the other half for the channel's mean delay and for noise.

.. list-table::
   :header-rows: 1

   * - Comb factor D
     - Limit, one-port group (S = D)
     - Limit, multi-port group (S = 4D)
   * - 2
     - 4.17 us
     - 1.04 us
   * - 4
     - 2.08 us
     - 0.52 us
   * - 8
     - 1.04 us
     - 0.26 us

Interference in the measurement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The measurement runs on LS estimates during the symbol's arrival, before any
interference rejection, so an unscheduled interferer enters every estimate
at its full power. Its terms in C have zero mean, because its symbols are
not the user's pilots, so they add no bias to the phase step but a random
error. With N the number of products in C (positions times antennas times
ports) and rho the ratio of the user's power to the interference-plus-noise
power in one estimate, the error of the phase step has a standard deviation
of about sqrt((1 / rho + 1 / (2 rho^2)) / N) / S radians a subcarrier.
The ramp left on the channel after removal, a slope of delta radians a
subcarrier, is not followed by the segment mean, so it limits the
post-equalization SINR of a segment of W subcarriers to about
12 / (delta^2 W^2). Because the residuals put back the measured ramp, they
also keep part of the user's own channel, which MMSE-IRC then partly nulls.
For one user on 48 PRBs at comb 2 with eight antennas (N = 2,296), W = 24
and an interferer 6 dB below the user this gives a limit near 28 dB, and
with the interferer as strong as the user near 21 dB, up to 9 dB below the
IRC SINR with the ramp known.

No cure fits the budget. Rejecting the interferer before the measurement
needs its covariance, which the statistics form only in the estimation pass
from residuals that need the ramp. Measuring after that pass would repeat
the estimation pass of every user's first pilot symbol, and with four pilot
symbols in a row the passes already take about a symbol time each, so a
repeated pass would hold the ring and mirror slots past what three mirror
slots cover. You should expect the limit above when an interferer is strong
against a user, and use a larger allocation or more antennas, which raise N,
where that matters.

SNR and delay spread
--------------------

The measurement pass also gives every (user, port) stream an SNR and an RMS
delay spread, from its LS estimates at lags 0, S and 2S. No DFT is used, so
the values are ready a few tens of cycles after the stream's last estimate,
well before the estimation pass of the symbol. The estimates of the
measurement pass still carry the port's ramp. The measurement uses only
magnitudes of correlations, which the ramp does not change.

Each stream keeps its own two anchors (the last two estimates) and a run
flag, with the same rule as the timing ramp: the run flag is cleared with
every anchor that is not reached by a product (first, or a gap) and set by a
product. An estimate whose rule gives a product while the run flag is set
closes a triple with h0 = h(sc), h1 = h(sc - S) and h2 = h(sc - 2S). For every
triple, over the beat's antennas below NA, the stream adds

* |h0|^2 to P0,
* |h0|^2 + 4 |h1|^2 + |h2|^2 to PW,
* h0 conj(h1) + h1 conj(h2) to B,
* h0 conj(h2) to C,

and counts the triple in T. Every sum is exact (52-bit signed components)
and is cleared with the stream's first estimate. With last set, b = mag(B)
and c = mag(C) are formed. For a complex sum q, mag(q) is 0 when q is zero,
and otherwise steps 1 to 3 of the timing CORDIC are run on q, giving x after
the last step and the shift k of step 1, and mag(q) = rnd(x 39797, 16) 2^k. The constant 39797 is 2^16
divided by the CORDIC gain of 16 steps (1.6467603), rounded.

Noise comes from the second difference along frequency. For a ramp w the sum
over the triples of |h0 - 2 w h1 + w^2 h2|^2 is never negative, and with w
taken from the angle of B it is at most E = PW - 4 b + 2 c, so E is never
negative either, apart from the rounding of mag. E holds 6 N per triple and
antenna plus the channel's curvature over 2S, and 6 P0 - E holds 6 P. Hence,
with exact signed integers,

* den = E = PW - 4 b + 2 c,
* num = 6 P0 - den.

Values on a log2 scale use L(v), defined for v > 0 in units of 1/256: with
b' = bitlen(v) and f the six bits below the leading one (v shifted right by
b' - 7, or left by 7 - b', taking bits 5:0), L(v) = 256 (b' - 1) + LT[f]
with LT[f] = round(256 log2(1 + f / 64)). Going back uses XT[f] =
round(2^15 2^(f / 64)), for f from 0 to 63.

The SNR of a stream is d = L(num) - L(den) - 512 group_multi and
snr = rnd(d 49321, 18), in units of 1/16 dB. The term 512 group_multi takes
off the gain of 4 (6.02 dB) that despreading over a block of four pilots
gives the estimates of a multi-port group, so that the SNR is that of one
pilot RE (|h|^2 over the noise variance of a sample). The factor 49321 is
2^18 times 10 log10(2) 16 / 256. The SNR state is decided in this order:

.. list-table::
   :header-rows: 1

   * - snr_state
     - Condition
     - snr field
   * - 1, none
     - T = 0 (no three estimates at spacing S in a row)
     - 0
   * - 3, high
     - den <= 0, or num > 0 and snr > 800 (50 dB)
     - 800
   * - 2, low
     - num <= 0, or snr < -320 (-20 dB)
     - -320
   * - 0, valid
     - otherwise
     - snr

The delay spread uses the lags S and 2S only, which carry no noise on
average. With a1 = rnd(b, 1) (the mean of the two lag-S products) and
a2 = c, the correlation is modelled as exp(-3 g) at lag 2S against lag S,
which holds for every spread up to the measurable limit, and

* u = a1 - a2, exact,
* when a1 >= 2 a2: e2 = L(a1) - L(a2), and g is e2 ln(2) / 768,
* when a1 < 2 a2 and u > 0: e = L(u) - L(a1) (negative), and
  log2(3 g) = (e + K[i]) / 256 with i = min(127, (-e) >> 4) and
  K[i] = round(256 log2(-ln(1 - t) / t)) at t = 2^(-(16 i + 8) / 256).

The normalized spread, in units of 1/4096 of the useful symbol time times S,
is n = 4096 sqrt(g) / (sqrt(2) pi). In integers:

* with e2: v = L(e2) >>> 1 (e2 >= 1), i' = v >>> 8, f = (v & 255) >> 2,
  n = rnd(443 XT[f], 19 - i'), where 443 is 16 x 4096 sqrt(ln(2) / 768) /
  (sqrt(2) pi) rounded;
* with e: v = (e + K[i]) >>> 1, i' = -(v >>> 8), f = (v & 255) >> 2,
  n = rnd(532 XT[f], 15 + i'), where 532 is 4096 / (sqrt(6) pi) rounded.

Here a shift above 40 gives zero, and n is limited to 1,085. The delay
spread is ds = rnd(n, log2(S)) in units of 1/4096 of the useful
symbol time (about 8.14 ns, the unit of FSMOOTH_WINDOW). Its state is
decided in this order:

.. list-table::
   :header-rows: 1

   * - ds_state
     - Condition
     - delay_spread field
   * - 1, none
     - T = 0
     - 0
   * - 3, high
     - a2 = 0 while a1 > 0, or a1 >= 2 a2 with e2 >= 1536
     - rnd(1085, log2(S))
   * - 0, valid, zero
     - u <= 0 (also a1 = a2 = 0)
     - 0
   * - 0, valid
     - otherwise
     - ds

The largest spread that can be measured is thus 1,085 / S units, where the
lag-2S correlation has fallen to about 1/64 of the lag-S one (4.4 us at comb factor
2 with one port, 276 ns at comb factor 8 with several ports). A larger spread
reads as high, never as a number.

Accuracy
~~~~~~~~

The SNR reads low, never high on average, because the curvature of the
channel over 2S adds to den. The excess is the channel power times
(2 pi S Df)^4 m4 / 6 per RE, with Df = 30 kHz and m4 the fourth central
moment of the delay profile, so at high SNR the SNR of a stream with a wide
spread saturates near -10 log10((2 pi S Df)^4 m4 / 6). On Vehicular-B and
SUI-5 the SNR therefore reads at most about 8 and 2 dB at comb factor 2 and
20 and 7 dB at comb factor 8, whatever the true SNR. That reading is still
the right input for the choice, because the curvature it holds is the error
that an interpolator makes between the pilots. With few triples the SNR also
varies from pilot symbol to pilot symbol. A noiseless channel reads as high
or above about 45 dB, because the rounding of mag limits den.

The table gives a double-precision model of this section on the faded
channel cases with eight antennas, one port at offset 0 and a 0.5 us timing
offset (make meas-accuracy, 40 realizations a cell, 8 at 273 PRBs). The
true SNR is that of the mean channel power, so the spread includes the
fading of each realization. A one-PRB user at comb factor 8 has no triple
and reads none, and at -5 dB up to a third of the readings on one or two
PRBs are low. The delay spread reads 4 to 20 units on Pedestrian-A (46 ns
rms, 5.6 units) above 10 dB and 10 to 120 units at -5 dB, where the lags are
dominated by noise on small allocations.

.. list-table:: SNR reading minus the true SNR in dB, mean and standard deviation, and readings not valid
   :header-rows: 1

   * - Channel
     - D
     - SNR
     - 1 PRB
     - 2 PRBs
     - 8 PRBs
     - 32 PRBs
     - 273 PRBs
     - Not valid
   * - Pedestrian-A 3 km/h
     - 2
     - -5
     - -0.7, 4.1
     - +0.1, 2.8
     - +0.1, 1.6
     - +0.1, 1.2
     - +0.0, 1.2
     - 3 of 40 at 1 PRB; 1 of 40 at 2 PRBs
   * - Pedestrian-A 3 km/h
     - 2
     - 10
     - -0.2, 2.4
     - +0.1, 1.7
     - +0.1, 1.9
     - +0.0, 1.2
     - -1.2, 1.4
     - 0
   * - Pedestrian-A 3 km/h
     - 2
     - 30
     - +0.0, 1.6
     - -0.1, 1.8
     - -0.2, 1.4
     - -0.3, 1.3
     - +0.4, 1.3
     - 0
   * - Pedestrian-A 3 km/h
     - 8
     - -5
     - none
     - +2.2, 3.9
     - -0.6, 3.5
     - -0.7, 3.0
     - -0.1, 0.9
     - 40 of 40 at 1 PRB; 11 of 40 at 2 PRBs; 1 of 40 at 8 PRBs
   * - Pedestrian-A 3 km/h
     - 8
     - 10
     - none
     - -0.7, 2.4
     - -0.4, 1.6
     - -0.1, 1.4
     - +0.6, 1.2
     - 40 of 40 at 1 PRB
   * - Pedestrian-A 3 km/h
     - 8
     - 30
     - none
     - -0.1, 2.4
     - -0.8, 1.6
     - -0.8, 1.4
     - -0.5, 1.4
     - 40 of 40 at 1 PRB
   * - Vehicular-B 120 km/h
     - 2
     - -5
     - -0.8, 4.4
     - -1.0, 2.9
     - -0.9, 1.7
     - -0.8, 1.2
     - -1.3, 1.3
     - 3 of 40 at 1 PRB; 1 of 40 at 2 PRBs
   * - Vehicular-B 120 km/h
     - 2
     - 10
     - -4.0, 1.8
     - -3.5, 1.8
     - -4.2, 1.0
     - -4.0, 1.4
     - -4.9, 1.6
     - 0
   * - Vehicular-B 120 km/h
     - 2
     - 30
     - -21.8, 1.7
     - -21.5, 2.1
     - -20.6, 1.5
     - -21.3, 1.6
     - -21.7, 1.4
     - 0
   * - Vehicular-B 120 km/h
     - 8
     - -5
     - none
     - +2.3, 4.2
     - -0.6, 2.6
     - -0.5, 2.5
     - -0.0, 0.8
     - 40 of 40 at 1 PRB; 13 of 40 at 2 PRBs; 1 of 40 at 8 PRBs
   * - Vehicular-B 120 km/h
     - 8
     - 10
     - none
     - -0.7, 2.7
     - -0.6, 1.2
     - -0.7, 1.0
     - -0.7, 1.2
     - 40 of 40 at 1 PRB
   * - Vehicular-B 120 km/h
     - 8
     - 30
     - none
     - -10.3, 2.6
     - -10.7, 1.3
     - -10.7, 1.7
     - -10.4, 1.1
     - 40 of 40 at 1 PRB
   * - SUI-5
     - 2
     - -5
     - -0.6, 3.3
     - -2.9, 3.4
     - -2.9, 2.9
     - -2.7, 1.9
     - -1.8, 1.6
     - 3 of 40 at 1 PRB; 3 of 40 at 2 PRBs; 1 of 40 at 8 PRBs
   * - SUI-5
     - 2
     - 10
     - -9.1, 2.0
     - -8.8, 1.6
     - -8.5, 1.9
     - -8.7, 1.5
     - -8.8, 1.6
     - 0
   * - SUI-5
     - 2
     - 30
     - -27.4, 1.6
     - -28.3, 1.9
     - -27.9, 2.3
     - -27.9, 1.7
     - -28.4, 1.6
     - 0
   * - SUI-5
     - 8
     - -5
     - none
     - +3.1, 4.2
     - -1.4, 3.6
     - -1.4, 2.0
     - -1.2, 1.4
     - 40 of 40 at 1 PRB; 6 of 40 at 2 PRBs; 1 of 40 at 8 PRBs
   * - SUI-5
     - 8
     - 10
     - none
     - -5.8, 2.4
     - -4.8, 1.4
     - -5.2, 1.2
     - -4.8, 1.0
     - 40 of 40 at 1 PRB
   * - SUI-5
     - 8
     - 30
     - none
     - -23.5, 2.6
     - -23.1, 1.7
     - -23.0, 1.8
     - -21.9, 1.2
     - 40 of 40 at 1 PRB

Measurements for selection
--------------------------

tce_stats exports est_meas (est_meas_tab_t of tce_pkg), one entry per
context and user. It holds the user's measurements of its latest pilot
symbol, which the estimator choice of tce_finterp reads.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Value
   * - valid
     - 1
     - set once the first pilot symbol of the user has been measured in the
       slot, cleared when the context is flushed or reloaded
   * - pidx
     - 2
     - pilot index of the measured pilot symbol
   * - snr_state
     - 2
     - state of the user's SNR, as in SNR and delay spread
   * - snr
     - 12, signed
     - SNR per pilot RE in units of 1/16 dB
   * - ds_state
     - 2
     - state of the user's delay spread
   * - delay_spread
     - 12
     - RMS delay spread in units of 1/4096 of the useful symbol time

The user's values are formed over its ports (0 to layers - 1). Its SNR is
the lowest valid snr of its ports, with the state none if any port has none,
else low if any port is low, else valid if any port is valid, else high. Its
delay spread is the largest valid delay spread of its ports, with the state
none if any port has none, else high if any port is high, else valid. The
field of a state other than valid is the one that the state tables give.

Every user that takes part in a measurement pass gets an entry for that
pilot symbol, because tce_ls sends a stream with first and last for each of
its ports. A user's entry is written once every port of the user has
finished its stream of the pilot symbol, with all fields in one cycle and at
most 64 cycles after the last estimate of the user. Until then the entry
keeps the previous pilot symbol's values. A consumer that needs the values
of a given pilot symbol waits for valid with that pidx. The entries of
context c are cleared exactly as port_timing is. The per-port values and
states of every pilot symbol are also kept for the sounding report.

Doppler
-------

Each user gets a time correlation between consecutive pilot symbols of the
slot from its segment mean channels. Every segment record that is sent also
stores, per layer and antenna below NA, m = sat10(rnd(h_mean, 6)) per
component (limited to -512 to 511) and, per segment, x = h_exp + 6, in a
table indexed by context, segment and layer. When a record of pilot index
p > 0 is sent, each valid layer l of the segment whose layer_fault is low in
both records is compared with the stored values of the same context, segment
and layer from pilot index p - 1, before they are replaced. Stored values
count only when they were written since the context was last loaded, which
a valid bit per context and segment records, so neither a reset nor an
earlier slot can supply them.

For each user three terms are formed over the antennas and over the
user's compared layers of the record, each exact, with an exponent: the
cross term m_p conj(m_(p-1)) with exponent x_p + x_(p-1), the old power
|m_(p-1)|^2 with 2 x_(p-1) and the new power |m_p|^2 with 2 x_p. The layers
of one record share its exponents, so they are summed before the user's
sums are updated, once per record. Each term (q, t) goes into its own block floating-point
sum (A, X), which is cleared with the first record of the pass: an empty
sum becomes (q, t), a sum with X <= t becomes (rnd(A, t - X) + q, t), and
otherwise (A + rnd(q, X - t), X), where a shift above 63 gives zero. The
cross sum has one exponent for its two components. The sums therefore weigh
every segment by its own power, and the scale of a segment mean may change
between the two pilot symbols.

With the last record of the pass, every user whose three sums are nonzero
gets rho = rnd(XT[f], i) limited to 32767, with
e = 2 L(mag(DC)) - L(D0) - L(D1) + 256 (2 X_C - X_0 - X_1), v = e >>> 1,
i = -(v >>> 8) and f = (v & 255) >> 2, and rho = 32767 when v > 0. Here DC,
D0 and D1 are the mantissas of the cross, old and new sums and X_C, X_0 and
X_1 their exponents. Other users get rho = 0 with rho_valid low, so a user
without a correlation reads as not measured rather than as a channel that
changed completely. rho is the magnitude of the correlation coefficient in
units of 2^-15. For a Jakes spectrum rho is close to J0(2 pi fd dt), with
dt the time between the two pilot symbols (dt = 35.7 us times their symbol
distance), from which software takes the Doppler frequency fd. rho and
rho_valid are kept per context, user and pilot index for the sounding
report, and pilot index 0 has rho_valid low. The estimator choice does not
use rho.

Segments of the estimation pass
-------------------------------

The estimation pass covers every segment of the context in order, and
tce_ls sends exactly 12 prb_count REs of each segment. A segment's layers
are the valid layers of its table entry. A layer takes part in the pass when
at least one RE of the segment has a lane with its (user, port), and then
tce_finterp sends 12 prb_count channel estimates of it. A record is sent for
a segment in which at least one layer takes part, and last is set on the
final record of the pass. A valid layer that does not take part has zero
mean channel and its layer_fault set.

Residual noise
--------------

For every layer l that takes part, with cnt_l lanes in the segment, the
reference is ref[l][a] = sat16(rnd(SH[l][a] R(cnt_l), 22)), where SH is the
sum of the lanes' h_ls over the segment and R(n) = floor((2^23 + n) / 2n) is
the reciprocal table, 2^22 / n rounded half up, for n from 1 to 127. The
reference carries no ramp, because h_ls carries none. Every RE of the
segment is then handled once, in subcarrier order, whatever users its lanes
belong to. For an RE at subcarrier sc, the reference of each lane's layer
gets its port's ramp back:

* re' = sat16((ref.re cos - ref.im sin + 2^14) >> 15),
* im' = sat16((ref.im cos + ref.re sin + 2^14) >> 15),

with cos and sin of theta(sc) of the lane's (user, port), and each antenna's
residual is

  r[a] = y[a] - sum over the RE's lanes of rnd(ref'[l][a] pilot_l, 15),

kept exact. Without the ramp put back, each residual of a port with a timing
offset would hold part of the port's own channel. E_port is the sum of
|r|^2 over these REs and the antennas. An RE with no lane has r = y and adds
|y|^2 to E_free. N counts the REs with lanes, F the REs
without, and P the layers that take part. When N > P the pass contributes
E_port + E_free with N - P + F degrees of freedom, and otherwise only E_free
with F. The contribution replaces the segment's slot sums on the first pass
of the job that runs for the segment and sends its record, and is added to
them on later passes, giving E_acc and D_acc. A pass is first when no earlier
pass of the job has written the segment's sums, whatever pilot symbols the
mask holds, so a job whose first pilot symbol is lost starts its sums afresh
on the next pass that runs. A table of one bit per context and segment marks
the segments whose sums have been written, and it is cleared for a context
on a flush, when the context is not valid, and when its epoch changes.

A PRB carries at most four layers, so N + F = 12 pc and P <= 4 give at least
eight degrees of freedom in every pass, and D_acc is never zero. A segment
without a residual term therefore cannot occur, and an assertion checks it.

Covariance
----------

In the default build, each pass also forms the 36 sums

  C(i, j) = sum over the REs of r[i] conj(r[j]), for 0 <= i <= j < NA,

over the REs with lanes (C_port) and over those without (C_free), using the
same exact residuals as the noise, with 48-bit signed components. The pass
contributes C_port + C_free when N > P and C_free otherwise, and the
contribution replaces or is added to the segment's slot sums C_acc exactly as
for E_acc. The diagonal has no imaginary part. N and P are known when the
walk of a segment starts, so the unit keeps one sum per component and adds
an RE with lanes to it only when N > P.

The record carries R(i, j) at cov[k] with k = 8 i - i (i - 1) / 2 + (j - i).
With B the largest bitlen of |C_acc| over every component of every entry,
L = bitlen(R(D_acc)) and sh = max(B + L - 23, 0), the mantissas are
cov[k] = rnd(C_acc(i, j) R(D_acc), sh) per component, which always fit in 24
bits, and cov_exp = sh - 52. When every C_acc component is zero, cov_exp is
zero as well. The shift is taken from the sums rather than from the
products, so it is known before the first product is formed.
The value mantissa 2^cov_exp is then C_acc / D_acc in units of a full-scale
sample squared, the units of noise_mant 2^noise_exp, so that white noise of
variance s gives R close to s I. Unlike the noise, R does not include the
spread of the channel estimates. Entries of antennas at or above NA are
zero. In a build with en_irc low the covariance hardware is not built, and
cov and cov_exp are zero.

Mean channel and spread
-----------------------

The channel estimates arrive without their ramp and are used as they are.
Over the segment, S1[l][a] is the sum of the estimates h of layer l and
S2[l] the sum of |h|^2 over the estimates and antennas, both exact. With pc = prb_count and R3 = 5592405 (2^24 / 3
rounded), the mean with 8 fraction bits is m8 = rnd(S1 R3, 17 + pc). With B
the largest bitlen of |m8| over the layers that take part and their antennas
and components, and sh = B - 15, the record carries
h_mean = sat16(rnd(m8, sh)) and h_exp = sh - 23, or zero mantissas and
h_exp = -23 when B is zero. The spread of layer l is
X_l = 12 pc S2[l] - sum over antennas of |S1[l][a]|^2, which is exact and
never negative.

Noise variance
--------------

F24(x) normalizes an unsigned value to a 24-bit mantissa: with b = bitlen(x),
it is (x, 0) when b <= 24, and otherwise (m, b - 24) with m = rnd(x, b - 24),
where m = 2^24 becomes 2^23 with the exponent one higher. The noise is the
sum of these terms, each a product q and an exponent e:

* the residual term, when D_acc > 0: (m, e) = F24(E_acc), q = m R(D_acc),
  e' = e - 22;
* for every layer that takes part: (m, e) = F24(X_l), q = m R9 with
  R9 = 7456540 (2^26 / 9 rounded), e' = e - 28 - 2 pc, which divides by
  (12 pc)^2.

With emax the largest e' of the terms with q > 0, the sum is
T = sum of rnd(q, emax - e'), where a shift above 63 gives zero. When T is
zero, noise_mant = 0 and noise_exp = 0. Otherwise s = bitlen(T) - 16,
noise_mant = rnd(T, s) (2^16 becomes 2^15 with s one higher) and
noise_exp = emax + s - 30 - log2(NA), limited to -64 to 63 with a saturation
event. The noise is thus the mean residual power per RE and antenna plus the
mean spread per subcarrier and antenna of every layer.

Record fields
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ctx, pidx, sym
     - those of the pass
   * - seg, entry
     - the segment index and its table entry
   * - h_mean, h_exp
     - mean channel as above
   * - noise_mant, noise_exp
     - noise variance as above
   * - cov, cov_exp
     - covariance as above, zero when en_irc is low
   * - phase_step
     - port_timing phase step of each valid layer's (user, port), zero for
       invalid layers and entries that are not valid
   * - layer_fault
     - a channel estimate or an RE lane of the layer had fault set, or the
       layer is valid and did not take part
   * - last
     - the final record of the pass

Ordering and buffering
----------------------

stats_re and chan_est are handled by two independent paths, so a lag of
chan_est behind stats_re never stalls tce_ls. The RE path takes one RE a
cycle and fetches the next segment's entry while the current one is
received. A closed segment moves through three stages, each holding one
segment: the reference stage forms the four layer references (7 cycles),
the walk stage reads the buffered REs back and issues one lane a cycle (an
RE without lanes takes one cycle), and the result stage holds the tags until
the residual sums and the covariance are done. Two reference banks let the
next segment's references be formed during a walk, and the RE buffer has
four segment slots, so a segment is received while the two before it are in
the reference and walk stages. The RE path therefore keeps pace with the
estimation pass, which also spends one cycle a lane. The walk holds the last
lane of a segment until the result stage is free, which costs cycles only
for segments shorter than about 20 lanes. The covariance of a segment is
finished 16 cycles after its last residual and queued with its result. Up
to 256 finished segment results are kept.

The channel path takes one chan_est transfer a cycle. A transfer with two
set carries two estimates of one stream at an even subcarrier and the next
one, which lie in one PRB and therefore in one segment and layer, and both
are added in the same cycle. The sums are exact, so the result does not
depend on how the estimates are paired or on the order of the streams. The
channel path accumulates up to eight consecutive segments at once, because
the streams of different ports may be up to a few segments apart. A chan_est
beat beyond that window waits. The window fetches segment entries only up to
the segment of a waiting beat, and an empty window is refilled only while
the record assembly waits for a channel segment. A new channel pass starts
once the records of the previous pass are done, or on a repeated first
estimate of a stream, so that consecutive passes with the same ctx and pidx
(a context reused for slots of one pilot symbol) are kept apart. Records
leave in segment order.

Finished records wait for tce_solve in a queue of 64 records, so the
solver's 64 cycles a segment do not hold the channel window and, through it,
the estimates. Records of a flushed context are dropped at the head of the
queue and are never sent. The covariance travels in the same entry as the
rest of its result and of its record, and the reduced build leaves it out of
both queues.

A segment whose residual result is ready and whose channel sums are short
for some layer waits for the missing estimates. When no chan_est transfer is
taken for 16,384 cycles during that wait, the segment is finished without
them: each short layer is treated as a layer that does not take part (zero
mean channel, no spread term, layer_fault set), and the other layers are
finished as usual. The same time-out applies while the channel window is
empty, which happens when every estimate of the last segments of a pass is
lost, because the window fetches a segment only for an estimate that
arrives. Such a segment is finished with every present layer short, and no
window entry is released for it. A lost estimate therefore holds its pass
for at most that long, and a flush of the context ends the wait at once. The final
record of a pass is held until the last segment of the pass is finished, so
that last can be set on it.

Datapath
--------

No product between two registers is wider than 18 by 18 bits, and every
result is the exact value that the formulas above give. A product with a
wider operand is formed from parts of the operands, which are registered and
added in the stage after the multipliers:

.. list-table::
   :header-rows: 1

   * - Product
     - Parts
   * - Covariance diagonal, r[i] conj(r[i])
     - Each 20-bit residual is taken as its top 18 bits and its two low bits.
   * - Covariance off the diagonal, r[i] conj(r[j])
     - With r[i] = a + jb and r[j] = c + jd, three products k1 = c (a + b),
       k2 = a (c + d) and k3 = b (c - d) give the real part k1 - k3 and the
       imaginary part k1 - k2. Each 21-bit sum or difference is taken as its
       top 18 bits and its three low bits.
   * - Covariance scaling, C_acc R(D_acc)
     - Three 16-bit parts of the sum times two parts of the reciprocal
       (11 and 12 bits).
   * - Reference, SH R(n)
     - An 11-bit top and a 10-bit low part of the sum times the same two
       parts of the reciprocal.
   * - Residual energy, abs(r)^2
     - The top 18 bits and the two low bits of each component.
   * - Noise terms, m R
     - Four 12 by 12-bit parts.
   * - Mean, S1 R3
     - No multiplier. R3 = 0x555555 is applied as 5, 0x111 and 0x1001 in
       shifts and adds.
   * - Spread, abs(S1)^2 and 12 pc S2
     - Each component of S1 in an 11-bit top and a 10-bit low part, and
       12 pc S2 as 3 S2 shifted by pc + 1.

The record assembly (tce_stats_finish) takes 19 cycles a segment. It reads
the four channel words of a segment on consecutive cycles, and each word
passes four stages that form its mean and its spread. The five noise terms
share one lane, which has one shifter, one adder and one multiplier, each
with its operands selected ahead of it. A term is normalized in the shifter
and adder as soon as it is ready (the residual term first, then each spread
as its word leaves the fourth stage) and multiplied by its reciprocal. Once
the largest exponent is known, the products pass the shifter and adder again
to be aligned and summed, and the sum passes them a third time to be rounded
to noise_mant. The 64 mean components are scaled to 16 bits in 16 lanes, one
layer a cycle, while the noise lane runs.

One lane is enough, because the estimates of a segment take at least 24
cycles to arrive at full load (one PRB of four ports at two estimates a
cycle), and tce_solve takes one record every 64 cycles. At 19 cycles a
segment the record assembly never holds the channel path at full load.

The measurement pass has one front end (tce_stats_meas) for the timing ramp,
the SNR and the delay spread. It keeps the anchors of every stream and forms,
for each antenna of a beat, the power of the new estimate h0 and its products
with h1 and h2, which are 40 products of 16 by 16 bits for a beat of four
antennas. The terms of a triple in h1 and h2 alone (abs(h1)^2, abs(h2)^2 and
h1 conj(h2)) are the power and the lag-S product of those estimates as they
arrived, summed over the beat. The stream's word in the sum RAM keeps them
for each antenna group, next to the stream sums, and the triple takes them
from there. The same word holds the ramp sum, so tce_stats_timing receives
the finished ramp sum of a stream and tce_stats_quality its triple sums.

The Doppler terms of a sent record are formed one layer a cycle, so the
Doppler path takes a record every five cycles. seg_rec_valid is held low
while it is busy, and a record therefore leaves at most every five cycles.

Flush and busy
--------------

On ctx_flush[c] every beat, partial segment, result and record of context c
is dropped within 32 cycles, and no transfer of context c is sent afterwards.
The port_timing entries of context c are cleared. busy[c] is high while any of those is held, and in
the cycle after a record of context c has been taken.

Reset
-----

Every control register is reset by rst_n. A measurement estimate is taken in
the first cycle after reset. The first stats_re and chan_est beats of a pass
wait two cycles while the unit reads the segment entry, so their ready is
low in the first cycle after reset.

Verification
------------

The unit testbench in dv/unit/stats checks every record bit for bit against a
model written from this page, and port_timing against the measured ramps at
the start of every estimation pass. Each seed runs twelve slots that
alternate between the contexts, with one to four users, one or two ports,
comb factors 2 and 4, one- and two-PRB segments, and two pilot symbols, so
the slot sums are both restarted and accumulated. A user can share its PRBs
with the user before it on another comb offset, so a segment holds up to
four layers of two users and the lanes of an RE are matched to layers by
user and port. Each covariance is also compared with a double-precision
computation from the same residuals, within half a mantissa step and the
rounding of the reciprocal table.

In every fourth slot the REs are built from a channel without ramp, each
port's ramp at its absolute subcarrier and uniform noise, with h_ls the
ramp-free LS estimate, as tce_ls sends it. The mean measured noise of those
records must lie within 0.85 to 1.18 times the true noise variance (make test
RUNS=stats_seed1 measured 0.988 over 29 records, with phase steps up to 1,600
units, about 0.8 us). One slot has no residual and a channel that is
constant over each user's allocation, and its records must carry zero noise.
The second measurement of each slot uses another ramp, which must not change the
records. Some passes leave one user out, and some REs and estimates carry
fault flags. One pass loses one estimate inside a stream, and another loses
every estimate of its last segment, so that its record waits with an empty
channel window. Both segments must leave with their short layers faulted
(the second about 16,600 cycles after its pass started, on seed 1). With
the time-out taken only while the window holds the segment, the second
record never came. Valid gaps and seg_rec back-pressure are random, a flush hits
the first context in mid-pass and the other context then runs alone, and a
reset in mid-traffic is followed by a measurement beat in the first cycle
after it.

A second flush lands in the cycle in which a record is built while the
record before it is held, and busy must be low 80 cycles later. Two slots on
one context then run the first pass of a job, and in the next job only the
pass of the second pilot symbol, whose records must carry sums started
afresh rather than added to those of the job before.

After every measurement pass the testbench compares est_meas of every user
with its model, and for every record of the second pilot symbol it updates
a model of the Doppler sums and checks each rho output. The measured users
have random noise and a second tap of random gain and delay, so the SNR and
delay spread vary. The Doppler check sees only channels that change little
between the two pilot symbols, so most rho values are at or near full scale.

The run stats_leak measures one user of four ports (effective shifts 0, 2,
4 and 6) on one comb-2 group of 24 PRBs at a phase step of 1,966 (1 us),
with noiseless estimates built as the measurement pass despreads them, with
every port's ramp on and its leakage into the others. Every port must get
the same valid phase step within one unit of 1,966, and make test
RUNS=stats_leak gave exactly 1,966 on all four.

The run stats_meas_range measures one user alone on chosen allocations and
checks est_meas bit for bit against the model and its states and SNR
against the true SNR of the stimulus. Its cases are one and two PRBs at 30
and -5 dB, two PRBs at comb factor 8 (one triple), one PRB at comb factor 8
(state none), 273 PRBs at 30 and -5 dB, at comb factor 8 and with two ports,
273 PRBs with a second tap, a noiseless constant channel (a zero noise term,
state high) and a spread beyond the measurable range (delay spread state
high).

Three further slots reuse one context with a single pilot symbol, so that
consecutive passes carry the same tags. The last of them loses one channel
estimate inside a stream, and its segment must come out after the wait with
that layer faulted and without mean or spread. The testbench does not cover comb
factor 8, users sharing a comb offset on one RE, the layout build's two
antennas, the reduced build (covered only by the top_reduced runs), a lag of
chan_est behind stats_re of more than a few segments, or the saturation
events.
