Sample ring
===========

tce_ring holds the received symbols between tce_ingress and their readers.
It stores CFG.ring_symbols ring slots, each of 12 x CFG.max_prb subcarriers
for every one of CFG.num_antennas antennas. Every sample is one 39-bit word,
the 32-bit cplx16 value followed by seven SECDED check bits from
tce_secded_enc. One write port takes the beats of tce_ingress and never
stalls. Two read ports, one for the estimation pass of tce_ls (est) and one
for tce_eq (eq), each return a whole RE (every antenna of one subcarrier) per
request. A second copy of each pilot symbol, the pilot mirror, is kept in
three mirror slots of their own until the last ring read of the symbol's
estimation pass, and the est port falls back to it when the main copy of a
sample is uncorrectable.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ctrl
     - in
     - tce_ctrl_t
     - ECC injection fields (ecc_inject_mode, ecc_inject_copy, ecc_inject_sc, ecc_inject_arm)
   * - wr_valid, wr
     - in
     - ring_wr_t
     - one beat of tce_ingress a cycle, never stalled, with first set on the
       first stored beat of a symbol
   * - meas_valid, meas_beat
     - in
     - meas_beat_t
     - the measurement copy of the same beat, valid only for pilot symbols
   * - rslot_release
     - in
     - MAX_RING bits
     - last ring read of the estimation pass of a ring slot, from tce_ls
   * - ctx_flush
     - in
     - NUM_CTX bits
     - flush of a context, from tce_job
   * - est_req, est_rsp
     - in, out
     - ring_rd_req_t, ring_rd_rsp_t
     - estimation reads, valid and ready on both
   * - est_req_silent
     - in
     - 1
     - held with est_req, the read's errors are flagged but not counted
   * - eq_req, eq_rsp
     - in, out
     - ring_rd_req_t, ring_rd_rsp_t
     - equalizer reads, valid and ready on both
   * - ecc_corr_inc, ecc_uncorr_inc
     - out
     - 4 bits each
     - corrected and uncorrectable samples for the counters of tce_ras
   * - mirror_miss_inc
     - out
     - 1
     - a pilot symbol started without a free mirror slot

Organization
------------

The words of one antenna are numbered by a flat address, and the banks
interleave on its low bits, so that streams that walk through subcarriers
spread over every bank.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - flat address
     - rslot x (12 x CFG.max_prb) + sc
   * - words per antenna (W)
     - CFG.ring_symbols x 12 x CFG.max_prb
   * - banks per antenna (B)
     - the smallest power of two, at least 2, with B x 2048 >= W
   * - bank of a word
     - the low log2(B) bits of the flat address
   * - row of a word
     - the flat address without those bits
   * - bank depth
     - ceil(W / B)

The product rslot x (12 x CFG.max_prb) is taken from a constant table of
CFG.ring_symbols entries. The default build has B = 32 banks of 2,048 words
per antenna, which is 256 tce_ram_sp instances in the shape of
fakeram7_2048x39. The layout build has B = 4 banks of 1,248 words per
antenna. A bank index names the same instance in every antenna, and a read
enables that index in all antennas, while a write enables it only in the
antennas of its beat's group. Antenna 4g+i takes lane i of a beat of group g.
In builds with two antennas, lanes 2 and 3 are not stored.

Reads
-----

A read port takes a request (rslot, sc) whenever its address stage is free,
so it sustains one request a cycle. The bank and row are worked out as the
request enters the address stage. The request waits there until it is
granted its bank, reads the bank, and is decoded two cycles later into a
four-entry response queue. A request is offered to the banks only while the
queue has room for its response, so a port never drops data and the
requester may keep up to four reads in flight. Responses leave in request
order on each port.

.. list-table:: Read latency
   :header-rows: 1

   * - Case
     - Cycles from request accepted to response valid
   * - bank free, response queue empty
     - 4
   * - bank taken by the other port
     - one more cycle for each clash, at most one in two cycles
   * - write owed to the address
     - until that write has been done

