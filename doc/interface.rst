Interface
=========

Tornio-CE has one clock, one reset, two AXI4-Stream ports for samples in and
equalized symbols out, an AXI4 master for descriptors, pilot sequences and
records, and an AXI4-Lite slave with a level interrupt. This page gives what
you see at those ports, fully enough to drive and check the block from
outside. Field positions are little endian: bit 0 of a 128-bit beat is bit 0
of the lowest byte address.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Function
   * - clk
     - in
     - 1
     - Clock, 368.64 MHz
   * - rst_n
     - in
     - 1
     - Asynchronous reset, active low, released through a synchronizer
   * - slot_tick
     - in
     - 1
     - One-cycle strobe at each slot boundary. Successive slot_tick pulses
       must be at least 24 cycles apart.
   * - s_axis_iq_tvalid, tready, tdata, tuser, tlast
     - in (tready out)
     - 1, 1, 128, 16, 1
     - Frequency-domain samples
   * - m_axis_eq_tvalid, tready, tdata, tkeep, tid, tuser, tlast
     - out (tready in)
     - 1, 1, 128, 16, 4, 64, 1
     - Equalized layer symbols
   * - m_axi_req, m_axi_rsp
     - out, in
     - axi_req_t, axi_rsp_t
     - AXI4 master, 128-bit data, 40-bit address, 4-bit ID
   * - s_axil_req, s_axil_rsp
     - in, out
     - axil_req_t, axil_rsp_t
     - AXI4-Lite slave, 32-bit data, 12-bit address
   * - irq
     - out
     - 1
     - Level interrupt

The AXI structs are type parameters of tce_top, with the defaults of tce_pkg.
Their fields carry the AXI signal of the same name.

Reset
-----

While rst_n is low, s_axis_iq_tready, the AXI4-Lite ready and valid outputs,
the AXI4 valid outputs, m_axis_eq_tvalid and irq are low. A reset discards
every job, context, record and buffered sample, and every register returns to
its reset value. The block accepts a transfer on any port from the first cycle
after the synchronized reset ends, which is the third rising edge of clk after
rst_n rises.

AXI has no way to abandon a burst, so you must assert rst_n together with the
reset of the m_axi, m_axis_eq and s_axil peers. To reset the block alone while the
peers keep running, use the soft reset (CTRL bit 1). The soft reset stops
fetching jobs, lets the AXI4 master finish every burst it has issued and absorb every
outstanding response (a write burst is issued only with all its data on chip,
so WSTRB is always all ones, and a burst not yet issued ends with an error to
its owner), flushes both contexts, clears the doorbell queue, and then clears CTRL
bit 1 and sets IRQ_STATUS bit 6. Registers keep their values, and records
already queued are still written. The samples of the flushed slots are
accounted as for any flush (see Sample accounting), and a slot that starts
while no job is loaded is a slot with no job.

Sample input
------------

A beat of s_axis_iq carries one subcarrier of four antennas. Lane i (bits
32i+31 to 32i) holds antenna 4g+i, with I in the low 16 bits and Q in the high
16 bits, signed Q1.15. In builds with two antennas, lanes 2 and 3 are ignored.
Beats are subcarrier-major and antenna-group-minor over the whole carrier, so
a symbol has 12 x carrier_prb x G beats, where G is 2 for eight antennas and 1
otherwise. TLAST marks the last beat of a symbol.

.. list-table:: s_axis_iq_tuser
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - slot number
   * - 11:8
     - symbol, 0 to 13
   * - 12
     - antenna group g
   * - 15:13
     - reserved, zero

tready is high whenever the block is out of reset. The block never applies
back-pressure on this port.

Slot timer
----------

The slot timer holds the current slot number and the cycles since the last
slot_tick. Each slot_tick increments the slot number modulo 256 and restarts
the cycle count. The slot number resets to 255, so the first tick after reset
starts slot 0, and a write to SLOT_TIMER sets it. At each slot_tick the block
binds the new slot to the loaded context whose job has that slot number, if
there is one. A job must therefore be loaded (STATUS) before the tick that
starts its slot. A job that loads after its slot has started misses that
slot: its context is released when the slot ends and a REC_JOB_LATE record is
written. A job whose slot is not 1 to 127 slots after the timer's slot when
it loads has started or passed, and one whose slot has passed is released at
once with REC_JOB_LATE.

Symbol checks
-------------

A symbol starts with the first beat after reset, after a TLAST, or after a
beat whose slot or symbol field differs from the symbol in progress. The block
checks each symbol as follows, and writes the record listed. Records are
described under Records.

.. list-table::
   :header-rows: 1

   * - Case
     - Rule
     - Effect
     - Record
   * - good
     - slot field equals the timer's slot, symbol is the next expected one
       or later, exactly 12 x carrier_prb x G beats, group field equal to the
       beat's position, last beat no later than
       (symbol + 1) x SYMBOL_PERIOD + LATE_MARGIN cycles after the tick
     - stored and used
     - none
   * - missing
     - a symbol of the current slot starts with a symbol number above the next
       expected one, or the next slot_tick arrives before a symbol was seen
     - each skipped symbol is missing
     - REC_SYM_MISSING, and count records
   * - duplicate
     - symbol number below the next expected one in the current slot
     - beats dropped
     - REC_SYM_DUP
   * - short
     - TLAST, or the start of another symbol, before the expected beat
       count, or a group field out of place
     - the beats received before the fault are kept, and the rest up to
       the next symbol start are not stored
     - REC_SYM_SHORT, and count records
   * - long
     - no TLAST at the expected beat count
     - the expected beats are kept, and the rest up to the symbol's end are
       not stored but counted in its record
     - REC_SYM_LONG, with the samples of the extra beats
   * - late
     - last beat after the window above, a symbol still in progress at the
       next slot_tick, or a slot field different from the timer's slot
     - the whole symbol is dropped, and its beats after the tick are
       dropped with it and add no event
     - REC_SYM_LATE, and count records
   * - no ring slot
     - the ring has no free slot at the symbol's first beat
     - the symbol is not stored, and the oldest context is flushed
     - REC_RING_FULL, and count records or REC_PILOT_LOST
   * - no job
     - no context is bound to the slot
     - every beat is dropped and counted in CNT_DROPPED
     - REC_NO_JOB once per slot, REC_COUNT_NO_JOB per symbol

A data symbol that is short has its received subcarriers equalized, namely
those whose beats of every antenna group arrived. A pilot symbol that is
missing, short, late or a duplicate aborts every user whose pilot symbols
include it (REC_PILOT_LOST). At the first beat of every pilot symbol, a user
whose pilot sequence for that symbol is not yet on chip is aborted for the
slot (REC_PILOT_LATE).

Sample accounting
-----------------

