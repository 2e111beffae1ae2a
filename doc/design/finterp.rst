tce_finterp
===========

tce_finterp turns the LS estimates of the estimation pass into one channel
estimate for every subcarrier of a user's allocation. It provides three
estimators of its own (linear interpolation with edge extrapolation,
multi-pilot averaging and per-bundle LMMSE from eight stored filter banks)
and selects among them, and DFT smoothing in tce_fsmooth, per user and pilot
symbol. The selection is either forced by the user's est_policy or made from
the SNR and delay spread that tce_stats measured on the same pilot symbol.

Each (user, port) pair is a stream. Its LS estimates arrive on ls_est at
increasing positions q0 < q1 < ... < qn-1, with first set on q0 and last set
on qn-1. The streams of several users and ports may interleave. For every
stream the unit sends 12 x prb_count transfers on chan_est, one for each
subcarrier of the allocation in increasing order, with first set on the
lowest subcarrier and last on the highest. Each transfer carries all eight
antennas. Every stream is estimated here, also that of a user whose
estimator is DFT smoothing, which is estimated by linear interpolation. The
merge in front of tce_stats (doc/design/fsmooth.rst) drops those streams and
takes the user's estimates from tce_fsmooth instead.

Release status
--------------

The RTL of this release builds every part of this page: linear
interpolation, multi-pilot averaging, the selection with est_choice, the
LMMSE filter, the bank store and the bank loader. In tce_top, DFT_SUPPORT
and MEAS_SUPPORT are 1, so every accepted user gets a choice at every pilot
symbol, adaptive users take the estimator of smallest predicted MSE, and a DFT wish on
fewer than D PRBs falls back to linear interpolation with EST_WHY_SMALL.
Validation accepts LMMSE in builds with CFG.en_lmmse, and a forced or
adaptive LMMSE user gets linear interpolation with EST_WHY_NO_BANK until the
banks are loaded. The unit testbench (dv/unit/finterp)
exercises every estimator, the selection and the loader.

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - tce_finterp
     - Stream routing, the wait for a choice, the register slice between
       tce_finterp_avg and tce_finterp_lin, the output merge and the count
       of pending LMMSE choices
   * - tce_finterp_select
     - Index classes, predicted MSE, fallbacks and the est_choice table
   * - tce_finterp_avg
     - Bundle means of averaging streams, and the pass-through of linear
       streams
   * - tce_finterp_lin
     - Linear interpolation and edge extrapolation
   * - tce_finterp_lmmse
     - Bundle collection, the bank store and the per-bundle filter
   * - tce_finterp_mac
     - Products, sums and rounding of the LMMSE filter for one antenna
       (eight instances)
   * - tce_finterp_load
     - Bank loads on the DMA_RD_BANK client
   * - tce_finterp_state
     - Stream state RAM of tce_finterp_avg and tce_finterp_lin, with the
       forwarding of a write to a read of the same stream
   * - tce_finterp_open
     - Count of open streams per context, for busy
   * - tce_finterp_output
     - Output register of tce_finterp_lin and tce_finterp_lmmse, with the
       withheld transfer in a flush cycle and the saturation event
   * - tce_finterp_pkg
     - Stream key, bundle and allocation arithmetic, the estimate tags and
       the 16-bit saturation shared by the modules above

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - CFG
     - TCE_CFG
     - build configuration; CFG.en_lmmse = 0 leaves out tce_finterp_lmmse
       and tce_finterp_load
   * - DFT_SUPPORT
     - 0
     - DFT smoothing is wired in, so a DFT choice is kept
   * - MEAS_SUPPORT
     - 1
     - est_meas is driven; with 0 no choice is made and adaptive and LMMSE
       users are estimated by linear interpolation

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
     - prb_start, prb_count, comb_offset, group_multi and est_policy of each
       user
   * - ctx_flush
     - in
     - [2]
     - drop every transfer, stream and choice of a context
   * - ls_est_valid, ls_est_ready, ls_est
     - in
     - ls_est_t
     - LS estimates from tce_ls
   * - chan_est_valid, chan_est_ready, chan_est
     - out
     - chan_est_t
     - channel estimates to tce_stats
   * - est_meas
     - in
     - est_meas_tab_t
     - measured SNR and delay spread per context and user, from tce_stats
   * - est_choice
     - out
     - est_choice_tab_t
     - estimator used per context, user and pilot index
   * - ctrl
     - in
     - tce_ctrl_t
     - default estimator, bias table, LMMSE gains, DFT window, bank address
       and load command
   * - bank_status
     - out
     - bank_status_t
     - BANK_STATUS bits 3:0
   * - bank_req_valid, bank_req_ready, bank_req
     - out
     - dma_req_t
     - bank read requests on the DMA_RD_BANK client of tce_dma
   * - bank_rsp_valid, bank_rsp_ready, bank_rsp
     - in
     - dma_rd_rsp_t
     - bank read beats
   * - rec_valid, rec_ready, rec_event
     - out
     - rec_event_t
     - REC_BANK_ERROR when a load fails, record source REC_SRC_FINTERP
   * - sat_event
     - out
     - 1
     - at least one output component saturated in this cycle
   * - busy
     - out
     - [2]
     - the unit holds a transfer or an open stream of the context

