tce_dft
=======

tce_dft computes a forward or inverse DFT of N points for every
N = 12 x 2^a x 3^b x 5^c up to 3,072, which is 52 sizes from 12 to 3,072.
It takes four consecutive points a cycle in natural order and gives four
consecutive output points a cycle in natural order, with one block exponent
per transform. Size and direction may change from one transform to the next.
tce_fsmooth holds four instances, and tce_top does not instantiate the
engine directly.

Transform
---------

For input points x[n] and output points X[k], 0 <= n, k < N, the engine
computes

- forward: X[k] = sum over n of x[n] exp(-2 pi j n k / N),
- inverse: X[k] = sum over n of x[n] exp(+2 pi j n k / N).

The inverse does not include 1/N. You apply it yourself, usually by folding
it into a later scale factor. The true value of output point k is
out_beat.x[lane] x 2^exp, with the mantissa's real and imaginary parts as
signed 16-bit integers and exp as a signed 7-bit integer. The input mantissas
are taken as integers (block exponent 0).

The output mantissas are normalized per transform. For a transform with any
nonzero output, the largest output mantissa component lies between 16,384
and 32,767 in magnitude (-32,768 counts as 32,767), and exp is chosen to
match. A transform whose output is all zero leaves with zero mantissas and
exp = 0, so an all-zero input gives exactly that.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Direction
     - Type
     - Function
   * - CFG
     - parameter
     - tce_cfg_t
     - build configuration, not used (the engine is the same in every build)
   * - in_t, out_t
     - parameter
     - type, default dft_in_t and dft_out_t
     - beat types
   * - clk, rst_n
     - in
     - 1
     - clock, active-low asynchronous reset
   * - in_valid, in_ready, in_beat
     - in, out, in
     - 1, 1, in_t
     - input beats, four points each
   * - out_valid, out_ready, out_beat
     - out, in, out
     - 1, 1, out_t
     - output beats, four points each
   * - busy
     - out
     - 1
     - a transform has been accepted and has not left yet

.. list-table:: Beat fields
   :header-rows: 1

   * - Field
     - Beat
     - Meaning
   * - points
     - in, first beat only
     - transform size N
   * - inverse
     - in, first beat only
     - 1 for the inverse transform
   * - tag
     - in, first beat; out, every beat
     - copied from the transform's first input beat to every output beat
   * - first, last
     - in and out
     - first and last beat of a transform
   * - x[0..3]
     - in and out
     - points 4m to 4m+3 of beat m, lane 0 first
   * - exp
     - out
     - block exponent of the transform
   * - unsupported
     - out
     - the transform's size is not supported

A transform of a supported size is exactly N/4 beats. The engine counts the
beats from the first beat's points field and ignores points and inverse on
later beats. Input first and last are not used for a supported size, and an
assertion checks that last is set on beat N/4 - 1 exactly. On the output,
first is set on beat 0 and last on beat N/4 - 1 of every transform, and
transforms leave in the order they arrived.

Unsupported sizes
-----------------

A first beat whose points field is not one of the 52 sizes starts an
unsupported transform. The engine takes its beats up to and including the
first beat with last set, which may be the first beat itself, and discards
their points. The transform is answered in its place in the output order by
exactly one beat with first, last and unsupported set, the transform's tag,
exp = 0 and zero mantissas.

Flow control and rate
---------------------

The engine accepts a beat every cycle and sends a beat every cycle for
back-to-back transforms of one size, in either direction or mixed. in_ready
falls when the first stage has no room for the beat, and out_valid stays low
while the output of the next transform is not yet complete in the output
memory. out_ready low stalls the output and, once the internal memories
fill, the input. A held input or output beat keeps its value.

in_ready is low during reset and in the first cycle after rst_n is released,
and high from the second cycle on. A beat presented in the first cycle after
reset is therefore taken in the second. A reset discards every transform in
the engine, and no output beat of a discarded transform appears afterwards.

Gaps
~~~~

A radix stage starts a transform only when all of it has arrived, because its
block exponent depends on the whole transform. With out_ready held high:

- Output: let K be the number of radix stages that a size uses (the
  radices of the plan other than 1, so 1 for N = 12 and 5 for N = 3,072).
  When a transform B of N2 points with K2 stages follows a transform A of N1
  points with K1 stages, the first output beat of B leaves at most

    ((K2 + 1) max(0, N2 - N1) + max(0, K2 - K1) N2) / 4 + 128

  cycles after the last output beat of A. Between transforms of one size
  there is no gap. The first term comes from the K2 stages and the reorder
  memory, each of which waits for all of B, and the second from the stages
  that A passes through at radix 1 while B waits in them.
- Input: in_ready is never low for more than Nmax / 4 + 32 cycles in a row,
  where Nmax is the largest size among the transforms in the engine. This
  happens when more than 16 small transforms follow a large one, because a
  stage holds at most 16 transforms.

The input rate over a long run is therefore four points a cycle. The
pipeline latency grows at each step up in size or stage count and recovers at
each step down.

Latency
~~~~~~~

From the first input beat of a transform to its first output beat, with the
engine empty and out_ready high, the latency is about (K + 1) N / 4 + 120
cycles, where K is the number of radix stages that the size uses (1 for
N = 12, 5 for N = 3,072, at most 6). A stage that a size leaves at radix 1
passes each word on as soon as it is written.

.. list-table:: Latency and rate, measured by the dft_seed1 run (make test)
   :header-rows: 1

   * - Case
     - Result
   * - N = 12 (K = 1), first input beat to first output beat
     - 120 cycles
   * - N = 384 (K = 4)
     - 598 cycles
   * - N = 3,072 (K = 5)
     - 4,730 cycles
   * - 400 transforms of N = 12 back to back
     - 4.000 points a cycle in and out
   * - 6 transforms of N = 3,072 back to back
     - 4.000 points a cycle in and out
   * - 60 transforms of random sizes and directions back to back
     - 4.000 points a cycle in, 3.0 to 3.8 out (the output gaps above)

Architecture
------------

