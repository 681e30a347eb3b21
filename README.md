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
| Slot use, four independent layers, random 64-byte reads, 64 outstanding, refresh on | `perf_slot_use` | 89.2 % | at least 85 %, met |
| Idle row-hit read latency beyond RL, four independent layers, full rate, from power-down | `perf_read_latency` | 8 cycles | at most 12, met |
| Same, eight independent layers, full rate | `perf_read_latency` | 12 cycles | at most 12, met |
| Same, merged four and eight layers, full rate | `perf_read_latency` | 5 and 6 cycles | at most 12, met |
| Same at half rate: independent 4 and 8, merged 4 and 8 (reported only) | `perf_read_latency` | 12, 20, 7, 9 cycles | reported |
| Worst read wait under a saturating write stream, age cap 128 | `sched_write_stream_age_cap` | 160 cycles | age cap + 64 = 192, met |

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

## Known issues

Tests that fail today are listed in `dv/tests/known_failures.txt`. They run in
every suite and are reported as `KNOWN`, not counted as failures.

- `sched_refresh_age_cap` fails on its own polite-refresh check. The wait
  bound holds (worst 73 cycles against 128), but the test counts the
  refreshes made at debt 5 as polite, and the specification forces a refresh
  at debt 5.
- `refresh_all_bank_mode` fails around all-bank refreshes: reads wait 220 and
  writes 224 cycles against 192 with four independent layers, 286 and 342
  with four merged layers.
- `commit_sched_fields` fails: no power-down entry after PD_ENABLE is
  committed, because the queue does not drain in the 400-cycle idle gaps.
  With all-bank refresh under constant traffic no refresh is polite and
  several layers are forced together. The direction then stays held for an
  owed entry whose layer is in its refresh, while the due reads of the other
  layers wait in their serve windows, and the channel issues nothing for
  about 60 to 90 cycles at a time.
- `scrub_under_traffic` fails on the address-map checker assertion
  `a_internal_needs_room` since the per-direction queue ready was merged.
- `scrub_poison_pattern` fails: a host read logs a CE event on a line that the
  scrubber read while the line was being written, which the reference model
  does not allow. The poison word itself now logs nothing, as specified. The
  case was not analysed. The scrubber also logs the address produced by the
  active map, not the spare row.
- Read latency with eight independent layers at half rate is 20 cycles beyond
  RL, because the burst's spread alone is 12 to 15 cycles. The target applies
  at full rate, where all four configurations meet it.
- Timing at 3.0 ns is not met (see the `make synth` table). The scheduler
  now picks in two registered stages from look-ahead readiness, and its row
  in the table predates that change. The queue at 16+16 still misses by 580 ps on the row state of the
  entry being enqueued, and at 64+64 by about 1 ns (popcounts over 64 entries,
  age-matrix update, first-free search). The slot engine misses by 261 ps from
  the read beat through decode to the completion, and the address map by
  847 ps from `cfg` to its ready outputs. The yosys-abc mapping step crashed on
  the scheduler in some direct runs, and the flow run of the scheduler takes
  over 30 minutes. `lmc_top` has not been synthesized, and only
  `lmc_refresh_power` has been laid out.
- The formal checks are bounded (72 and 24 cycles), not proofs.
- Not yet covered by top-level tests, though built and covered by unit tests:
  the timing-set and rate switch, live row sparing, and two controllers on
  one APB bus. No coverage is collected yet.
- The address-map commit waits for four consecutive idle cycles of the host
  port, pipeline and queues rather than one exact empty signal.
- The APB crossing resets its handshake flops with the AND of both resets, so
  their reset release is not synchronized to `pclk`.
- The queue is about 177,000 cells at full size, three times the plan's
  estimate, and the slot engine about 128,000.
- The mutants run against unit tests only. CI takes longer than the
  ten-minute aim, mostly in the scheduler and slot-engine unit tests and the
  testbench builds. Two survivors (M05, M27) change the reset value of a flag
  that is never read before it is loaded; they are waived as equivalent by
  reading the code, not proved with eqy or mcy.
