Sample ring
===========

tce_ring holds the received symbols between tce_ingress and their readers.
It stores CFG.ring_symbols ring slots, each of 12 x CFG.max_prb subcarriers
for every one of CFG.num_antennas antennas. Every sample is one 39-bit word,
the 32-bit cplx16 value followed by seven SECDED check bits from
tce_secded_enc. One write port takes the beats of tce_ingress and never
stalls. Two read ports, one for the estimation pass of tce_ls (est) and one
for tce_eq (eq), each return a whole RE (every antenna of one subcarrier) per
request.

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
     - flat address mod B
   * - row of a word
     - flat address / B (the upper bits)
   * - bank depth
     - ceil(W / B)

The default build has B = 32 banks of 2,048 words per antenna, which is 256
tce_ram_sp instances in the shape of fakeram7_2048x39. The layout build has
B = 4 banks of 1,248 words per antenna. A bank index names the same instance
in every antenna, and a read enables that index in all antennas, while a
write enables it only in the antennas of its beat's group. Antenna 4g+i
takes lane i of a beat of group g. In builds with two antennas, lanes 2 and
3 are not stored.

Reads
-----

A read port takes a request (rslot, sc) whenever its address stage is free,
so it sustains one request a cycle. The request waits in the address stage
until it is granted its bank, reads the bank, and is decoded two cycles later
into a four-entry response queue. A request is offered to the banks only
while the queue has room for its response, so a port never drops data and
the requester may keep up to four reads in flight. Responses leave in
request order on each port.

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
(one bit was in error and has been fixed) and an uncorrectable bit (two bits
were in error, the sample is the raw data bits). Antennas at or above
CFG.num_antennas return zero with both bits low.

Writes
------

Each accepted beat is encoded at once and placed in a 16-entry write queue.
The queue writes its oldest entry into the banks in any cycle where that bank
is not taken by a granted read. Two rules keep it bounded:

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

Error correction
----------------

Every read decodes all antennas through tce_secded_dec. ecc_corr_inc and
ecc_uncorr_inc give the number of corrected and uncorrectable samples
decoded in the previous cycle, which is counted when the word is read, not
when the response is taken. The outputs are four bits wide and two reads can
decode 16 errors in one cycle, so any count above 15 is carried into the
following cycles, and the carry saturates at 255.

Error injection uses the ECC_INJECT register fields of ctrl. A rising edge of
ctrl.ecc_inject_arm arms the ring from the next cycle. The next beat written
with sc equal to ctrl.ecc_inject_sc then has code bit 0 (mode 1) or code bits
0 and 1 (mode 2) of lane 0 inverted after encoding, and the arm is consumed.
Mode 0 and mode 3 consume the arm without changing the word. The arm is held
inside the ring, and tce_job is not told when it has been consumed.

Reset
-----

Reset empties the write queue and the read pipelines. The bank contents are
not cleared, and queued writes are lost. The read ports take requests from
the first cycle after reset, and their ready outputs and every bank enable
are low during reset.

Verification
------------

dv/unit/ring/tb_ring.sv checks the ring against a word-level model of the
rules above. It runs with fixed seeds in the default and layout builds.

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
   * - reset
     - reset in mid-traffic, then a write and a read on both ports in the
       first cycle after reset

The test fails on any data, flag or order mismatch, on a response without a
request, on a counter total that differs from the flags seen, when one port
completes fewer than a third of the reads of the other while both clash on
one bank, and on any assertion.

Known limits
------------

With writes at the peak rate of one beat a cycle into a single bank, the
queue stays at its mark and the reads of that bank wait until the writes
move on. tce_ingress writes consecutive subcarriers, which visit a bank once
in every B subcarriers, so this pattern does not occur in the block.
