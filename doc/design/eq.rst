Equalizer (tce_eq)
==================

tce_eq holds the weight records of both contexts, waits until a data symbol
and the weights it needs are both available, and equalizes it segment by
segment at one RE (every antenna of one subcarrier) a cycle. For each RE it
applies the time-interpolated weights with 32 complex MACs, rotates every
layer back by its timing ramp, scales the result to Q3.13 and hands the lanes
to the packers, which build the beats of m_axis_eq.

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - tce_eq
     - Segment slots, the FIFOs between the stages, ring slot release,
       REC_ECC_DATA records and the record port
   * - tce_eq_ctx
     - Flushed contexts, the count of queued data symbols and busy
   * - tce_eq_sched
     - Symbol queue and segment scheduler
   * - tce_eq_rec
     - Aborted count records
   * - tce_eq_flush
     - Open sample counts and the flushed count records
   * - tce_eq_wstore
     - Weight store RAM and the record of which weights have arrived
   * - tce_eq_interp
     - Time interpolation of weights and noise variances, noise scale codes
   * - tce_eq_issue
     - Ring read requests and their tags
   * - tce_eq_mac
     - MAC array, output scaling and phase rotation
   * - tce_eq_sine
     - Quarter-wave sine table
   * - tce_eq_pack
     - Packers and flush closing beats
   * - tce_eq_outq
     - Output queue that takes up to four beats a cycle
   * - tce_eq_pkg
     - Types shared by these modules, which must be read after tce_pkg

Ports
-----

The ports are those of the tce_eq instance in tce_top.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Function
   * - ctx_cfg, ctx_flush, user_abort
     - in
     - Job contexts, flush pulses and per-user abort state from tce_job
   * - sym_event_valid, sym_event
     - in
     - Symbol events from tce_ingress, never stalled
   * - wt_rec_valid, wt_rec_ready, wt_rec
     - in
     - Weight records from tce_solve
   * - seg_rd_valid, seg_rd_req, seg_rd_entry
     - out, out, in
     - Segment table read, entry returned in the next cycle
   * - rd_req_valid, rd_req_ready, rd_req
     - out
     - Ring read requests, one per RE
   * - rd_rsp_valid, rd_rsp_ready, rd_rsp
     - in
     - Ring read responses, in request order
   * - rslot_release
     - out
     - One-cycle one-hot pulse releasing a data symbol's ring slot
   * - m_axis_eq_*
     - out
     - Equalized output stream
   * - rec_valid, rec_ready, rec_event
     - out
     - Count records (REC_COUNT_ABORTED, REC_COUNT_FLUSHED) and
       REC_ECC_DATA fault records
   * - sat_event
     - out
     - High in a cycle with a saturated output component
   * - busy
     - out
     - One bit per context

Weight store
------------

Every accepted weight record is written to a single-port RAM at address
(4 ctx + pidx) x S + seg, where S = ceil(max_prb / 2) + 2 max_users is the
build's segment bound (169 at 273 PRBs). A word holds the 32 weight
mantissas, the four w_exp, nv_mant and nv_exp values, the four phase steps
and the fallback flag, and a layer-missing bit that is set when any layer_fault
bit of the record is set. The entry is not stored because the segment table
gives it again. wt_rec_ready is high whenever the
unit is out of reset, and a write takes the RAM port ahead of a pending read. At
273 PRBs the store holds 1,352 words of 1,210 bits (1.6 Mbit) in eleven
banks of 128 words, each a tce_ram_sp that maps it to macros. The port is
registered in front of the banks, with one copy of the word address for
each bank, because a single address driving every macro of the store could
not be timed before placement. Read data therefore returns two cycles after
a read is granted.

For each context and pilot index, the unit keeps the number one above the
highest segment index written since the context was loaded. Because records
of one pass arrive in segment order, the weights of segment s for pilot index
p are present when that number exceeds s. The numbers restart at zero when
the context's epoch changes. A record of a context that is not valid, or that
has been flushed and not yet released, is accepted and discarded.

Symbol tracking
---------------

A symbol event is queued when has_job and in_ring are high, is_pilot is low,
and its context is valid and not flushed. Pilot symbols are never equalized.
The number of received subcarriers N of a queued symbol is 12 x carrier_prb
for OK and LONG events, and beats / G for SHORT events, where G is 2 with
eight antennas and 1 otherwise (integer division). Subcarriers at or above N
are not equalized, and their samples are counted by tce_ingress.

