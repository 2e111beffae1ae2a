Primitives
==========

Every unit builds its queues, memories, error correction and reset release
from the seven primitives on this page. They are written once, tested on their
own in dv/unit/prims, and hold the PDK-specific parts of the design (the RAM
macros) in one place, so you never instantiate a macro or write a memory array
over 4,096 bits in a unit.

All clocked primitives run on clk. The stream primitives take the active-low
asynchronous reset rst_n, and the RAMs have no reset at all.

tce_fifo
--------

A synchronous FIFO of DEPTH entries of type T, with one push and one pop a
cycle at full throughput.

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Direction
     - Width or type
     - Function
   * - T
     - parameter
     - type, default logic [7:0]
     - entry type
   * - DEPTH
     - parameter
     - int unsigned, default 4
     - number of entries
   * - flush
     - in
     - 1
     - empties the FIFO at the end of the cycle
   * - in_valid, in_ready, in_data
     - in, out, in
     - 1, 1, T
     - push side
   * - out_valid, out_ready, out_data
     - out, in, out
     - 1, 1, T
     - pop side
   * - count
     - out
     - $clog2(DEPTH+1)
     - entries held, including those not yet shown at the output

A push happens when in_valid and in_ready are both high at a rising edge, and a
pop when out_valid and out_ready are. in_ready depends only on the FIFO state
and flush, never on out_ready, so a full FIFO does not accept a push in the
cycle it is popped. No transfer takes place in a flush cycle, because in_ready
and out_valid are held low while flush is high.

in_ready is low while rst_n is asserted and in the first cycle after it is
released, and high from the second cycle on. A producer that presents data in
the first cycle after reset therefore waits one cycle.

The storage is chosen from the size of the array. Up to 4,096 bits
($bits(T) x DEPTH) it is a flop array, and a pushed entry is shown at the
output in the next cycle. Above that it is a tce_ram_1r1w with a two-entry
output stage that is kept filled ahead of the consumer. The output then shows
a pushed entry three cycles after the push, and still sustains one pop a cycle.
count includes the entries in flight to the output stage. The output stage is
a packed array of flops, so that synthesis does not infer a memory from it
for any width of T. The RAM takes its read and write addresses from copies
of the pointers without reset, because a pointer flop with asynchronous
reset has only an inverted output in ASAP7 and could not drive the address
pins of a wide RAM within the cycle. The copies are loaded in the first
cycle after reset, before the first push or read.

tce_skid
--------

A two-entry skid buffer that breaks the timing path of a valid/ready stream in
both directions. out_valid, out_data and in_ready all come straight from flops.
An input accepted at one edge is shown at the output after that edge, and the
buffer passes one transfer a cycle when the consumer is always ready. When the
consumer stalls, the buffer takes one more entry and then drops in_ready.

Like tce_fifo, the buffer holds in_ready low during reset and in the first
cycle after it.

RAM wrappers
------------

tce_ram_sp (clk, en, we, addr, wdata, rdata) is a one-port RAM, and
tce_ram_1r1w (clk, wr_en, wr_addr, wr_data, rd_en, rd_addr, rd_data) has one
write port and one read port. Both take WIDTH and DEPTH parameters and have a
read latency of one cycle. The address width is $clog2(DEPTH).

Read data is defined only in the cycle after a read (en high with we low, or
rd_en high). In every other cycle, including the cycle after a write on
tce_ram_sp, it is undefined, and the simulation model loads X there. Under
Verilator with --x-assign unique this becomes random data, so you will see a
consumer that samples read data late fail in simulation. You must register the
read data yourself if you need it for longer.

On tce_ram_1r1w, a read of the address written in the same cycle returns the
old word. This holds in the simulation model, in the flop view and in the macro
view.

The memory content is not reset. In simulation it starts random (Verilator
--x-initial unique with +verilator+rand+reset+2), so a unit must never read a
word it has not written.

Synthesis view
^^^^^^^^^^^^^^

Under SYNTHESIS, an array of up to 4,096 bits is built from flops. A larger
array is tiled from ASAP7 macros by tce_ram_sp_macro or tce_ram_1r1w_macro. The
tiling helper picks the macro that covers WIDTH x DEPTH with the least total
macro area, builds a grid of rows (by address) and columns (by data bit), and
selects the read row with a register. The last column is padded with zeros.
tce_ram_sp_tile and tce_ram_1r1w_tile map one tile onto the named macro.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros considered (depth x width)
     - Ports
   * - tce_ram_sp
     - fakeram7_2048x39, fakeram7_256x256, fakeram7_256x32, fakeram7_256x34,
       fakeram7_128x64, fakeram7_64x256
     - one port (clk, ce_in, we_in, addr_in, wd_in, rd_out), no write mask
   * - tce_ram_1r1w
     - fakeregfile_128x64, fakeregfile_64x64, fakeregfile_32x46
     - one read and one write port, write mask tied high

The pin names and enables (active high) follow the macros' Liberty and LEF
views. The register-file Liberty view states no read and write collision
behavior, so the wrapper assumes that a same-address read returns the old
word, which is what its simulation model does.

rtl/macros holds hand-written simulation models of these macros, used by the
primitive tests to run the tiled views. They are not part of the design file
lists. make elab reads the PDK's Liberty views of the macros as black boxes
instead.

tce_secded_enc and tce_secded_dec
---------------------------------

The sample ring protects each 32-bit sample with a (39,32) single-error
correcting, double-error detecting code. Both modules are combinational.