A sample is one antenna's value on one subcarrier, and an RE is the
CFG.num_antennas samples of one subcarrier in one symbol. A user is active
in a symbol when the user is accepted and the symbol lies in its symbol
range, whether or not the user has been aborted. A data symbol of a user is
a symbol of its range that is not in the pilot mask. Users that share a PRB
have identical symbol ranges (see Validation).

Every RE inside an allocation has one owner among the accepted users whose
PRB range holds it. User v precedes user u when v's range starts on a lower
PRB, or on the same PRB and ends on a higher one, or when the two ranges are
identical and v is the lower-numbered user. The owner of an RE is the user
that precedes every other user holding its PRB. With s and e = s + n the
first PRB and end of a range, user u therefore owns the REs of PRBs
max(s_u, e_v of every accepted user v that precedes u) up to e_u - 1, one
run of PRBs that can be empty. A user that shares no PRB owns its own REs,
and of users with identical ranges the lowest-numbered owns them all.

Every input sample ends in exactly one of these places:

* equalized, when at least one output lane carries its RE (the RE of a
  user with L layers fills L lanes, and its samples count once);
* used as a pilot, when it belongs to a pilot symbol and lies inside the
  allocation of a user active in that symbol;
* idle (CNT_IDLE), when it belongs to a stored symbol and lies outside the
  allocation of every active user;
* counted in a count record of the RE's owner, when it belongs to a data
  symbol, lies inside the allocation of an active user and is not
  equalized;
* counted in the REC_SYM_LONG record of its symbol, when it belongs to a
  beat beyond the expected count of a long symbol of a bound slot, up to the
  end of that symbol (its TLAST, the first beat of another symbol or the
  next slot_tick);
* dropped (CNT_DROPPED), for every other sample.

The dropped samples are those of a slot without a job (also counted per
symbol in REC_COUNT_NO_JOB), of a duplicate or wrong-slot symbol, the beats
of a long symbol that arrive after the slot_tick, and the samples outside every active
user's allocation in a symbol that is not stored, or in the part of a symbol
after it stopped being stored (a late symbol, the beats after a misplaced
group field, a symbol that found no ring slot, and every symbol of a flushed
slot after the flush). Beats of such a symbol that lie inside an active
user's allocation are not dropped, because a count record or the pilot
class accounts for them.

Count records
~~~~~~~~~~~~~

A count record counts REs times CFG.num_antennas, for one owner, symbol and
cause. Records coalesce per slot, user and code (see Records), so a record
can hold the counts of several symbols and then carries the lowest of them.
A REC_COUNT_FLUSHED record of an owner therefore carries the lowest data
symbol in which the owner has an RE that the record counts.

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - REs counted for each owner active in the symbol
   * - REC_COUNT_SYMBOL
     - a data symbol that is missing, late, short, or found no ring slot
     - every RE that the owner owns, or for a short symbol those
       at or above subcarrier floor(b / G), where b counts the beats kept
       and G is 2 with eight antennas and 1 otherwise
   * - REC_COUNT_ABORTED
     - a stored data symbol in which every user of an RE is aborted
     - the REs that no lane carried for that reason; a user aborted while
       its symbol is being equalized stops at a segment boundary
   * - REC_COUNT_FLUSHED
     - a flush of the slot
     - the REs of the slot's data symbols that no lane carried and that no
       REC_COUNT_SYMBOL or REC_COUNT_ABORTED record counts
   * - REC_COUNT_NO_JOB
     - a slot without a job, for user 0 with all_users set
     - not REs: the beats received in the symbol times the lanes of a beat
       (four, or two with two antennas), which are also in CNT_DROPPED

A count record also counts the REs of its owner and symbol that never
arrived, such as those of a missing symbol, because they will not be
equalized either.

Flushed slots
~~~~~~~~~~~~~

A flush ends the equalization of one slot. Its causes are a whole-slot
software abort, the watchdog deadline, a ring with no free slot for an
arriving symbol (the oldest context is flushed) and a soft reset (both
contexts are flushed). Output lanes sent before the flush stand, each open
packet is closed as Equalized output describes, and nothing more of the
slot is equalized. For a slot that has started, every RE of a data symbol of
the slot that no lane carried is then counted once: in REC_COUNT_SYMBOL when its symbol had been
decided missing, late, short or without a ring slot before the flush, in
REC_COUNT_ABORTED when its symbol had been equalized to the end before the
flush, and in REC_COUNT_FLUSHED otherwise. That holds whether the RE's
beats were stored before the flush, arrive after it or never arrive. Every REC_COUNT_FLUSHED
record leaves within 2,000 cycles of the flush, including the counts of
symbols that have not arrived yet.

A symbol is decided within 3 cycles of the beat that settles its result
(its last beat, the beat found late or misplaced, its first beat when it
finds no ring slot, or the first beat of a later symbol when it is
missing), except that the last symbols of a slot can take up to 20 cycles
after a slot_tick. A symbol that is still undecided when the flush arrives
counts as after the flush: its REs go to REC_COUNT_FLUSHED, and its fault
record (REC_SYM_*) is not written. For a symbol that is being equalized at
the flush, the REs that its users' aborts would have removed are counted in
REC_COUNT_FLUSHED too, and no REC_COUNT_ABORTED record is written for it.

The beats of a flushed slot that arrive after the flush are not stored.
Inside an active user's allocation they are accounted by REC_COUNT_FLUSHED
(data symbols) or as pilots (pilot symbols), and outside they are dropped.
A flush of a slot whose symbols have all arrived changes only the REs that
were stored and not yet equalized. A flush of a context whose slot has not
started yet leaves that slot without a job and writes no count record for it.

Ring errors
-----------

Every stored sample carries seven SECDED check bits. Besides this main copy,
the block keeps a second copy, the mirror, of each pilot symbol from its first
stored beat until the last ring read of its estimation pass. The first stored
beat takes the mirror slot, whichever subcarrier and antenna group it carries.
There are three mirror slots. A pilot symbol whose first stored beat finds all
three taken is stored without a mirror copy and increments CNT_MIRROR_MISS
once. The estimation pass reads the main copy and, where the symbol has one,
the mirror copy of every RE it uses, and each antenna sample is counted once,
as follows.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Main copy
     - Mirror copy
     - Outcome
     - Counter
   * - any
     - no error
     - no error, or none kept
     - the stored sample
     - none
   * - pilot
     - no error
     - one or two bits in error
     - the stored sample
     - CNT_ECC_CORR
   * - any
     - one bit in error
     - any
     - the stored sample, corrected
     - CNT_ECC_CORR
   * - pilot
     - two bits in error
     - no error or one bit in error
     - the stored sample from the mirror copy, so every output and record is
       the same as without the error
     - CNT_ECC_CORR
   * - pilot
     - two bits in error
     - two bits in error, or no mirror copy
     - the sample is replaced by zero, and the users that the RE reaches
       are aborted (see below)
     - CNT_ECC_UNCORR
   * - data
     - two bits in error
     - none kept
     - the RE is equalized with its stored bits, and every lane of it carries
       noise scale 255 and the erasure flag. The owner of the RE (see Sample
       accounting) gets one REC_ECC_DATA record event with the data symbol in
       its symbol field for each segment that holds such an RE, and the
       events coalesce as for any fault record.
     - CNT_ECC_UNCORR

