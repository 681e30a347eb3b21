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
[doc/design_review.rst](doc/design_review.rst). How coverage and the mutants are
measured is in [doc/coverage.rst](doc/coverage.rst). Software sees the block through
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
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced builds, once on the design and once with its bound checkers (implicit nets are errors) |
| `make test` | unit testbenches and the top-level tests of `dv/tests/list.txt` |
| `make elab` | Yosys elaboration of the whole design, rejecting latches, loops and bad drivers |
| `make coverage` | separate coverage builds of every testbench, line and branch figures of `rtl/` and the test plan's cover points |
| `make mutants` | the deliberate faults of `dv/mutants/table.tsv` against their tests |
| `make formal` | the SymbiYosys proofs, bounded checks and cover runs of `formal/` |

Tests whose names begin with `dual_` run on a second testbench, built as
`build/dual/Vtb`, in which two controllers share one APB bus with a select
each and have their own AXI traffic and stack model.

To run some checks only, name them after the group, for example
`python3 dv/run_suite.py test top_random_indep4 unit_regs`.

Outside CI, `make model` runs the Murphi ordering models (Debian package
`rumur`), `make synth` the per-unit
synthesis and timing at the ASAP7 slow corner, and `make pnr` the layout of a
unit to global route (`LMC_UNITS` and `LMC_PNR_STOP` choose what runs).
`rumur`) and `make formal` the SymbiYosys checks. The sign-off targets are
described under "Synthesis and layout".

## Measured results

Figures come from `make test` (the top-level tests named below, printed as
`MEASURE` lines) with the default timing set 0.

| Target | Test | Measured | Requirement |
|---|---|---|---|
| Slot use, four independent layers, random 64-byte reads, 64 outstanding, refresh on | `perf_slot_use` | 88.6 % | at least 85 %, met |
| Idle row-hit read latency beyond RL, four independent layers, full rate, from power-down | `perf_read_latency` | 9 cycles | at most 12, met |
| Same, eight independent layers, full rate | `perf_read_latency` | 13 cycles | at most 12, missed |
| Same, merged four and eight layers, full rate | `perf_read_latency` | 6 and 7 cycles | at most 12, met |
| Same at half rate: independent 4 and 8, merged 4 and 8 (reported only) | `perf_read_latency` | 13, 21, 8, 10 cycles | reported |
| Worst read wait under a saturating write stream, age cap 128 | `sched_write_stream_age_cap` | 160 cycles | age cap + 64 = 192, met |
| Slot use, four independent layers, random 64-byte reads, 64 outstanding, refresh on | `perf_slot_use` | 89.8 % | at least 85 %, met |
| Slot use, four independent layers, random 64-byte reads, 64 outstanding, refresh on | `perf_slot_use` | 90.3 % | at least 85 %, met |
| Idle row-hit read latency beyond RL, four independent layers, full rate, from power-down | `perf_read_latency` | 8 cycles | at most 12, met |
| Same, eight independent layers, full rate | `perf_read_latency` | 12 cycles | at most 12, met |
| Same, merged four and eight layers, full rate | `perf_read_latency` | 5 and 6 cycles | at most 12, met |
| Same at half rate: independent 4 and 8, merged 4 and 8 (reported only) | `perf_read_latency` | 12, 19, 7, 9 cycles | reported |
| Worst read wait under a saturating write stream, age cap 128 | `sched_write_stream_age_cap` | 168 cycles | age cap + 64 = 192, met |
| Slot use, four independent layers, random 64-byte reads, 64 outstanding, refresh on | `perf_slot_use` | 90.0 % | at least 85 %, met |
| Same at half rate: independent 4 and 8, merged 4 and 8 (reported only) | `perf_read_latency` | 12, 20, 7, 9 cycles | reported |
| Worst read wait under a saturating write stream, age cap 128 | `sched_write_stream_age_cap` | 160 cycles | age cap + 64 = 192, met |
| Slot use, four merged layers, random 64-byte reads across the capacity, 64 outstanding, refresh on (reported only) | `perf_slot_use_merged4` | 38.7 % | reported, tFAW bound 40 % |
| Same, random reads within one open row of each bank (reported only) | `perf_slot_use_merged4` | 100.0 % | reported |
| Reads and writes held outstanding together in self-refresh | `queue_outstanding_64_64` | 64 reads, 64 writes | 64 and 64, met |
| Commands issued later than the timing rules allow, in directed pairs of both organizations | `timing_exact_pairs` | 8 of 134 late | none late, missed |
| Slot use, four independent layers, random 64-byte reads, 64 outstanding, refresh on | `perf_slot_use` | 89.2 % | at least 85 %, met |
| Commands issued later than the timing rules allow, in directed pairs of both organizations | `timing_exact_pairs` | 6 of 134 late | none late, missed |