The response carries, for each antenna, the decoded sample, a corrected bit
and an uncorrectable bit, chosen as described under Pilot mirror. Antennas at
or above CFG.num_antennas return zero with both bits low.

Writes
------

Each accepted beat is encoded at once, its bank and row are worked out, and
it is placed in a 16-entry write queue. The oldest entry sits in a head
register with its bank decoded to one select line per bank, so a write
reaches the macros from registers. The write data of the head is held in one
copy per antenna group and quarter of the banks, and each copy is loaded only
when the head writes to its own macros, which keeps the fanout of a data bit
at 8 macros in the default build instead of 64. The queue writes its head into the banks
in any cycle where that bank is not taken by a granted read. Two rules keep
it bounded:

* When the queue holds 12 entries or more, the oldest write takes its bank
  even if a read wants it. The input brings at most one beat a cycle and the
  queue then drains one a cycle, so it never holds more than 12 entries. The
  assertion wbuf_bounded_a checks this bound in every test.
* When a waiting read owes data to a queued write, the oldest write also
  takes its bank, so the blocked read waits no longer than the queue takes to
  drain past that write.

Ordering
--------

A read returns the data of every write accepted in an earlier cycle or in the
same cycle as the read, because a read waits in its address stage while any
queued write has its rslot and subcarrier. A write accepted after the read
may overtake it while it waits, so a read can also return that newer data.
The readers never meet this case, because a ring slot is written again only
after its last reader has released it.

When the two reads want the same bank, they take turns. The bank goes to the
port that lost the previous clash, starting with eq after reset.

Pilot mirror
------------

The mirror has three mirror slots. Each is one bank per antenna of
12 x CFG.max_prb words, addressed by subcarrier, so the slot being written by
an arriving pilot symbol and the slot being read by an estimation pass are
different banks. At the default build that is 24 tce_ram_sp instances of
3,276 words, tiled from 48 fakeram7_2048x39 macros.

A slot table holds, for each mirror slot, a busy bit, the ring slot (rslot)
it copies and the context of its symbol.

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - pilot beat (meas_valid) with wr.first set
     - symbol start: the rslot keeps the mirror slot it already holds,
       otherwise takes the lowest free one; with none free, the symbol
       has no mirror copy and mirror_miss_inc pulses once
   * - pilot beat whose rslot holds a mirror slot
     - the beat's code words are queued in the mirror write queue
   * - rslot_release of an rslot that holds a mirror slot
     - the mirror slot is freed (last ring read of the estimation pass, or a
       skipped pass)
   * - ctx_flush
     - every mirror slot of that context is freed
   * - data beat written to an rslot that holds a mirror slot
     - the mirror slot is freed

The last rule returns the mirror slot of a pilot symbol that tce_ingress
freed by itself (a late symbol), because tce_ls sends no release for it and
its rslot is written again with the next symbol that takes it. A start on an
rslot that still holds a mirror slot reuses it, which covers a late pilot
symbol followed at once by another pilot symbol in the same rslot.

Mirror writes use the same encoder output as the main copy and their own
16-entry write queue with the same two rules (a mark of 12 entries, and a
blocked read lets the oldest write take its bank). The est port looks up the
mirror slot of the rslot in its address stage. When it has one, the read is
offered only while its mirror bank is free for it as well, and the main and
mirror words are read in the same cycle and decoded side by side. Each
antenna of the response is then chosen as follows.

.. list-table::
   :header-rows: 1

   * - Main word
     - Mirror word
     - Sample
     - corrected
     - uncorrectable
   * - no error
     - no error, or not read
     - main
     - 0
     - 0
   * - no error
     - one or two bits in error
     - main
     - 1
     - 0
   * - one bit in error
     - any
     - main, corrected
     - 1
     - 0
   * - two bits in error
     - no error or one bit
     - mirror, corrected
     - 1
     - 0
   * - two bits in error
     - two bits, or not read
     - main data bits
     - 0
     - 1