A pilot RE that is replaced by zero is a fault of every user whose output
it can reach. These are the users that take part in the pilot symbol (see
Users that share PRBs) and whose allocation either contains the RE or
overlaps the allocation of a user with a pilot port on the RE. The second
group matters because that user's estimate, which stays in the shared
estimation, can change anywhere in its allocation. Each of these users is
aborted for the slot and gets one REC_ECC_PILOT record with the pilot symbol
in its symbol field. The RE is found by the estimation pass, so lanes that
these users sent before then stand. Every other user is bit-identical to a
run without the error. An RE of the pilot symbol that no port occupies still
enters the noise and covariance of its segment, so its zero is a fault of
the users whose allocation contains it.

An error in the mirror copy alone is counted in CNT_ECC_CORR, because the
sample that the pass uses is good. The DFT pre-read of a pass (doc/design/ls.rst)
reads the pilot REs of smoothed users before the normal read takes them
again. The pre-read counts no error, so each erroneous sample is counted by
the normal read alone, once per pass. When the context is flushed between
the two reads, the error is not counted.

A pilot symbol releases its mirror slot, and its ring slot, when the last
ring read of its estimation pass has returned, when the pass is skipped, or
when its context is flushed. The pass's later work (smoothing, statistics,
solve) no longer needs either.

ECC_INJECT flips code bits 0 and 1 of the stored word as it is written, so
that each outcome above can be reached. These are the two lowest bits of the
sample's I value, so the stored sample itself changes. A write with the arm bit set arms the injection from the next
cycle, and the next ring write of the programmed subcarrier then has code bit
0 (mode 1) or code bits 0 and 1 (mode 2) inverted in the sample of antenna
lane 0 of its beat. The copy field selects the main copy, the mirror copy or
both. That write consumes the arm whether or not it flips any bit, so a copy
field of 1 on a data symbol, or on a pilot symbol without a mirror copy,
changes nothing. Modes 0 and 3 consume the arm without a change. Copy 3 acts
as 2.

Users that share PRBs
---------------------

A user takes part in a pilot symbol when it is accepted, the symbol lies in
its symbol range and its pilot sequence for that symbol is on chip at the
symbol's first beat. Only users that take part have ports in the estimation
pass. A user that is aborted later, by software or by a fault of its own
outputs, still takes part in the pilot symbols whose sequences are on chip,
and its layers stay in the estimates, statistics and weights of the users
that share its PRBs. Those users are then bit-identical to a run without the
abort.

A user that has the pilot symbol in its range but takes no part in it (its
pilot fetch failed with REC_PILOT_ERROR, or it came late with REC_PILOT_LATE)
is aborted, and its pilot data for that symbol is missing. Its ports are not
despread, and its received pilot signal is not subtracted in the residuals,
so it enters the noise and covariance of the segments it shares as
interference. Its layers stay in the layer set of those segments with a
zero mean channel and the layer fault set. In exact arithmetic the solver
then gives those layers zero weights and the other layers the weights of a
segment without them, and the block's rounding can differ from that. Each
user that takes part in the pilot symbol and shares a PRB
with such a user is flagged in two ways:

* one REC_SHARED_FLAGGED record event at the pilot symbol's first beat,
  with that pilot symbol in the symbol field (events of later pilot
  symbols coalesce into the record while it is on chip);
* the layer missing flag (TUSER bit 59) on every beat that carries a lane
  equalized from a weight set of a segment with a layer fault, where a
  weight set counts when time interpolation reads it, as for the fallback
  flag.

A layer fault marks a valid layer of a segment that took no part in the
pilot symbol, or whose estimate or pilot RE used a sample replaced by zero
(see Ring errors). Users that share no PRB with a user missing its pilot
data are bit-identical to a run without the fault.

Equalized output
----------------

A beat of m_axis_eq carries equalized symbols of one user in one data symbol
of one slot. Lane i (bits 32i+31 to 32i) holds I in the low 16 bits and Q in
the high 16 bits, signed Q3.13 for a unit-power constellation.