With four merged layers every random read across the capacity needs an ACT
to the one rank, so tFAW (four activates in 10 cycles) bounds slot use at
40 %. A lost cycle per column command would still allow 50 %, so that figure
cannot show it. The second merged figure keeps the reads within one open row
of each bank, where only the column command rate limits slot use. Both merged
figures were the same before and after the two-stage scheduler was merged.
| Timing-set and rate switch under random traffic with 64 outstanding, set 0 to 1 and back, overhead beyond tCKESR + tXS | `switch_full_traffic` | 31 and 37 cycles | at most 300, met |
| Same, six switches committed with refresh owed and writes above the high watermark, default refresh rate | `switch_refresh_owed +temp_rate=0` | 32 to 175 cycles | at most 300, met |
| Same, at the quarter refresh interval | `switch_refresh_owed` | first switch never completes | missed |
| Longest wait of any request while a row is copied live, with the write queue full during the copy, age cap 256 | `sparing_live` | 394 cycles, before the address-map assertion below | age cap + 64 = 320, missed |
| Switch overhead after three core resets that cut a switch short, set 0 to 1 and back | `reset_core_mid_switch` | 130 and 32 cycles | at most 300, met |
| Copy reads of one column that a host writes every cycle during its copy | `sparing_restart_limit` | 0 at the PHY (the others are forwarded) | at most 5, met |
| Sibling completions in a 14,000-cycle window while the other instance switches timing sets twice, commits a map and spares a row | `dual_sibling_throughput` | 4346, equal to the quiet run in all 14 bins, before the address-map assertion below | equal in every 1,000-cycle bin, met |
| Switch overhead of the reconfigured instance in that run, set 0 to 1 and back | `dual_sibling_throughput` | 28 and 135 cycles | at most 300, met |
figures were within 0.1 % of these before the two-stage scheduler was merged.

The switch overhead is counted from the cycle after the `COMMIT.GO` write
completes to the first ACT, RD or WR after SRX. The wait of a request is
counted to the first column command of its direction to its line after its
handshake, or to its first R beat when it is forwarded. Copy commands to the
spared row can close the wait of a host request to the same line early, so
the `sparing_live` figure is exact only for the other rows.
`make coverage` measures 99.2 % of the design's lines (3,469 of 3,497) and
`make coverage` measured 99.2 % of the design's lines (3,469 of 3,497) and
97.0 % of its branches (8,933 of 9,213) over the unit tests and the top-level
suite, against a target of 90 % for each. Of the 59 cover points of the test
plan, 54 were hit, and the five that were not are listed below. These figures
come from the design before the two-stage scheduler and the queue rework were
merged, and they have not been measured again since.

`make mutants` settles M05 and M27 by eqy proofs of equivalence, which took
20.5 and 4.5 minutes with two jobs on a shared machine. Every other row builds
the top-level testbench again for its copy. The first build of the merged
testbench took 21 minutes with two compile jobs on that machine, and a mutant
build whose testbench objects were already in the compiler cache took about
2.5 minutes. The top-level suite itself runs in about 4 minutes with two tests
at a time. Of the new rows M31 to M46, M31 and M33 are killed by
`ordering_merge_partial` and M34 by `random_indep4`, M32 survives its two
top-level tests, and M35 to M46 have not been run yet.

`make formal` runs bounded checks from reset: slot exclusivity of the slot
engine at two layers in both organizations and both rates (72 cycles deep) and
queue conservation at two read and two write entries (24 cycles deep), each
with a cover run that reaches every cover point. No check is an unbounded
proof yet. The commit point has its own proof and cover run.

