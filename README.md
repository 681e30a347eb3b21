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

Outside CI, `make model` runs the Murphi ordering models (Debian package
`rumur`), `make formal` the SymbiYosys checks, `make synth` the per-unit
synthesis and timing at the ASAP7 slow corner, and `make pnr` the layout of a
unit to global route (`LMC_UNITS` and `LMC_PNR_STOP` choose what runs).

## Measured results

Figures come from `make test` (the top-level tests named below, printed as
`MEASURE` lines) with the default timing set 0.

| Target | Test | Measured | Requirement |
|---|---|---|---|
| Slot use, four independent layers, random 64-byte reads, 64 outstanding, refresh on | `perf_slot_use` | 90.3 % | at least 85 %, met |
| Idle row-hit read latency beyond RL, four independent layers, full rate, from power-down | `perf_read_latency` | 8 cycles | at most 12, met |
| Same, eight independent layers, full rate | `perf_read_latency` | 12 cycles | at most 12, met |
| Same, merged four and eight layers, full rate | `perf_read_latency` | 5 and 6 cycles | at most 12, met |
| Same at half rate: independent 4 and 8, merged 4 and 8 (reported only) | `perf_read_latency` | 12, 20, 7, 9 cycles | reported |
| Worst read wait under a saturating write stream, age cap 128 | `sched_write_stream_age_cap` | 160 cycles | age cap + 64 = 192, met |
| Slot use, four merged layers, random 64-byte reads across the capacity, 64 outstanding, refresh on (reported only) | `perf_slot_use_merged4` | 38.7 % | reported, tFAW bound 40 % |
| Same, random reads within one open row of each bank (reported only) | `perf_slot_use_merged4` | 100.0 % | reported |
| Reads and writes held outstanding together in self-refresh | `queue_outstanding_64_64` | 64 reads, 64 writes | 64 and 64, met |
| Commands issued later than the timing rules allow, in directed pairs of both organizations | `timing_exact_pairs` | 6 of 134 late | none late, missed |

With four merged layers every random read across the capacity needs an ACT
to the one rank, so tFAW (four activates in 10 cycles) bounds slot use at
40 %. A lost cycle per column command would still allow 50 %, so that figure
cannot show it. The second merged figure keeps the reads within one open row
of each bank, where only the column command rate limits slot use. Both merged
figures were within 0.1 % of these before the two-stage scheduler was merged.

The timing-set switch and row-sparing targets are not measured yet at the top
level. The sequencer's unit test measures its own switch overhead at 6 to 67
cycles beyond tCKESR and tXS against its own models of the neighbouring
units.

`make formal` runs bounded checks from reset: slot exclusivity of the slot
engine at two layers in both organizations and both rates (72 cycles deep) and
queue conservation at two read and two write entries (24 cycles deep), each
with a cover run that reaches every cover point. No check is an unbounded
proof yet. The commit point has its own proof and cover run.

`make synth` gives these figures at the slow corner (WC) with a 3.0 ns clock
and 40 % of the period as input and output delay. The queue and scheduler rows
were measured before the queue's enqueue-view change and the scheduler's
registered bank copy, and have not been re-timed since. Slack is in ps.

| Unit | Entries | Cells | Worst slack | Register to register | Worst path |
|---|---|---|---|---|---|
| `lmc_slot_engine` | | 146,729 | -504 | +1,647 | `cfg` to `slot_host_early_cpl`, 27 levels; read pins to `slot_host_early_cpl` -298, 20 levels |
| `lmc_cmd_queue` | 64+64 | 176,772 | -888 | +609 | `map_queue_req` to `queue_sched_wr_ent` |
| `lmc_scheduler` | 16+16 | 44,672 | -1,844 | +308 | entry inputs to `sched_queue_pick`, 49 levels |
| `lmc_addr_map` | | 29,303 | -847 | +1,516 | `cfg` to `map_host_rd_ready`, 27 levels |
| `lmc_bank_timing` | | 80,852 | +898 | +2,105 | |
| `lmc_axi_host` | | 60,378 | +475 | +1,784 | |
| `lmc_reconfig_seq` | | 17,220 | +140 | +2,403 | |
| `lmc_regs` | | 16,349 | +999 | +1,991 | |
| `lmc_scrub` | | 5,201 | +1,145 | +2,167 | |
| `lmc_phy_if` | | 3,421 | +215 | +2,548 | |
| `lmc_refresh_power` | | 2,175 | +419 | +1,659 | |