For each data symbol, a user with L layers sends one packet, a sequence of
beats that TLAST closes. Its lanes are taken in subcarrier-then-layer order:
the user's received subcarriers in ascending order and, for each of them,
layers 0 to L-1 (layer l is the user's port l). Beat b of the packet carries
lanes 4b to 4b+3 of that sequence. A one-layer user therefore has four
subcarriers a beat, a two-layer user two subcarriers of two layers and a
four-layer user one subcarrier of four layers. A three-layer user packs
continuously across subcarriers, so lane 0 of its beat b is layer (4b mod 3)
of the packet's (floor(4b / 3) + 1)-th subcarrier, and a beat can hold lanes
of two subcarriers. Only the last beat of a packet can have fewer than four
lanes. TKEEP has four bits set for each valid lane, from lane 0 up, and
unused lanes are zero.

The received subcarriers of a user are those of its allocation below the
symbol's received count, which is 12 x carrier_prb for a good or long symbol
and the number of subcarriers whose beats of every antenna group arrived for
a short one. A user with no received subcarrier in a symbol sends no packet
for it. A fully received symbol of a user with L layers on P PRBs gives
12 L P lanes in exactly 3 L P beats. At full load (four layers on every one
of 273 PRBs, four pilot symbols) a slot therefore gives 32,760 beats, however
the layers are split among users.

Beats of one user leave in the order of slot, symbol, subcarrier and layer.
The order between beats of different users is not specified: packets of
different users interleave beat by beat, and you must separate the output by
TID and the slot field before you check it. Every beat belongs to exactly one
slot and one user.

TID is the user number in the descriptor.

.. list-table:: m_axis_eq_tuser
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - slot number
   * - 11:8
     - symbol
   * - 23:12
     - carrier subcarrier of the symbol in lane 0
   * - 55:24
     - noise scale of lane i in bits 24+8i+7 to 24+8i
   * - 56
     - fallback: a lane comes from a segment whose solver fell back
   * - 57
     - erasure: a lane's sample had an uncorrectable ring error
   * - 58
     - aborted: the packet was closed early by a flush or an abort
   * - 59
     - layer missing: a lane comes from a weight set of a segment with a
       layer fault (see Users that share PRBs)
   * - 63:60
     - reserved, zero

The noise scale codes the post-equalization noise variance v of the lane,
relative to unit symbol power. With v = (1 + f) 2^e, 0 <= f < 1, the code is
128 + 8e + floor(8f), limited to 0 to 254, and 0 for v = 0. Code 255 marks an
erasure.

When a context is flushed, each of its packets that has sent beats without
TLAST is closed by one beat with TKEEP zero, TLAST high and the aborted flag,
and nothing more of the context is sent.
A user aborted while one of its packets is open stops at a point of that
packet that depends on timing, which can be its normal end. The beats sent up
to that point are as above, and a packet stopped before its last beat is
closed by the same kind of beat at the end of the symbol. The user sends
nothing more in that slot.

AXI4 master
-----------

The master issues INCR bursts of 16-byte beats, at most 16 beats long, that
never cross a 4 KB boundary, and keeps several reads outstanding. Read bursts
of one client use one ID, so responses are returned in order for each client
(descriptors ID 0, pilot sequences ID 1, LMMSE banks ID 2). Writes use ID 0
for records and ID 1 for reports, with full strobes. Record writes have
priority over every other write. A write burst is issued only with all its
data on chip, and the W beats of a record follow at most two report bursts
already issued (32 beats at most), so the 2,000-cycle record bound holds
behind the longest report traffic. A burst that returns SLVERR or DECERR is
retried up to RETRY_LIMIT times. After that its owner fails: a descriptor
drops its job (REC_DESC_ERROR), a pilot sequence aborts its user
(REC_PILOT_ERROR), an LMMSE bank read fails the load (see LMMSE banks), a
sounding report is dropped (REC_REPORT_ERROR, see Sounding reports), and a
record stays queued and is tried again later, with CNT_DMA_ERR incremented.

Job descriptor
--------------

Software writes a job descriptor of 34 beats (544 bytes), 16-byte aligned,
and pushes its address into the doorbell queue. The block reads it whole.

.. list-table:: Beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - slot number
   * - 12:8
     - number of users, 1 to 16
   * - 24:16
     - carrier PRBs, 1 to the build's maximum
   * - 32
     - causal time interpolation requested
   * - 61:48
     - pilot symbol mask, bit s for symbol s, one to four bits set
   * - others
     - reserved, zero

.. list-table:: Beat 1
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - job identifier, returned in JOB_STATUS
   * - 63:32
     - reserved for a per-job deadline, zero
   * - others
     - reserved, zero

Beats 2u+2 and 2u+3 hold the entry of user u. Entries beyond the number of
users are not read.

.. list-table:: User entry, first beat
   :header-rows: 1

   * - Bits
     - Field
   * - 8:0
     - first PRB
   * - 24:16
     - number of PRBs
   * - 35:32
     - first symbol of the user's range
   * - 39:36
     - last symbol of the user's range
   * - 42:40
     - layers, 1 to 4 (one port a layer)
   * - 45:44
     - comb factor: 0 for 2, 1 for 4, 2 for 8
   * - 50:48
     - comb offset, below the comb factor
   * - 53:52
     - receiver: 0 MRC, 1 MMSE, 2 MMSE-IRC
   * - 58:56
     - estimator: 0 adaptive, 1 linear, 2 averaging, 3 DFT, 4 LMMSE
   * - 63:60
     - cover code of port p in bit 60+p: 0 for (+1, +1), 1 for (+1, -1)
   * - 79:64
     - cyclic shift of port p, 0 to 7, in bits 64+4p+3 to 64+4p
   * - others
     - reserved, zero

.. list-table:: User entry, second beat
   :header-rows: 1

   * - Bits
     - Field
   * - 63:0
     - address of the pilot sequences (bits 39:0 used)
   * - 127:64
     - address of the sounding report (bits 39:0 used)

The pilot sequences of a user are one block per pilot symbol of the user, in
symbol order, each block padded to a multiple of 16 bytes. A block holds the
user's pilot values p[k] for k = 0 to N - 1, where N counts the subcarriers
sc of the user's allocation with sc mod D equal to the comb offset, four values a beat,
value k in bits 32(k mod 4)+31 to 32(k mod 4) of beat k/4, as cplx16 with I
low. The block generates no pilot sequence: the values, including any
constant-modulus scaling, come from the host. Users of one comb group must
give the same sequence values.

LMMSE banks
-----------

In the default build the block holds eight LMMSE filter banks, which
doc/design/finterp.rst describes. They are empty after reset. To load them
you write the image to memory, set BANK_ADDR and write 1 to BANK_CTRL bit 0.
The block reads the image with ID 2 and keeps the banks across slots and
jobs until the next load. In a build without LMMSE banks the bank registers
read zero and ignore writes.

The image is 1,728 beats (27,648 bytes), 16-byte aligned. It holds the
banks in order 0 to 7, each bank the matrices for comb factors 2, 4 and 8 in
that order, and each matrix 24 rows of 48 bytes, row 0 first. Row k of
matrix m of bank b is therefore image row r = 72 b + 24 m + k, in beats 3r
to 3r + 2. Coefficient j of the row (the weight of the estimate at bundle
subcarrier j for the output at bundle subcarrier k) is a 16-bit two's
complement value with 14 fraction bits, in beat 3r + j / 8 at bits
16 (j mod 8) + 15 to 16 (j mod 8).

A load is in progress while BANK_STATUS bit 0 is set. At the command, bit 1
(loaded) and bit 2 (failed) clear. Once every LMMSE choice made before the
command has been used, the image is read, and bit 1 sets when every beat has
returned without error. The image is read as two requests of 864 beats, and
the second request is issued only after every beat of the first has returned
without error. A burst that still returns SLVERR or DECERR after RETRY_LIMIT
retries fails the load. The request in progress is read to its end and its
beats are dropped, and no further request is issued, so a failure in beats 0
to 863 leaves beats 864 to 1,727 unread. Bit 2 then sets, bit 0 clears,
CNT_DMA_ERR increments, IRQ_STATUS bit 7 sets, and one REC_BANK_ERROR record
is written (slot 0, user 0, symbol 0, flags bit 27 set, count 1). The banks
are then partly overwritten, and LMMSE stays unused until a later load
completes.

Validation
----------

The block checks each job as a whole first and then each of its users in
user order. The outcome is visible in the records, in JOB_STATUS and
REJECT, and in which users are equalized.

Job checks
~~~~~~~~~~

The first failing condition rejects the whole job with the REJECT code
given.

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - REJECT
   * - 1
     - number of users is 0 or above the build's maximum
     - 1
   * - 2
     - carrier PRBs is 0 or above the build's maximum
     - 2
   * - 3
     - pilot mask is empty or has more than four bits set
     - 3
   * - 4
     - an earlier job was accepted and (slot - its slot) mod 256 is not
       in 1 to 127
     - 4
   * - 5
     - F + 2 is above the build's ring symbols, where F is the lowest set
       bit of the pilot mask (see Time interpolation)
     - 6
   * - \-
     - a descriptor beat returned an error after the retries, or the
       descriptor ended early
     - 5

A rejected job writes one record with all_users set, user 0, symbol 0 and
count 1: REC_DESC_ERROR for code 5 (with slot 0 if beat 0 did not arrive)
and REC_JOB_INVALID otherwise. CNT_JOBS_REJ increments, IRQ_STATUS bit 4 is
set and no context is loaded, so the job's slot has no job. The slot of the
last accepted job is forgotten at a soft reset and at reset.

User checks
~~~~~~~~~~~

Each user u below the number of users is checked in three steps, and the
first failing rule gives its reason. In the rules, s, n and e = s + n are
the user's first PRB, PRB count and end, L is its layer count, D its comb
factor and o its comb offset. Port p, for p below L, has the effective shift
s_p = (cshift_p + 4 cover_p) mod 8. Two ports are orthogonal when their
effective shifts differ and have the same parity, which makes their codes
orthogonal over every block of four pilots.

The layer limit is the build's CFG.num_layers, which is four in the default
and reduced builds and two in the layout build. It bounds both the layers of
one user and the layers of all users that share a PRB.

First, the user's own fields:

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - Reason
   * - 1
     - n = 0
     - REJ_ZERO_PRB
   * - 2
     - e > carrier PRBs
     - REJ_PRB_RANGE
   * - 3
     - L = 0 or L above the layer limit
     - REJ_LAYERS
   * - 4
     - first symbol above last symbol, or last symbol above 13
     - REJ_SYM_RANGE
   * - 5
     - comb field 3, o >= D, a receiver or estimator that the build does
       not support, or a cyclic shift above 7 on a port below L
     - REJ_UNSUPPORTED
   * - 6
     - two ports of the user with the same cover code and cyclic shift
     - REJ_PORT_COLLIDE
   * - 7
     - two ports of the user that are not orthogonal
     - REJ_NOT_ORTHO
   * - 8
     - no bit of the pilot mask between the first and last symbol
     - REJ_NO_PILOT

The receivers MRC and MMSE are supported in every build. MMSE-IRC is
supported where the build has the IRC covariance path (CFG.en_irc, set in
the default build) and refused as unsupported elsewhere. Receiver code 3 is
always refused.

The estimators adaptive, linear, averaging and DFT are supported in every
build. LMMSE is supported where the build has the LMMSE banks (CFG.en_lmmse,
set in the default build) and refused as unsupported elsewhere. Estimator
codes 5 to 7 are always refused.

The DFT estimator adds no rule of its own. A user with the DFT estimator on
fewer PRBs than its comb factor D has fewer than 12 pilots and is accepted,
and it is estimated by linear interpolation (doc/design/fsmooth.rst,
Estimator selection). The delay window of DFT smoothing is the FSMOOTH_WINDOW
register, taken at the start of each pass and shortened for each comb group
to (512 Q) >> log2 D samples, where Q is the smallest circular distance
between the effective shifts of the group's ports (8 for a single port).
Orthogonal ports differ by 2, 4 or 6, so Q is at least 2, and the window
never reaches the neighbouring port's shift. A delay spread or timing
difference beyond the spacing is not rejected. It spills into the
neighbouring port's window.

Second, u is compared with every accepted user k below u, in ascending k,
and the first k that fails gives the reason. Users k and u overlap when
s_u < e_k and s_k < e_u. Their pilot REs meet when o_u and o_k are equal
modulo the smaller of the two comb factors. They are in one comb group when
their comb factors and comb offsets are equal. Users that do not overlap
pass every rule of this step.

.. list-table::
   :header-rows: 1

   * - Order
     - Condition, for overlapping users
     - Reason
   * - 1
     - first or last symbols differ
     - REJ_SYM_RANGE
   * - 2
     - the pilot REs meet and the users are not in one comb group, or they
       are in one comb group and their PRB ranges differ
     - REJ_PORT_COLLIDE
   * - 3
     - in one comb group, a port of u and a port of k have the same cover
       code and cyclic shift
     - REJ_PORT_COLLIDE
   * - 4
     - in one comb group, a port of u and a port of k are not orthogonal
     - REJ_NOT_ORTHO

Overlapping users whose pilot REs never meet may have any PRB ranges, for
example a three-layer user on every PRB of the carrier and one-layer users
on another comb offset whose ranges start and end on odd PRBs. Users of one
comb group that overlap must have identical ranges, because their ports are
despread together over blocks of four pilots.

Third, the totals and the comb group. The layer load of u is the largest number of layers on
one PRB of u's range, counting L_u and the layers of every accepted user
below u whose range holds that PRB.

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - Reason
   * - 1
     - layer load above the layer limit
     - REJ_LAYERS
   * - 2
     - N below 4, and L > 1 or u is in one comb group with an accepted
       user below u that overlaps it
     - REJ_UNSUPPORTED
   * - 3
     - the pilot store would overflow (below)
     - REJ_PILOT_COUNT

The pilot count of a user is the number of its pilot REs in one pilot
symbol, N = floor((12 n - f + D - 1) / D) with f = (o - 4 (s mod 2) [D = 8])
mod D. The pilot store overflows when N plus the pilot counts of the
accepted users below u exceeds 4,096.

Rule 2 rejects the user whose own ports, or whose joining, would make a comb
group of several ports with fewer than four pilots. The ports of such a
group are despread over blocks of four pilots (doc/design/ls.rst), so a
shorter group would get no estimate. Users of one comb group that overlap
have the same PRB range and therefore the same N, and the users already
accepted in the group keep their single port.

The accepted mixes are therefore these. A PRB carries at most the layer
limit of layers, of one user or of up to four users. Users that share a PRB
have the same symbol range, and users of one comb group that share a PRB
have the same PRB range. The ports of users on one comb group are pairwise
orthogonal, a comb group of several ports has at least four pilots, and
users on different comb groups of a PRB have pilot REs that never meet.

A rejected user writes REC_USER_INVALID with its user number, symbol 0,
count 1 and all_users clear, and its bit is set in JOB_STATUS bits 31:16.
The reason itself is not visible at the ports. The other users proceed, and
a job whose users are all rejected still loads, with no user. Users at or
above the number of users are not checked and write no record.

Time interpolation
~~~~~~~~~~~~~~~~~~

With F and P the lowest and highest set bits of the pilot mask and N its bit
count, the job's ring need is max(F, P - F + 1 - N) + 2 symbols: the F data
symbols before the first pilot symbol, or the data symbols between the first
and the last, wait in the ring together with a pilot symbol and the arriving
symbol. The job runs with causal time interpolation when the need exceeds
the build's ring symbols (20 in the default and reduced builds, 8 in the
layout build) or when the descriptor requests it. Causal interpolation still
holds the first pilot symbol for the symbols before it, so a job with
F + 2 above the ring symbols cannot run and is rejected whole. doc/design/eq.rst gives the time interpolation of
both kinds.