The eq port never reads the mirror. Each antenna of a response is flagged
once, so an error in the mirror word alone shows as corrected, and an error
in both words as one corrected or one uncorrectable sample.

The symbol start comes from wr.first, which tce_ingress sets on the first
beat that it stores of a symbol, so the mirror does not depend on the
subcarrier or group of that beat. Beats of a symbol that found no free slot
are not copied, even when a slot is freed before the symbol ends, because a
partial copy would be taken for REs it never received.

Error correction
----------------

Every read decodes all antennas through tce_secded_dec. ecc_corr_inc and
ecc_uncorr_inc give the number of corrected and uncorrectable samples
delivered in the previous cycle, which is counted when the word is read, not
when the response is taken. A read of the est port with est_req_silent set
is flagged in its response as usual but adds nothing to the counts. tce_ls
sets it on the DFT pre-read, because the normal read of the same pass reads
those words again, so every stored word's error is counted once. The outputs are four bits wide and two reads can
decode 16 errors in one cycle, so any count above 15 is carried into the
following cycles, and the carry saturates at 255.

Error injection uses the ECC_INJECT fields of ctrl. A rising edge of
ctrl.ecc_inject_arm arms the ring from the next cycle. The next beat written
with sc equal to ctrl.ecc_inject_sc then has code bit 0 (mode 1) or code
bits 0 and 1 (mode 2) of lane 0 inverted after encoding, in the main copy
(copy 0), the mirror copy (copy 1) or both (copy 2 or 3), and the arm is
consumed. A beat that has no mirror copy consumes the arm too. Mode 0 and
mode 3 consume the arm without changing the word. The arm is held inside the
ring, and tce_job is not told when it has been consumed.

Reset
-----

Reset empties both write queues, the read pipelines and the slot table. The
bank contents are not cleared, and queued writes are lost. The read ports
take requests from the first cycle after reset, and their ready outputs and
every bank enable are low during reset.

Verification
------------

dv/unit/ring/tb_ring.sv checks the ring against a word-level model of the
rules above, with its own model of the mirror slot table. It runs with fixed
seeds in the default and layout builds.

.. list-table::
   :header-rows: 1

   * - Phase
     - Stimulus
   * - random traffic
     - writes of whole REs at 60 % of cycles, reads of written REs on both
       ports, 30 % back-pressure on both responses
   * - full rate
     - a write and two reads in every cycle, no back-pressure
   * - one bank
     - every write and both reads in one bank, at the average (50 %) and
       peak (100 %) write rate, with and without back-pressure
   * - read after write
     - both ports read each RE right after its write
   * - injection
     - one single and one double error injected and read back
   * - mirror
     - double errors in the main copy of pilot REs corrected from the
       mirror, in the mirror alone, in both copies, single errors in either
       copy, a pilot symbol with no free mirror slot, a symbol whose first
       stored beat is above subcarrier 0, and a silent read before the
       counted read of the same errors
   * - silent reads
     - a quarter of the random est reads marked silent
   * - mirror slots
     - three pilot symbols in flight, release at the end of each estimation
       pass, a fourth symbol finding no slot, a slot reused after its release,
       release by flush and by a data beat
   * - mirror collisions
     - est reads of a pilot symbol while its own main and mirror writes are
       queued in the same macros
   * - reset
     - reset in mid-traffic, then a write and a read on both ports in the
       first cycle after reset

The test fails on any data, flag or order mismatch, on a response without a
request, on a counter total that differs from the flags seen, on a miss
count that differs from the model, when one port completes fewer than a
third of the reads of the other while both clash on one bank, and on any
assertion.

Known limits
------------

With writes at the peak rate of one beat a cycle into a single bank, the
queue stays at its mark and the reads of that bank wait until the writes
move on. tce_ingress writes consecutive subcarriers, which visit a bank once
in every B subcarriers, so this pattern does not occur in the block. The same
holds for an est read of a pilot symbol whose own mirror writes are still
arriving, which the estimation pass never does because it starts after the
symbol's last beat.
