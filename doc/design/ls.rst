tce_ls
======

tce_ls holds the pilot sequences of both contexts and turns the pilot REs of
each pilot symbol into per-port least-squares estimates. It works on every
pilot symbol twice. The measurement pass runs while the symbol arrives and
sends 4-antenna estimates to tce_stats on meas_est. The estimation pass reads
the symbol back from the ring after its symbol event and sends 8-antenna
estimates to tce_finterp on ls_est and every allocated RE to tce_stats on
stats_re. Both passes use the same arithmetic, so for the same samples they
give the same estimates. When a pass has users estimated by DFT smoothing,
a pre-read of their pilot REs goes ahead of it and sends the comb group
sequences to tce_fsmooth (see DFT pre-read).

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - tce_ls
     - The two passes, their flush generations, the wait for the timing ramps
       and the record merge
   * - tce_ls_store
     - Pilot sequence store and pilot_done
   * - tce_ls_users
     - Geometry of each user
   * - tce_ls_meas
     - Measurement pass
   * - tce_ls_est
     - Estimation pass and its busy
   * - tce_ls_walk
     - Pass queue, pass control, the subcarrier walk and its lane decode
   * - tce_ls_join
     - Ring reads, pilot value reads, the join of both, uncorrectable
       pilot REs, records and ring slot release
   * - tce_ls_lanes
     - Lanes of a subcarrier
   * - tce_ls_fetch
     - Pilot values of the lanes of an RE
   * - tce_ls_calc
     - Conjugate products and despreading, on four lanes in the measurement
       pass and on one in the estimation pass
   * - tce_ls_rot
     - Timing ramp removal
   * - tce_ls_emit
     - Lanes of the estimation pass one a cycle, ls_est and stats_re
   * - tce_ls_merge
     - Lane merge of the measurement pass in RE and lane order
   * - tce_ls_seq
     - DFT pre-read plan, fs_pass and comb_seq

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Function
   * - ctx_cfg, ctx_flush, user_abort
     - in
     - context
     - job contexts, flush pulses and aborted users
   * - port_timing
     - in
     - port_timing_tab_t
     - timing ramps from tce_stats, one phase step per user held on each of
       its ports
   * - est_choice
     - in
     - est_choice_tab_t
     - estimator of each adaptive user and pilot symbol, from tce_finterp
   * - meas_valid, meas_beat
     - in
     - meas_beat_t
     - pilot symbol beats during arrival, never stalled
   * - meas_est_valid, meas_est
     - out
     - meas_est_t
     - measurement estimates, never stalled
   * - sym_event_valid, sym_event
     - in
     - sym_event_t
     - symbol events, never stalled
   * - pilot_rsp_valid, pilot_rsp_ready, pilot_rsp
     - in
     - dma_rd_rsp_t
     - pilot fetch responses
   * - pilot_done_valid, pilot_done
     - out
     - pilot_done_t
     - one completion per pilot fetch, never stalled
   * - rd_req_*, rd_rsp_*
     - out, in
     - ring_rd_req_t, ring_rd_rsp_t
     - estimation reads of the ring
   * - rd_req_silent
     - out
     - 1
     - held with rd_req, set on pre-read requests so that their ECC errors
       are not counted
   * - rslot_release
     - out
     - [20]
     - one-cycle pulse that frees a ring slot
   * - ls_est_valid, ls_est_ready, ls_est
     - out
     - ls_est_t
     - estimation pass estimates to tce_finterp
   * - stats_re_valid, stats_re_ready, stats_re
     - out
     - stats_re_t
     - estimation pass REs to tce_stats
   * - comb_seq_valid, comb_seq_ready, comb_seq
     - out
     - comb_seq_t
     - comb group sequences of the DFT pre-read to tce_fsmooth
   * - fs_pass_valid, fs_pass_ready, fs_pass
     - out
     - fs_pass_t
     - users of each estimation pass, to the estimate merge
   * - abort_valid, abort_req
     - out
     - abort_req_t
     - users reached by an uncorrectable pilot RE, never stalled
   * - rec_valid, rec_ready, rec_event
     - out
     - rec_event_t
     - REC_ECC_PILOT fault records
   * - sat_event
     - out
     - 1
     - a result saturated in this cycle
   * - busy
     - out
     - [2]
     - the unit holds work of the context