Records
-------

The block writes 16-byte records into a ring in host memory at REC_BASE, of
REC_SIZE entries. REC_WR_PTR and REC_RD_PTR are free-running 16-bit entry
counts, and entry n is at REC_BASE + 16 (n mod REC_SIZE). REC_SIZE must be a
power of two. The ring is full when REC_WR_PTR - REC_RD_PTR equals REC_SIZE,
and records then wait on chip. When the on-chip queue of 32 records is full
as well, a new fault record that matches no record on chip is lost,
CNT_REC_LOST is incremented and IRQ_STATUS bit 2 is set. A record that
carries samples (a count record or REC_SYM_LONG) is never lost in that way.
It waits until a record write completes, and every record event behind it
waits too, so the block needs software to keep reading the ring. The events of
tce_ingress's symbol tracker (duplicate, wrong-slot, no-job, pilot-late and
long-symbol records) cannot wait, because the sample input is never stalled.
One that finds no room in the ingress record queue is added to a queued
event of the same code and slot, and for duplicate, wrong-slot and
pilot-late records also of the same symbol, with the lowest symbol kept as
in coalescing. Only when that queue holds 32 events of other keys is the
event lost and counted in CNT_REC_LOST, which needs the record path to stay
blocked for many symbols.

.. list-table:: Record
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - code
   * - 15:8
     - slot
   * - 19:16
     - user
   * - 23:20
     - symbol
   * - 27:24
     - flags, bit 27 set when the record applies to every user of the slot,
       bits 26:24 zero
   * - 63:32
     - count of samples (count records and REC_SYM_LONG), or of coalesced
       events (other fault records)
   * - 95:64
     - cycle of the first detection, from a free-running counter
   * - 127:96
     - sequence number of the record