Selection
---------

Every pilot symbol of every accepted user gets one choice, held in
est_choice[ctx][user][pidx]. A measurement is new when est_meas[ctx][user]
turns valid or changes its pidx. The unit flags every new measurement until
its choice is made and takes one flagged entry a cycle, context 0 and the
lowest user first. The choice is written four cycles after the measurement
when no other is flagged. tce_stats writes at most one entry a cycle, so no
flag waits longer than that. Where several entries change in one cycle, an
entry must not change again before its turn, and an assertion checks it. A
flag and an entry of context c are cleared in the cycle after ctx_flush[c],
while ctx_cfg[c].valid is low and in the cycle after ctx_cfg[c].epoch
changes.

An adaptive user takes the estimator with the smallest predicted MSE among
those that are available to it. The prediction follows the closed-form
noise terms of the Pilot-based uplink OFDMA channel estimation study
(sections 3.2.2, 4.2.1, 4.2.2 and 5.2.2) and adds a bias from a table that
software can load. All values are in units of 1/16 dB relative to the
channel power of an RE.

Index classes
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Class
     - Bits
     - Value
   * - comb class dc
     - 2
     - 0, 1, 2 for comb factor D = 2, 4, 8
   * - port class pc
     - 1
     - group_multi of the user (several ports on the comb group)
   * - size class zc
     - 2
     - 0 for prb_count 1 to 2, 1 for 3 to 8, 2 for 9 to 32, 3 for 33 to 273
   * - spread class sc
     - 2
     - with n = delay_spread << log2(S), 0 for n < 16, 1 for n < 64, 2 for
       n < 256, 3 for n >= 256 or ds_state high
   * - SNR band sb
     - 2
     - the number of 0, 160 and 320 (0, 10 and 20 dB) that snr reaches, 3
       when snr_state is high

S is the estimate spacing of the measurement (D, or 4D with group_multi).

Noise term
~~~~~~~~~~

The noise term of estimator e is Ne = G - snr, with G its noise gain in
units of 1/16 dB:

.. list-table::
   :header-rows: 1

   * - Estimator
     - G
   * - linear (1)
     - GL[dc][pc][zc], a constant table
   * - averaging (2)
     - GA[dc][pc][zc], a constant table
   * - DFT (3)
     - GD[dc], a constant table, plus W(FSMOOTH_WINDOW)
   * - LMMSE (4)
     - -4 g, with g the byte of EST_LMMSE_GAIN for the bank and dc

