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
     - PHY command boundary, initialization and training
   * - ``lmc_regs``, ``lmc_apb_cdc``
     - Registers, counters, error log and interrupts, and the APB crossing

Cycle conventions
=================

A command is issued in cycle ``k`` when it is on ``sched_all_cmd`` during that
cycle. ``sched_all_cmd`` is the scheduler's issue register and the PHY command
pins are driven straight from it, so it doubles as the boundary register. Row
port 0 serves even layers, the merged rank and every channel-wide command, and
row port 1 odd layers. ``col_src`` and ``col_entry`` name the queue entry
behind a column command and never reach the PHY.

The scheduler has two registered stages. Stage 1 decides in cycle ``k-2``
which entries are row and column candidates and registers that decision with
each entry's priority class and the fields that the command needs. Stage 2
picks in cycle ``k-1`` from the stage-1 register and loads the issue register,
so the command is issued in cycle ``k``. Stage 2 drops every candidate that
the command in the issue register rules out, over every scope in which that
command starts a rule: its bank, its layer for ACT and REFPB and for an
independent column command, its bank group and any read after a write in the
merged rank, and the whole channel for PDE, SRE and MRW.

Stage 2 contains only these steps, in this order:

#. The mask of each registered candidate against the issue register and the
   entry just issued, as compares of registered fields (``lmc_sched_mask``).
   The same compares give, for every bank, whether an ACT or a PRE is held,
   and refresh and the idle close use those vectors.
#. The oldest-first pick. Each of the four classes gets its own age-matrix
   pick over its own candidates, side by side, and the highest class that has
   a candidate is taken afterwards (``lmc_sched_pick``).
#. The choice between the read and the write queue, and between the row ports
   and the column slot, with refresh, idle and maintenance commands
   (``lmc_sched_rows``).
#. An AND-OR of the one-hot grant with the registered fields of the entry
   (bank index, row, column, fill, ACT or PRE, auto-precharge).
#. A final enable from registered holds that stop a whole port or the
   channel: quiesce, a maintenance command waiting, and the power-down flag
   of the bank engine.

Nothing in stage 2 compares the picked entry with other entries. Every policy
that removes an entry from candidacy is decided in stage 1
(``lmc_sched_policy``) for each entry, from the other requests to its bank.
The policy compares the highest class of the hits and of the conflicting
requests of the current direction, and it also uses whether another request
hits the open row, whether any request conflicts with it, the hit-streak
count and whether the open row has served a column command since its ACT. A
new row keeps its hits against a request that outranks them by QoS alone, so
such a request does not throw away an activate. The column hold, the
precharge veto and the hit-limit hold are ANDed into the entry's candidate
bit, and the forced-refresh close and the snapshot rule likewise, so a held
entry is never picked and the next candidate gets the port in the same cycle.
The auto-precharge choice is registered per entry and read through the grant.

Same-bank matrices
------------------

A queued entry never changes bank, so the command queue decides once, at
allocation, which entries share a bank. It keeps three same-bank matrices
beside its age matrices (``lmc_queue_bank_matrix``), and the scheduler reads
them as registered queue outputs.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Signal
     - Size
     - Bit ``[i][j]`` is set when
   * - ``queue_sched_rd_same``
     - reads by reads
     - read entries ``i`` and ``j`` have the same bank
   * - ``queue_sched_wr_same``
     - writes by writes
     - write entries ``i`` and ``j`` have the same bank
   * - ``queue_sched_rw_same``
     - reads by writes
     - read entry ``i`` and write entry ``j`` have the same bank

In the allocation cycle the new entry's bank index, as the scheduler indexes
it (layer bits zero in the merged rank), is compared with every allocated
entry of both queues. The entry's row and column are written in each matrix
that it belongs to, with its own diagonal bit set. A read and a write
allocated in the same cycle are compared with each other directly. A freed
entry leaves stale bits behind, which are rewritten when the entry is
allocated again and are never read, because every policy term is ANDed with a
valid peer. The queue checker asserts in every cycle that the bit of every
allocated pair equals the compare of the two bank indices
(``a_same_bank_matrix``).

Policy bits
-----------

