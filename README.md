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
`rumur`) and `make formal` the SymbiYosys checks. The sign-off targets are
described under "Synthesis and layout".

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

`make formal` runs bounded checks from reset: slot exclusivity of the slot
engine at two layers in both organizations and both rates (72 cycles deep) and
queue conservation at two read and two write entries (24 cycles deep), each
with a cover run that reaches every cover point. No check is an unbounded
proof yet. The commit point has its own proof and cover run.

## Synthesis and layout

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

## Known issues

Tests that fail today are listed in `dv/tests/known_failures.txt`. They run in
every suite and are reported as `KNOWN`, not counted as failures.

- `sched_refresh_age_cap` fails: a request to a bank near a refresh waits 136
  cycles against the bound of `AGE_CAP` + 64 = 128. After a forced refresh the
  polite REFPBs of a layer go out every two to three cycles, and each new
  pointer bank's reads are still in the request pipeline, so they pile up on
  one layer. A minimum gap between polite refreshes, or counting requests in
  the address-map stage as queued, would fix it. Neither is specified yet.
- `refresh_all_bank_mode` fails for the same reason around all-bank
  refreshes (312 cycles against 192 seen with four merged layers).
- `scrub_poison_pattern` fails: a host read logs a CE event on a line that the
  scrubber read while the line was being written, which the reference model
  does not allow. The poison word itself now logs nothing, as specified. The
  case was not analysed. The scrubber also logs the address produced by the
  active map, not the spare row.
- An intermediate build also showed `scrub_under_traffic` logging such a CE
  event. The test passes on the current design.
- Read latency with eight independent layers at full rate is 13 cycles, one
  above the requirement (four independent layers give 9 against a budget of
  8). The architecture's budget assumes tXP is hidden, but PDX reaches the PHY
  one cycle after ARVALID at the earliest and tXP is 3 cycles, so the RD can
  leave no earlier than four cycles after the AR handshake. At half rate the
  independent organizations miss as the architecture predicts for eight
  layers.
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
- The address-map commit waits for four consecutive idle cycles of the host
  port, pipeline and queues rather than one exact empty signal.
- The APB crossing resets its handshake flops with the AND of both resets, so
  their reset release is not synchronized to `pclk`.
- The bank engine is one cycle more conservative than the specification for
  write recovery and write-to-read, and applies tCCD across directions.
- The queue is about 177,000 cells at full size, three times the plan's
  estimate, and the slot engine about 128,000.
- The mutants run against unit tests only. CI takes longer than the
  ten-minute aim, mostly in the scheduler and slot-engine unit tests and the
  testbench builds. Two survivors (M05, M27) change the reset value of a flag
  that is never read before it is loaded; they are waived as equivalent by
  reading the code, not proved with eqy or mcy.