## Synthesis and layout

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
Synthesis and layout use the stock OpenROAD flow on ASAP7, with one flow
configuration (`syn/config.mk`) and one constraint file
(`syn/constraints.sdc`) for every block. You need OpenROAD-flow-scripts with
`FLOW_HOME` naming its `flow` folder, Icarus Verilog and Verilator. Each
target writes under `build/` and prints its progress as it runs.

| Target | What it runs |
|---|---|
| `make synth` | every unit and `lmc_top` at full size (64+64 entries, eight layers), timed at the slow corner (WC) |
| `make pnr` | layout of each unit, or of the submodules of a large unit, through detailed route, timed at WC and BC |
| `make gls` | the synthesized `lmc_top` from an unknown state through reset in Icarus, and one top-level test on the netlist in Verilator |

`LMC_UNITS` selects blocks by module name or build name, and `NUM_CORES`
sets the threads of each flow step (2 by default). A layout passes when every
signal net is routed, the router reports no DRC violation, and setup and hold
slack are not negative at WC and BC. Each build records the commit it ran on.
`python3 syn/table.py synth build/synth --readme README.md` and
`python3 syn/table.py pnr build/pnr --readme README.md` rewrite the tables
below from the flow reports, and fail on a report that is missing or that they
cannot parse.

### Timing constraints

The core clock `clk` has a period of 3.0 ns and the APB clock `pclk` 5.0 ns,
and the two are asynchronous. A port not listed below is given 40 % of the
period outside the block, as input or output delay. Every input also has a
minimum delay of 20 ps and every output a hold margin of 20 ps. Inputs are
driven by a `BUFx2` and outputs load 3.9 fF.

The interfaces between units get their own split of the period. For each
group the table gives the share used on the driving side, from the clock edge
to the port. The driving unit must deliver the signal within that share and
the receiving unit gets the rest, so the layouts on both sides of a path add up
to one period. Paths that cross a unit boundary combinationally are also timed
whole in the synthesis of `lmc_top`.

| Ports | Driving side | Reason |
|---|---|---|
| `cfg`, `regs_all_cfg` | 10 % | Active configuration registers, changed only at a commit with the request path empty |
| `sched_all_cmd` | 10 % | The issue register, which also drives the PHY pins |
| `sched_queue_pick` | 60 % | Stage 2 of the scheduler picks combinationally in the cycle that loads the issue register, and the queue only decodes the entry |
| `map_queue_req`, `map_queue_valid` | 10 % | Address-map output register, which feeds stage 2 directly on the idle fast path |
| `queue_map_*_ready`, `queue_sched_*` | 10 % | Registers in the queue (per-direction ready and every field of the queue view) |
| `sched_queue_wr_closed` | 10 % | Register in the scheduler |
| `bank_sched_*_ok` | 45 % | Decoded combinationally in the bank engine from its timers, the timing set and the issue register, and registered per entry by stage 1 of the scheduler. The bank engine needs about 1,250 ps |
| `phy_slot_rd_beat` | 45 % | Passed from the PHY pins through one gate in the PHY interface, and decoded and registered in the slot engine |
| `slot_host_early_cpl` | 70 % | The last beat of a burst, decoded at the PHY pins and assembled into the line that the host port loads into its R register in the same cycle. The slot engine needs about 850 ps after the 40 % of the pins |
| `slot_all_cpl`, `slot_scrub_addr` | 50 % | Assembled from the decoded capture register of the slot engine and loaded into the R register, the queue and the scrubber. The host port needs about 1,050 ps from the tag to the head of its read tags |
| `split_tags_*` | 65 % | Inside the host port, the read splitter decodes each access from the AR channel combinationally, and the read tags only write it into the allocated tag |
| `host_seq_idle`, `map_seq_idle`, `queue_seq_empty`, `scrub_seq_idle` | 10 % | Safe-point flags, registered in their units |
| `rst_n`, `preset_n` of a unit | 10 % | Driven by a reset synchronizer in `lmc_top`, so the layout checks recovery and removal |

At `lmc_top` the reset ports are false paths, because they only clear the two
reset synchronizers.

### Synthesis

