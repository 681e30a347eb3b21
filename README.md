# Loimaa-MC

Loimaa-MC is one channel of a controller for a custom stacked DRAM of four or
eight layers that share a 128-bit time-sliced TSV data bus. It takes AXI4
requests with 512-bit data, keeps 64 reads and 64 writes outstanding,
schedules them first-ready first-come-first-served, and drives a decoded
command and four-lane data interface to the PHY. The RTL is SystemVerilog and
targets ASAP7 at 333 MHz.

```
            AXI4 (512-bit)                          APB (pclk)
                  |                                      |
           +--------------+                      +---------------+
           | lmc_axi_host |<----- R data --------| lmc_apb_cdc   |
           +--------------+                      | lmc_regs      |--> cfg, irq
                  | 64-byte accesses             +---------------+
           +--------------+    scrub, copy   +-----------+  +------------------+
           | lmc_addr_map |<-----------------| lmc_scrub |  | lmc_reconfig_seq |
           +--------------+                  +-----------+  +------------------+
                  | memory order
           +---------------+   entries, ages   +---------------+
           | lmc_cmd_queue |------------------>| lmc_scheduler |<-- refresh, power
           +---------------+                   +---------------+
              | write lines                    ^  |  commands
              v                    readiness   |  v
           +-----------------+  +-----------------+  +------------+
           | lmc_slot_engine |  | lmc_bank_timing |  | lmc_phy_if |--> PHY
           +-----------------+  +-----------------+  +------------+
```

## Features

- AXI4 slave: INCR, WRAP and FIXED bursts of up to 256 beats, narrow and
  unaligned transfers, early W data, per-ID read order through a 64-line read
  buffer with an idle bypass, DECERR beyond the configured capacity.
- One request pipeline with a per-bit address map and a 32-entry row-sparing
  table, shared by host, scrub and copy requests.
- Independent (one rank per layer) and merged (one rank across all layers)
  organizations for 2, 4 or 8 layers, at full rate (four beats a cycle) and
  at the half-rate point (two beats a cycle), chosen at boot.
- SECDED (72,64) per 64-bit word with poisoned codewords.
- Two timing sets selected in one cycle, shadow registers committed at safe
  points.

