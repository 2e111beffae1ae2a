tce_dma
=======

tce_dma is the block's AXI4 master. It serves three read clients and two
write clients, turns each client request into INCR bursts on m_axi, retries
bursts that fail, and hands the results back to each client in request order.
Every burst is held in an on-chip buffer slot for its whole life, so a
failed burst can be retried without the client seeing it, and one client's
slow or failing traffic never blocks another client.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Function
   * - m_axi_req, m_axi_rsp
     - out, in
     - axi_req_t, axi_rsp_t
     - AXI4 master, 128-bit data
   * - ctrl
     - in
     - tce_ctrl_t
     - only retry_limit is used
   * - rd_req_valid, rd_req_ready, rd_req
     - in, out, in
     - per read client, dma_req_t
     - read requests
   * - rd_rsp_valid, rd_rsp_ready, rd_rsp
     - out, in, out
     - per read client, dma_rd_rsp_t
     - read data beats
   * - wr_req_valid, wr_req_ready, wr_req
     - in, out, in
     - per write client, dma_req_t
     - write requests
   * - wr_data_valid, wr_data_ready, wr_data
     - in, out, in
     - per write client, dma_wr_data_t
     - write data beats
   * - wr_rsp_valid, wr_rsp_ready, wr_rsp
     - out, in, out
     - per write client, dma_wr_rsp_t
     - one response per write request
   * - quiesce
     - in
     - 1
     - stop issuing bursts (soft reset)
   * - idle
     - out
     - 1
     - nothing outstanding or waiting on m_axi
   * - busy
     - out
     - NUM_CTX
     - always low
   * - error_event
     - out
     - 1
     - one pulse per burst that failed for good

Read clients are DMA_RD_DESC (0), DMA_RD_PILOT (1) and DMA_RD_BANK (2).
Write clients are DMA_WR_RECORD (0) and DMA_WR_REPORT (1). Every client
channel is a valid/ready stream whose payload must stay stable while valid is
high and ready is low. The DMA holds its own outputs to the same rule.

The DMA does not know contexts. busy is tied low, and each client keeps its
own busy bit high while it has a request outstanding.

Requests
--------

A request gives a byte address, a beat count and a tag. The address must be
16-byte aligned, and bits 3:0 are ignored. The beat count must be 1 to 1,023,
and a request of zero beats is not allowed (an assertion fires). Each client
channel holds one request at a time. A new request is accepted once the
previous one of that client has been split into bursts, and never while
quiesce is high.

A request of n beats at address a is split into bursts in address order. Each
burst has length

.. code-block:: text

   len = min(remaining, 16, 256 - a[11:4])

where remaining is the number of beats of the request not yet placed in a
burst and a is the burst's start address. The next burst starts at
a + 16 len. A burst therefore never crosses a 4 KB boundary. Every burst uses
AWSIZE and ARSIZE 4 (16 bytes), INCR, AxCACHE 0010, AxPROT 000 and AxLEN =
len - 1. The AXI ID is the client index: reads use IDs 0 to 2 and writes IDs 0
and 1.

Buffer slots
------------

Each read client owns four slots of 16 beats, and each write client owns two.
A burst occupies one slot, whatever its length, from the moment it is formed
until its client has taken its data (reads) or its request has been answered
(writes). Slots of a client are used and freed in a circle, so its bursts
complete towards the client in the order in which they were formed. The read
slots share one 192 x 128 tce_ram_1r1w. Each write client has its own
32 x 128 tce_ram_1r1w.

A slot moves through these states:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - free
     - not in use
   * - fill
     - write only: the client's data beats are being written into it
   * - issue
     - waiting for its address handshake, either new or for a retry
   * - flight
     - address issued, response not yet complete
   * - done
     - finished, good or failed, waiting to be handed to the client

Arbitration
-----------

Read addresses are arbitrated round robin among the clients that have a slot
in the issue state. Within a client the first such slot in circle order from
the oldest is issued. Write addresses use strict priority: DMA_WR_RECORD
always wins over DMA_WR_REPORT. The address channels each have one output
register, so one new address can be offered a cycle on each of AR and AW.

An AW is only issued once all data of its burst is in the slot. The W beats
then follow AW order at up to one beat a cycle, with WSTRB all ones and WLAST
on the last beat of the burst. A slow write client therefore never holds the
W channel, and an issued burst never lacks data. Up to four issued write
bursts may wait for their W beats.

Read responses
--------------