GL and GA are the white-noise gains of linear interpolation and averaging as
the study gives them for one PUSC tile and one AMC subchannel, taken over a
whole allocation of r = 1, 5, 17 and 95 PRBs for zc = 0 to 3 and averaged
over the S estimate offsets. An output between two estimates a fraction t of
their spacing from the lower one has the gain (1 - t)^2 + t^2, an output a
distance t spacings beyond an edge estimate (1 + t)^2 + t^2, a lone estimate
1, and each estimate carries 1/4 of the RE noise when pc is 1. Averaging
first replaces every estimate by the mean of the n estimates in its
two-PRB bundle. An output between two means of different bundles has the
gain (1 - t)^2 / n_a + t^2 / n_b (and likewise beyond an edge), and an
output whose two ends lie in one bundle is that bundle's mean, with the gain
1 / n. The allocation starts on a bundle boundary for this computation. GD is
10 log10(D x 512 / 4096) in 1/16 dB, the study's L/M for the reset window,
and W(x) = rnd(48 (L(x) - 2304), 8) corrects it for another window, with
L of doc/design/stats.rst (48 / 256 is 16 x 10 log10(2) / 256, rounded to
1/256). The tables are constants of rtl/tce_est_rule_pkg.sv, generated by
scripts/gen_est_rule.py, which computes them exactly from these rules.

.. list-table:: Noise gains GL and GA in 1/16 dB for zc = 0, 1, 2, 3
   :header-rows: 1

   * - D
     - pc
     - GL
     - GA
   * - 2
     - 0
     - -6, -17, -19, -20
     - -125, -161, -170, -173
   * - 2
     - 1
     - -99, -108, -119, -123
     - -116, -156, -173, -179
   * - 4
     - 0
     - 7, -18, -24, -26
     - -76, -115, -124, -127
   * - 4
     - 1
     - -96, -95, -114, -122
     - -96, -114, -134, -142
   * - 8
     - 0
     - -3, -12, -23, -27
     - -20, -60, -76, -83
   * - 8
     - 1
     - -96, -84, -106, -121
     - -96, -84, -106, -121

GD is -96, -48 and 0 for D = 2, 4 and 8.

Predicted MSE
~~~~~~~~~~~~~

The bias of estimator e is Be = -4 a, with a the byte of the EST_BIAS
register for (dc, pc, zc, sc) and e (doc/interface.rst, Registers). The
predicted MSE is

* Be when snr_state is high (the noise term is below the measurable range),
* otherwise max(Ne, Be) + SP[min(127, |Ne - Be| >> 2)], with
  SP[k] = round(16 x 10 log10(1 + 10^(-(4 k + 2) / 160))), which is the
  power sum of the two terms.

The estimators available to an adaptive user are linear and averaging
always, DFT when DFT_SUPPORT is 1 and prb_count >= D, and LMMSE when
CFG.en_lmmse is 1, pc is 0 and BANK_STATUS bit 1 is set. The choice is the
available estimator with the smallest predicted MSE, the lower estimator
code on a tie, with reason EST_WHY_PREDICTED (1). Doppler is not used.

The measurement is taken as not possible when snr_state is none or low or
ds_state is none. The user then gets the default estimator of EST_RULE with
reason EST_WHY_UNMEASURED (7), unless a fallback below applies to it.

An LMMSE choice, adaptive or forced, uses bank 2 sb + d. The delay class d
is 1 when ds_state is high, or when it is valid and delay_spread is 64 or
more (0.52 us), and 0 otherwise. It is compared in units of the measurement,
not scaled by S, because a threshold on n would fall at 8 units at D = 8,
inside the range that narrow channels read there. Each class follows its
own state: sb is 0 when snr_state is none or low, and sc and d are 0 when
ds_state is none. A user whose SNR cannot be measured but whose delay spread
can therefore keeps the spread class and the delay class of its delay
spread, in the bank and in the spread_class field of est_choice.

