===========================
Loimaa-MC microarchitecture
===========================

This guide describes how the units of the controller divide the work and what
passes between them. What is seen at the ports and registers is specified in
the interface specification, which decides wherever the two differ. Shared
types are in ``rtl/lmc_pkg.sv`` and every wire between units is declared in
``rtl/lmc_top.sv``. Signal names follow ``source_destination_meaning``, and
``_all_`` marks a signal that several units read.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``lmc_axi_host``
     - AXI4 slave. Splits bursts into 64-byte accesses, checks the capacity,
       holds early W beats, answers B once every access of a burst is queued,
       owns the 64-line read data buffer and returns R data in per-ID order
   * - ``lmc_addr_map``
     - The single request pipeline stage: input arbitration, per-bit address
       map, 32-entry sparing lookup and the live-copy window
   * - ``lmc_cmd_queue``
     - 64 read and 64 write entries, write data buffer, ordering checks,
       merging, forwarding and fill reads, age matrices and row-state tracking
   * - ``lmc_scheduler``
     - Picks up to two row commands and one column command a cycle from the
       queue view, the readiness vectors and the maintenance requests
   * - ``lmc_bank_timing``
     - Bank state and every DRAM timing of the active set, as registered
       readiness vectors
   * - ``lmc_slot_engine``
     - Frame counter, burst placement and turnaround admission, write beat
       serialization with ECC encode, read beat capture by calendar, decode
       and completion routing
   * - ``lmc_refresh_power``
     - Per-bank and all-bank refresh with debt accounting, power-down and
       self-refresh requests
   * - ``lmc_scrub``
     - Patrol scrub reads and corrected write-backs
   * - ``lmc_reconfig_seq``
     - Shadow commit at safe points, timing-set and rate switch, live row
       sparing copy engine
   * - ``lmc_phy_if``
     - PHY boundary, read capture register, initialization and training
   * - ``lmc_regs``, ``lmc_apb_cdc``
     - Registers, counters, error log and interrupts, and the APB crossing

Cycle conventions
=================

A command is issued in cycle ``k`` when it is on ``sched_all_cmd`` during that
cycle. ``sched_all_cmd`` is the scheduler's output register and the PHY
command pins are driven straight from it, so it doubles as the boundary
register. Row port 0 serves even layers, the merged rank and every
channel-wide command, and row port 1 odd layers. ``col_src`` and
``col_entry`` name the queue entry behind a column command and never reach the
PHY.

The readiness vectors of the bank engine and the slot engine are registered.
The value seen in cycle ``k`` tells whether a command issued in cycle ``k+1``
would be legal, counting every command issued up to cycle ``k-1``. The
scheduler picks in cycle ``k`` and issues in ``k+1``, so it masks its
candidates against the command in its own output register. Bank vectors are
indexed by ``{layer, bank}``, and the merged organization uses layer index 0.

Request path
============

The host port allocates a read tag, which is also the read data buffer line,
for every read access. Tags return with ``LMC_RET_HOST`` on the completion and
forward buses. Accesses beyond the configured capacity never enter the
pipeline.

The address map stage arbitrates host reads, host writes, scrub and copy
requests into one output register. The order of its handshakes with the queue
is the memory order. ``queue_map_ready`` is registered and does not depend on
the request. Copy requests have a path around a stalled sparing stage.

The queue presents one ``lmc_sched_ent_t`` per entry. ``valid`` means the
entry may be scheduled now, ``fill`` marks a write entry whose next column
command is a fill read, and ``row_state`` compares the entry's row with its
bank's open row. An entry enqueued in cycle ``k`` is shown in the view in
cycle ``k`` only when the other queue held no entry in cycle ``k-1`` and no
mirror half is pending. A write must also have an empty read queue and strobe
whole words. This is the idle fast path. Otherwise the entry appears in cycle
``k+1``. A mirror half hides every write entry in its enqueue cycle.

The scheduler keeps a registered copy of each entry's bank index and valid
bit and looks readiness up through it, so an entry becomes a candidate in its
second cycle in the view. A lone valid entry is a column candidate in its
first cycle, on the readiness of that cycle, which keeps the fast path. The
scheduler's column pick is given to the queue in the cycle it is made, and
closes the entry to merging. New entries take a committed ``AGE_CAP`` one cycle
after the commit.

Data path
=========

For a write issued in cycle ``k`` the queue drives ``queue_slot_wline`` in
cycle ``k+1`` and the slot engine places beat ``i`` in the burst's slots from
cycle ``k+WL``. For a read or fill issued in cycle ``k`` the queue drives the
return tag in cycle ``k+1``. The PHY interface registers the read lanes, and
the slot engine drives ``slot_all_cpl`` combinationally in the cycle the last
beat of a burst sits in that register, so decode adds no cycle. Each consumer
takes completions of its own tag kind.

``queue_all_fwd`` carries reads answered without DRAM: forwards from the write
queue and scrub reads dropped because a write holds their line. Host forwards
wait for ``host_queue_fwd_ready``; the other kinds are taken at once.

Maintenance
===========

The power unit, the sequencer and the initialization sequencer each have a
channel-wide command port into the scheduler, in that order of rising
priority, and a quiesce input. While any quiesce input is high the scheduler
opens no row, lets issued bursts finish, closes every bank and then raises
``sched_all_quiesced``. Refresh requests come one per layer, or one for the
merged rank, and a forced request blocks new activates to its bank.