The code word holds the data in bits 31 to 0 and the seven check bits in bits
38 to 32. Check bit j is the XOR of the data bits whose column below contains
j. The check bits themselves have the unit columns of the identity. Every data
column has weight three, and the columns are the 7-bit values of weight three
in ascending order with 0x07, 0x38 and 0x43 left out.

=====  ==========  ======  =====  ==========  ======  =====  ==========  ======  =====  ==========  ======
Data   Check bits  Column  Data   Check bits  Column  Data   Check bits  Column  Data   Check bits  Column
=====  ==========  ======  =====  ==========  ======  =====  ==========  ======  =====  ==========  ======
0      0, 1, 3     0x0B    8      2, 3, 4     0x1C    16     1, 4, 5     0x32    24     1, 4, 6     0x52
1      0, 2, 3     0x0D    9      0, 1, 5     0x23    17     2, 4, 5     0x34    25     2, 4, 6     0x54
2      1, 2, 3     0x0E    10     0, 2, 5     0x25    18     0, 2, 6     0x45    26     3, 4, 6     0x58
3      0, 1, 4     0x13    11     1, 2, 5     0x26    19     1, 2, 6     0x46    27     0, 5, 6     0x61
4      0, 2, 4     0x15    12     0, 3, 5     0x29    20     0, 3, 6     0x49    28     1, 5, 6     0x62
5      1, 2, 4     0x16    13     1, 3, 5     0x2A    21     1, 3, 6     0x4A    29     2, 5, 6     0x64
6      0, 3, 4     0x19    14     2, 3, 5     0x2C    22     2, 3, 6     0x4C    30     3, 5, 6     0x68
7      1, 3, 4     0x1A    15     0, 4, 5     0x31    23     0, 4, 6     0x51    31     4, 5, 6     0x70
=====  ==========  ======  =====  ==========  ======  =====  ==========  ======  =====  ==========  ======

The decoder recomputes the check bits and XORs them with the received ones to
form the syndrome. Its outputs follow from the syndrome alone.

.. list-table::
   :header-rows: 1

   * - Syndrome
     - data
     - corrected
     - uncorrectable
   * - zero
     - received data
     - 0
     - 0
   * - equal to the column of data bit i
     - received data with bit i inverted
     - 1
     - 0
   * - weight one (a check bit in error)
     - received data
     - 1
     - 0
   * - any other value
     - received data
     - 0
     - 1

Every single-bit error is corrected and every double-bit error is flagged as
uncorrectable, because a double error always leaves a syndrome of even, nonzero
weight. Errors of three or more bits may be miscorrected.

tce_reset_sync
--------------

tce_reset_sync (clk, rst_n, rst_sync_n) asserts rst_sync_n as soon as rst_n is
asserted and releases it on the second rising edge of clk after rst_n is
released. It is the only place where the external reset meets the clock, and
tce_top drives every unit's reset from its output.

Assertions
----------

Each primitive ends with concurrent assertions on its own state, which run in
every simulation of the design.

.. list-table::
   :header-rows: 1

   * - Primitive
     - Property
   * - tce_fifo
     - count never exceeds DEPTH, no push when full, no output when empty, flush
       leaves it empty, and an output held by the consumer keeps its value
   * - tce_fifo, RAM storage
     - the output stage and the read in flight never exceed two entries, and
       count is the sum of the RAM, stage and in-flight entries
   * - tce_skid
     - the skid entry is only used behind a full output, an output held by the
       consumer keeps its value, and in_ready tracks the skid entry
   * - tce_ram_sp, tce_ram_1r1w
     - every address used is below DEPTH
   * - tce_secded_dec
     - at most one data bit is corrected, and corrected and uncorrectable are
       never high together
   * - tce_reset_sync
     - rst_sync_n is low during reset and rises only after two edges with
       rst_n high

Verification
------------

The testbench tb_prims in dv/unit/prims checks every primitive against a model
written from this page. Each run starts from random state with a fixed seed.

.. list-table::
   :header-rows: 1

   * - Run
     - What it checks
   * - prims_fifo
     - tce_fifo with 16 x 5 and 8 x 1 flop storage and 72 x 100 RAM storage,
       20,000 cycles of random traffic in phases of different load, random
       flushes and five resets in mid-traffic with a push in the first cycle
       after each. It compares data, count, in_ready and out_valid with a
       queue model, and the push-to-output latency (one or three cycles).
   * - prims_skid
     - tce_skid with 33-bit data under the same traffic and resets, against a
       two-entry queue model
   * - prims_ram
     - tce_ram_sp at 300 x 40, 3,000 x 100, 2,048 x 39 and 100 x 256, and
       tce_ram_1r1w at 200 x 70, 32 x 46 and 64 x 64, each in the behavioral
       and the macro view side by side against a memory model, with
       same-address read and write collisions on tce_ram_1r1w
   * - prims_secded
     - every single-bit and double-bit error on 300 words (all zeros, all ones,
       two alternating patterns and random words), 234,000 error cases, with
       the encoder checked against the matrix above
   * - prims_reset
     - 200 assertions and releases of rst_n at random points in the cycle

All five runs pass with make test.

The decoder was also synthesized between two registers with Yosys and abc onto
the ASAP7 RVT cells and timed with OpenSTA at the slow corner without wire
load. Its longest path is about 600 ps against the 2,712 ps clock, so it can
sit in the same stage as the RAM read. No gate-level simulation or formal proof
of the primitives has been made.