Pilot store
-----------

The store holds one bank for each context and pilot symbol index (8 banks),
each of PILOT_STORE_WORDS words of cplx16. Bank (c, p) word w holds the pilot
value at word address w. A bank is split into four RAMs by w mod 4, so a DMA
beat writes its four values in one cycle whatever the alignment of
pilot_base. pilot_rsp_ready is high whenever the unit is out of reset, except
while the queue of fetch failure records below is nearly full.

A pilot fetch is a run of pilot_rsp beats with the same tag, ended by a beat
with last set. Beat j of a fetch with tag (epoch, ctx c, user u, pidx p)
writes value i of the beat (bits 32i+31 to 32i) to bank (c, p) at word
(pilot_base(u) + 4j + i) mod PILOT_STORE_WORDS. On the last beat the unit
sends pilot_done (c, u, p) with error set when any beat of the fetch had its
error bit set, when context c is not valid, or when the tag epoch differs
from ctx_cfg[c].epoch. In the last two cases no beat of the fetch is written.
Beats with the error bit set are not written either.

pilot_done follows the last beat by one cycle. When a beat of a fetch had
its error bit set and the context is still valid with the same epoch, and no
earlier fetch of the same user in this context failed, the unit also writes a
record with code REC_PILOT_ERROR, the slot of the
context, the user, the symbol of pilot index p in the context's pilot mask
and count 1. These records wait in an eight-entry queue and share the record
port with the REC_SHARED_FLAGGED and REC_ECC_PILOT records, so the kinds can
leave in any order. The beats of one fetch must
not interleave with those of another, which holds because the pilot client
has one AXI ID.

The unit keeps its own ready bit for each context, pilot symbol index and
user. It is set by a pilot_done without error and cleared while the context
is not valid or when its epoch changes. The set of users that take part in a
pass is latched from these bits at the first beat of the symbol's
measurement pass and used again by its estimation pass. A user whose sequence came late takes part in neither pass,
so both passes see the same users.

Pilot REs and lanes
-------------------

A user takes part when it is accepted (valid with reject REJ_NONE) and its
ready bit was set at the start of the pass. For such a user, with
D = comb factor, o = comb offset, A = 12 prb_start and E = A + 12 prb_count:

* the first pilot subcarrier is F = A + ((o - A) mod D);
* subcarrier sc is a pilot RE of the user when A <= sc < E, sc mod D = o and
  k = (sc - F) / D is below pilot_count (c in what follows);
* k is the pilot index, and the user's pilot value there is word
  (pilot_base + k) mod PILOT_STORE_WORDS of the bank.

The ports on one RE are placed in up to four lanes. Users are taken in
increasing user index, and the ports 0 to layers-1 of each user fill
consecutive lanes. Validation allows at most four ports on a PRB and requires
users on the same comb offset and overlapping PRBs to share their PRB range,
so the lanes of a (user, port) are the same on every pilot RE of its comb
group.

Port p of a user has the effective shift s = (cshift_p + 4 cover_p) mod 8 and
at pilot index k the code index m = (s k) mod 8. The code is W[m], with

.. list-table::
   :header-rows: 1

   * - m
     - W[m] (re, im)
   * - 0
     - (32767, 0)
   * - 1
     - (23170, 23170)
   * - 2
     - (0, 32767)
   * - 3
     - (-23170, 23170)
   * - 4
     - (-32767, 0)
   * - 5
     - (-23170, -23170)
   * - 6
     - (0, -32767)
   * - 7
     - (23170, -23170)