Each unit is synthesized flat. `lmc_top` is synthesized hierarchically
(`SYNTH_HIERARCHICAL`), so that abc maps each unit on its own, because a flat
full-size top spent over 1.5 hours in abc. Modules below 1,000 gate
equivalents are still flattened into their parent. The hierarchical netlist
is timed whole with the same constraint file, so a path between units is timed
from its launching to its capturing register and the port budgets apply only
at the pins of `lmc_top`.

`make synth` gives these figures at WC, with slack in ps. Minutes are the
elapsed time of the synthesis steps, which depends on the load of the machine.
A unit not listed has not been synthesized with the present constraints. A
commit written as `pnr@32a62a1+sched@ff2f82f+queue@d7db6fc+periph@f3ae0a6`
names an exported copy of those branches merged. The `lmc_bank_timing` netlist
was synthesized on that copy and timed again with the constraints of commit
c041f1a, which changed only the port budgets of the bank readiness.

<!-- synth table begin -->
| Unit | Entries | Commit | Cells | Worst slack | Failing endpoints | Register to register | Minutes | Worst path |
|---|---|---|---|---|---|---|---|---|
| `lmc_refresh_power` |  | pnr@932a61f+sched@ff2f82f+queue@d7db6fc+periph@f3ae0a6 | 2,203 | +381 | 0 | +1,628 | 1 | init_all_done -> pwr_init_debt_clear (in2out, 5 levels) |
| `lmc_phy_if` |  | pnr@32a62a1+sched@ff2f82f+queue@d7db6fc+periph@f3ae0a6 | 2,070 | +109 | 0 | +2,562 | 1 | phy_rd_valid[0] -> phy_slot_rd_beat[146] (in2out, 1 levels) |
| `lmc_apb_cdc` |  | pnr@932a61f+sched@ff2f82f+queue@d7db6fc+periph@f3ae0a6 | 346 | +1,655 | 0 | +2,760 | 0 | cdc_regs_req$_DFFE_PN0P_/QN -> cdc_regs_req (reg2out, 1 levels) |
| `lmc_scrub` |  | pnr@932a61f+sched@ff2f82f+queue@d7db6fc+periph@f3ae0a6 | 3,430 | +177 | 0 | +2,197 | 0 | state_q[0]$_DFF_PN1_/QN -> scrub_seq_idle (reg2out, 1 levels) |
| `lmc_regs` |  | pnr@932a61f+sched@ff2f82f+queue@d7db6fc+periph@f3ae0a6 | 16,349 | +107 | 0 | +1,991 | 2 | u_config.active_timing_sel_q$_DFFE_PN0P_/QN -> regs_all_cfg[682] (reg2out, 2 levels) |
| `lmc_reconfig_seq` |  | pnr@932a61f+sched@ff2f82f+queue@d7db6fc+periph@f3ae0a6 | 17,220 | +140 | 0 | +2,403 | 2 | map_seq_copy_ready -> seq_map_spare_wr[45] (in2out, 10 levels) |
| `lmc_addr_map` |  | pnr@32a62a1+sched@ff2f82f+queue@d7db6fc+periph@f3ae0a6 | 40,292 | +129 | 0 | +1,235 | 11 | map_queue_valid$_DFF_PN0_/QN -> map_queue_valid (reg2out, 1 levels) |
| `lmc_axi_host` |  | pnr@32a62a1+sched@ff2f82f+queue@d7db6fc+periph@f3ae0a6 | 60,378 | -389 | 602 | +1,784 | 7 | u_read_split.burst_valid_q$_DFFE_PN0P_/QN -> host_seq_idle (reg2out, 11 levels) |
| `lmc_bank_timing` |  | pnr@c041f1a+sched@ff2f82f+queue@d7db6fc+periph@f3ae0a6 | 81,411 | +110 | 0 | +2,090 | 16 | cfg[682] -> bank_sched_refpb_ok[112] (in2out, 19 levels) |
<!-- synth table end -->

The synthesis of the full-size `lmc_top` also gives the worst path of each
combinational crossing between units, and the worst path that ends in each
unit instance wherever it starts. No run of it has finished yet (see Known
issues), so both tables below are empty.

<!-- crossing table begin -->
<!-- crossing table end -->

<!-- top unit table begin -->
<!-- top unit table end -->

### Layout