The specification of every port, register and rule is
[doc/interface.rst](doc/interface.rst). How the units divide the work is in
[doc/microarchitecture.rst](doc/microarchitecture.rst), and the findings of
the design review with their fixes are in
[doc/design_review.rst](doc/design_review.rst). Software sees the block through
[sw/lmc_regs.h](sw/lmc_regs.h).

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang` and SymbiYosys on the
`PATH`. The continuous-integration entry point runs every check and prints a
closing `N passed, N failed` line:

```
bash .ci/run
```

It calls these targets, which you can also run alone. Lint and elaboration run
beside the testbench builds, each unit testbench is built in the slot that then
runs it, and the top-level tests start once their shared binary exists. Compiled
objects are shared through ccache when it is installed.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced builds |
| `make test` | unit testbenches and the top-level tests of `dv/tests/list.txt` |
| `make elab` | Yosys elaboration of the whole design, rejecting latches, loops and bad drivers |
| `make mutants` | the deliberate faults of `dv/mutants/table.tsv` against their tests |
| `make formal` | the SymbiYosys proofs, bounded checks and cover runs of `formal/` |

Outside CI, `make model` runs the Murphi ordering models (Debian package
`rumur`), `make synth` the per-unit
synthesis and timing at the ASAP7 slow corner, and `make pnr` the layout of a
unit to global route (`LMC_UNITS` and `LMC_PNR_STOP` choose what runs).

## Measured results

Figures come from `make test` (the top-level tests named below, printed as
`MEASURE` lines) with the default timing set 0.

| Target | Test | Measured | Requirement |
|---|---|---|---|
| Slot use, four independent layers, random 64-byte reads, 64 outstanding, refresh on | `perf_slot_use` | 89.8 % | at least 85 %, met |
| Idle row-hit read latency beyond RL, four independent layers, full rate, from power-down | `perf_read_latency` | 9 cycles | at most 12, met |
| Same, eight independent layers, full rate | `perf_read_latency` | 13 cycles | at most 12, missed |
| Same, merged four and eight layers, full rate | `perf_read_latency` | 6 and 7 cycles | at most 12, met |
| Same at half rate: independent 4 and 8, merged 4 and 8 (reported only) | `perf_read_latency` | 13, 21, 8, 10 cycles | reported |
| Worst read wait under a saturating write stream, age cap 128 | `sched_write_stream_age_cap` | 168 cycles | age cap + 64 = 192, met |

The timing-set switch and row-sparing targets are not measured yet at the top
level. The sequencer's unit test measures its own switch overhead at 6 to 67
cycles beyond tCKESR and tXS against its own models of the neighbouring
units.

`make synth` gives these figures at the slow corner (WC) with a 3.0 ns clock
and 40 % of the period as input and output delay. The queue and scheduler rows
were measured before the queue's enqueue-view change and the scheduler's
registered bank copy, and have not been re-timed since. Slack is in ps.

| Unit | Entries | Cells | Worst slack | Register to register | Worst path |
|---|---|---|---|---|---|
| `lmc_slot_engine` | | 127,776 | -261 | +1,482 | read beat input to `slot_all_cpl` |
| `lmc_cmd_queue` | 64+64 | 176,772 | -888 | +609 | `map_queue_req` to `queue_sched_wr_ent` |
| `lmc_scheduler` | 16+16 | 44,672 | -1,844 | +308 | entry inputs to `sched_queue_pick`, 49 levels |
| `lmc_addr_map` | | 29,303 | -847 | +1,516 | `cfg` to `map_host_rd_ready`, 27 levels |
| `lmc_bank_timing` | | 80,852 | +898 | +2,105 | |
| `lmc_axi_host` | | 59,380 | +473 | +1,764 | |
| `lmc_reconfig_seq` | | 17,125 | +104 | +2,400 | |
| `lmc_regs` | | 16,349 | +999 | +1,991 | |
| `lmc_scrub` | | 5,201 | +1,145 | +2,167 | |
| `lmc_phy_if` | | 3,421 | +215 | +2,548 | |
| `lmc_refresh_power` | | 2,175 | +419 | +1,659 | |

`make pnr` took `lmc_refresh_power` to global route with +144 ps of setup
slack at WC and +15 ps of hold slack at BC.

## Formal verification

`make formal` runs every SymbiYosys file in `formal/` at two layers of two
banks and prints one result line per run. A proof is an unbounded result of
abc pdr or of k-induction with smtbmc. A bounded check starts from reset and
holds only up to its depth. Each harness also has a cover run that must reach
every cover point. A run that fails, ends undecided or passes the time limit
(`FORMAL_TIMEOUT`, 600 s) counts as failed. The times below come from
running each file alone with `sby` on the current RTL, several at a time on a
machine shared with other builds. The last full `JOBS=2 make formal`, taken
before the two-stage scheduler was merged, took 11 minutes 52 seconds for all
20 runs.

| Property | Runs | Engine | Result | Time |
|---|---|---|---|---|
| Slot exclusivity: bursts admitted by the slot engine never share a lane, every beat lies in a slot of its own layer, and the direction gaps hold | `slot_exclusive`, `_half`, `_merged`, `_merged_half` | abc pdr | proved | 36 to 89 s each |
| Column rule of the scheduler at 2+2 entries: a column command goes only to a layer that the slot engine admitted two cycles before, and back-to-back column commands keep their direction and change layer (merged, never back to back at half rate) | `sched_column_rule` | abc pdr | proved | 214 s |
| The slot engine drives write lanes and expects read beats exactly where the reference placement puts them | `slot_placement`, `_half`, `_merged`, `_merged_half` | abc bmc3 | bounded, 72 cycles | 418 to 1,065 s each |
| Queue conservation at 2+2 entries: every accepted read is in exactly one place until it issues or is forwarded, a write is never lost or issued twice, occupancy counts match | `queue_conservation` | smtbmc yices, k-induction over 8 cycles | proved | 107 s |
| Commit point of the sequencer: an apply lasts one cycle, only while a commit is pending and only at the safe point of its groups | `commit` | abc pdr | proved | 26 s |
| Shadow commit of the register block: the map, policy and select groups change only at the edge after an apply or `INIT.START`, each changed group takes its shadow there and the others keep their value, and a timing set changes only at `COMMIT.GO` while inactive | `commit_config` | smtbmc yices, k-induction | proved | 32 s |

The slot harnesses take the scheduler's column rule as an assumption, and
`sched_column_rule` proves that rule on `lmc_scheduler` with free queue,
bank and slot inputs. Those inputs are constrained only by the queue's
contract that an entry keeps its address and fill flag while it stays valid
and that the age matrix orders every pair of valid entries. The queue proof
asserts the fill flag part. The slot proofs cover the
engine's admission, that is, the lanes that the reference placement gives
every admitted burst. Whether the engine then drives and expects its beats in
exactly those lanes is the bounded `slot_placement` check.

The queue proof needs invariants beside the conservation properties, because
induction may start from any state in which the assertions hold. They are
asserted in `lmc_queue_formal` and proved with the rest:

- A selected read or write entry is the one in the issue register. A
  selected or issued write needs no fill, waits for no older entry and holds
  no fill line.
- Pin and read-wait counts equal the read entries that cause them, and no
  read waits on a free, selected or issued write entry.
- A live write entry that is not the newest of its line has a live
  successor waiting for it, and an entry waits only behind a live entry of
  its own line.
- The scheduler view of every entry matches its flags.
- A busy fill line belongs to a live entry, and a line waits for its fill
  data exactly while its fill read is picked, issued or outstanding.
- The forward queue fills from its head, and a waiting mirror half is a
  plain write.

The commit point is proved in two harnesses that rely on each other. The
sequencer harness assumes that a pending commit is held until its apply and
that the timing sets keep their rates while a commit is pending or a switch
runs, which `commit_config` proves. `commit_config` assumes that the
sequencer applies only while a commit is pending and never in two cycles in
a row, which `commit` proves.

The same properties run as concurrent assertions in every Verilator test
that contains the unit, in `lmc_slot_engine_checker`,
`lmc_scheduler_checker` (the column rule, `a_col_back_to_back` and
`a_col_admitted`), `lmc_cmd_queue_checker` (with the queue invariants above
that can be seen from the queue's own signals), `lmc_reconfig_seq_checker`
and `lmc_regs_checker`.

## Known issues

Tests that fail today are listed in `dv/tests/known_failures.txt`. They run in
every suite and are reported as `KNOWN`, not counted as failures.

- `sched_refresh_age_cap` fails: a read to the bank at the refresh pointer
  waits 141 cycles against the bound of `AGE_CAP` + 64 = 128. The scheduler
  now counts the request in the address-map output register as queued and
  serves only the snapshot of a forced refresh first, but the test still sees
  polite refreshes go to a bank with requests that arrived four or more cycles
  before, and the long waits occur with no refresh to the read's own bank.
- `refresh_all_bank_mode` fails around all-bank refreshes: reads wait 220 and
  writes 224 cycles against 192 with four independent layers, 286 and 342
  with four merged layers.
- The slot-engine unit test is listed while its testbench moves to the
  look-ahead readiness. Its rule checks against the model pass.
- `scrub_under_traffic` fails on the address-map checker assertion
  `a_internal_needs_room` since the per-direction queue ready was merged.
- Read latency with eight independent layers at full rate is 13 cycles, one
  above the requirement (four independent layers give 9 against a budget of
  8). The architecture's budget assumes tXP is hidden, but PDX reaches the PHY
  one cycle after ARVALID at the earliest and tXP is 3 cycles, so the RD can
  leave no earlier than four cycles after the AR handshake. At half rate the
  independent organizations miss as the architecture predicts for eight
  layers.
- Timing at 3.0 ns is not met (see the `make synth` table). The scheduler's
  pick is combinational from the queue's entries to `sched_queue_pick` and
  the command. A registered candidate snapshot checked against the commands
  issued since was tried and backed out, because every readiness change then
  reaches the pick a cycle late and the write-stream wait rose to 205 against
  192. The queue at 16+16 still misses by 580 ps on the row state of the
  entry being enqueued, and at 64+64 by about 1 ns (popcounts over 64 entries,
  age-matrix update, first-free search). The slot engine misses by 261 ps from
  the read beat through decode to the completion, and the address map by
  847 ps from `cfg` to its ready outputs. The yosys-abc mapping step crashed on
  the scheduler in some direct runs, and the flow run of the scheduler takes
  over 30 minutes. `lmc_top` has not been synthesized, and only
  `lmc_refresh_power` has been laid out.
- The placement runs took 163 to 344 s each before the two-stage scheduler
  was merged. On the busy machine `slot_placement` now takes 1,065 s and
  passes the 600 s limit of `make formal`, which then counts it as failed.
- The slot engine's lane placement is a bounded check (72 cycles), not a
  proof. It needs invariants that tie the write calendar, the beat ring and
  the read expectations to the command history entry by entry. abc pdr was
  stopped undecided after 13 minutes on the full slot harness. For the
  write half alone, k-induction over 20 cycles gave no answer within 8
  minutes, and over 4 cycles with the write calendar and beat ring tied to
  the command history it was still not inductive, because the harness's own
  direction-gap tracker then needs the same treatment. One such attempt takes
  about 10 minutes.
- Not yet covered by top-level tests, though built and covered by unit tests:
  the timing-set and rate switch, live row sparing, and two controllers on
  one APB bus. No coverage is collected yet.
- The queue is about 177,000 cells at full size, three times the plan's
  estimate, and the slot engine about 128,000.
- The mutants run against unit tests only. CI takes longer than the
  ten-minute aim, mostly in the scheduler and slot-engine unit tests and the
  testbench builds. Two survivors (M05, M27) change the reset value of a flag
  that is never read before it is loaded; they are waived as equivalent by
  reading the code, not proved with eqy or mcy.
