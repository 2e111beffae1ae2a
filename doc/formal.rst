Formal proofs
=============

The formal proofs cover what random simulation reaches least often: symbol
reassembly in tce_ingress, the order in which tce_job loads and releases
contexts, and how fast a flush reaches the units. Each proof is a small
harness in formal/ that instantiates one unit, models its neighbours with
assumptions and states the properties as concurrent assertions. SymbiYosys
runs them with the slang front end of Yosys. The same harness files are
compiled by Verilator in dv/unit/formal_sva, where random stimulus that obeys
the assumptions drives them, so every property also runs as concurrent SVA.

Running
-------

``make formal`` runs every task in the list ``FORMAL_TASKS`` of the Makefile,
two at a time (``FORMAL_JOBS``), and prints ``PASS formal_<file>_<task>`` or
``FAIL formal_<file>_<task>`` for each as it ends, then a line with the counts
and the run time. The list starts with the longest task (ingress writes), so
the other six run beside it and the target takes about as long as that task
alone. A task fails when its assertion fails, when a cover statement is not
reached, when the tools report an error, and when it runs out of time. Work
directories and logs go to build/formal/.

You need SymbiYosys, Yosys with read_slang, yices and the ABC engines on
PATH. To run one task by hand, name the file and the task::

    cd formal && sby -f --prefix ../build/formal/ingress ingress.sby writes

The Verilator run of the same properties is part of ``make test`` (runs
``formal_sva_seed1``, ``formal_sva_seed2`` and ``formal_sva_flush_at_tick``).

Harnesses
---------

The Yosys front end proves a clocked ``assert property`` of one Boolean
expression with ``disable iff``, and it rejects ``$stable`` and ``$onehot0``.
The harnesses therefore keep their own registered copies of earlier values and
write every property as one expression, with no implication. The RTL is read with
``SYNTHESIS`` defined, which leaves the units' own assertions out of the
proof, and with ``FORMAL`` defined, which forces a reset in the first cycle
and removes sample data from the ingress proof. Registers without a reset
start from any value, so the proofs do not rely on initial values.

.. list-table::
   :header-rows: 1

   * - File
     - Unit and size
     - Abstractions
   * - formal/tce_ingress_formal.sv
     - tce_ingress with 2 antennas, 52 PRB and a 4-symbol ring, carrier of
       1 to 52 PRB, symbol period and late margin below 256 cycles
     - Contexts hold constant jobs without users, so no pilot is late and no
       beat is idle. A flush may clear loaded. Ring releases come only for
       symbols whose event has gone by. rec_ready is never low for two
       cycles in a row. Slot ticks are at least ``TICK_GAP`` cycles apart.
   * - formal/tce_job_formal.sv
     - tce_job with its register file, pilot fetch and record queue
     - formal/tce_job_check_stub.sv replaces the descriptor check. It takes
       one job at a time at ``start`` and later commits it, with the
       descriptor address as its job identifier and two users, or rejects
       it. Register writes present address and data together. Doorbells are
       a rising low word followed by a zero high word. Pilot completions
       come only for reads in flight.
   * - formal/tce_finterp_formal.sv
     - tce_finterp without LMMSE banks and with MEAS_SUPPORT 0, which is
       its linear and averaging paths; the LMMSE path and the selection
       are not in this proof
     - Every multiplier and both stream state RAM outputs are cut points, so
       the proof holds for any arithmetic result and any stored state. A
       stalled estimate is held unless its context is flushed.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ready_out_of_reset_a
     - s_axis_iq_tready is high in every cycle out of reset
   * - beat_accounted_a, beat_not_twice_a
     - every accepted beat gives, two cycles later, exactly one ring write
       or one dropped count
   * - write_only_stored_a
     - a ring write carries a beat that the harness's own model of the
       symbol checks stores: the slot is bound to a context that has not been
       flushed, the slot field equals the timer slot, the symbol is 13 or
       below and not below the next expected one, the beat is inside the
       expected count, its group is in place and it is not late
   * - write_position_a
     - the subcarrier of a ring write is the model's beat index
   * - write_kept_a
     - once a symbol has a beat in the ring, every later beat that the model
       stores is written
   * - event_in_order_a, event_of_open_slot_a
     - symbol events come in symbol order 0 to 13 with slot_end on 13 only,
       for one opened slot at a time, with that slot's number
   * - event_binding_a
     - has_job and ctx of every event match the binding made at the slot's
       tick, and has_job is low once the bound context has been flushed
   * - two_slots_at_most_a
     - at each tick, every event of the slot two ticks back has been sent
   * - slot_emitted_in_bound_a
     - every event of a slot is sent within ``BOUND`` cycles of the tick that
       closes it
   * - event_beats_written_a
     - the beat count of an event with in_ring set equals the ring writes of
       its symbol, and its rslot is the one written
   * - dropped_symbol_unwritten_a
     - a symbol reported as not in the ring, other than late or flushed, had
       no ring write
   * - load_in_order_a, one_load_a_cycle_a
     - contexts load jobs in doorbell order, one at a time, and never the
       same job twice
   * - release_idle_a
     - a context is released only after every unit's busy bit for it has
       been low for two cycles, and with no pilot read of it in flight
   * - watchdog_flush_a
     - a watchdog flush request for a live context reaches ctx_flush in the
       next cycle
   * - abort_flush_a
     - a whole-slot ABORT write reaches ctx_flush of every live context of
       that slot in the cycle its write response is raised
   * - busy_low_after_flush_a
     - tce_finterp lowers busy[c] in the cycle after ctx_flush[c], unless
       an estimate of context c has been accepted since
   * - no_output_after_flush_a, no_output_in_flush_a
     - no channel estimate of a flushed context leaves before a new input of
       it, nor in the flush cycle
   * - busy_after_accept_a
     - busy[c] is high in the cycle after an estimate of context c is
       accepted