Forced estimators and fallbacks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A user whose est_policy is not EST_ADAPTIVE wants that estimator. The wanted
estimator of a forced user, or the default estimator of an unmeasured
adaptive user, is replaced by EST_LINEAR in the cases below, checked in this
order, and the reason is recorded.

.. list-table::
   :header-rows: 1

   * - Case
     - Reason
   * - forced and no case below applies
     - EST_WHY_FORCED (0)
   * - adaptive with a measurement that is not possible, and no case below
       applies
     - EST_WHY_UNMEASURED (7)
   * - wanted EST_DFT and the build has no DFT smoothing wired in
       (parameter DFT_SUPPORT of tce_finterp is 0)
     - EST_WHY_NO_DFT (2)
   * - wanted EST_DFT and prb_count is below the comb factor D
     - EST_WHY_SMALL (6)
   * - wanted EST_LMMSE and the build has no LMMSE banks (CFG.en_lmmse = 0)
     - EST_WHY_NO_LMMSE (3)
   * - wanted EST_LMMSE and the user's comb group has several ports
       (group_multi)
     - EST_WHY_DESPREAD (4)
   * - wanted EST_LMMSE and BANK_STATUS bit 1 (banks loaded) is clear
     - EST_WHY_NO_BANK (5)

est_choice holds valid, the estimator used (est, values 1 to 4), the reason,
the bank, the spread class and the SNR band. tce_ls waits for the entry of
an adaptive user before its estimation pass (doc/design/ls.rst), so the
entry is there before the pass in every case.

Reset values of the table
~~~~~~~~~~~~~~~~~~~~~~~~~

The reset values of EST_BIAS and EST_LMMSE_GAIN are the constants of
rtl/tce_est_rule_pkg.sv, which scripts/gen_est_rule.py writes from
dv/tests/cases/est_rule.txt. That file is derived in double precision by
make adaptive-table on a seed of its own. Each bias byte is the mean MSE of
the estimator on the noiseless realizations of its index class, over the
faded channel cases of target 3, -5 to 30 dB, 2, 8, 12 and 144 PRBs and one
to four ports, and the gains are those of the model's eight banks, (1 / 24)
of the sum of the squared coefficients of the columns of one comb offset,
averaged over the offsets. A class that no realization reached takes the
bytes of its nearest spread class, then of its nearest size class.

The table is held in flops in tce_job_regs (96 words of 32 bits, below the
4,096 bits above which an array must sit behind a RAM wrapper). A RAM would
not hold the reset values, and doc/interface.rst requires every register to
read its reset value and to accept a write with any byte strobes from the
first cycle after a reset. It would therefore need a flag per word that is
not yet written, the reset constants as a second read path, a read before
every partial write, and an arbiter between the choice and AXI4-Lite reads,
which can both read the table in one cycle.

A stream whose user has est_policy EST_LINEAR or EST_AVERAGING uses that
estimator and never waits. A stream whose user has EST_ADAPTIVE or EST_LMMSE
uses the estimator of its est_choice entry. Its first estimate is held on
ls_est until that entry is valid, which stalls the estimation pass for at
most the few cycles between the end of the measurement and the choice.
tce_stats writes an entry for every user that takes part in a measurement
pass, so the wait always ends.

Linear interpolation
--------------------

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
at most 2.5 D - 1 from the last position to the allocation edge). When all
positions of a stream lie on a straight line, the outputs between them
reproduce it exactly up to the rounding of r.

The fault flag of an output is the OR of the fault flags of the two positions
it was computed from, or of the single position when a stream holds.

Multi-pilot averaging
---------------------

Averaging follows the pilot averaging of the Pilot-based uplink OFDMA
channel estimation study, section 3.2.2, with the two-PRB bundle in place of
the tile. Bundle i of the carrier holds subcarriers 24 i to 24 i + 23 (PRBs
2i and 2i+1), and an estimate at position q belongs to bundle q / 24. Every
estimate of a stream is replaced by the mean of the stream's estimates in its
bundle, and the stream is then interpolated exactly as under Linear
interpolation, positions and flags unchanged.