`make pnr` took `lmc_refresh_power` to global route with +144 ps of setup
slack at WC and +15 ps of hold slack at BC.

## Known issues

Tests that fail today are listed in `dv/tests/known_failures.txt`. They run in
every suite and are reported as `KNOWN`, not counted as failures.

- `sched_refresh_age_cap` fails: 89 polite refreshes of layer 0 go below a
  debt of 6 to a bank with queued requests. No request waits longer than
  `AGE_CAP` + 64 = 128 cycles in the same run.
- `refresh_all_bank_mode` fails around all-bank refreshes: reads wait 202 and
  writes 218 cycles against 192 with four independent layers, 284 and 304
  with four merged layers.
- `commit_sched_fields` fails: no power-down is entered in the idle gaps
  after `PD_ENABLE` is committed with closed page and all-bank refresh.
- Read latency with eight independent layers at half rate is 20 cycles beyond
  RL, because the burst's spread alone is 12 to 15 cycles. The target applies
  at full rate, where all four configurations meet it.
- Timing at 3.0 ns is not met (see the `make synth` table). The scheduler
  now picks in two registered stages from look-ahead readiness, and its row
  in the table predates that change. The queue at 16+16 still misses by 580 ps on the row state of the
  entry being enqueued, and at 64+64 by about 1 ns (popcounts over 64 entries,
  age-matrix update, first-free search). The address map misses by 847 ps
  from `cfg` to its ready outputs. The slot engine fails only on paths from
  one input to one output. Its completion bus starts at registers, and the
  early completion (`slot_host_early_cpl`) runs from the read pins through
  decode to the R register of the host port, which is timed whole at the top.
  After the 1,200 ps input budget of the PHY the slot engine needs about
  900 ps of it. The early tag starts at registers, and the host port needs
  about 1,000 ps from it to its per-ID table. The constraints do not yet
  split these paths by interface, and `lmc_top` has not been timed, so
  whether they meet 3.0 ns is not shown. The yosys-abc mapping step crashed on
  the scheduler in some direct runs, and the flow run of the scheduler takes
  over 30 minutes. `lmc_top` has not been synthesized, and only
  `lmc_refresh_power` has been laid out.
- The formal checks are bounded (72 and 24 cycles), not proofs.
- Not yet covered by top-level tests, though built and covered by unit tests:
  the timing-set and rate switch, live row sparing, and two controllers on
  one APB bus. No coverage is collected yet.
- `timing_exact_pairs` fails: an ACT or PRE that follows a power-down exit
  issues one cycle after tXP allows, five times in both organizations, and
  one PRE in the merged rank nine cycles after. Every other pair, write
  recovery, write-to-read and a WR after an RD under the rule that bursts keep
  their command order on the bus included, issues at its exact minimum.
- A write's ACT waits until the reads queued beside it have issued, 5 to 7
  cycles after the timing rules allow it. The specification does not require
  otherwise, so `timing_exact_pairs` reports these activates and does not
  judge them.
- The queue is about 177,000 cells at full size, three times the plan's
  estimate, and the slot engine about 129,000.
- The mutants run against unit tests only. CI takes longer than the
  ten-minute aim, mostly in the scheduler and slot-engine unit tests and the
  testbench builds. Two survivors (M05, M27) change the reset value of a flag
  that is never read before it is loaded; they are waived as equivalent by
  reading the code, not proved with eqy or mcy.