RREADY is always high, because a read burst is only issued into a slot that is
already reserved. An R beat with ID c belongs to the oldest read burst of
client c in the flight state, and its beats are written to consecutive beats
of that slot. A burst fails when any of its beats has RRESP SLVERR or DECERR.
EXOKAY counts as OKAY.

When the last beat of a burst arrives:

* a good burst goes to done;
* a failed burst with fewer retries so far than ctrl.retry_limit goes back to
  issue, with the same address and length, and its retry count is increased;
* otherwise the burst goes to done with its error flag set and error_event is
  pulsed.

The data of a burst is only passed on once the whole burst has arrived
without error, so a beat of a failed attempt is never passed on as good.

Each client's oldest slot is read out once it is done, one beat at a time.
The buffer RAM has one read port, shared round robin among the clients whose
oldest slot is done and whose output queue has room. Each client has a
four-entry output queue, so a client that holds rd_rsp_ready low only stalls
itself. A returned beat carries the request's tag, last on the final beat of
the request, and error when its burst failed. The data of a failed beat is
zero. A client always gets exactly the beat count of its request, in address
order.

Write responses
---------------

A B response with ID c belongs to the oldest write burst of client c in the
flight state. SLVERR and DECERR fail the burst, and a failed burst is retried
from its slot exactly as a read burst is. When the oldest slot of a client is
done, it is freed. When it is the last burst of its request, one response is
sent with the request's tag, and error is set if any burst of the request
failed for good. Responses come in request order.

Error events
------------

error_event pulses once for every burst that ends failed after a bus error,
whether it failed after the retry limit or its retry was stopped by quiesce.
Several bursts can fail in one cycle, so failures are counted and the pulses
are sent one a cycle from that count.

Quiesce
-------

While quiesce is high the DMA accepts no request and issues no new burst and
no retry. An address that already sits in the AR or AW output register stays
valid until it is accepted, as AXI requires. Bursts already issued complete
normally and their responses are absorbed. A burst in the issue state is set
to done with its error flag instead of being issued. Requests that are already
accepted keep being split into bursts, and their bursts end failed without
bus traffic. A write request keeps taking its data beats, which are
discarded. Every accepted request therefore still completes towards its client,
with error set, so no client is left waiting. Because writes are only issued
with their data complete, no burst is ever sent with WSTRB low.

idle is high when AR and AW valid are low, no slot is in the issue or flight
state and no W beat is waiting. Once quiesce is high and idle has risen, idle
stays high and m_axi stays quiet until quiesce falls. Client responses that
are still buffered are delivered after that and do not hold idle.

Reset
-----

rst_n clears every slot, pointer and output register. AR, AW and W valid, and
every client response valid, are low during reset. Request ready is low
during reset and in the first cycle after it, so a request offered in the
first cycle after reset is accepted in the second. Resetting the DMA while its AXI peer has
transactions open is not supported (see doc/interface.rst).

Latency
-------

With no back-pressure, the first beat of a good read burst is offered to the
client four cycles after the burst's last R beat. A write burst's AW is
offered two cycles after its last data beat is accepted, and its first W beat
two cycles after that. These figures are a guide and are not checked by the
testbench.

Verification
------------

The testbench in dv/unit/dma drives every client with random requests (1 to
200 beats, many of them starting just below a 4 KB boundary) against an AXI4
slave model with random ready, random latency, reordering between IDs and
planned SLVERR and DECERR responses. The plan fixes, for each burst address,
how many attempts fail, so the testbench knows which bursts must fail for
good. It checks every read beat (data, tag, last, error), every write against
the slave memory, the burst rules (length, size, 4 KB, WLAST, WSTRB) and the
count of error_event pulses. Assertions in the RTL check that AR, AW and W
stay stable until accepted.

.. list-table::
   :header-rows: 1

   * - Run
     - What it stresses
   * - dma_random
     - retry limit 2, 10% of bursts planned to fail
   * - dma_no_retry
     - retry limit 0, 20% failing
   * - dma_many_retries
     - retry limit 5, 30% failing
   * - dma_backpressure
     - bus ready 20% of cycles, client ready 15%
   * - dma_quiesce
     - repeated quiesce in mid-burst, idle checked and the bus checked quiet
   * - dma_reset
     - three resets in mid-traffic, a request in the first cycle after each
   * - dma_reset_quiesce
     - both together

In the quiesce and reset runs the testbench only requires that a burst
planned to fail is never passed as good, because quiesce may stop a retry
that would have succeeded.