For each antenna and component, with n the number of the stream's estimates
in the bundle (1 to 12) and s their exact sum (20 bits signed):

  mean = (s x AVG_RECIP[n] + 2^15) >> 16, with AVG_RECIP[n] = floor(65536 / n)

The reciprocal is rounded down so that the mean never leaves the 16-bit
range and needs no saturation, and AVG_RECIP[1] = 65536 passes a lone
estimate unchanged. The fault flag of the mean is the OR of the fault flags
of the bundle's estimates. Inside a bundle the output is therefore
constant, between the last estimate of one bundle and the first of the next
it follows the line between the two means, and at the allocation edges it
extends the line through the first two and the last two positions as before,
which is flat when those lie in one bundle.

Averaging applies to every stream, despread ones included.

Per-bundle LMMSE
----------------

The LMMSE estimator follows the Pilot-based uplink OFDMA channel estimation
study, section 5.2.2. The filter matrix is computed by software from an
assumed delay profile and SNR and loaded into one of eight banks. The unit
applies it to each bundle of a stream on its own.

A bank holds one matrix for each pilot spacing D = 2, 4 and 8. Matrix C_D has
24 rows and 24 columns of signed 16-bit coefficients, value C / 2^14. Row k
gives the output at bundle subcarrier k (sc = 24 i + k) and column j the
weight of the estimate at bundle subcarrier j. The pilots of comb offset o
fall on the columns j with j mod D = o, so one matrix holds a separate filter
for every comb offset. The coefficients are real. The timing ramp has been
removed before estimation, so the delay profile seen here is centered, and a
filter designed for a profile symmetric about zero delay is real.

For a bundle of a stream with comb factor D and offset o, let x_m be the
estimate at j = o + D m for m = 0 to 24 / D - 1. A position with no estimate
(outside the allocation, which happens where the allocation covers one PRB
of the bundle) takes the value and fault flag of the present estimate
nearest in m, the lower one on a tie. For each antenna and component:

  h(24 i + k) = saturate((sum over m of C_D[k][o + D m] x x_m + 2^13) >> 14)

to [-32768, 32767], with every product and the sum exact (36 bits signed).
Outputs are sent for the subcarriers of the bundle inside the allocation.
The fault flag of every output of the bundle is the OR of the fault flags of
its present estimates.

LMMSE applies only to streams with one estimate per pilot RE, that is users
alone on their comb group. Such a user has one port, so an LMMSE choice is
one stream.

Bank store and load
-------------------

The eight banks hold 8 x 3 x 24 rows of 384 bits in a tce_ram_1r1w, one
matrix row a word. They are loaded from memory by a command in BANK_CTRL and
keep their contents across slots and jobs until the next load. The image
format, the registers and the outcome of every request that meets a load are
given in doc/interface.rst (LMMSE banks).

A load runs in three steps.

1. The command sets BANK_STATUS bits 0 (busy) and clears bits 1 (loaded)
   and 2 (failed). From this cycle no new choice takes LMMSE.
2. The loader waits until no LMMSE choice is pending. A choice is pending
   from the moment it is made until its stream has sent its last estimate,
   or until its context is flushed or released.
3. It reads the 1,728 beats of the image on DMA_RD_BANK in two requests of
   864 beats, and writes each row into the bank store as its third beat
   arrives. The second request is issued only after the last beat of the
   first has returned, and only if no beat of the first had the error flag.
   When every beat has returned without error, bit 1 is set and bit 0
   cleared.

A response with the error flag (a burst that failed after RETRY_LIMIT
retries) fails the load. The DMA returns every beat of an accepted request,
so the loader takes and drops the rest of the request in progress and then
issues no further request. It sets bit 2, clears bit 0 and sends one
REC_BANK_ERROR. Bit 1 stays clear, so LMMSE is not chosen until a later load
completes.

Ordering and throughput
-----------------------