Fault records have codes below 0x40 and count records codes from 0x40. The
codes are listed below, in tce_pkg (rec_code_e) and in sw/tce_regs.h, and
the sections named give the fields of each.

.. list-table:: Record codes
   :header-rows: 1

   * - Code
     - Value
     - Written for
   * - REC_NO_JOB
     - 0x01
     - a slot without a job, once (Symbol checks)
   * - REC_JOB_INVALID
     - 0x02
     - a job that fails validation (Job checks)
   * - REC_USER_INVALID
     - 0x03
     - a user that fails validation (User checks)
   * - REC_SYM_MISSING, REC_SYM_SHORT, REC_SYM_LONG, REC_SYM_DUP,
       REC_SYM_LATE
     - 0x04 to 0x08
     - a symbol of those kinds (Symbol checks)
   * - REC_PILOT_LATE
     - 0x09
     - a user whose pilot sequence is not on chip at its pilot symbol
   * - REC_PILOT_LOST
     - 0x0A
     - a user whose pilot symbol is missing, short, late, duplicated or
       finds no ring slot
   * - REC_DESC_ERROR, REC_PILOT_ERROR
     - 0x0B, 0x0C
     - a descriptor or pilot fetch that failed (AXI4 master)
   * - REC_BANK_ERROR
     - 0x0D
     - a bank load that failed (LMMSE banks)
   * - REC_REPORT_ERROR
     - 0x0E
     - a sounding report that was dropped (Sounding reports)
   * - REC_ECC_PILOT, REC_ECC_DATA
     - 0x0F, 0x10
     - an uncorrectable error at a pilot or data RE (Ring errors)
   * - REC_DEADLINE
     - 0x11
     - a slot flushed by the watchdog
   * - REC_RING_FULL
     - 0x12
     - a context flushed because a symbol found no ring slot
   * - REC_SW_ABORT_USER
     - 0x13
     - a user aborted by an ABORT write
   * - REC_SW_ABORT_SLOT
     - 0x14
     - a slot flushed by an ABORT write with bit 8 set
   * - REC_FALLBACK
     - 0x15
     - a segment whose weights fell back to MRC
   * - REC_SHARED_FLAGGED
     - 0x16
     - a user that shares PRBs with a user missing its pilot data (Users
       that share PRBs)
   * - REC_JOB_LATE
     - 0x17
     - a job that misses its slot (Slot timer)
   * - REC_COUNT_NO_JOB, REC_COUNT_SYMBOL, REC_COUNT_ABORTED,
       REC_COUNT_FLUSHED
     - 0x40 to 0x43
     - samples that will not be equalized (Sample accounting)

REC_DEADLINE carries the slot and the symbol of the slot's last symbol event,
user 0 and all_users set. REC_SW_ABORT_USER carries the user with all_users
clear, and REC_SW_ABORT_SLOT user 0 with all_users set, both with symbol 0.
REC_FALLBACK carries the user of the lowest layer that fell back and the
pilot symbol of the segment, with all_users clear, and its count is the
number of such segments. A fault record
is written within 2,000 cycles of detection, except that REC_SYM_LONG is
written within 2,000 cycles of the end of its symbol, because it carries the
samples of every extra beat. A REC_SYM_LONG record is written for every
symbol found long in a bound slot, also when the slot is flushed later, and
its count can be zero when the next symbol starts right after the expected
count. A count record counts the samples
of one owner and symbol that will not be equalized for one cause (see Sample
accounting), and is written within 2,000 cycles of the end of that symbol, or
for REC_COUNT_FLUSHED within 2,000 cycles of the flush. At most one record is
open for a slot, user and code: events that match a record still on chip are
added to its count, and the record keeps the lowest symbol of its events. REC_ECC_PILOT and REC_SHARED_FLAGGED follow the rules
under Ring errors and Users that share PRBs. Records are written in the
order in which their first event was detected. Arithmetic saturation and corrected ECC errors are
counted in registers and never make records.

Sounding reports
----------------

When REPORT_CTRL bit 0 is set at the time a job is loaded, the block writes
one sounding report for every accepted user of that job whose report address
is not zero. The report of a user is placed at its report address (bits 3:0
ignored) and holds 22 + n prb_count beats of 16 bytes, where n is the number
of the user's pilot symbols and prb_count its allocation. You must reserve
that space. Pilot symbol j of a user is its j-th pilot symbol in the slot,
counted from 0. Every beat is written whole, and reserved bits are written as
zero. Beats that the block has no value for are not written, so you should
clear the space before you hand it to the block. A build without sounding
reports (CFG.en_sounding low) writes no report, and REPORT_CTRL then reads as
zero.

.. list-table:: Report layout
   :header-rows: 1

   * - Beats
     - Content
   * - 0
     - header, written last
   * - 1
     - timing of the ports
   * - 2 + 4j + q
     - measurements of port q at pilot symbol j
   * - 18 + j
     - Doppler and estimator of pilot symbol j
   * - 22 + j prb_count + k
     - SINR entry of PRB prb_start + k at pilot symbol j

.. list-table:: Beat 0, header
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - slot number
   * - 11:8
     - user
   * - 14:12
     - layers (ports) of the user
   * - 15
     - complete, always 1
   * - 18:16
     - n, the user's pilot symbols
   * - 40:32
     - prb_start
   * - 56:48
     - prb_count
   * - 95:64
     - job identifier