Each policy bit of an entry is an AND-OR of its matrix rows with registered
per-entry bits (row state, class, direction and age-matrix row). The peers of
each bit are chosen so that every entry of a bank sees the same set.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Term
     - Peers
     - Used by
   * - Class of hits and conflicts
     - Every request of the current direction in both queues and the entry
       itself. Fill reads of the write queue count in read mode.
     - Column hold, precharge veto
   * - Hits free of the limit
     - As above, hits that pass no older request
     - Precharge veto at the limit
   * - Waiting conflict
     - As above, conflicts of any class
     - Hit limit
   * - Another hit, any conflict
     - Every request of both queues and both directions. The entry itself is
       left out of the hit term.
     - Auto-precharge
   * - Passing hit (jump)
     - Older requests of the entry's own queue and direction
     - Hit limit

A conflict wins the bank when it is past the age cap and no hit of that class
is queued, or when the open row has served a column command and a conflict
outranks every hit. The hits of that bank are then column-held. Otherwise the
precharge is vetoed while an in-direction hit is queued. Auto-precharge is
chosen when a conflict is queued and no other request hits the row.

Per-bank state
--------------

State whose subject is the bank itself stays per bank. It is updated from the
issue register, and every entry reads it through one lookup by its registered
bank index, so an entry allocated after an update sees it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - State
     - Rule
   * - Hit-streak count
     - Counts the column commands to the bank whose entry passed an older
       request in the cycle before issue. It restarts whenever the bank is
       closed or has no waiting conflict in the current direction.
   * - Used-row flag
     - Set by a column command to the open row and cleared when the bank is
       closed.
   * - Limit-closed flag
     - Set when the count reaches ``HIT_LIMIT`` while a conflict waits, and
       cleared by an ACT to the bank in the issue register.

The restart of the count and the idle close both need a per-bank OR over
every entry: the waiting conflicts of the current direction and the queued
hits. These two sums load only the count register and the registered
``hit_any`` of the idle close. An entry never reads them directly. It takes
the count through its lookup and qualifies it with its own waiting-conflict
term, so no bank decoder and no sum over all banks lies in the per-entry path.

The hit limit is decided per entry. A hit passes a request when an older
entry of its own queue and direction waits for the same bank with another
row, which stage 1 finds from the age matrix and the same-bank matrix of that
queue. At the limit, the hits that pass are held in their own candidate bit,
and the precharge veto then comes only from hits that do not pass. The
limit-closed flag keeps each bank that reached the limit until its next ACT,
and stage 1 registers the QoS bit of that bank's entries as clear meanwhile,
so the pick of the ACT after the precharge goes by age.

Every entry of a bank sees the same peers, so the column hold and the
precharge veto agree across the bank, and a bank never has a column candidate
and a precharge candidate of the same view. The scheduler checker asserts it
on the stage-1 register whenever the in-order policy is off
(``a_stage_col_pre_exclusive``).

The bank policy never leaves a bank without a candidate. When a bank has a
request of the current direction, no forced refresh targets it, and the
readiness holds for the command that each such request needs next (ACT, PRE,
or the column command with its slot), stage 1 registers a row or column
candidate of that bank at the next edge. Every entry counts among its own
peers, so whichever side the policy holds, the other side is a candidate. A
bank therefore waits at most one cycle more than the longest run of cycles in
which its readiness is withheld. The checker asserts the one-cycle rule in
every simulation (``a_bank_progress``), and the ``sched_progress`` proof shows
it and the bound at two layers of two banks. The rule says nothing about the
pick, where an older candidate may still win.

Row ports and the column slot
-----------------------------

A forced refresh closes only banks that stage 1 has already removed from
column candidacy, a polite refresh only banks with nothing queued, and an idle
close only banks that had no hit in the previous view. The row ports therefore never need to be checked against the column command, and
the checker asserts that they never meet (``a_row_col_apart0``,
``a_row_col_apart1``). The forced-refresh closing phase is registered with the
refresh request it belongs to, so stage 1 and stage 2 act on the same
decision. The idle fast path bypasses stage 1, so stage 2 drops an idle or
refresh precharge to the bank of a valid fast-path read by one compare of bank
indices.

The column slot never waits for the row ports. A maintenance command or a
precharge-all on port 0 comes with the maintenance or quiesce hold, and PDX
with the power-down flag, so the final enable already keeps the column slot
empty. A refresh of the whole merged rank is the one channel-wide command
without such a hold, and it yields port 0 to a column command of the same
cycle. It needs every bank closed while a column command needs an open bank,
so the two do not meet in legal traffic, and the checker asserts that a
channel-wide command issues alone (``a_chan_alone``).