`make pnr` lays out the units in the order below, smallest and most settled
first. Units above about 50,000 cells are laid out as their submodules, and
the scheduler at reduced depth:

| Unit | Laid out as |
|---|---|
| `lmc_refresh_power`, `lmc_phy_if`, `lmc_apb_cdc`, `lmc_scrub`, `lmc_regs`, `lmc_reconfig_seq`, `lmc_addr_map` | the whole unit |
| `lmc_axi_host` | `lmc_host_read_split`, `lmc_host_read_tags`, `lmc_host_read_data`, `lmc_host_write` |
| `lmc_bank_timing` | `lmc_bank_layer` with the tCCD logic of layer 0 (eight instances in the unit) |
| `lmc_slot_engine` | `lmc_slot_write`, `lmc_slot_read` |
| `lmc_scheduler` | the whole unit at 16 read and 16 write entries |
| `lmc_cmd_queue` | `lmc_queue_rd_entries`, `lmc_queue_wr_entries`, `lmc_queue_fill`, `lmc_queue_forward`, `lmc_queue_data_buffer` |

The glue logic of a unit laid out as submodules (for example the channel
timers of the bank engine) is covered only by the synthesis of the unit and of
`lmc_top`. The die of each layout is sized from its cell area at 40 %
utilization, or larger where the ports need more edge than that gives (about
0.1 um per port bit).

<!-- pnr table begin -->
| Unit | Parameters | Commit | Cells | Cell area (um^2) | Setup WC | Setup BC | Hold WC | Hold BC | Unrouted nets | DRC | Check |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `lmc_refresh_power` |  | pnr@32a62a1+sched@ff2f82f+queue@d7db6fc+periph@f3ae0a6 | 2,481 | 282 | +322 | +475 | +30 | +22 | 0 | 0 | passed |
| `lmc_host_read_split` |  | pnr@9c75ea0+queue@74254bc+periph@26ebf5a | 1,284 | 157 | +32 | +394 | -1 | +8 | 0 | 0 | failed: hold at WC |
<!-- pnr table end -->

Slack is in ps. `lmc_host_read_split` ran before the layout used a hold
margin, and its reset removal missed by 0.8 ps at WC after detailed route.
`lmc_phy_if` reached global route on pnr@694a495+queue@74254bc+periph@26ebf5a
with setup slack of +102 at WC and +205 at BC, and hold slack of +21 at WC and
+18 at BC. `lmc_host_read_tags` missed setup by 109 ps after placement (see
Known issues). Every other layout unit has not been run to the end with the
present constraints.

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
  waits 137 cycles against the bound of `AGE_CAP` + 64 = 128. The scheduler
  waits 141 cycles against the bound of `AGE_CAP` + 64 = 128. The scheduler
  now counts the request in the address-map output register as queued and
  serves only the snapshot of a forced refresh first, but the test still sees
  polite refreshes go to a bank with requests that arrived four or more cycles
  before, and the long waits occur with no refresh to the read's own bank.
- `refresh_all_bank_mode` fails around all-bank refreshes: reads wait 226 and
  writes 261 cycles against 192 with four independent layers, 309 and 360
  with four merged layers.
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
- `sched_refresh_age_cap` fails: 89 polite refreshes of layer 0 go below a
  debt of 6 to a bank with queued requests. No request waits longer than
  `AGE_CAP` + 64 = 128 cycles in the same run.
- `refresh_all_bank_mode` fails around all-bank refreshes: reads wait 202 and
  writes 218 cycles against 192 with four independent layers, 284 and 304
- `commit_sched_fields` fails: no power-down is entered in the idle gaps
  after `PD_ENABLE` is committed with closed page and all-bank refresh.
- Read latency with eight independent layers at half rate is 20 cycles beyond
  RL, because the burst's spread alone is 12 to 15 cycles. The target applies
  at full rate, where all four configurations meet it.
- Timing at 3.0 ns is not met (see the `make synth` table). The scheduler
  now picks in two registered stages from look-ahead readiness, and its row
  in the table predates that change. The queue at 16+16 still misses by 580 ps on the row state of the