.. list-table:: Beat 1, timing
   :header-rows: 1

   * - Bits
     - Field
   * - 16q+15:16q
     - phase step of port q, signed, in units of 2^-16 turn a subcarrier
   * - 67:64
     - bit 64+q set when port q has a phase step

.. list-table:: Beat 2 + 4j + q, port measurements
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - SNR, signed, in units of 1/16 dB per pilot RE
   * - 13:12
     - SNR state: 0 valid, 1 none (no three estimates in a row), 2 low
       (below -20 dB or not measurable), 3 high (above 50 dB)
   * - 27:16
     - RMS delay spread, in units of 1/4096 of the useful symbol time
   * - 29:28
     - delay spread state: 0 valid, 1 none, 3 high (above the measurable
       range)
   * - 32
     - 1, the beat is written

.. list-table:: Beat 18 + j, Doppler and estimator
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - rho against pilot symbol j - 1, in units of 2^-15 (zero for j = 0)
   * - 19
     - rho_valid, rho was measured (low for j = 0 and for a user without a
       correlation)
   * - 18:16
     - estimator used: 1 linear, 2 averaging, 3 DFT, 4 LMMSE
   * - 22:20
     - reason of the choice (est_reason_e of tce_pkg)
   * - 23
     - the estimator and reason are present
   * - 32
     - 1, the beat is written

.. list-table:: Beat 22 + j prb_count + k, SINR entry
   :header-rows: 1

   * - Bits
     - Field
   * - 24q+15:24q
     - nv_mant of port q's layer in the segment that holds the PRB
   * - 24q+22:24q+16
     - nv_exp of port q's layer, signed
   * - 24q+23
     - port q has a layer in the segment
   * - 103:96
     - segment index in the context
   * - 107:104
     - layer fault of port q
   * - 108
     - the segment fell back to MRC
   * - 109
     - 1, the beat is written

A segment of two PRBs gives two equal SINR entries. The phase step gives the
port's timing offset as -phase_step / (2^16 x 30 kHz), about -0.509 ns a
unit. The block measures one timing offset per user, over all of its ports,
at the user's first pilot symbol of the slot, so every port below the
user's layer count carries the same phase step and has bit 64+q set, or none
has. Internally the ramps are held in the same form, one entry per context,
user and port, with the user's phase step repeated on each of its ports.
The SNR and delay spread are those of the measurement pass
(doc/design/stats.rst, SNR and delay spread). A field whose state is not
valid holds the fixed value that the state table of that page gives and is
not a measurement. rho is the time
correlation of the segment mean channels between consecutive pilot symbols
(doc/design/stats.rst, Doppler). The post-equalization SINR of a layer is
1 / (nv_mant x 2^nv_exp), with nv as the solver page defines it.

A measurement beat is written when its port's measurement is done, the
Doppler beat of pilot symbol j once its estimation pass has ended, and the
SINR entries as the weight records leave the solver. Neighbouring entries of
one user are written in bursts of up to 16 beats. Beats 0 and 1 are written
last, in one burst, once the estimation passes of every pilot symbol of the
slot have ended and every other beat of the report has had its write
response, so a report whose header has the complete bit set is whole. A
report burst that still fails after RETRY_LIMIT retries drops the rest of
the report: no further beat of it is written and the header is never
written. A REC_REPORT_ERROR record with the user and slot is written,
CNT_REPORT_DROP and CNT_DMA_ERR are incremented and IRQ_STATUS bit 7 is set.
An aborted user and every user of a flushed slot get no header either, and
bursts already issued are completed.

A context is released only when every report of its job has been written or
dropped and the responses of every issued report burst have returned, so a
report never lands at the address of a later job. A slot in which the
estimation pass of a pilot symbol that an accepted user holds never runs (the
symbol is missing, short, late or finds no ring slot) holds its context until
the deadline flush.

Registers
---------

