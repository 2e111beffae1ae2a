tce_finterp
===========

tce_finterp turns the LS estimates of the estimation pass into one channel
estimate for every subcarrier of a user's allocation. This release builds
linear interpolation with edge extrapolation only. Every accepted user is
estimated this way whatever its est_policy.

Each (user, port) pair is a stream. Its LS estimates arrive on ls_est at
increasing positions q0 < q1 < ... < qn-1, with first set on q0 and last set
on qn-1. The streams of several users and ports may interleave. For every
stream the unit sends 12 x prb_count transfers on chan_est, one for each
subcarrier of the allocation in increasing order, with first set on the
lowest subcarrier and last on the highest. Each transfer carries all eight
antennas.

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
     - ctx_cfg_t [2]
     - prb_start and prb_count of each user
   * - ctx_flush
     - in
     - [2]
     - drop every transfer and stream of a context
   * - ls_est_valid, ls_est_ready, ls_est
     - in
     - ls_est_t
     - LS estimates from tce_ls
   * - chan_est_valid, chan_est_ready, chan_est
     - out
     - chan_est_t
     - channel estimates to tce_stats
   * - sat_event
     - out
     - 1
     - at least one output component saturated in this cycle
   * - busy
     - out
     - [2]
     - the unit holds a transfer or an open stream of the context

Arithmetic
----------

Let A = 12 prb_start and B = A + 12 prb_count - 1 be the first and last
subcarrier of the user's allocation. When q(i) arrives with i >= 1, the unit
sends the subcarriers sc of the range below, using the pair p0 = q(i-1) and
p1 = q(i):

.. list-table::
   :header-rows: 1

   * - Position received
     - Subcarriers sent
   * - q(0), not last
     - none
   * - q(0), also last
     - A to B, each equal to h(q0)
   * - q(1)
     - A to q1 - 1, or A to B when q1 is the last position
   * - q(i), i >= 2
     - q(i-1) to q(i) - 1, or q(i-1) to B when q(i) is the last position

Below q0 the line through the first two positions is extended, and above the
last position the line through the last two. For each antenna, and separately
for the real and imaginary parts, with h0 = h(p0) and h1 = h(p1):

.. list-table::
   :header-rows: 1

   * - Step
     - Value
     - Width
   * - spacing
     - n = p1 - p0, 1 to 63
     - 6 bits
   * - reciprocal
     - R = RECIP[n] = floor(65536 / n + 1/2)
     - 17 bits unsigned
   * - offset
     - t = sc - p0
     - 13 bits signed
   * - fraction
     - f = t x R, exact
     - 24 bits signed
   * - difference
     - d = h1 - h0, exact
     - 17 bits signed
   * - product
     - d x f, exact
     - 41 bits signed
   * - rounding
     - r = (d x f + 2^15) >> 16, arithmetic shift
     - 25 bits signed
   * - output
     - h = saturate(h0 + r) to [-32768, 32767]
     - 16 bits signed

The table RECIP holds the values of that formula for n = 1 to 63, and
RECIP[1] is 65536. The offset t must lie between -63 and 63, which covers
every spacing tce_ls produces (at most 32 subcarriers between positions and
at most 2.5 D - 1 from the last position to the allocation edge). sat_event
is high in a cycle when any of the 16 output components of the transfer that
leaves in that cycle saturated. When all positions of a stream lie on a
straight line, the outputs between them reproduce it exactly up to the
rounding of r.

The fault flag of an output is the OR of the fault flags of the two positions
it was computed from, or of the single position when a stream holds.

Ordering and throughput
-----------------------

The unit handles ls_est transfers in arrival order and sends the subcarriers
of each one before those of the next, so chan_est is ordered per stream and
follows the order of the LS estimates overall. The tags ctx, user, port, pidx
and sym are copied from the ls_est transfer that completes a range. In steady
state the unit sends one chan_est every cycle that chan_est_ready is high.
The first output of a range leaves at least five cycles after the ls_est
transfer that starts it.

Stream state (the last position, its estimate and its fault flag) is held per
(user, port) in a 64-entry RAM. The state of a stream is replaced by its first
position, so no state has to be cleared between passes. Estimation passes
arrive one at a time, so the same (user, port) of two contexts never overlap.

In the testbench, with ready always high, 1,920 outputs of two passes left
in 1,928 cycles.

Flush and busy
--------------

busy[c] is high while a transfer of context c is anywhere in the pipeline or
while a stream of context c has received its first position and not its last.
On ctx_flush[c] the unit drops every transfer of context c in the pipeline,
stops any range of context c that is being sent, and forgets the open streams
of context c. Transfers of the other context are not affected. busy[c] is low
from the cycle after the flush, and nothing of context c is sent afterwards.

Reset
-----

While rst_n is low, ls_est_ready and chan_est_valid are low and busy is zero.
The unit accepts an ls_est transfer in the first cycle after reset.