The unit handles ls_est transfers in arrival order. In steady state it sends
one chan_est every cycle that chan_est_ready is high, whatever the
estimators of the streams. chan_est is ordered per stream. Across streams it
follows the order of the LS estimates, except that an averaging or LMMSE
stream lags by up to one bundle, because a bundle is complete only when the
stream's first estimate beyond it (or its last estimate) arrives.

LMMSE bundles leave their own filter and meet the linear and averaging
outputs at the output. Passes leave chan_est in the order in which their
first LS estimates arrived, so no transfer of a pass is sent after a
transfer of a later pass. This order is required, because the merge in front
of tce_stats takes one estimation pass at a time (doc/design/fsmooth.rst,
Estimate merge), and a transfer of a later pass at its input would wait
there forever, together with the rest of the older pass behind it.

The unit counts, for each context and pilot index, the streams that have
taken their first estimate and not yet sent their last transfer, separately
for the linear side (linear and averaging streams) and the LMMSE side. An
output of either side is held while the other side has an open stream of an
older pass. When both sides offer a transfer that is not held, the one of the
older pass goes first, and within one pass the one on the lower subcarrier,
the LMMSE one on a tie. A grant is held while its transfer waits. The
outputs therefore stay within about one bundle of subcarrier order, and an
LMMSE bundle is not left behind by the linear outputs of the estimates that
follow it. This matters also within a pass, because the merge takes
transfers only within a window of seven PRBs, and a transfer beyond it holds
every transfer behind it. Pass numbers are kept modulo 8, which is exact
while fewer than four passes are in the unit.

.. list-table::
   :header-rows: 1

   * - Estimator
     - First output after the estimate that completes a range
     - Extra delay
   * - linear
     - at least 11 cycles (5 in tce_finterp_avg, 1 in the register slice,
       5 in tce_finterp_lin)
     - none
   * - averaging
     - at least 11 cycles
     - up to one bundle of the pass (24 subcarriers)
   * - LMMSE
     - at least 6 cycles (input, job queue, row read, products, partial
       sums, output)
     - up to one bundle of the pass

These figures are read from the RTL's register stages with ready always high. They were not
measured at the top level. An LMMSE bundle sends its outputs one a cycle from
a queue of four closed bundles, and up to four LMMSE streams can be open at
once, which is the most ports a PRB carries.

The taps of the open and queued bundles are held in eight tap buffers, one
for each collection slot and each queue entry. Every tap position m has a
tce_ram_1r1w of its own with one word per buffer, which holds the estimates
of the build's antennas, so the filter reads all taps of a bundle in one
cycle. A bundle takes a free buffer when it opens, and an estimate is written
to its tap and to every tap above it, or to every tap when it opens the
bundle. This gives the nearest-estimate fill of the positions with no
estimate. The buffer passes to the queue entry when the bundle closes, and is
freed when the entry leaves the queue or a flush drops the slot. Writes are
registered, with one copy of the buffer address for each tap RAM, and the
filter takes a write that meets its read from the write register.

Stream state (the last position, its estimate and its fault flag, and for
averaging the bundle sums) is held per (user, port) in RAMs of 64 entries.
The state of a stream is replaced by its first position, so no state has to
be cleared between passes. Estimation passes arrive one at a time, so the
same (user, port) of two contexts never overlap.

The unit testbench (dv/unit/finterp, run finterp_seed1) measures the rate
with ready always high: 228 linear outputs left in 228 cycles, and 588
averaging outputs in 588 cycles. A load of the eight
banks took about 2,300 cycles there, with the testbench's DMA model
answering three beats in four cycles.