Queued symbols are taken in arrival order, which is the order of context and
symbol. The scheduler walks segments 0 to num_seg - 1 of the symbol's context.
A segment takes part in data symbol t when its sym_first <= t <= sym_last and
its first subcarrier is below N. Its REs are the subcarriers 12 prb_first to
12 (prb_first + prb_count) - 1 that are below N.

A layer l of the segment is output when layer_valid[l] is set and the user
layer_user[l] is not aborted (user_abort of the context, sampled when the
scheduler reaches the segment). When no layer is output, the segment is not
read and its REs are counted instead (see Records). Otherwise the scheduler
waits until both weight records of the segment are present, then hands the
segment on and moves to the next one. A segment whose users all become
aborted while it waits is counted and skipped.

After the last segment of a data symbol, the scheduler sends an end marker
behind the symbol's reads. When the marker has passed the ring responses,
rslot_release pulses for the symbol's ring slot, including a symbol that had
no segment to read. rd_rsp_ready is high whenever a read is outstanding,
except for the one cycle in which an end marker passes.

Time interpolation
------------------

The pilot symbols of a segment are the bits of ctx_cfg.pilot_mask inside
[sym_first, sym_last]. The pilot index of pilot symbol q is the number of
pilot_mask bits below q. For data symbol t the two records R0 (symbol t0) and
R1 (symbol t1) and the coefficient a are chosen as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - t0
     - t1
     - a
   * - causal clear, pilot symbols below and above t
     - highest pilot symbol below t
     - lowest pilot symbol above t
     - (t - t0) x RECIP[t1 - t0]
   * - causal clear, none below t
     - lowest pilot symbol
     - t0
     - 0
   * - causal clear, none above t
     - highest pilot symbol
     - t0
     - 0
   * - causal set, one at or below t
     - highest pilot symbol below t
     - t0
     - 0
   * - causal set, none below t
     - lowest pilot symbol
     - t0
     - 0

RECIP[d] = floor(65536 / d + 1/2) for d = 2 to 13, so a is an unsigned
16-bit fraction (2^16 is one). When t0 equals t1 the same record is read
twice.

Each interpolated value is formed from the two mantissas m0, m1 with
exponents e0, e1, once per component (the real and imaginary parts of the
weights of one layer share that layer's w_exp, and nv has one exponent per
layer):

1. E = max(e0, e1).
2. Each mantissa is aligned by a right shift of d = E - ei with rounding:
   mi' = (mi + 2^(d-1)) >> d arithmetically for d >= 1, and mi' = mi for
   d = 0. A shift of 17 or more gives the same result as 17.
3. m = m0' + ((a (m1' - m0') + 2^15) >> 16), with an arithmetic shift.

The result lies between m0' and m1', so it fits the mantissa width and
never saturates. Weights are signed and nv mantissas unsigned. The phase
steps and the two flags of the segment are taken from R0 and R1: the phase
steps from R0, and fallback and layer missing when either record has them
set.

The interpolation is needed once for every segment of every data symbol,
because a depends on the symbol. One interpolation takes 68 products of a
17-bit difference and the 17-bit coefficient (64 weight parts and four noise
variances). At full load a slot has 10 data symbols of up to 169 segments,
which is 1,690 interpolations in the 32,760 cycles that its REs take at one
a cycle, or 19.4 cycles each. The shortest segment is one PRB of 12 REs, so
the interpolator must keep up with one segment in 12 cycles, which needs at
least six multipliers.

The interpolator therefore has eight multipliers and works in nine steps of
one cycle. It reads R0 and R1 from the weight store into registers, then
takes the four weights of one layer at four antennas in each of eight steps
(their real and imaginary parts on the eight multipliers), and the four noise
variances in the ninth step. A step passes through three register stages
(alignment, product, sum), and its four weights are written into the
segment's slot as they leave. R0 of the next segment is read three steps
before the end and R1 in the step after, so both land after the steps that
use the current records. The interpolator finishes one segment every 10
cycles, and a segment's weights and noise codes are in its slot 16 cycles
after the interpolator takes it.

Noise scale
-----------

Each output layer's noise code comes from its interpolated nv, v = m 2^E,
which is the post-equalization noise variance relative to unit symbol power.
When m is zero the code is 0. Otherwise, with b the position of the leading
one of m (0 to 15), e = b + E and f3 the three bits of m below the leading
one (zeros fill below bit 0), the code is 128 + 8 e + f3, limited to 0 to
254. An RE with an uncorrectable ring error on any antenna has code 255 on
every lane and sets the erasure flag of its beats.

Weight application
------------------

For each RE the ring returns y[a], a = 0 to 7, as cplx16 integers (Q1.15).
Antennas above the build's count are zero. For each layer l:

1. acc = sum over a of W[l][a] y[a], as an exact complex product and sum of
   integers (36 bits a component). W is used as stored, without conjugation.
   Each complex product is formed on three multipliers of 16 by 17 bits,
   as yr (wr + wi) minus wi (yr + yi) for the real part and yr (wr + wi)
   plus wr (yi - yr) for the imaginary part, which gives the same integers.
2. The value in Q3.13 is acc x 2^(w_exp[l] - 2), where w_exp[l] is the
   interpolated weight exponent of layer l. With s = 2 - w_exp[l], a
   positive s drops s bits by the rounding rule, and a negative s shifts
   left by -s. The result is saturated to 18 bits, which counts as a
   saturation.
3. The rotation angle is phi = (phase_step[l] x sc) mod 2^16 turns / 2^16,
   where sc is the RE's carrier subcarrier, counted from zero at the lowest
   subcarrier of the carrier and not from the segment or the allocation, and
   phase_step[l] is the phase step of layer l's port. The table
   index is i = ((phi + 32) >> 6) mod 1024. With the quarter table
   Q[j] = floor(32767 sin(2 pi j / 1024) + 1/2) for j = 0 to 256, quadrant
   q = i >> 8 and r = i mod 256:

   .. list-table::
      :header-rows: 1

      * - q
        - cos
        - sin
      * - 0
        - Q[256 - r]
        - Q[r]
      * - 1
        - -Q[r]
        - Q[256 - r]
      * - 2
        - -Q[256 - r]
        - -Q[r]
      * - 3
        - Q[r]
        - -Q[256 - r]

4. The output is the 18-bit value z times (cos - j sin):
   re = (z.re cos + z.im sin + 2^14) >> 15 and
   im = (z.im cos - z.re sin + 2^14) >> 15, each saturated to 16 bits, which
   also counts as a saturation.

The lanes of layers that are not output carry nothing, and their saturations
are not counted. sat_event is high for one cycle for every RE that has at
least one saturated component in an output lane.

Output packing
--------------

A user's lanes for one RE are its output layers in ascending port order.
The segment table orders its layer entries by comb offset and shift, so the
entries of one user need not be next to each other or in port order, and
each lane is taken from the entry of its port. A beat is closed and sent when it holds four lanes and at the
user's last received subcarrier, which is min(12 (prb_start + prb_count),
N) - 1. The beat sent at the user's last received subcarrier has TLAST set.
A PRB gives 12 lanes a layer, a multiple of four, so a beat never spans two
segments. A three-layer user whose symbol is cut short can need two beats
for one RE. When several users are output in one segment, their beats for
one RE are sent in ascending order of the entry of each user's port 0.

.. list-table:: Beat fields
   :header-rows: 1

   * - Field
     - Value
   * - TDATA lane i
     - Lane i of the beat, zero when not valid
   * - TKEEP
     - 4 bits set for each valid lane, from lane 0 up
   * - TID
     - User
   * - TUSER slot, symbol
     - ctx_cfg.slot of the context and the data symbol
   * - TUSER first subcarrier
     - Carrier subcarrier of lane 0
   * - TUSER noise scale
     - Code of each valid lane, zero for lanes not valid
   * - TUSER fallback
     - The segment's fallback flag
   * - TUSER layer missing
     - The segment's layer-missing flag
   * - TUSER erasure
     - A valid lane comes from an RE with an uncorrectable error
   * - TUSER aborted
     - Clear on data beats

A user with no received subcarrier in a short symbol sends no packet.

There is one packer for each layer entry of a segment, and the packer at the
entry of a user's port 0 serves that user. Every packer takes its user's lanes of
the same RE in the same cycle, so an RE of a segment shared by up to four
users is packed in one cycle. The beats of one RE, at most four (four
one-layer users each closing a beat, or a three-layer user closing two beats
at the end of a short symbol next to a one-layer user), are held in one
register and then written together into an eight-beat output queue that
m_axis_eq reads one beat a cycle. The register moves on only when the queue
has room for all of them, so back-pressure fills the queue and then holds
the packers, the MAC pipeline and the ring reads.

Closing beats
-------------

A packet is open from its first beat formed by the packers until its
TLAST beat. A user aborted in the middle of a data symbol stops at the next
segment, and the end marker of the symbol closes the packet. A flush of the
context of the open packets closes them at once, and beats of the context
still in the pipeline are then discarded. In both cases the closing beat has
TKEEP zero, TLAST and the aborted flag set, TDATA zero, the packet's slot,
symbol and user, first subcarrier zero and noise codes zero. Beats already in
the beat register or the output queue are still sent, ahead of the closing
beat.