The engine views a transform as N' = N/4 words of four lanes, word w holding
points 4w to 4w+3. With n = 4w + l and k = q + N' k2 (0 <= q < N',
0 <= k2 < 4),

  X[q + N' k2] = sum over l of W4^(l k2) W^(l q) Y_l[q], with
  Y_l[q] = sum over w of x[4w + l] WN'^(w q),

where W = exp(-2 pi j / N) for the forward transform. Y is an N'-point DFT
over words, the same in all four lanes, so it runs as a stream of one word
a cycle. The remaining lane twiddle and four-point DFT across lanes work on
one word at a time, and a reorder memory puts the outputs into natural order.

N' = 3 x 2^a x 3^b x 5^c is split into at most six radices, radix 4 first,
then one radix 2 when a is odd, then the 3s and the 5s. The plan table
(rtl/tce_dft_rom_pkg.sv, generated by scripts/dft_tables.py) holds the
radices of each size, padded with radix 1 to six stages. The script runs
every plan in floating point against numpy.fft before it writes the table.
A radix-1 stage copies its words in order with a twiddle of exactly 1 and
no shift, and it reads each word as soon as it has been written.

Radix stages
~~~~~~~~~~~~

Six tce_dft_stage instances form a pipeline, and every transform passes
through all six. Stage s with radix r, word stride T = N'/r and
P = r_1 ... r_(s-1) groups before it does a decimation-in-frequency step:

1. Write. Words arrive in order and are written at consecutive addresses
   of a circular buffer of 1,600 words. The largest one's-complement
   magnitude of the transform is collected as it arrives.
2. Shift. Once the last word is in, the stage picks a shift that leaves
   the largest component with 3 guard bits (2 for radix 2) in the 22-bit
   word. The shift is applied to every word as it is read and
   subtracted from the transform's exponent.
3. Read. For c = 0 to T-1 and j = 0 to r-1 the stage reads word c + j T of
   the transform, one word a cycle.
4. Butterfly. When the r words of a group are in, a serializer sends one
   output k a cycle for k = 0 to r-1. Output k is
   x0 + (-1)^k x(r/2) + sum over pairs p of cos(2 pi p k / r) (xp + x(r-p))
   -/+ j sin(2 pi p k / r) (xp - x(r-p)), which needs at most two pairs
   (radix 5). The sign of the sine term follows the direction.
5. Twiddle. Output k of group c is multiplied by W^(n k) of the stage's
   sub-transform length r N'/(P r) = N'/P, with n = floor(c / P).

Steps 4 and 5 sit in tce_dft_butterfly, one instance a stage. A stage's
output order is the next stage's write order, so after six stages
word q of the result sits at a digit-reversed position. A stage starts the
next transform's reads as soon as the previous transform's last read has
issued, and when the radix drops it waits r_old - r_new cycles so that the
serializer finishes the previous group first.

The butterfly has no multiplier. The pair sums are multiplied by five
constants in canonical signed digits (shifts and adds), and each output
selects and signs those products (see Butterfly forms). A stage builds the
radix-5 constants only where some plan runs radix 5 (stages 2 to 5), and
stage 6 has no rotation, because its group is a whole sub-transform and its
twiddle is exactly 1. Both facts are written into the plan table by the
script.

Butterfly forms
~~~~~~~~~~~~~~~

With the pair values of step 2 of Stages below, q = s1 + s2,
e = s1 - s2 and f = d1 + d2, the butterfly forms A and B of output k from
the constants CA = 36,636, CU = 38,521, CV = 23,807, CW = 100,849 and
C3 = 56,756:

.. list-table::
   :header-rows: 1

   * - Radix
     - k
     - A
     - B (inverse, negated for the forward transform)
   * - 3
     - 0, 1, 2
     - 65,536 q, -32,768 q, -32,768 q
     - 0, C3 d1, -C3 d1
   * - 4
     - 0, 1, 2, 3
     - 65,536 q, 0, -65,536 q, 0
     - 0, 65,536 f, 0, -65,536 f
   * - 5
     - 0
     - 65,536 q
     - 0
   * - 5
     - 1, 4
     - -16,384 q + CA e
     - CU f + CV d1, negated for k = 4
   * - 5
     - 2, 3
     - -16,384 q - CA e
     - CU f - CW d2, negated for k = 3

These are the sums of step 2 rearranged, so they are exact. They hold
because the rounded radix-5 cosines 20,252 and -53,020 add up to exactly
-32,768, and scripts/dft_tables.py checks every form against the rounded
coefficients before it writes the constants. A word of a stage that forms
pairs lies within +-2^18 after its shift, which an assertion checks, so
the pairs are kept at 21 bits.

Twiddles
~~~~~~~~

Every angle that any size needs is a multiple of one turn over
1,024 x 729 x 125 = 93,312,000. An angle is kept as three residues, one on
each of the circles of 1,024, 729 and 125 points, which add separately and
need only compares on 729 and 125. tce_dft_twiddle looks up each residue in
its own table (quarter-wave sine for 1,024, half circle for 729 and 125,
18-bit Q2.16) and multiplies the three values in two rounded steps, each a
complex product of three real products. Each stage steps its angle by
adding a per-size residue triple from the plan table, so no multiply by a
signal is needed to form an angle.

A rotation by a twiddle (tce_dft_rotate) also takes three real products,
k1 = a (c + d), k2 = d (a + b) and k3 = c (b - a) for data c + jd and
twiddle a + jb, so that the real part is k1 - k2 and the imaginary part
k1 + k3. The wide operand of each product is split 18 bits from its top,
and the two partial products are registered and added in the next cycle,
so that no product between registers is wider than 18 by 18 bits. Every
one of these forms is exact, and the result equals the four-product
rotation of the Arithmetic section bit for bit.

Lane stage and reorder
~~~~~~~~~~~~~~~~~~~~~~

tce_dft_lane tracks the digit-reversed index q of each arriving word with
digit counters and a per-size jump table, rotates lanes 1 to 3 by
W^(q), W^(2q) and W^(3q) and forms the four-point DFT across lanes.
tce_dft_reorder, which holds the lane stage as a submodule, writes output
X[q + N' k2] to RAM (k2, p mod 4) at row p / 4, p = base + q, of
16 two-port RAMs. A word's four outputs go to four different RAMs, and a
beat's four consecutive outputs also come from four different RAMs, so the
memory takes one word and gives one beat a cycle. Because the words of a
transform land all over its region, the last radix stage reserves a
transform's whole region in the reorder memory before it starts reading it.
The reorder memory holds 2,304 words, three transforms of 3,072 points,
which keeps N = 3,072 at full rate.

After the last word of a transform is written, its largest magnitude gives
the output shift. The output is read four points a cycle in natural order,
rounded to 16 bits and queued in an 8-entry FIFO, from which out_beat is
driven.

Flow control between the stages is by credit. A stage issues a read only
when the next stage's buffer is sure to have room for the word (or, for the
last stage, the whole transform) and a free transform record, counting the
words already in its own pipeline. The datapath therefore never stalls, and
out_ready reaches back only through the credits. Both free counts of a
stage are registered. A record that is freed is counted one cycle later,
which keeps the stage's record pointer, a signal of large fanout, off the
credit path of the stage before it.

Arithmetic
----------

This section gives every step exactly, so that a model can match the engine
bit for bit. A model written from it matched the engine on every output of
the six NumPy cases, dumped by the testbench with +test=numpy +dump=FILE. That
model is not part of the repository. All values are integers. floor(x / 2^n) is an arithmetic right
shift, and rhe(x, n) for n > 0 is x / 2^n rounded to the nearest integer,
ties to even. For a signed value v, mag(v) is v for v >= 0 and -v - 1 for
v < 0, and bitlen(m) is the position of the highest one plus one (0 for
m = 0). Complex products are formed exactly and rounded once, as written.

Plan
~~~~

N' = N/4 is factored into radices r1 .. r6: as many 4s as divide it, then
a 2 if one is left, then its 3s, then its 5s, and radix 1 for the stages
left over. Stage s has stride Ts = N' / rs and Ps = r1 x ... x r(s-1)
groups before it (P1 = 1).

Stages
~~~~~~

Each stage holds its transform as N' words of four complex 22-bit values,
together with an exponent e. The input beat m gives word m, each 16-bit part
sign-extended, and e = 0.

1. Shift. Over every component v of the transform's words,
   M = OR of mag(v). The shift is sh = 0 for radix 1 or when every component
   is zero, and otherwise sh = 21 - G - bitlen(M), with G = 2 for radix 2
   and G = 3 for radix 3, 4 and 5. Every component becomes v 2^sh for
   sh >= 0 and rhe(v, -sh) for sh < 0, and e becomes e - sh.
2. Butterfly. For c = 0 .. Ts-1, the group is xj = word c + j Ts,
   j = 0 .. rs-1. Let base_k = x0 + (-1)^k x(r/2) for r = 2 and 4 and x0
   otherwise, s1 = x1 + x(r-1) and d1 = x1 - x(r-1) for r >= 3, and
   s2 = x2 + x3 and d2 = x2 - x3 for r = 5 (zero where not defined). For
   output k = 0 .. r-1, with Cp = round(65,536 cos(2 pi p k / r)) and
   Sp = round(65,536 sin(2 pi p k / r)) for the pairs p = 1, 2 that the radix
   has (zero otherwise), negated for the forward transform,

   - A = C1 s1 + C2 s2 and B = S1 d1 + S2 d2, per real and imaginary part,
   - Xk.re = floor((base_k.re 2^16 + 2^15 + A.re - B.im) / 2^16),
   - Xk.im = floor((base_k.im 2^16 + 2^15 + A.im + B.re) / 2^16).

   round() rounds half to even, as in Python, and only ever sees exact
   halves at multiples of 1/2.
3. Rotation. Output k of group c is rotated by the twiddle w of the angle
   n k / (N' / Ps) turns, n = floor(c / Ps), with the rule below:
   Y.re = floor((X.re w.re - X.im w.im + 2^15) / 2^16) and
   Y.im = floor((X.re w.im + X.im w.re + 2^15) / 2^16).
4. Order. The stage's output words are in the order c = 0 .. Ts-1, and
   within c, k = 0 .. rs-1. They are the next stage's words 0 .. N'-1.

After stage 6, output word m holds frequency q of the word DFT, where
m = k6 + r6 (k5 + r5 (k4 + ... + r2 k1)) and q = k1 + r1 (k2 + r2 (k3 + ...)),
each ks in 0 .. rs-1.

Twiddle rule
~~~~~~~~~~~~

An angle of t/D turns, D dividing 93,312,000, has residues
a = x (729 x 125)^-1 mod 1,024, b = x (1,024 x 125)^-1 mod 729 and
c = x (1,024 x 729)^-1 mod 125 with x = t (93,312,000 / D), so that
a/1,024 + b/729 + c/125 is the angle. With the tables
T1024(a) = (round(65,536 cos(2 pi a / 1,024)), round(65,536 sin(2 pi a / 1,024)))
and T729(b) and T125(c) made the same way,

- P.re = floor((T1024.re T729.re - T1024.im T729.im + 2^15) / 2^16),
- P.im = floor((T1024.re T729.im + T1024.im T729.re + 2^15) / 2^16),
- w.re = floor((P.re T125.re - P.im T125.im + 2^15) / 2^16),
- w.im = floor((P.re T125.im + P.im T125.re + 2^15) / 2^16),

and w.im is negated for the forward transform. rtl/tce_dft_rom_pkg.sv holds
the tables in folded form (quarter wave for 1,024, half circle for 729 and
125), which gives the same values. The tables of 1,024 and 729 are held in
rows of 128 entries and the plan in one table per field and stage, so that
no ROM that synthesis builds from them is over 4,096 bits.

Lane stage and output
~~~~~~~~~~~~~~~~~~~~~

For output word m of stage 6 with frequency q and lanes Y0 .. Y3, lane l of
1 .. 3 is rotated by the twiddle of the angle l q / N turns with the rotation
formula of step 3, kept at 23 bits (Z1 .. Z3), and Z0 = Y0. Then
a = Z0 + Z2, b = Z0 - Z2, c = Z1 + Z3 and d = Z1 - Z3, and

- X[q] = a + c and X[q + 2 N'] = a - c,
- forward: X[q + N'] = (b.re + d.im, b.im - d.re) and
  X[q + 3 N'] = (b.re - d.im, b.im + d.re),
- inverse: X[q + N'] = (b.re - d.im, b.im + d.re) and
  X[q + 3 N'] = (b.re + d.im, b.im - d.re).

Over all N outputs, M = OR of mag(v) of every component. The output shift is
sh = 15 - bitlen(M), or 0 when every component is zero. Each component leaves
as v 2^sh for sh >= 0 and rhe(v, -sh) for sh < 0, limited to -32,768 and
32,767, and exp = e - sh.

Scaling and accuracy
--------------------

Scaling is block floating point at every stage, with the exponent carried
with the transform. Each radix stage shifts the transform so that its
largest component has the guard bits of step 2 above, which keeps every
butterfly and rotation free of overflow: a radix-r output with rotation is
at most r sqrt(2) times the largest input component, 7.1 for radix 5. The
lane stage keeps three more bits (25 bits) for the same reason, and the
output shift brings the largest component into 15 bits. Every right shift
rounds half to even, because ties are common after a shift of one bit and
rounding them up would bias every word of a transform and add up in one
output bin. Products round half up, where ties are rare.

The error is measured against a double-precision transform of the same
input, per real component, in units of the output LSB (2^exp). The bound
that the testbench checks on every transform is:

.. list-table:: Accuracy bound
   :header-rows: 1

   * - Measure
     - Bound
     - Worst measured (dft_seed1 to dft_seed3, three more seeds, a sweep of 2,000 transforms)
   * - RMS error over the 2N components of a transform
     - 0.5 LSB
     - 0.39 LSB
   * - Largest error of any component
     - 2.0 LSB
     - 1.44 LSB

Output rounding alone contributes about 0.29 LSB RMS. A positive output that
rounds up to 32,768 is held at 32,767, which is within the bound.

Resources
---------

.. list-table:: Products per engine
   :header-rows: 1

   * - Where
     - Count
     - Size
   * - Stage twiddle rotation, stages 1 to 5 x 4 lanes x 3, each split in two
     - 60 + 60
     - 18 x 18 and 18 x 6
   * - Lane rotation, 3 lanes x 3, each split in two
     - 9 + 9
     - 18 x 18 and 18 x 6
   * - Twiddle generators, 8 x 6
     - 48
     - 18 x 18
   * - Butterflies, constants in shifts and adds, per lane and part
     - C3 in every stage, CA, CU, CV and CW in stages 2 to 5
     - up to 22 bits by 17
   * - Total products between signals
     - 186
     -

Every product is registered. A constant product adds up to seven shifted
copies of its operand in one cycle, and every other adder stage adds at most
three operands of up to 41 bits and a rounding constant. The elaboration
check of syn/elab.tcl run with ELAB_TOP=tce_dft finds no latch, loop,
undriven or multiply driven net and counts 186 $mul cells. make elab reads
the engines as part of tce_top, through tce_fsmooth. Four engines hold 744
products.

.. list-table:: Memories per engine
   :header-rows: 1

   * - Memory
     - Organization
     - Bits
   * - Stage buffers, 6 x tce_ram_1r1w
     - 1,600 words x 176 bits (four complex 22-bit points)
     - 1,689,600
   * - Reorder memory, 16 x tce_ram_1r1w
     - 576 rows x 50 bits (one complex 25-bit point)
     - 460,800
   * - Output FIFO, flops
     - 8 x 154 bits
     - 1,232
   * - Transform records, flops
     - 7 x 16 records
     - about 11,000

One engine holds about 2.15 Mbit of RAM, four engines about 8.6 Mbit. The
constant tables (plan and the three twiddle circles) are logic, about 20 kbit
of table a twiddle generator.

Verification
------------

The testbench tb_dft in dv/unit/dft is class-based. A generator makes
transforms, a scoreboard checks each output transform against a
double-precision model, and a driver and a monitor run the ports with random
input gaps and output stalls. The model's mixed-radix FFT is checked against
its own direct DFT up to N = 720 at the start of each run. NumPy supplies a
second, independent reference: dv/unit/dft/make_cases.py (fixed seeds) writes
dv/tests/cases/dft_numpy.txt with inputs and numpy.fft outputs for N = 12, 60,
180 and 384, and every run checks them.

.. list-table:: Phases of each run
   :header-rows: 1

   * - Phase
     - What it checks
   * - model
     - the model's FFT against its direct DFT
   * - sizes
     - every supported size in both directions, random full-range input,
       10% input gaps and 20% output stalls
   * - fullscale
     - constant +32,767 and -32,768, alternating signs, a full-scale tone, a
       tone in lanes 0 and 2 only that the lane stage adds in phase, an
       impulse, all zeros and small inputs (1 to 64) at N = 12, 24, 36, 60,
       1,536, 2,916, 3,000 and 3,072, both directions, back to back
   * - numpy
     - the NumPy cases
   * - unsupported
     - ten unsupported sizes of 1 to 6 beats between supported transforms
   * - backpressure
     - 40 random transforms with half the output cycles stalled
   * - stream
     - the rate of N = 12 and N = 3,072 back to back, checked against 3.99
       points a cycle, and of 60 random transforms
   * - gap
     - 80 mixed transforms back to back against the output and input gaps
       above
   * - latency
     - the latency of N = 12, 384 and 3,072
   * - reset
     - reset in mid-input and in mid-output, each followed by a transform
       presented in the first cycle after reset

Every phase checks the tag, first, last, the beat count, the unsupported
flag, the accuracy bound, that the exponent is tight (largest mantissa at
least 16,384) and that an all-zero input gives zeros with exp = 0. The
engine's assertions check the input and output hold rules, the beat count
against in_beat.last, buffer and record bounds, the credits and the
serializer spacing.

.. list-table:: Runs
   :header-rows: 1

   * - Run
     - Seeds
     - Result
   * - dft_seed1, dft_seed2, dft_seed3 (make test)
     - +seed=1, +seed=2, +seed=3
     - pass, about 15 s each

A longer random sweep is not part of make test. Build the test with
python3 scripts/regress.py dft_seed1, then run
build/dft/obj/Vtb_dft +verilator+rand+reset+2 +test=sweep +count=2000 +seed=N.
It runs random sizes and directions with input gaps and output stalls in
groups of 50.

The whole engine meets 2,712 ps at the slow corner with +375.8 ps
(803,418 cells and 314 macros, doc/synthesis.rst gives the run). Its
worst path runs from the record read count of the last radix stage to that
stage's own buffer read address.