The testbench checks every chan_est and every choice against a model of
this page, with averaging, adaptive, forced LMMSE and DFT users mixed,
measurements in every state, the reset table on seed 1 and random bias
tables, LMMSE gains, windows and default estimators on seeds 2 and 3,
flushes, resets in mid-traffic, a load that fails on one beat and a second
load command during it. The run finterp_rule adds 200 rounds of 16 users
of every size, comb and port class measured in one cycle, with the reset
table and random tables in turn, and checks each est_choice entry against
the model and that the rule picked linear interpolation and averaging and
gave the reasons EST_WHY_PREDICTED and EST_WHY_UNMEASURED. These runs load
the banks only while no LMMSE stream is running. The wait of step 2 under
Bank store and load is covered by the run finterp_bank_hazard below.

At the end of every seed, 40 rounds send a linear pass of context 1, a
one- or two-PRB LMMSE pass of context 0 and a linear pass of context 0 back
to back, with ready high in 20 to 60 % of cycles. Whenever both outputs
offer transfers of different passes and no grant is held, the testbench
checks that the older pass is sent, and it fails if no LMMSE pass ever met
a later linear pass (seed 1 had 252 such meetings). The rule that the pass of
the last transfer goes first failed this check. In these rounds it also
checks that no transfer goes back to an older pass and that none is sent
while a stream of an older pass still has transfers to send, and it reports
the cycles in which a linear output was held behind an older LMMSE pass. The
assertion pass_order_a checks the same order in every run that contains the
unit.

The run finterp_lmmse_gap leaves out the 400 random passes and adds 300
rounds in which an LMMSE pass of 1 to 16 PRBs, on any comb and offset and
starting on one of the first four PRBs, is sent first or between the two
linear passes. The later linear pass of context 0 is averaged in half of the
rounds, ready is high in 20 to 100 % of cycles, the input is idle in some
cycles in a quarter of the rounds, and a third of the rounds flush context 1
while the passes drain. The run applies the order checks above and fails if
no later linear output ever waited beside an older LMMSE stream with
transfers left. It also counts the cycles of such a wait in which the
LMMSE side offers nothing, which are the only cycles in which the linear
hold can decide the order. Seed 5 had 37,049 cycles
of waiting and none of the second kind (doc/verification.rst, Mutant table).

The run finterp_bank_hazard leaves out the 400 random passes and adds 150
rounds in which a bank load is commanded while a forced LMMSE stream of
context 0 still has outputs to send. Just before the command the testbench
writes a new image to its memory model, with every coefficient changed. In
a third of the rounds chan_est_ready is held low from the stream's last
estimate for 0 to 300 or 2,500 to 4,000 cycles. In another third the stream
waits behind a linear pass of 8 to 24 PRBs of context 1, with ready high in
10 to 40 % of cycles. In the last third the command follows a random
estimate of the stream other than its last, and on seed 6 it arrived before
the last estimate in 40 of the 50 rounds. Every output of the stream is checked against the
model with the old banks. The run fails if the image is read or BANK_STATUS
bit 1 sets while one of those outputs is unsent, and if a command finds
none unsent. A user measured after the command must get linear
interpolation with EST_WHY_NO_BANK, and a user measured after the load must
get LMMSE with the new banks. Seed 6 had 6,808 outputs unsent at the 150
commands and at least 12 in every round, and in the 26 rounds with the
longer stop the load ended at least 2,324 cycles after ready was released.

Flush and busy
--------------

busy[c] is high while a transfer of context c is anywhere in the pipeline
and while a stream of context c has received its first position and not its
last. A pending LMMSE choice does not hold busy, because a choice whose pass
is skipped is only cleared when its context is released. On ctx_flush[c] the
unit drops every transfer of context c in the pipeline, stops any range of
context c that is being sent, forgets the open streams and clears the
choices of context c. Transfers of the other context are not affected.
busy[c] is low from the cycle after the flush, and nothing of context c is
sent afterwards. A load in progress is not affected by a flush.

Reset
-----

While rst_n is low, ls_est_ready, chan_est_valid and the bank read request
are low, busy is zero, every est_choice entry is invalid and BANK_STATUS is
zero, so the banks are not loaded after a reset. The unit accepts an ls_est
transfer in the first cycle after reset.