Records
-------

For each data symbol and user, tce_eq counts the samples of REs that were
received but that no layer was output for, because every user of the RE's
segment was aborted. The RE's samples (num_antennas of them) are counted
once, for the owner of the segment. After the symbol's
last segment, one REC_COUNT_ABORTED record is sent for each user with a
nonzero count, in ascending user order, with the context's slot and the
symbol. A symbol whose context is flushed before that point sends no
REC_COUNT_ABORTED record, and its counts go to the flushed count below.

The owner of an RE is defined in doc/interface.rst (Sample accounting).
Every RE of a segment has the same owner, the segment user that precedes
the others, and a user owns the PRBs from own_first = max(prb_start,
prb_start + prb_count of every valid user that precedes it) to its end. For
each context, data symbol and owner the unit keeps an open count of samples
(2 x 14 x 16 counts of 15 bits):

* it is set to the owner's received samples, num_antennas times its owned
  subcarriers below N, when a data symbol of the context that lies in the
  owner's symbol range is queued;
* it shrinks by num_antennas for every RE of the owner's segments that
  gains its first lane in a beat formed by the packers (a beat that is
  formed is always sent, since a flush closes packets behind it). The
  packers finish the symbols of a context in order, so these lanes belong
  to the lowest queued symbol whose end marker has not reached them;
* it shrinks by the counts of the symbol's REC_COUNT_ABORTED record set when
  the scheduler commits it, which can be before or after the symbol's end
  marker reaches the packers.

The counts are not held as counters. Each symbol row of 16 owners is written
once into each of three 1R1W RAMs of 32 rows by 240 bits: the received
samples when the symbol is queued, the aborted counts when the scheduler
commits them, and the carried lanes when the symbol's end marker reaches the
packers. The carried lanes of the symbol that the packers are on add up in
one register per context and owner until then. The total of each owner over
the context's symbols is kept in a register.

The owned PRBs of every user are worked out in three register steps, for
the two contexts in alternate cycles, so a change of ctx_cfg takes up to
four cycles to reach them. This is safe because a context is loaded long
before its first data symbol, and an assertion stops a simulation in which
a symbol is counted before the owned PRBs of its context's users are in
place. The received samples of a queued symbol are added
to the totals one cycle after its event, from registers of its subcarrier
count and symbol-range test, to keep the sym_event input off the adders of
the totals. An add that was live when its event arrived is still made when
the context is flushed in the next cycle, and that flush walks the context.

The counts of a symbol reach zero once its end marker has passed and its
aborted counts are committed. On ctx_flush[c] the counts of context c stop
changing. The unit then reads the 14 symbol rows of the context, one a
cycle, to find each owner's lowest symbol with samples left, and offers the
owners' records in ascending user order, one owner a cycle (about 32 cycles
for a context, plus the time each record waits at the port). Two flushed
contexts are walked one after the other. For each owner with a nonzero total it sends one
REC_COUNT_FLUSHED record with the context's slot, the total over the
owner's symbols and the lowest symbol whose count is nonzero. This is the
record that one event per owner and symbol would coalesce into. The counts
of the context are cleared when the walk ends. Lanes that were waiting in a
packer for their beat are discarded by the flush, so their REs stay in the
flushed count. Every received RE of a
queued data symbol is therefore carried by a lane, or counted once in a
REC_COUNT_ABORTED or a REC_COUNT_FLUSHED record. Data symbols whose events
tce_eq did not queue are counted by tce_ingress.

An RE whose ring response has an uncorrectable error on any antenna marks
its segment. When the packers have taken the segment's last RE, one
REC_ECC_DATA record is offered with the context's slot, the segment's owner
and the data symbol, and count 1, and tce_ras coalesces it with other events
of the same slot, user and code. The segment slot stays allocated until the
record is taken, so a blocked record port holds the scheduler once all four
slots wait, and no record is lost. A segment of a context that is dead or of
another epoch when its last RE is packed gives no record.

Aborted, REC_ECC_DATA and flushed records share the record port in that
order of priority, and a record that is offered is held until it is taken.

Flush
-----

On ctx_flush[c] the queued and current symbols of context c are dropped,
busy[c] is low from the cycle after the walk of its counts has ended and its
last REC_COUNT_FLUSHED record has been taken, and no ring slot of context c is released. Reads of the context already issued are completed, and so are
the remaining reads of a segment whose reads had started, and their results
are discarded. Every queue entry, segment and end marker carries the
context's epoch, so work of a flushed context is recognized and dropped even
after the context has been reloaded.