- `sched_refresh_age_cap` fails: a request to a bank near a refresh waits 136
  cycles against the bound of `AGE_CAP` + 64 = 128. After a forced refresh the
  polite REFPBs of a layer go out every two to three cycles, and each new
  pointer bank's reads are still in the request pipeline, so they pile up on
  one layer. A minimum gap between polite refreshes, or counting requests in
  the address-map stage as queued, would fix it. Neither is specified yet.
- `refresh_all_bank_mode` fails for the same reason around all-bank
  refreshes (312 cycles against 192 seen with four merged layers).
- Read latency with eight independent layers at half rate is 19 cycles beyond
  RL, because the burst's spread alone is 12 to 15 cycles. The target applies
  at full rate, where all four configurations meet it.
- `refresh_all_bank_mode` fails around all-bank refreshes: reads wait 220 and
  writes 224 cycles against 192 with four independent layers, 286 and 342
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
- `commit_sched_fields` fails on the merge of the scheduler, queue and
  periphery branches: no power-down entry follows the commit of `PD_ENABLE`
  (no PDE over 4,183 column commands). The cause was not analysed.
- Read latency with eight independent layers at half rate is 19 cycles beyond
  RL, because the burst's spread alone is 12 to 15 cycles. The target applies
  at full rate, where all four configurations meet it.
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
- Timing at 3.0 ns is not shown yet for the units that are being pipelined
  (scheduler, queue, address map, bank engine and slot engine) or for
  `lmc_top`. They have not been synthesized with the present constraints, and
  the layouts of the host port, the bank engine, the slot engine, the
  scheduler and the queue have not been run.
- `make gls` has not been run on a synthesized `lmc_top`, because no netlist
  of the top was available yet.
- Timing at 3.0 ns is not shown yet for `lmc_top`, the scheduler, the queue
  or the slot engine. On a machine loaded to about 35 runnable jobs on 8 cores,
  the hierarchical full-size `lmc_top` synthesis reached abc of the fifth bank
  layer when `make synth` stopped it at its 90-minute limit
  (`LMC_FULL_TIMEOUT`). A second run on the merged branches had mapped 88 of
  its kept modules, up to the scheduler, after 65 minutes and was stopped.
  The unit builds of the scheduler and the slot engine were stopped in abc and
  the queue did not start. The layouts of the host port, the bank engine, the
  slot engine, the scheduler and the queue have not finished.
- `lmc_axi_host` misses 3.0 ns by 389 ps (`make synth`). `host_seq_idle` is
  decoded combinationally from the read splitter and the write path (11
  levels), while the constraints time the safe-point flags as registers. The
  early completion into the read tags misses by 112 ps on the host side. In
  the layout of `lmc_host_read_tags`, the ID lookup and tag write that follow
  the AR handshake miss by 109 ps, because the path from the AXI pins through
  the splitter into the tags needs about 3.06 ns.
- The early read completion runs from the PHY read pins of `lmc_top` through
  SECDED decode and line assembly into the R register in one cycle. With 40 %
  of the period outside the block for the pins, about 850 ps in the slot
  engine and about 1,050 ps in the host port, the budget adds up to about
  3.1 ns, so the path is expected to miss 3.0 ns. It is reported as "PHY read
  pins to the R register" once the top synthesis finishes.
- `make gls` has not been run, because the reduced `lmc_top` (16+16 entries)
  also ran past the 90-minute synthesis limit, so no netlist of the top exists
  yet.
- `lmc_phy_if` has 3,595 port bits, so its die is sized by the pins at 4 %
  utilization. Its detailed route grew to 5.1 GB at 30 % of the first
  iteration after 17 minutes and was stopped, so it has timing only up to
  global route.
- The queue accepts a request only while both queues keep a free entry, so the
  read and write queues are never full at the same time. This was seen in the
  queue's formal harness and not analysed further.
- Slot exclusivity relies on a scheduler rule (consecutive column commands
  keep their direction and change layer) that no checker asserts yet. The
  formal checks are bounded (72 and 24 cycles), not proofs.
- Not yet covered by top-level tests, though built and covered by unit tests:
  the timing-set and rate switch, live row sparing, and two controllers on
  one APB bus. No coverage is collected yet.
- The slang checks of the lint with checkers fail because the scrub
  checker declares `state_q` as `logic [1:0]` while the scrubber's own
  `state_q` is of the enum type `lmc_scrub_state_e`, and slang rejects the
  mismatch in the bind. The checker port must take the enum type.