Every signal that stage 2 or the final enable reads from another unit is a
flop output in that unit, except the power-down exit. PDX is loaded into row
port 0 from ``host_sched_wake`` (the AXI address valids) and
``bank_sched_powerdown`` (the bank engine's power-down flop), because a registered wake
would add a cycle to the idle read latency. The same wake withholds a PDE, or
an SRE that idleness started, from row port 0, because the refresh and power
unit decided it a cycle before the address valid was seen. That unit flags
such a command with the register ``pwr_sched_yield``, and its next state
leaves the entry. The wake reaches only row port 0 and the maintenance ready
outputs, never the column slot or ``sched_queue_pick``.

Stage 2 reads the organization and the column-rule scopes of the active
timing set (the merged rank's tCCD_S, tCCD_L and half rate) from a registered
copy, which loads every cycle and has no enable. The boot fields
are static from ``INIT.START`` and ``TIMING_SEL`` changes only while the stack
is in self-refresh, so the copy, which is one cycle late, never meets a
command. The copy resets to zero, and that value lasts only for the first
cycle after reset, in which nothing can be picked because the readiness copies
and the stage-1 register reset empty.

``SCHED.IN_ORDER`` commits at a cycle boundary under traffic, so it is not
part of that copy. Stage 1 decides the bank policy with the active bit and
registers the bit beside its candidates, and stage 2 picks with the registered
bit. Both stages of one pick therefore use the same setting, and the
configuration bus does not reach ``sched_queue_pick``.

The readiness vectors of the bank engine (``bank_sched_*_ok``) and the slot
engine (``slot_sched_rd_ok``, ``slot_sched_wr_ok``) look one cycle ahead. The
value seen in cycle ``j`` tells whether a command issued in cycle ``j+2``
would be legal, counting every command issued up to and including cycle ``j``.
The command issued in cycle ``j+1`` is not counted, because stage 2 masks it.
Bank vectors are indexed by ``{layer, bank}``, and the merged organization uses
layer index 0.

Both engines compute these vectors from their registered timers and the
command in the issue register, so every timer, the four-activate window, the
turnaround distances and the slot windows report legality one cycle ahead.
Row commands that do not come from a queue entry (refresh, idle precharge,
maintenance commands) and the idle fast path are decided in stage 2. They use
a copy of the vectors registered in the scheduler, masked against the issue
register in the same way.

Because the vectors do not count the column command of the cycle before,
stage 2 also drops every column candidate of the other direction while a
column command is in the issue register. Back-to-back column commands
therefore keep their direction, and go to different layers in the independent
organization. The merged rank takes no back-to-back column commands at half
rate. The slot engine relies on this rule, and the scheduler checker asserts
it (``a_col_back_to_back``).

Queue view
==========

Every field of ``queue_sched_rd_ent`` and ``queue_sched_wr_ent`` comes from a
register. An entry enqueued at the end of cycle ``k`` is in the view from cycle
``k+1``, and an entry stops being ``valid`` in the cycle after the event that
makes it unschedulable (a merge or fill still pending, a pin, its issue). Stage
2 ands its stage-1 candidates with the ``valid`` bits of the current cycle.

The occupancy counts ``queue_sched_rd_count`` and ``queue_sched_wr_count`` are
registers that equal the number of allocated entries of each queue. A write
entry that has issued but is still pinned by a forward stays in the count until
it frees. The queue also registers ``queue_sched_rd_free``, the read entry that
the next accepted read will take. It is meaningful while ``queue_map_rd_ready``
is high.

``sched_queue_wr_closed`` is the scheduler's registered set of write entries
that stage 2 may select for a column command in the current cycle, fill reads
included. The queue merges no request into such an entry in that cycle or
later, so a write never merges into an entry in the cycle the entry is
selected. Every write or fill pick must name an entry of the set.

``sched_queue_pick`` is combinational from stage 2 and names the entry behind
the command loaded into the issue register at the end of the same cycle. Its
``fast`` bit marks a pick of the read entry that is being enqueued in that same
cycle. A fast pick is legal only in a cycle in which a read moves into the
queue (``map_queue_valid`` and ``queue_map_rd_ready`` high with a read kind)
and both counts are zero. The queue then allocates ``queue_sched_rd_free``
already selected, and the entry never appears in the view.

The entry fields of ``sched_queue_pick`` and ``sched_all_cmd`` are
``LMC_WR_IDX_W`` bits wide for both queues, and the occupancy counts are seven
bits. The queue stops elaboration with an error when ``RD_ENTRIES`` or
``WR_ENTRIES`` needs a wider index or count, and its checker asserts that every
valid pick and issue names an entry below the size of its queue
(``a_pick_entry_range``, ``a_issue_entry_range``).

Request path
============

The host port allocates a read tag, which is also the read data buffer line,
for every read access. Tags return with ``LMC_RET_HOST`` on the completion and
forward buses. Accesses beyond the configured capacity never enter the
pipeline.

The address map stage arbitrates host reads, host writes, scrub and copy
requests and presents one request a cycle on ``map_queue_req``. The queue has
a registered ready per direction, ``queue_map_rd_ready`` and
``queue_map_wr_ready``, and a request moves when ``map_queue_valid`` and the
ready of its direction are high. The order of these handshakes is the memory
order. A request whose direction is full is held in the address map, and a
request of the other direction may pass it only when their lines differ.
Copy requests have a path around a stalled sparing stage.

``map_queue_req`` and ``map_queue_valid`` come straight from flops. The map
holds at most one waiting request of each direction, the older one being the
head, and loads its output register a cycle ahead with the head or the
passing request. It offers the passing request while the head has not seen its
direction ready since it became the head, and the head from then on until the
queue takes it. The head therefore moves by the second cycle in which its
direction is ready, and a passing request enters at full rate while the other
direction stays full. The copy-or-scrub turn of the internal slot is taken from
``seq_map_copy_valid`` of the previous cycle, so a new copy request can wait
one cycle.

Idle fast path
==============

When both occupancy counts are zero and stage 1 holds no candidate, the
scheduler offers a read in the address-map output register to stage 2
directly, in the cycle the read is enqueued, on readiness registered from the
previous cycle and masked like any other stage-2 candidate. A pick made this
way sets ``fast`` and names ``queue_sched_rd_free``. Only a read that hits
the open row of its bank is offered. The open rows come from a copy of
``bank_all_open`` and ``bank_all_open_row`` registered in the previous cycle,
without every bank that the command then in the issue register opened, closed
or refreshed (ACT, PRE, PREA, REFPB, REFAB, or a column command with
auto-precharge), so no bank-engine output reaches ``sched_queue_pick`` in the
same cycle. Power-down and mode-register commands leave the copy as it is, so
a read that wakes the stack still takes the fast path. A row opened by the ACT
of the previous cycle does not count, which costs nothing, because that ACT
came from a queued request and the fast path is off while one is queued. If the read does not issue, the fast
path offers the same entry again each cycle until it issues or stage 1 holds
it, which is from the second cycle after the enqueue. The bank and slot
readiness of that retry, and whether its bank is the target of the layer's
refresh, are looked up for the new request and registered beside it, so the
retry reads no bank-indexed vector. A closing refresh keeps its bank, so only
the layer's closing flag and ``REFRESH.ALL_BANK`` are read live. An idle read therefore issues in the cycle after the map
stage, or in the first cycle that tXP and its layer's slot allow.

Safe point of a commit
======================

``host_seq_idle``, ``map_seq_idle``, ``queue_seq_empty`` and
``scrub_seq_idle`` are registers that describe their unit in the same cycle.
Each is high only when its unit holds no request, line or pending write-back
that is on its way to DRAM or to the next unit. A request moves from one
unit's registers to the next at a clock edge, so the four flags are high
together only when the request path is empty. The sequencer commits the
address map in such a cycle while it holds the host port.

Data path
=========

For a write issued in cycle ``k`` the queue drives ``queue_slot_wline`` in
cycle ``k+1`` and the slot engine places beat ``i`` in the burst's slots from
cycle ``k+WL``. For a read or fill issued in cycle ``k`` the queue drives the
return tag in cycle ``k+1``.

The PHY interface passes the read lanes to the slot engine unregistered. The
slot engine decodes every lane at the pins and registers the decoded beats
with their expected owner, so the capture register holds corrected data and
error flags. Let the last beat of a burst be at the pins in cycle ``c``.

* In cycle ``c-1`` the slot engine raises ``slot_host_early_next_valid`` and
  drives the burst's return tag on ``slot_host_early_next_tag``. It finds the
  burst in its calendar of expected beats, or in the booking of that cycle
  when all four beats fall into cycle ``c`` (the merged organization at full
  rate). At an RL of 2 the tag arrives from the queue in the same cycle and is
  passed straight through. The read tags of the host port look the tag up and
  register its head flag, ID, last beat and burst end. The head flag is
  registered as it will be after the retire of cycle ``c-1``. The read data
  registers whether a host line completes early in cycle ``c``.
* In cycle ``c`` the slot engine drives ``slot_host_early_cpl`` with the whole
  line, taking the last beat from the pins, beats of cycle ``c-1`` from the
  capture register and older beats from the held beats. Its valid and tag come
  from registers loaded in cycle ``c-1``, and the host port reads neither of
  them on this bus. The host port loads its R register from it when the
  bypass conditions hold, so RVALID follows the last beat by one cycle.
* In cycle ``c+1`` the slot engine drives ``slot_all_cpl`` with the same line
  from its own registers, for every consumer. The host port drops it when it
  bypassed the line in cycle ``c``, and otherwise writes it to the read data
  buffer. The error event of the line is logged from this completion. The read
  tags carry the flags registered for cycle ``c`` into this cycle, because the
  line may bypass from here when the early completion did not.

The bypass fire is the last signal to settle on this path, so it never
enables a wide register. The data, ID and response of the R register load in
every cycle in which RVALID is low or the last beat of the line is accepted,
and the completion capture in front of the read data buffer loads with every
host completion on ``slot_all_cpl``. The fire decides only RVALID, RLAST, the
valid flag of the capture and the retire in the read tags. None of these
registers loads while RVALID is high and RREADY is low, so RDATA, RRESP, RLAST
and RID hold as AXI requires.

The only path that starts at the read pins and ends in another unit is the
early completion into the R register of the host port. It carries the ECC
decode of one beat and the line multiplexer. The completion bus starts at
registers, so the consumers of ``slot_all_cpl`` see no decode. The tag and
valid of both completions come from registers of the slot engine.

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
merged rank, and a forced request blocks new activates to its bank. The
refresh unit, which owns the debt, sends two registered flags with each forced
request: ``serve`` while the snapshot may still be served first, and
``hold_next`` while the refresh after this one will be forced too. The
scheduler opens the serve window only with ``serve`` set. With ``hold_next``
set it removes the bank after the pointer from activate and column candidacy
and from the idle fast path for as long as it closes the pointer bank.

A request counts as queued for its bank from the cycle it sits in the
address-map output register, so a polite refresh never starts on a bank with
a request on its way to the queue. When a refresh becomes forced the
scheduler marks the entries queued for its bank, and the request then in the
address-map register once it is enqueued, as its snapshot. Only snapshot
entries that would pass the age cap before the refresh ends are served first,
so later arrivals cannot hold the refresh off. Such an entry also counts as
past the cap for the direction switch, because a read that is due while the
scheduler stays in write mode would otherwise miss the service window and then
wait out the whole refresh.

Each layer has a counter that is loaded with the refresh time whenever a
refresh of the layer is in the issue register. A polite refresh of the layer
waits for it to reach zero, so the bank pointer never moves faster than
requests to the next bank can reach the address-map register.

The sequencer and the PHY interface take the stack only while the power unit
raises ``pwr_all_active``, its registered flag for the active state with no
power command presented, so neither presents a command or a grant that the
power unit may already have overtaken. For a retrain grant the PHY interface
registers the bank engine's PDE readiness (``bank_sched_chan_ok``) once. That
readiness looks two cycles ahead of the pins and already covers tXP, tXS,
tMRD and the ends of bursts and refreshes, so the grant needs no exit counter
of its own and comes no earlier than a PDE could.

Register crossing


``lmc_apb_cdc`` keeps the request level and the APB completion in ``pclk``
flops and the core side of the handshake in ``clk`` flops. Every flop takes
its reset from a signal that is released on an edge of its own clock. Two
reset synchronizers carry each domain's reset into the other: the core reset
into ``pclk`` (``core_apb_alive``) and the AND of both resets into ``clk``
(``apb_core_up``). The ``pclk`` copy of the core's armed flag is reset by
``preset_n`` and by ``core_apb_alive``, so a core reset clears it at once and
its release follows ``pclk``. After either reset the core arms the crossing
only once ``apb_core_up`` has risen and the synchronized request is low, so the
request synchronizer has refilled from the ``pclk`` side by then. A request
raised before a core reset is therefore never carried out after it, and a new
transfer after an APB reset waits until the abandoned handshake is idle.