busy[c] is high while a symbol of context c is queued, being scheduled or in
flight to the packers, while a beat of context c waits in the output queue or
one of its packets is open, and for one cycle after a weight record of context
c is written. It is also high while a REC_ECC_DATA record of context c
waits. After a flush, busy[c] stays high only while the context's
REC_COUNT_FLUSHED and REC_ECC_DATA records are being sent.

Timing
------

The datapath from a ring response to the packers is 12 cycles, a
register stage in front of the packers adds one, and the beat register and
the output queue add at least two more. The time interpolation of a segment
takes 16 cycles, one segment every 10 cycles, and runs ahead of the reads of
the previous segment, with four segments in flight at most. The scheduler spends four cycles on a segment
that it reads and three on one that it skips. Up to 24 ring reads are in
flight, which covers a ring latency of about 8 cycles at full rate. With no
back-pressure the unit reads one RE a cycle whatever the number of users in a
segment, so a data symbol of 3,276 subcarriers takes about 3,300 cycles.

.. list-table:: Buffers
   :header-rows: 1

   * - Buffer
     - Entries
   * - Symbol queue
     - 32 data symbols
   * - Segment slots (weights, noise codes and packing fields)
     - 4
   * - Ring read tags and equalized REs
     - 24
   * - Beat register
     - 4 beats of one RE
   * - Output queue
     - 8 beats

Verification
------------

The testbench in dv/unit/eq drives random slots on both contexts against a
model written from this page, which predicts every beat bit for bit, every
count record and every REC_ECC_DATA record. It also checks that busy is high while a data symbol event
of the context has beats still to send. The ring, the segment table and the weight records come from
testbench models with random latency, and every ready input can be stalled.

.. list-table::
   :header-rows: 1

   * - Run
     - What it covers
   * - eq_layers1 to eq_layers4
     - Packing of one, two, three and four-layer users, random pilot sets
       and symbol ranges, and the number of saturation events
   * - eq_mixed_shared
     - Users of 1 to 4 layers, two users sharing a segment
   * - eq_short_erasure
     - Short symbols cut inside segments and beats, uncorrectable REs and
       their REC_ECC_DATA records
   * - eq_backpressure
     - Random stalls on m_axis_eq, the ring ports and the record port
   * - eq_causal
     - Causal hold over four slots
   * - eq_abort, eq_late_abort
     - Aborted users and their count records, a user aborted inside a
       packet that the end marker closes
   * - eq_flush, eq_flush_shared
     - Flush with open packets, busy low within 64 cycles, no release of
       the flushed context's ring slots, and the flushed slot's accounting:
       for every owner, the samples of its queued data symbols that no lane
       carried equal its aborted and flushed record counts
   * - eq_reset
     - Reset in mid-traffic, then a symbol event and a weight record in the
       first cycle after reset
   * - eq_rate, eq_rate4
     - Rate over 13 data symbols of 100 PRBs, one and four layers
   * - eq_mix, eq_mix_short
     - Groups of one to four users sharing PRBs whose layers add up to at
       most four, with short symbols and uncorrectable REs
   * - eq_mix_backpressure
     - The same with random stalls on m_axis_eq, the ring and the records
   * - eq_mix_abort, eq_mix_flush, eq_mix_reset
     - Aborted users, a late abort, a flush and a reset, each inside an open
       packet of shared PRBs, with the first access in the cycle after reset
   * - eq_wide
     - Allocations up to the last PRB of a 273-PRB carrier, for the rotation
       at the carrier subcarrier
   * - eq_full
     - Full load: 273 PRBs, four layers on every PRB split among up to 16
       users, pilots {2, 5, 8, 11}, m_axis_eq always ready
   * - eq_layout_*
     - The same testbench on the layout build (two antennas, two layers,
       52 PRBs), including a flush with an aborted user, the rate and full
       load

.. list-table:: Measured rate (eq_rate and eq_rate4 of make test)
   :header-rows: 1

   * - Layers
     - REs
     - Cycles
     - RE a cycle
   * - 1
     - 15,600
     - 15,611
     - 0.999
   * - 4
     - 15,600
     - 15,613
     - 0.999

The full-load run eq_full sends 32,760 beats, the count that doc/interface.rst
gives for a full-load slot, in 32,769 cycles from the first beat to the last
(1.000 RE a cycle). Its weight records arrive every other cycle after each
pilot symbol, and the symbol after a pilot symbol waits for that pass, so the
figure is the unit's own rate without the solver's pace. On the layout build
eq_layout_full sends 3,120 beats of 6,240 REs in 6,247 cycles.