- The clock-seen flags of the APB crossing, host port and register checkers
  take their value at declaration and are then assigned procedurally. This is
  waived in the checker lint because the flags record the first clock edge
  and cannot be reset by the reset they qualify.
- The address-map commit waits for four consecutive idle cycles of the host
  port, pipeline and queues rather than one exact empty signal.
- The APB crossing resets its handshake flops with the AND of both resets, so
  their reset release is not synchronized to `pclk`.
- The bank engine is one cycle more conservative than the specification for
  write recovery and write-to-read, and applies tCCD across directions.
- `timing_exact_pairs` fails: an ACT or PRE that follows a power-down exit
  issues one cycle after tXP allows, five times in both organizations, and
  one PRE in the merged rank nine cycles after. Every other pair, write
  recovery, write-to-read and a WR after an RD under the rule that bursts keep
  their command order on the bus included, issues at its exact minimum.
- A write's ACT waits until the reads queued beside it have issued, 5 to 7
  cycles after the timing rules allow it. The specification does not require
  otherwise, so `timing_exact_pairs` reports these activates and does not
  judge them.
- The formal checks are bounded (72 and 24 cycles), not proofs.
- No coverage is collected yet.
- `switch_refresh_owed` fails at the quarter refresh interval. A commit made
  while a refresh is forced never reaches SRE: the controller issues REFPB at
  the rate the debt accrues, the debt stays at 5 with activates stopped, and
  the queued requests never complete. At the default rate its six switches
  pass.
- `sparing_live`, `sparing_scrub_log`, `sparing_restart_limit` and
  `dual_sibling_throughput` stop on the address-map checker assertions
  `a_internal_needs_room` (when a copy starts) and `a_copy_bypass` (while a
  column under copy is hammered) since the two-stage scheduler was merged.
  Before that merge the last three passed, the scrubber logged the spare row
  as specified, and the sibling matched the quiet run in every bin.
- `sparing_live` also misses its bound: while a row is copied and the write
  queue is full, a read of the row under copy waits 394 cycles against the
  bound of 320, and 25 of 4,336 requests pass it. Without the copy
  (`+no_copy`) the worst wait is 323 cycles on the same bank. No stale read
  was seen. The test sends 10 % of its requests to the row and keeps each
  layer at a quarter of the traffic. An earlier version sent 30 % to the row
  and put about half of the column commands on one layer, which no scheduler
  can serve within the bound.
- No top-level test holds 64 reads and 64 writes outstanding at once, so the
  cover point `c_queues_both_full` is not hit.
  one APB bus. Their cover points (`c_commit_timing_switch`,
  `c_commit_rate_switch`, `c_commit_spare_swap`) are not hit.
- No test changes the bus from write to read at the smallest gap
  (`c_turn_write_read_tight` is not hit). The cause was not analysed.
- The functions of the three packages carry no Verilator line or branch
  points, so `make coverage` does not measure them.
- The queue is about 177,000 cells at full size, three times the plan's
  estimate, and the slot engine about 129,000.
- CI takes longer than the half-hour aim. Every mutant rebuilds the
  top-level testbench, and the proof of M05 alone takes about 20 minutes. The
  coverage stage was not timed on the merged design.
- Mutant M32 (the scheduler ignores the sequencer's quiesce) survives
  `random_indep4` and `sched_write_stream_age_cap`. Only a timing-set switch
  raises that quiesce, and no top-level test runs one yet. Its unit test has
  not been tried on it.
- The two survivors of the first draw (M05, M27) change the reset value of a
  flag that is never read before it is loaded. `make mutants` now proves both
  equivalent with eqy, so no row is waived. The proof of M05 reads the queue
  at 16 read and 16 write entries, because at 64 entries its merge logic is
  too large for the solver.
  estimate, and the slot engine about 128,000.
- The mutants run against unit tests only. CI takes longer than the
  ten-minute aim, mostly in the scheduler and slot-engine unit tests and the
  testbench builds. Two survivors (M05, M27) change the reset value of a flag
  that is never read before it is loaded; they are waived as equivalent by
  reading the code, not proved with eqy or mcy.