Results
-------

The table gives the run of ``make formal`` on the shared build machine,
which was heavily loaded at the time, so the times are upper bounds. The whole
target took 403 s. A bounded proof holds for every input sequence up to its
depth in cycles from reset, counted from the first cycle after reset.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Engine
     - Proof
     - Result
     - Time
   * - finterp prove
     - busy_low_after_flush_a, no_output_after_flush_a,
       no_output_in_flush_a, busy_after_accept_a
     - abc pdr
     - unbounded
     - pass
     - 7 s
   * - finterp cover
     - flush_seen_c
     - smtbmc yices
     - reached at step 9
     - pass
     - 8 s
   * - job bmc
     - load_in_order_a, one_load_a_cycle_a, release_idle_a,
       watchdog_flush_a, abort_flush_a
     - abc bmc3
     - bounded, depth 15
     - pass
     - 17 s
   * - job cover
     - abort_flush_c (step 6), release_c (step 12), second_load_c (step 14)
     - smtbmc yices
     - all reached
     - pass
     - 32 s
   * - ingress writes
     - ready_out_of_reset_a, beat_accounted_a, beat_not_twice_a,
       write_only_stored_a, write_position_a, write_kept_a
     - abc bmc3
     - bounded, depth 16
     - pass
     - 234 s
   * - ingress events
     - event_in_order_a, event_of_open_slot_a, event_binding_a,
       two_slots_at_most_a, slot_emitted_in_bound_a,
       event_beats_written_a, dropped_symbol_unwritten_a, with ticks at
       least 18 cycles apart and a bound of 18 cycles
     - abc bmc3
     - bounded, depth 20
     - pass
     - 149 s
   * - ingress cover
     - ring_write_c (step 5), later_symbol_write_c (step 6)
     - smtbmc yices
     - all reached
     - pass
     - 18 s

The Verilator run of the harnesses (dv/unit/formal_sva, 8 episodes a seed)
checks every property and assumption on about 40 slots of ingress traffic
with missing, short, long, duplicate, late, misplaced and wrong-slot symbols
and random flushes and releases, on 11 to 20 job loads a seed through the
real descriptor check, and on about 10,000 interpolator outputs with over 40
flushes. The run ``formal_sva_flush_at_tick`` adds a flush of the slot two
back at the exact cycle of a tick, the case described below.

The job harness raises each unit_busy bit with a chance of 1 in 8 NUM_BUSY a
cycle and lowers it with 1 in 24, so every busy bit of a context is low at
once in about one cycle of thirteen for any unit count. A context is released
only after all of its busy bits have been low for two cycles. With each bit
toggled evenly, that chance halved with every unit added to the release
condition, and seed 1 fell to 2 loads against its floor of 4 once the
smoothing and report units had joined.

Limits
------

The bounded depths are short next to a slot. The ingress event proof
reaches two ticks, so a fault that needs three slots is out of its reach. One
such fault was found by the harness in simulation instead: a flush of the
context of slot n-2 in the cycle of the tick of slot n marked slot n flushed
in tce_ingress_events, so the whole slot was reported without a job. The run
``formal_sva_flush_at_tick`` reproduces it. It fails on the earlier
tce_ingress_events and passes since the reopened bank is kept clear of that
flush.

The job proof replaces the descriptor check with the stand-in described
above. It proves the order, release and flush logic of tce_job, its register
file and its pilot fetch, and takes the check's own behaviour (one job at a
time, committed into the context it was started for) as given. The real check
runs in the Verilator run only.

The ingress proofs leave users out of the contexts, so the late-pilot abort,
the idle counters and the records of those paths are not proved. The event
proof also replaces the record queue's free count with any value of at least
four, which holds when the record writer keeps up. In the first 29 cycles after
reset, while tce_ingress fills its window table, the model takes the window of
a symbol from that table rather than from SYMBOL_PERIOD and LATE_MARGIN.

The units' own assertions are not part of the proofs, because they use
constructs that the Yosys front end does not take. They run in every
simulation.