All registers are 32 bits wide. Reads of unused addresses return zero and
writes to them are ignored, both with an OKAY response. Counters saturate at
all ones and are cleared by reset.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x54434501
     - block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0
     - 0 enable (jobs are fetched only while set), 1 soft reset (write 1 to
       start, reads 1 until done)
   * - 0x008
     - STATUS
     - RO
     - 0x20
     - 0 and 1 context valid, 2 and 3 context loaded, 4 soft reset in
       progress, 5 AXI4 master idle (no burst outstanding or waiting), 10:8 doorbell queue count
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - 0
     - one enable for each IRQ_STATUS bit
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - 0 record written, 1 record ring full, 2 record lost, 3 job done,
       4 job rejected, 5 doorbell overflow, 6 soft reset done, 7 AXI error
       after retries
   * - 0x014
     - DOORBELL_LO
     - RW
     - 0
     - descriptor address bits 31:4 in bits 31:4
   * - 0x018
     - DOORBELL_HI
     - RW
     - 0
     - descriptor address bits 39:32 in bits 7:0; a write pushes the address
   * - 0x01C
     - QUEUE_STATUS
     - RO, W1C
     - 0
     - 2:0 count, 8 full, 16 overflow (W1C)
   * - 0x020
     - ABORT
     - WO
     - 0
     - 7:0 slot, 8 whole slot, 31:16 user mask
   * - 0x024
     - SLOT_TIMER
     - RW
     - 0xFF
     - 7:0 slot number; a write sets the slot timer's slot number, and a
       read returns the value last written
   * - 0x028
     - SYMBOL_PERIOD
     - RW
     - 13166
     - 31:0 cycles per symbol window
   * - 0x02C
     - LATE_MARGIN
     - RW
     - 2048
     - 31:0 cycles a symbol may end after its window
   * - 0x030
     - DEADLINE
     - RW
     - 53000
     - 31:0 cycles after a slot's last symbol event at which the slot is
       flushed
   * - 0x034
     - RETRY_LIMIT
     - RW
     - 2
     - 3:0 retries of a failed AXI burst
   * - 0x038
     - JOB_STATUS
     - RO
     - 0
     - 7:0 slot of the last job, 8 accepted, 9 rejected, 12 context,
       31:16 users rejected. For a job rejected whole, bits 31:16 are zero
       and bit 12 has no meaning.
   * - 0x03C
     - REJECT
     - RO
     - 0
     - 3:0 reason of the last whole-job rejection: 1 users, 2 carrier,
       3 pilot mask, 4 slot order, 5 descriptor read error, 6 first pilot
       symbol too late for the ring
   * - 0x040
     - REC_BASE_LO
     - RW
     - 0
     - record ring address bits 31:4 in bits 31:4
   * - 0x044
     - REC_BASE_HI
     - RW
     - 0
     - record ring address bits 39:32 in bits 7:0
   * - 0x048
     - REC_SIZE
     - RW
     - 0
     - 15:0 entries, a power of two; zero holds every record on chip
   * - 0x04C
     - REC_WR_PTR
     - RO
     - 0
     - 15:0 records written
   * - 0x050
     - REC_RD_PTR
     - RW
     - 0
     - 15:0 records consumed by software
   * - 0x060
     - CNT_ECC_CORR
     - RO
     - 0
     - corrected ring samples
   * - 0x064
     - CNT_ECC_UNCORR
     - RO
     - 0
     - uncorrectable ring samples
   * - 0x068
     - CNT_SATURATE
     - RO
     - 0
     - cycles with a saturation, summed over datapaths
   * - 0x06C
     - CNT_DROPPED
     - RO
     - 0
     - samples dropped without a count record (see Sample accounting)
   * - 0x070
     - CNT_IDLE
     - RO
     - 0
     - samples of stored symbols outside every active user's allocation
   * - 0x074
     - CNT_REC_LOST
     - RO
     - 0
     - fault records lost with the queues full (see Records)
   * - 0x078
     - CNT_JOBS_DONE
     - RO
     - 0
     - contexts released after their slot
   * - 0x07C
     - CNT_JOBS_REJ
     - RO
     - 0
     - jobs rejected whole
   * - 0x080
     - CNT_DMA_ERR
     - RO
     - 0
     - AXI bursts failed after retries
   * - 0x084
     - CNT_MIRROR_MISS
     - RO
     - 0
     - pilot symbols stored without a mirror copy (see Ring errors)
   * - 0x090
     - ECC_INJECT
     - RW
     - 0
     - 1:0 mode (1 one bit, 2 two bits), 2 arm (a write with this bit set
       arms the injection; a read returns the value last written),
       5:4 copy (0 main, 1 mirror, 2 both), 27:16 subcarrier (see Ring
       errors)
   * - 0x0A0
     - FSMOOTH_WINDOW
     - RW
     - 512
     - 11:0 DFT smoothing delay window length in units of 1/4096 of the
       useful symbol time (doc/design/fsmooth.rst gives its use and limits).
       A write takes effect at the next DFT smoothing pass. The running pass
       keeps the value it started with.
   * - 0x0B0
     - EST_RULE
     - RW
     - 2
     - 2:0 default estimator of an adaptive user whose SNR or delay spread
       cannot be measured, as the descriptor's estimator codes 1 to 4
       (doc/design/finterp.rst, Selection). A code outside 1 to 4 reads as
       linear. Read at each choice.
   * - 0x0C0
     - BANK_ADDR_LO
     - RW
     - 0
     - LMMSE bank image address bits 31:4 in bits 31:4
   * - 0x0C4
     - BANK_ADDR_HI
     - RW
     - 0
     - LMMSE bank image address bits 39:32 in bits 7:0
   * - 0x0C8
     - BANK_CTRL
     - WO
     - 0
     - 0 load the banks (write 1)
   * - 0x0CC
     - BANK_STATUS
     - RO, W1C
     - 0
     - 0 load in progress, 1 banks loaded, 2 last load failed,
       3 load command ignored (W1C)
   * - 0x0D0
     - REPORT_CTRL
     - RW
     - 0
     - 0 enable sounding reports for jobs loaded while set (reads as zero in a
       build without reports)
   * - 0x0D4
     - CNT_REPORTS
     - RO
     - 0
     - sounding reports completed
   * - 0x0D8
     - CNT_REPORT_DROP
     - RO
     - 0
     - sounding reports dropped after write errors
   * - 0x0E0 + 4 j, j = 0 to 5
     - EST_LMMSE_GAIN
     - RW
     - rtl/tce_est_rule_pkg.sv
     - byte k (bits 8k+7:8k) is the noise gain g of bank b and comb class
       dc with 4 j + k = 3 b + dc, as -g/4 dB. Read at each choice.
   * - 0x400 + 4 i, i = 0 to 95
     - EST_BIAS
     - RW
     - rtl/tce_est_rule_pkg.sv
     - bias a of the predicted MSE for index i = 32 dc + 16 pc + 4 zc + sc,
       as -a/4 dB: byte 0 linear, byte 1 averaging, byte 2 DFT, byte 3
       LMMSE (doc/design/finterp.rst, Selection). Read at each choice.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - doorbell write with the queue full
     - the address is dropped, QUEUE_STATUS bit 16 and IRQ_STATUS bit 5 set
   * - abort of a slot that has no valid context
     - no effect and no record
   * - abort of a user or slot in the cycle its context is released
     - the release wins; the abort has no effect
   * - abort of a user already aborted
     - no further record
   * - record ring full
     - records wait on chip; when that queue is full too, new records are
       lost and counted
   * - two faults in one cycle
     - both are recorded; the watchdog's deadline and ring-full records come
       first, then records from the units in the order job, ingress, LS,
       solver, equalizer, bank loader, report writer
   * - job for a slot that has already started
     - the job misses its slot, REC_JOB_LATE, and its context is released
   * - two jobs for the same slot
     - the second is rejected for slot order
   * - soft reset during a register write
     - the write completes; the soft reset does not change registers
   * - ECC_INJECT armed again before the previous arm was consumed
     - the new write replaces mode, copy and subcarrier, and one arm remains
   * - REPORT_CTRL changed while a job is loading or running
     - the job keeps the value it saw when it was loaded
   * - a report burst fails for good and the slot is flushed before the
       record is written
     - the report is dropped and REC_REPORT_ERROR is still written
   * - EST_RULE, EST_LMMSE_GAIN, EST_BIAS or FSMOOTH_WINDOW written while
       jobs run
     - a choice made after the write uses the new value, and a choice made
       in the cycle of the write may see either; choices already made keep
       theirs
   * - BANK_CTRL load command while a load is in progress
     - ignored, BANK_STATUS bit 3 set; the running load continues
   * - BANK_CTRL load command while jobs run
     - from the command on, no new choice takes LMMSE (EST_WHY_NO_BANK). A
       user that took LMMSE before the command is estimated with the old
       banks, and the image is read after the last such user's estimates
       have left or its context has been flushed or released
   * - a job whose user wants LMMSE (forced or adaptive) while the banks are
       not loaded, a load failed or a load is in progress
     - the user is estimated by linear interpolation, reason EST_WHY_NO_BANK
       in its choice; the job is not rejected
   * - BANK_ADDR written during a load
     - the running load keeps the address it started with
   * - soft reset during a load
     - the load fails (BANK_STATUS bit 2, one REC_BANK_ERROR, no CNT_DMA_ERR
       or IRQ_STATUS bit 7) when the soft reset stops one of its bursts, and
       completes otherwise
   * - REC_RD_PTR written beyond REC_WR_PTR
     - the ring is treated as holding REC_WR_PTR - REC_RD_PTR modulo 2^16
       entries; software must not do this

Interrupt
---------

irq is the OR of IRQ_STATUS bits whose IRQ_ENABLE bit is set. It stays high
until software clears the status bits by writing ones to them.