which is round(32767 exp(j pi m / 4)) per component.

Arithmetic
----------

Every rounding drops n fraction bits by adding 2^(n-1) and shifting right
arithmetically, written R_n below, and every result then saturates to 16 bits
signed, written S. Products and sums before a rounding are exact. For a
received sample y and the user's pilot value p at pilot index k:

.. list-table::
   :header-rows: 1

   * - Step
     - Value
   * - ramp-free pilot
     - p' = p rotated forward by the ramp of the RE's first user (Timing
       ramp removal), and p' = p in the measurement pass
   * - conjugate product
     - z = S(R_15(y conj(p'))), per component
   * - code removal
     - q = z conj(W[m]), exact, up to 32 bits per component
   * - single-port estimate
     - h = S(R_15(q))
   * - despread estimate
     - h = S(R_17(q0 + q1 + q2 + q3)), over the four pilots of a block
   * - full pilot value (stats_re)
     - pilot = S(R_15(p W[m]))

A user whose comb group has one port (group_multi low) gets one estimate per
pilot RE, placed at the pilot's subcarrier. A user whose comb group has
several ports is despread over blocks of four pilots. With L = (c - 1) / 4
(integer division), block b < L holds pilots 4b to 4b+3, and block L holds
the last four pilots c-4 to c-1, so it overlaps block L-1 when c is not a
multiple of four. The estimate of a block is placed at the subcarrier of its
first pilot plus 3D/2, and it leaves when its last pilot is processed.
Validation rejects a multi-port group with fewer than four pilots. The
estimate applicable at pilot k, used in stats_re, is that of block k / 4 for
k < 4L and that of block L for k >= 4L.

The running sums sit in tce_ls_calc in one register array per block parity,
with one entry per despread slot and antenna group, where a slot is held by
one (user, port) from its first pilot to its last. A pilot can belong to a
regular block and to the tail block, and those two blocks always have
different parities, so each lane has one adder per parity. Each entry
compares the slot and group of every lane with its own and takes the sum of
the lane that matches, so no write is indexed across an array. A lane reads
the sums of its slot through one multiplexer per parity.

first is set on the first estimate of a (user, port) in the pass and last on
its last one. sat_event is high for one cycle for every beat or RE in which
any of the steps above saturated, counting z and the full pilot value only
on lanes that are present and h only where an estimate leaves. The
measurement pass does not count the full pilot value, which it does not
send.

Lanes
-----

A lane is one port on one pilot RE. Each lane has one complex multiplier per
antenna for the conjugate product, with its pilot and code selected ahead of
it, a code removal in shifts and adds, and one adder per block parity. Each
pass builds the lanes that its rate needs:

.. list-table::
   :header-rows: 1

   * - Pass
     - Rate it must keep
     - Lanes
     - Products of 16 by 16 bits
   * - Measurement
     - One beat of 4 antennas every cycle, never stalled, with up to four
       lanes on one beat
     - 4 lanes of 4 antennas
     - 64
   * - Estimation
     - At most 6,552 lanes of 8 antennas a pass (four ports at comb 2 on
       273 PRBs), read at one pilot value a cycle
     - 1 lane of 8 antennas, with one pilot ramp and one relative ramp
       rotation
     - 68
   * - DFT pre-read
     - One RE of 8 antennas a cycle, lane 0 only
     - 1 lane of 8 antennas
     - 36

One lane a cycle is enough for the estimation pass. The join cannot take
lanes faster, because the pilot values of an RE are read one a cycle, and
the consumers are slower: the estimators take about 13,100 cycles for a pass
at four ports, and tce_stats takes one RE a cycle. A
full-load pass therefore lasts about 6,600 cycles, against a symbol time of
about 13,166 cycles. The measurement pass cannot stall, and one beat can
carry four lanes, so it keeps a lane for each port of a beat rather than a
queue in front of fewer lanes.

Measurement pass
----------------

For each meas_beat (4 antennas of one antenna group) the unit finds the lanes
of the beat's subcarrier and sends one meas_est for every lane whose estimate
completes on that subcarrier, in lane order, with the beat's group. A beat of
group 1 reuses the pilot values read for group 0 of the same subcarrier.
Despread sums are kept per antenna group. The pass never stalls. The first
estimate of a beat leaves 22 cycles after the beat, and a short output queue
sends the estimates of one beat in the following cycles, one a cycle.

A beat is the first of a symbol when its first flag is set, which tce_ingress
sets on the symbol's first stored beat (subcarrier 0, group 0). The end of the
previous symbol is never used, because a symbol that is cut short, late or
flushed ends without a beat that has last set. A beat is the first of a
subcarrier when it is the first of a symbol or its subcarrier differs from
the previous beat's. Despread sums start again at the first beat of a
symbol.

The pass reads one pilot word a cycle, one for every lane of a pilot RE. The
words of a subcarrier must all be read within 12 cycles of its first beat, so
lanes may not arrive faster than one a cycle on average. This holds for every
comb factor in the default build, where each subcarrier takes two beats, and
an assertion checks it.

Estimation pass
---------------

On a sym_event with is_pilot and in_ring set for a context that is valid,
the unit queues an estimation pass. Passes run one at a time in arrival order.
A symbol of status SYM_LONG kept its expected beats, so its pass runs as for
SYM_OK. For any other status the users were aborted by tce_ingress, so the
pass reads nothing and only releases the ring slot.

A pass walks the subcarriers from 0 to the highest subcarrier of any accepted
user, one a cycle, through the lane decode. Subcarriers outside every
allocation are dropped there, and every other one is read once, in
increasing order, from the ring slot rslot. Pilot values are read one lane a
cycle, so an RE with n lanes costs about n cycles. The arithmetic then takes
the lanes of the RE one a cycle in lane order, while the pilot values of the
next RE are read. An RE without lanes goes straight to the RE window and
costs the arithmetic nothing. Up to eight ring reads are in flight, and a
read is issued only when the RE window has room for every RE in flight and
the estimate queue (256 estimates) has room for four estimates of every RE
that has not yet left the arithmetic. For every RE read it sends one stats_re:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - y
     - the 8 received samples, with uncorrectable samples replaced by zero
   * - port_valid, port_user, port_idx
     - the lanes of the RE
   * - pilot
     - full pilot value of each lane's port
   * - h_ls
     - each lane's estimate applicable at this RE
   * - fault
     - an uncorrectable sample on an RE with at least one lane
   * - last
     - the last RE of the pass

Unused lanes are zero. For every lane estimate it sends one ls_est, in
subcarrier order and then lane order, carrying the estimate's position in sc.
An estimate has its fault flag set when any RE summed into it had an
uncorrectable sample. Every estimate of the estimation pass, on ls_est and in
h_ls, is free of its port's timing ramp, as described below.

A stats_re of a despread lane waits until its block estimate exists, so
stats_re runs up to 3D + 1 REs behind the ring reads. ls_est and stats_re are
sent independently, and each may stall the pass.

The ring slot is released with a one-cycle pulse on rslot_release in the
cycle after the last ring response of the pass is taken. A skipped pass
releases its slot when it starts, which can be before the previous pass has
taken its last response, so releases of different passes are not ordered.

DFT pre-read
------------

A user taking part in a pass is DFT-smoothed when its estimator for the
pass is DFT smoothing and its PRB count is at least its comb factor D. The
estimator is est_policy, except for an adaptive user (EST_ADAPTIVE), whose
estimator is the one that tce_finterp chose for the pass and reports in
est_choice. A user whose policy or choice is DFT smoothing on fewer than D
PRBs has fewer than 12 pilots and is estimated by linear interpolation.

The users taking part with equal comb factor, comb offset and PRB range
form a comb group. Validation makes users that share a PRB on one comb
offset share their PRB range, so a pilot RE belongs to at most one group.
A group is smoothed when at least one of its users is DFT-smoothed.

When a pass starts, after the wait for the timing ramps below, the unit
sends one fs_pass with the context, the pilot index and three user masks:

.. list-table::
   :header-rows: 1

   * - Field
     - Users
   * - users
     - every user taking part in the pass
   * - dft
     - the DFT-smoothed users
   * - smoothed
     - every user of a smoothed group

Then the pre-read walks the subcarriers from 0 to the last pilot RE of any
smoothed group, one a cycle, and reads from the ring every pilot RE of a
smoothed group in increasing subcarrier order. For each RE it sends one
comb_seq_t on comb_seq:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ctx, pidx, sym
     - those of the pass
   * - users
     - the smoothed mask restricted to the RE's group
   * - sc
     - the RE's subcarrier
   * - first, last
     - pilot index k of the group's lowest user is 0, or is pilot_count - 1
   * - pass_last
     - the RE is the last pilot RE of any smoothed group
   * - fault
     - an uncorrectable sample on the RE
   * - z
     - the single-port estimate of the group's first port (port 0 of its
       lowest user) at the RE, for each antenna, with the lowest user's
       timing ramp removed before the code, as below

With y as in stats_re (uncorrectable samples replaced by zero), p the pilot
value of the group's lowest user at k, p' that value rotated forward by the
lowest user's ramp at the RE's subcarrier (Timing ramp removal) and
m = (s k) mod 8 for the effective shift s of its port 0, the steps of
Arithmetic give the conjugate product c = S(R_15(y conj(p'))) and
z = S(R_15(c conj(W[m]))). The sequence therefore carries the code of each
port relative to the group's first port and, for a port of another user,
that user's ramp relative to the lowest user. A group of one user carries
no ramp. For a group of one port, z is the estimate that the normal pass
gives the port, bit for bit.

The ports of a group separate in the delay domain only when every user of
the group has the same host sequence, so the values of the lowest user
stand for all of them. p', c and z count in sat_event. The pre-read sends no ls_est,
stats_re, abort or record and releases no ring slot. An uncorrectable RE is
handled by the normal estimation pass that follows, which reads the same RE
again. Every pre-read request is sent with rd_req_silent set, so the ring
counts the errors of those words only at the normal read.

The normal estimation pass starts once the last beat of the pre-read has
been taken. It is unchanged by the pre-read, so it still sends ls_est for
every user, DFT-smoothed or not, and the estimate merge in front of
tce_stats takes the estimates of each user from its own estimator
(doc/design/fsmooth.rst, Estimate merge). A pass with no smoothed group has
no pre-read. A pass that tce_fsmooth cannot take yet waits at comb_seq_ready,
which holds the normal pass of the same pilot symbol as well.

An adaptive user's choice is read when the pass starts. The pass waits
until the est_choice entry of every adaptive user taking part is valid for
the pass's context and pilot index, in the same way as it waits for the
timing ramps. A flush of the context ends either wait, the deadline
watchdog's included, and the pass is dropped with nothing sent, so its
samples are counted by the flush records.

Timing ramp removal
-------------------

tce_stats measures one timing ramp per user, over all of its ports, at the
user's first pilot symbol of the slot, and holds it in port_timing for the
rest of the slot, with the same phase step on every port of the user. The
estimation pass takes the ramp off in two places, so that every estimator,
the segment mean and the weights work on a channel without it:

1. Before despreading, on every RE. The RE's first user is the user of its
   lane 0, which is the lowest user taking part in the RE's comb group. The
   pilot value of every lane is rotated forward by the first user's ramp at
   the RE's subcarrier, so the conjugate product z has that ramp removed. The
   codes of the group stay orthogonal over a block for every port of the
   first user, whatever its offset.
2. After despreading, on the estimates of the other users of the group.
   Each is rotated back by its user's ramp relative to the first user, at the
   estimate's position.

The measurement pass rotates nothing, because the ramp is measured from its
estimates.

With ps(u) the phase step of user u (port_timing[ctx][u][0].phase_step when
valid, and zero otherwise), every rotation uses an angle
theta = (g sc) mod 2^16 in units of 2^-16 turn, where sc is an absolute
carrier subcarrier and g a phase step, and takes cos and sin from the
quarter-wave table and index rule of the tce_eq page
(i = ((theta + 32) >> 6) mod 1024). A rotation by g = 0 leaves the value
unchanged.

.. list-table::
   :header-rows: 1

   * - Rotation
     - g
     - sc
     - Result for a value v
   * - pilot, forward
     - ps(first user of the RE)
     - the RE's subcarrier
     - re = S((v.re cos - v.im sin + 2^14) >> 15),
       im = S((v.im cos + v.re sin + 2^14) >> 15)
   * - estimate, back
     - (ps(u) - ps(first user)) mod 2^16, signed
     - the estimate's position (the sc field of its ls_est)
     - re = S((v.re cos + v.im sin + 2^14) >> 15),
       im = S((v.im cos - v.re sin + 2^14) >> 15)

S saturates to 16 bits signed and counts in sat_event, for a pilot on a lane
that is present and for an estimate where it leaves. The full pilot value
sent in stats_re is formed from p, not from p', because tce_stats puts each
port's whole ramp back on its reference itself. The h_ls lanes of stats_re
carry the same value as the estimate's ls_est. Every port of a group of one
user has g = 0 in the second rotation, so its estimates are not rotated
after despreading.

The first pilot index of user u is the number of bits of pilot_mask below
its sym_first. An estimation pass whose pidx is the first pilot index of at
least one user taking part issues its first ring read only once
port_timing[ctx][u][p].valid is set for every port p below layers of every
such user. Those entries are written about 50 cycles after the last beat of
the symbol's measurement pass, so the wait is short and the rotation never
depends on when the pass starts. A pass with a later pidx does not wait. A
user that took part in no measurement pass of its first pilot symbol has no
valid entry and a phase step of zero. A skipped pass (status other than
SYM_OK and SYM_LONG) does not wait.

Users of different offsets in one group
---------------------------------------

Only the first user's ramp comes off before despreading, so the ports of
another user in the same comb group keep a relative ramp across each block
of four pilots. Over a block, that ramp turns by phi(u) = 2 pi D g(u) / 2^16
radians a pilot, with g(u) = ps(u) - ps(first user) wrapped to a signed
16-bit value. With G(a) = (1/4) sum over i = 0 to 3 of exp(j a i) and
delta = (s_q - s_p) mod 8 for the effective shifts of two ports q and p of
the group, a flat channel gives:

* the despread estimate of port p holds |G(pi delta / 4 + phi(u_q))|^2 of the
  power of port q, which is zero when u_q is the first user;
* the estimate of a port of user u is scaled by |G(phi(u))|, a real gain
  after the rotation back at the estimate's position (the block centre), and
  is exact for the first user.

This leakage is the specified limit for users of different offsets that
share a group. The block adds only its quantization to it. It depends on the
shift spacing delta and on the sign of the relative offset, and is about
phi^2 / 2 at delta = 2 or 6 and phi^2 / 4 at delta = 4. The relative offsets
at which it reaches -20 and -30 dB are:

.. list-table::
   :header-rows: 1

   * - Comb factor D
     - One port at -20 dB, worst delta
     - One port at -30 dB, worst delta
     - Three ports in all at -30 dB
   * - 2
     - 354 ns
     - 116 ns
     - 75 ns
   * - 4
     - 177 ns
     - 58 ns
     - 38 ns
   * - 8
     - 88 ns
     - 29 ns
     - 19 ns

You should therefore place users whose offsets differ by more than these
values on different comb offsets, or accept the leakage. The DFT pre-read
sequence carries the same relative ramps, and tce_fsmooth places each port's
window by it (doc/design/fsmooth.rst). The ports of the first user never leak
into each other through the ramp. The ports of another user do, by the same
rule, because their relative ramp comes off only after despreading.
The leakage that a delay spread beyond the shift spacing gives is a property
of the codes and is not part of this limit.

Uncorrectable pilot REs
-----------------------

When a ring response has an uncorrectable sample on an allocated RE, the
sample is replaced by zero and the users that the RE reaches are faulted.
These are the users that take part in the pass whose allocation holds the
subcarrier, and, when the RE has lanes, also those whose allocation overlaps
the allocation of the lowest user with a lane there. Users with a lane on
one RE share one PRB range by validation, so the lowest one stands for all
of them. The RE is taken as usual, and the reach is worked out one cycle
later from the geometry table. The first time in a pass that a user is
faulted, the unit sends abort_req (ctx, users, REC_ECC_PILOT) in the cycle
after that, and one rec_event with code REC_ECC_PILOT, the slot of the
context, the user, the symbol and count 1. Users faulted on the same RE
share one abort_req, and their records follow one at a time in user order.
An RE with an uncorrectable sample waits until the previous fault has been
worked out and its records taken. Records of a fault that was detected are
sent even when the context is flushed afterwards.

Users missing their pilot data
------------------------------

At the first beat of each pilot symbol on the measurement port, the unit
compares the users whose symbol range holds the symbol with those whose
ready bit is set. When some users miss their sequence and others have it,
tce_ls_shared walks the missing users one a cycle and marks every user with
its ready bit set whose allocation overlaps a missing user's. Each marked
user gets one rec_event with code REC_SHARED_FLAGGED, the slot of the
context, the user, the symbol and count 1. Two such symbol starts can wait
in a queue while an earlier walk runs. The record port takes fetch failure
records first, then these, then the REC_ECC_PILOT records, and keeps its
choice until the offered record is taken.

Flush and busy
--------------

busy[c] is high while the unit holds a beat, an estimate, a queued or running
pass, an outstanding ring read, a pending record, or a pilot fetch in
progress of context c. On ctx_flush[c] the unit stops a running estimation
pass of context c, and every item, estimate, RE and queued pass of context c
that is still inside is marked stale. Stale entries are dropped when they
reach the head of their queue, and the ring responses owed to a stopped pass
are taken and dropped. No transfer or release of context c leaves after the
flush. A pre-read of context c stops in the same way and sends no further
beat on comb_seq, and an fs_pass of context c that has not been taken is
withdrawn. The estimation side lowers its part of busy[c] in the cycle after the
flush, and the measurement side once its pipeline has drained, within 64
cycles. A flush never releases a ring slot. The pilot store contents of a
flushed context are kept.

Leakage run
-----------

The run ls_leak gives one user four ports (effective shifts 0, 2, 4 and 6)
on one comb-2 group of 24 PRBs, a flat noiseless channel on eight antennas
and a phase step of 1,966 (1 us). Besides the bit-accurate checks of every
output, it compares each port's ls_est with the true channel. Every port
must come within -40 dB. make test RUNS=ls_leak measured -56.2, -54.3, -53.9
and -55.1 dB for the four ports, where despreading with the ramp on, in
double precision on the same samples, gives -8.6, -7.2, -6.2 and -6.0 dB.

Throughput
----------

The testbench measures a full carrier of 273 PRBs with four single-port users
sharing a comb of factor 2, so every pilot RE has four lanes. The measurement
beats arrive back to back without tripping the pilot read assertion, and the
estimation pass takes 6,556 cycles from its first ring read to its release,
with no back-pressure from the ring or the consumers.

Reset
-----

While rst_n is low, pilot_rsp_ready, rd_rsp_ready and every valid output are
low. After reset the unit accepts a pilot response, a measurement beat or a
symbol event in the first cycle.
