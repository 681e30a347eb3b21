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

- AXI4 slave with 512-bit data: INCR, WRAP and FIXED bursts of up to 256
  beats, narrow and unaligned transfers, early W data, per-ID read order
  through a 64-line read buffer with an idle bypass, DECERR beyond the
  configured capacity.
- 64 reads and 64 writes outstanding at once. Each direction waits only for
  an entry of its own queue, and a request of the other direction passes a
  held one only on another line.
- One request pipeline with a per-bit address map and a 32-entry row-sparing
  table, shared by host, scrub and copy requests.
- First-ready first-come-first-served scheduling in two registered stages
  from look-ahead bank and slot readiness. Stage 1 decides the bank policy
  and every hold per entry, and stage 2 only masks, picks and multiplexes.
  An age cap counted from the AXI handshake, a hit-streak limit per bank, QoS
  classes, read and write drain watermarks and an idle fast path for a read
  into an empty channel.
- Independent (one rank per layer) and merged (one rank across all layers)
  organizations for 2, 4 or 8 layers, at full rate (four beats a cycle) and
  at the half-rate point (two beats a cycle), chosen at boot. The layers share
  the 128-bit TSV bus in time slots.
- SECDED (72,64) per 64-bit word with poisoned codewords, patrol scrub with
  write-back, and an error log.
- Per-bank and all-bank refresh with a debt of up to eight postponed or pulled
  in refreshes, power-down and self-refresh.
- Two timing sets switched in service through self-refresh, address-map
  commits at an exact safe point, and live row sparing with a copy engine.
- Counters, interrupts and every register behind an APB port on its own clock,
  described in [sw/lmc_regs.h](sw/lmc_regs.h).

The specification of every port, register and rule is
[doc/interface.rst](doc/interface.rst). How the units divide the work is in
[doc/microarchitecture.rst](doc/microarchitecture.rst), the findings of the
design review with their fixes are in
[doc/design_review.rst](doc/design_review.rst), and how coverage and the
mutants are measured is in [doc/coverage.rst](doc/coverage.rst).

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
eqy, and lcov on the `PATH`. The continuous-integration entry point installs
the Debian packages it needs, runs every check and prints a closing
`N passed, N failed` line:

```
bash .ci/run
```

It calls these targets, which you can also run alone:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced builds, once on the design and once with its bound checkers (implicit nets are errors) |
| `make test` | unit testbenches of the scheduler, queue, slot engine, sequencer and the other units that have one, and the top-level tests of `dv/tests/list.txt` |
| `make elab` | Yosys elaboration of the whole design, rejecting latches, loops and bad drivers |
| `make coverage` | the tests of `make test` on their builds, which carry coverage counters, then the line and branch figures of `rtl/` and the test plan's cover points |
| `make mutants` | each deliberate test bug of `dv/mutants/table.tsv` against the one test that must catch it |
| `make formal` | the SymbiYosys proofs, bounded checks and cover runs of `formal/` |

Each unit testbench is built in the slot that then runs it, and the top-level
tests start once their shared binary exists, ahead of the unit checks still
waiting for a slot. Compiled objects are shared through ccache. `JOBS` sets
the number of checks that run at once, `BUILD_JOBS` the compile jobs of the
top-level testbench (`JOBS` by default), and `BUILD` the build folder (`build`
by default).

### Continuous integration

`.ci/run` runs the stages side by side and gives each its own share of the
cores that `nproc` reports. The tests (every core but one, and every core for
the compile of the top-level testbench), the mutants (a job per core), lint
and elaboration (one job each) start together. Coverage follows the test
stage and merges the data its runs left. The proofs (a quarter of the cores)
start once the top-level testbench is built. Every line of a stage carries its
name in brackets, and each stage prints its start, its own time and its end as
offsets from the start of the checks.

Each check runs in a session of its own, and the kernel shares the cores
between sessions first (autogroup scheduling), so a build with eight compile
jobs gets no more than a one-job test. The top-level testbench build, which
every top-level test and most mutant rows wait for, the proofs, whose limit
is wall-clock time, and the scheduler unit test, the longest check, therefore
keep the default weight, while every other check and the one session that
holds all mutant copies run at the weight of nice 10. Once the build has ended, the other sessions share the
machine equally.

The testbenches that a mutant row runs (the top-level testbench and the unit
testbenches named in the table) are built with `-fno-inline -fno-dfg
--output-groups 0`, so each module keeps its own C++ files and no
temporaries are numbered across modules. The test stage builds each of them
once, and the mutant copies use the same flags and the same ccache, so a copy
recompiles only the files of its faulted module. The other unit testbenches
keep Verilator's grouped files. Every testbench but the two-instance and
reduced ones carries the coverage counters, so each test runs once in CI. The test stage records each
result as it ends, and a mutant row starts as soon as its own test has passed
on the product. A row whose test fails, or has no result when the test stage
ends, fails without being run. Each row runs only the test that it names. The
search for that test runs outside CI when a row is added (`make mutant-search
ROWS="M47"`), and `python3 dv/mutants/draw.py --repoint` moves rows whose
line has moved after an RTL change. Both are described in
[doc/coverage.rst](doc/coverage.rst).

The last `.ci/run` on this machine, on a clean clone of commit 8946435 with
an empty `HOME` on its 8 cores, with one layout finishing during its first
minutes, took 1,433 s for its checks and ended with 303 passed and 0 failed. The mutants end last, because
each row waits for its own test, and the rows of the top-level tests start
only once the top-level testbench is built and their test has passed. The
compiler cache of the test builds served 89 % of the compiles of the mutant
copies.

| Stage (commit 8946435) | Jobs on 8 cores | Start | Time |
|---|---|---|---|
| lint | 1 | +0 s | 350 s |
| elab | 1 | +0 s | 143 s |
| test | 7 | +0 s | 785 s |
| coverage | 1 | +785 s | 4 s |
| formal | 2 | +406 s | 264 s |
| mutants | 8 | +0 s | 1,433 s |

The scheduler unit test runs its phases in four processes side by side
(`dv/unit/run_parts.sh`, with the count in `dv/unit/scheduler/parts`) and
merges their coverage, and took 348 s with its build in the run above. Its
mutant rows run it the same way. The last row to end was M47, whose test
`train_pd_long_txp_indep` passes late in the test stage. A copy compiles
with half of `JOBS`, or with `JOBS` divided by the rows running once fewer
than two run, because a copy keeps its job count to the end of its build.
Measured on a loaded machine
with the flags of the test build, the top-level testbench takes 2,260 s of CPU
to compile with the coverage counters, and the Verilator front end of a mutant
copy takes 37 s of CPU. A trial that built the two-instance bench into the
same binary raised that front end to 97 s, because its two controllers carry
counters too, and was taken back.

Tests whose names begin with `dual_` run on a second testbench, built as
`build/dual/Vtb`, in which two controllers share one APB bus with a select
each and have their own AXI traffic and stack model. The stack model checks
every command against the timing set active at that moment in every
top-level test.

Tests whose names begin with `reduced_` run the test named by the rest of the
name on `build/reduced/Vtb`, the top-level testbench built with its
parameters `RD_ENTRIES` and `WR_ENTRIES` at 16, the queue depth of the
reduced build. The suite passes `+rd_entries=16 +wr_entries=16`, from which
the checks take the depth, and the testbench refuses to run at another depth
without them. It is built only when the list names such a test, beside the
top-level testbench at the lower weight, and its tests start once both are
built. It carries no coverage counters, because its tests repeat full-size
tests on the same lines. It takes about 300 s of CPU to compile.

To run some checks only, name them after the group, for example
`python3 dv/run_suite.py test top_random_indep4 unit_regs`. Checks that fail
today are listed in `dv/tests/known_failures.txt` with their reason. They run
in every suite and are reported as `KNOWN`, not counted as passed or failed.

Outside CI, `make model` runs the Murphi ordering and switch models (Debian package
`rumur`), and `make synth`, `make pnr` and `make gls` are described under
"Synthesis and layout".

## Measured results

Figures come from `make test`, printed by the top-level tests named below as
`MEASURE` lines, with the default timing set 0 unless the test says otherwise.

| Target | Test | Measured | Requirement |
|---|---|---|---|
| Slot use, four independent layers, random 64-byte reads, 64 outstanding, refresh on | `perf_slot_use` | 90.5 % | at least 85 %, met |
| Slot use, four merged layers, random 64-byte reads across the capacity | `perf_slot_use_merged4` | 38.6 % | reported, tFAW bounds it at 40 % |
| Same, random reads within one open row of each bank | `perf_slot_use_merged4` | 100.0 % | reported |
| Idle row-hit read latency beyond RL from power-down, full rate: independent 4 and 8, merged 4 and 8 layers | `perf_read_latency` | 8, 12, 5, 6 cycles | at most 12, met |
| Same at half rate (reported only) | `perf_read_latency` | 12, 20, 7, 9 cycles | reported |
| Worst read wait under a saturating write stream, age cap 128 | `sched_write_stream_age_cap` | 157 cycles | age cap + 64 = 192, met |
| Worst wait of a request to the bank at the refresh pointer, reset values | `sched_refresh_age_cap` | 81 cycles | `AGE_CAP` + 64 = 392, met |
| Worst waits around all-bank refreshes, four independent and four merged layers, reset values | `refresh_all_bank_mode` | reads 190 and 383, writes 358 and 387 cycles | 392, met |
| Worst wait with a hot row on one bank, merged random traffic, reset values | `sched_hot_row_merged` | 359 cycles, slot use 28.7 % | 392, met |
| Worst wait of any request under a hot-row stream with misses to its bank, four independent and four merged layers, reset values | `sched_hot_row_bank_misses` | 440 and 373 cycles | 392, missed with independent layers |
| Same at the organization's `AGE_CAP` and `HIT_LIMIT` (193 and 4 independent, 327 and 8 merged) | `sched_hot_row_bank_misses_org` | 351 and 365 cycles | 257 and 391, missed with independent layers |
| Worst wait of a snapshot read of a forced refresh with later high-QoS reads, age cap 32 | `sched_forced_refresh_late_qos` | 41 cycles, row port 0 idle at most 7 cycles | age cap + 64 = 96, met; 30, met |
| One row hit and one conflict to an open bank for every pair of priority classes, latest RD beyond the later of the opening write's tWR and the pair's earliest issue, four independent and four merged layers, refresh off | `sched_hit_conflict_classes` | 26 and 26 cycles, no hang | at most 35 and 32 (two row visits from the specification's timings), met |
| Fill read against a host read on one open bank, write offset -8 to 8 cycles from the read, both roles, four independent and four merged layers | `sched_fill_conflict_sweep` | no stack-model violation, tightest RD to PRE 3 cycles (tRTP) in both | reported |
| Largest count of hits that pass one older request in a row visit, reset values, four independent, four merged, and four merged at tCCD_L 1 | `sched_hit_limit_arrival` | 2, 2 and 3 | `HIT_LIMIT` + 1 = 3, 3 and `HIT_LIMIT` + 2 = 4, met |
| Reads and writes outstanding together | `queue_outstanding_64_64` | 64 and 64 | 64 and 64, met |
| Commands later than the timing rules and the request pipeline allow, directed pairs in both organizations | `timing_exact_pairs` | 0 of 133, none early | none, met |
| Timing-set and rate switch under random traffic with 64 outstanding, set 0 to 1 and back, overhead beyond tCKESR + tXS | `switch_full_traffic` | 89 and 147 cycles | at most 300, met |
| Same after core resets that cut a switch short | `reset_core_mid_switch` | 136 and 94 cycles | at most 300, met |
| Timing-set switch to set 1 at full rate with longer core timings, and back | `switch_same_rate` | 137 and 89 cycles | at most 300, met |
| Timing-set switches committed with refresh owed, quarter refresh interval | `switch_refresh_owed` | 160 to 168 cycles, highest debt 8 | at most 300 and a debt of at most 8, met |
| Same with the write queue above `WR_HIGH_MARK` at each commit | `switch_refresh_owed_drain` | 151 to 171 cycles, highest debt 8 |
| Highest refresh debt with `REFRESH.ENABLE` cleared at a forced debt of 5 to 7 and set again 2,000 cycles later, quarter interval, four independent layers, three seeds | `refresh_reenable_debt` | 8, forced refreshes go on to a debt of 4 while the enable is clear, `REF_DEBT` equal to the stack model in 128 of 128 reads per seed | at most 8, met |
| Highest refresh debt with forced refreshes in a chain, eight independent layers, set 1, quarter interval, 70 % writes, three seeds | `refresh_debt_forced_chain` | 8 on every layer, no ACT or column command to the held bank | at most 8, met | at most 300 and a debt of at most 8, met |
| Row sparing: longest wait of any request while a row is copied live under uniform random traffic over the capacity, 64 open, 1 % of requests on the row under copy, write queue full during the copy, `WR_HIGH_MARK` 64 and `WR_LOW_MARK` 32, other registers at reset values, four independent and four merged layers | `sparing_random_indep4`, `sparing_random_merged4` | 370 and 585 cycles, no stale read | `AGE_CAP` + 64 = 392, missed with merged layers |
| Same with mixed traffic: a direction drawn with equal chance in every cycle and a line sent in it while fewer than 64 of that direction are open, 1 % of the requests on a row copied live after 3,000 cycles, every register at its reset value, four independent layers (six seeds) and four merged layers (two seeds) | `sparing_mixed_indep4`, `sparing_mixed_merged4` | 488 to 514 and 638 to 642 cycles during the copy, no stale read | 392, missed |
| Longest wait while a row is copied live with 10 % of requests on it (a hot row), write queue full during the copy, `WR_HIGH_MARK` 64 and `WR_LOW_MARK` 32, other registers at reset values | `sparing_live` | 425 cycles | 392, missed |
| Same at the organization's `AGE_CAP` and `HIT_LIMIT`, four independent and four merged layers | `sparing_live_org_indep4`, `sparing_live_org_merged4` | 443 and 562 cycles | 257 and 391, missed |
| Worst wait under uniformly random full lines with 64 reads and 64 writes open, 20 % high QoS, four independent layers, reset values, 30,000 cycles, four seeds | `wait_bound_random_indep4` | 459 to 487 cycles | 392, missed |
| Same with half reads and half writes, at most 64 of each open, two seeds | `wait_bound_random_indep4_balanced` | 355 and 357 cycles | 392, met |
| Same traffic with 1 % of it on one row that is copied and swapped live, saturating (four seeds) and balanced (four seeds) | `wait_bound_copy_indep4`, `wait_bound_copy_indep4_balanced` | 490 to 656 and 389 to 493 cycles | 392, missed |
| Reads sent behind a write held on the full write queue in self-refresh, and writes behind a held read, both depths | `queue_held_write_reads_pass`, `queue_held_read_writes_pass` and their `reduced_` runs | 8 of 8 enter their queue | 8, met |
| Worst wait with writes held behind the full write queue, 16+16 build at the reset marks, ten seeds | `reduced_sched_held_write_wait` | 370 to 412 cycles, four seeds above 392 | 392, missed on four seeds |
| Same in the full-size build with `WR_HIGH_MARK` 127 above the depth | `sched_held_write_wait` | 429 cycles | 392, missed |
| `ERR_DECERR` after 100 read and 100 write bursts beyond the capacity offered together | `decerr_count_mixed` | every access counted, read right after the last response | exact, met |
| Copy reads of one column that a host writes every cycle during its copy | `sparing_restart_limit` | 0 reach the PHY, the copy completes | at most 5, met |
| Sibling completions in 14 bins of 1,000 cycles while the other controller switches timing sets twice, commits a map and spares a row | `dual_sibling_throughput` | 4,459, equal to the quiet run in every bin | equal, met |
| Switch overhead of the reconfigured controller in that run | `dual_sibling_throughput` | 29 and 132 cycles | at most 300, met |

The reset values are `AGE_CAP` 328 and `HIT_LIMIT` 2, derived in the
specification. Every figure with a requirement fails its test when it is
missed.

The switch overhead is counted from the cycle after the `COMMIT.GO` write
completes to the first ACT, RD or WR after SRX. The wait of a request is
counted to the first column command of its direction to its line after its
handshake, or to its first R beat when it is forwarded. In `sparing_live` and `sparing_random_*` copy
commands look the same at the PHY, so a read there ends at the last RD to its
line that can still have supplied its first R beat, and a write is matched to
the spare row only after the swap. With four merged
layers every random read needs an ACT to the one rank, so tFAW (four
activates in 10 cycles) bounds slot use at 40 %. The row-hit figure is limited
only by the column command rate, so a lost cycle per column command would show
there.

### Hot-row share

The specification gives, in "Capacity of one bank for one row", the share of
all requests that one row can take before its bank falls behind, for the DRAM
and for the design at `HIT_LIMIT`. `sparing_live` and
`sched_hot_row_bank_misses` take these plusargs, so you can run them away
from their list settings:

| Plusarg | Effect |
|---|---|
| `+organization=indep4` or `merged4` | one organization only (`sparing_live` runs four independent layers by default, `sched_hot_row_bank_misses` both) |
| `+org_limits` | `AGE_CAP` and `HIT_LIMIT` of the organization's column of the wait budget instead of the reset values |
| `+row_percent=N` | `sparing_live`: share of the requests sent to the row under copy (10 by default, at most 25 with independent layers) |
| `+hot_percent=N` | `sched_hot_row_bank_misses`: share of the new requests that go to the hot row, with 32 open, instead of 24 hot and 8 other misses open |

For example, `build/top/Vtb +test=sparing_live +verilator+seed+93
+organization=merged4 +org_limits +row_percent=20`. The sweeps below ran
with the list seeds (93 and 104) on commit 9aeb8a5, before reads could pass a
held write and before the repairs of the watermarks and PREA. On the present
tree `sparing_live` at 10 % measures 425 cycles. For `sparing_live` the share is the one
set with the mirror (writes are half of the requests, 60 % during the
copy), and the sent share comes out at about 0.9 of it. For
`sched_hot_row_bank_misses` it is the measured share of finished requests,
which has no mirror. The test's own setting gives 57.5 % and 66.6 %.

| Test, organization, setting | Shares run, worst wait in cycles | Largest passing share | Design share | DRAM share |
|---|---|---|---|---|
| `sparing_live`, 4 independent, reset (bound 392) | 0 %: 380, 2 %: 387, 4 %: 397, 6 %: 410, 8 %: 533, 10 %: 484, 12 %: 525, 15 %: 518, 20 %: 610, 25 %: 596 | 2 % | 6.6 % | 14.3 % |
| `sparing_live`, 4 independent, organization (bound 257) | 0 %: 320, 2 %: 261, 4 %: 321, 8 %: 351, 10 %: 378, 12 %: 398 | none | 9.0 % | 14.3 % |
| `sparing_live`, 4 merged, reset (bound 392) | 0 %: 507, 5 %: 534, 10 %: 603, 20 %: 636, 40 %: 750 | none | 17.2 % | 45.5 % |
| `sparing_live`, 4 merged, organization (bound 391) | 0 %: 460, 5 %: 515, 10 %: 635, 20 %: 586, 40 %: 675 | none | 35.7 % | 45.5 % |
| `sched_hot_row_bank_misses`, 4 independent, reset (bound 392) | 8.5 %: 361, 16.7 %: 359, 31.5 %: 378, 57.5 %: 440 | 31.5 % | 9.5 % | 20.0 % |
| `sched_hot_row_bank_misses`, 4 independent, organization (bound 257) | 5.6 %: 315, 9.0 %: 303, 16.9 %: 293, 30.0 %: 339, 59.6 %: 351 | none | 12.9 % | 20.0 % |
| `sched_hot_row_bank_misses`, 4 merged, reset (bound 392) | 16.6 %: 372, 30.0 %: 360, 46.2 %: 437, 66.6 %: 373 | 66.6 % (46.2 % missed) | 23.8 % | 55.6 % |
| `sched_hot_row_bank_misses`, 4 merged, organization (bound 391) | 17.3 %: 374, 32.7 %: 403, 48.3 %: 369, 62.1 %: 383, 68.9 %: 365 | 68.9 % (32.7 % missed) | 45.5 % | 55.6 % |

The hot-row test passes above the DRAM's share, because its traffic is a
closed loop of 32 open requests, so a bank that falls behind slows the whole
channel instead of letting its queue grow. With four merged layers
`sparing_live` also misses with `+no_copy` and no request to the row (515
cycles), so that miss comes from the phase with the full write queue, not
from the copy.

## Coverage and mutants

`make coverage` measured, in the `.ci/run` on commit 8946435, 99.3 % of
the design's lines (of 4,071) and 98.4 % of its branches (of 10,745) over the
unit tests and the top-level suite, against a target of 90 % for each.
Checkers and cover modules are excluded, each with its reason in
`dv/coverage/exclusions.vlt`. All 59 cover points of the test plan are hit.
The points and the tests that hit them are listed in
[doc/coverage.rst](doc/coverage.rst).

The rows of `dv/mutants/table.tsv` are deliberate test bugs, each applied by
`make mutants` to a copy of the design and run against the one test that the
row names. The table has 45 of the 46 rows drawn so far (30 in the first draw
and 16 in the second) and M47, a row written by hand that drops the exit-time
wait of the retrain grant. Seven rows had been taken out when their text left its
line (M04 and M29 with the read-return change, M13 with the rework of the
address map's grants, and M01, M32, M34 and M40 with the rebuilt scheduler),
although only the job of M40 is gone from the design. The line of M32 only
changed its alignment. The other six are back as extra rows with their
original faults on the lines that now do their jobs. M40 set a per-bank
precharge hold flag that the rebuilt scheduler no longer has, because stage 1
recomputes the precharge veto every cycle. The table was never redrawn and no
fault was rewritten in place. Rows whose line moved were re-pointed with
`draw.py --repoint` (M02 and M28, whose text stands on several lines, by
hand), and the test of each row was narrowed to the one that kills it.
M43 follows the read-kind function, which moved from the address map into
`lmc_pkg`, with its fault and its test unchanged. M04, M06 and M29 moved into
`lmc_slot_read_control` when the read side was split for layout. M29 kept its
text, and M04 and M06 are back with their faults on the lines that now do their
jobs.
[doc/coverage.rst](doc/coverage.rst) gives the lines of the six rows and the
history of the table.

Two rows carry text that is not the literal output of their operator. M34's
line now compares a two-bit class code whole, so no invert is left to drop,
and its new text has the effect of the dropped invert (the classes whose
urgent bit is clear take the urgent candidates). M22's line reads the bank
engine's self-refresh flag since the sequencer lost its own copy, and the
row applies the same operator to the new operand.

The last `.ci/run` (commit 8946435) ran all 46 rows, each against the one
test it names, and printed this count:

| Result | Rows | Count |
|---|---|---|
| Killed by its test | every other row | 41 |
| Proved equivalent with eqy | M05, M27, M29, M46 | 4 |
| Waived | M37 | 1 |
| Failed | | 0 |

M29 is equivalent because the capture valid that it sets to one is reloaded
at the first edge after reset, and its two readers are masked by registers
that the same reset clears. M37 is waived with its reason in
`dv/mutants/waivers.txt`, because it leaves RLAST high after the last R beat
while RVALID is low, which no AXI master samples. It is the one waived row of
the two that the rules allow.

## Formal verification

`make formal` runs every SymbiYosys file in `formal/` at two layers of two
banks and prints one result line per run. A proof is an unbounded result of
abc pdr or of k-induction with smtbmc. A bounded check starts from reset and
holds only up to its depth. Each harness also has a cover run that must reach
every cover point. A run that fails, ends undecided or passes the time limit
(`FORMAL_TIMEOUT`, 600 s) counts as failed. The times below come from the
formal stage of the `.ci/run` on commit 092057a, with two jobs beside the
other stages. In the last run (commit 8946435) all 22 runs passed, in 264 s
for the stage. The time of `sched_progress` comes from a run of its own
`sby` file on a shared machine, not from that stage.

| Property | Runs | Engine | Result | Time |
|---|---|---|---|---|
| Slot exclusivity: bursts admitted by the slot engine never share a lane, every beat lies in a slot of its own layer, and the direction gaps hold | `slot_exclusive`, `_half`, `_merged`, `_merged_half` | abc pdr | proved | 19 to 35 s each |
| Column rule of the scheduler at 2+2 entries: a column command goes only to a layer that the slot engine admitted two cycles before, and back-to-back column commands keep their direction and change layer (merged, never back to back at half rate) | `sched_column_rule` | abc pdr | proved | 108 s |
| Bank progress of the scheduler at 2+2 entries: a bank that has a request of the current direction, no forced refresh and readiness for the next command of every such request holds a stage-1 candidate in the next cycle, so a bank whose readiness is withheld for at most three cycles in a row waits at most four | `sched_progress` | smtbmc yices, k-induction over 6 cycles | proved | 138 s |
| The slot engine drives write lanes and expects read beats exactly where the reference placement puts them | `slot_placement`, `_half`, `_merged`, `_merged_half` | abc bmc3 | bounded, 72 cycles | 145 to 300 s each |
| Queue conservation at 2+2 entries: every accepted read is in exactly one place until it issues or is forwarded, a write is never lost or issued twice, occupancy counts match | `queue_conservation` | smtbmc yices, k-induction over 8 cycles | proved | 50 s |
| Commit point of the sequencer: an apply lasts one cycle, only while a commit is pending and only at the safe point of its groups. The sequencer never presents PDX, and presents SRE only after a cycle with the stack awake and the refresh and power unit idle | `commit` | abc pdr | proved | 6 s |
| Shadow commit of the register block: the map, policy and select groups change only at the edge after an apply or `INIT.START`, each changed group takes its shadow there and the others keep their value, and a timing set changes only at `COMMIT.GO` while inactive | `commit_config` | smtbmc yices, k-induction | proved | 5 s |

The slot harnesses take the scheduler's column rule as an assumption, and
`sched_column_rule` proves that rule on `lmc_scheduler` with free queue,
bank and slot inputs. Those inputs are constrained only by the queue's
contract that an entry keeps its address and fill flag while it stays valid
and that the age matrix orders every pair of valid entries. The queue proof
asserts the first part, and `lmc_cmd_queue_checker` asserts it in every
simulation that contains the queue. The slot proofs cover the
engine's admission, that is, the lanes that the reference placement gives
every admitted burst. Whether the engine then drives and expects its beats in
exactly those lanes is the bounded `slot_placement` check.

`sched_progress` states progress for the candidates of stage 1, not for the
pick. A bank counts as free in a cycle when no forced refresh targets it and
the bank and slot readiness holds for what each of its requests of the
current direction needs next (ACT for a closed row, PRE for a conflict, the
column command and its slot for a hit). The harness assumes that the
same-bank matrices match the bank indices of every pair of valid entries,
which `lmc_cmd_queue_checker` asserts, and that a bank with requests is not
free for at most three cycles in a row. The bound of four cycles is those
three cycles plus the stage-1 register. Quiesce, maintenance commands,
polite refresh, `SCHED.IN_ORDER`, the hit limit and the request classes are
free. A request of the other direction waits for the direction switch, and a
candidate may still lose the pick to an older one. Both are limited by the
age cap, which does not give the wait bound under every traffic (see Known
issues), and are measured by the wait-bound tests, not by this proof.

The queue proof needs invariants beside the conservation properties, because
induction may start from any state in which the assertions hold. They are
asserted in `lmc_queue_formal` and proved with the rest:

- A selected read or write entry is the one in the issue register. A
  selected or issued write needs no fill, waits for no older entry and holds
  no fill line.
- Pin and read-wait counts equal the read entries that cause them, where a
  wait that a read ended by issuing still counts in the next cycle, and no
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
`a_col_admitted`, and bank progress, `a_bank_progress`), `lmc_cmd_queue_checker` (with the queue invariants above
that can be seen from the queue's own signals), `lmc_reconfig_seq_checker`
and `lmc_regs_checker`.

## Synthesis and layout

Synthesis and layout use the stock OpenROAD flow on ASAP7, with one flow
configuration (`syn/config.mk`) and one constraint file
(`syn/constraints.sdc`, which reads the budget table of `syn/budgets.tcl`)
for every block. You need OpenROAD-flow-scripts with
`FLOW_HOME` naming its `flow` folder, Icarus Verilog and Verilator. Each
target writes under `build/` and prints its progress as it runs. None of them
runs in CI, because together they take hours.

| Target | What it runs |
|---|---|
| `make synth` | every unit and `lmc_top` at full size (64+64 entries, eight layers), timed at the slow corner (WC) |
| `make pnr` | layout of each unit, or of the submodules of a large unit, through detailed route, timed at WC and BC |
| `make gls` | the synthesized `lmc_top` at 16 read and 16 write entries from an unknown state through reset in Icarus, and one top-level test on that netlist in Verilator |

`LMC_UNITS` selects blocks by module name or build name, and `NUM_CORES`
sets the threads of each flow step (2 by default). A layout passes when every
signal net is routed, the router reports no DRC violation, and setup and hold
slack are not negative at WC and BC. Each build records the commit it ran on.
`python3 syn/table.py synth build/synth --readme README.md` and
`python3 syn/table.py pnr build/pnr --readme README.md` rewrite the tables
below from the flow reports, and fail on a report that is missing or that they
cannot parse. Units named after the build folder replace only their own rows
and keep the others.

### Timing constraints

The core clock `clk` has a period of 3.0 ns and the APB clock `pclk` 5.0 ns,
and the two are asynchronous. Inputs are driven by a `BUFx2` and outputs load
3.9 fF. Every input has a minimum delay of 20 ps, because a receiving block
assumes that its inputs change no earlier than 20 ps after the clock edge.
Every output has a hold margin of 20 ps, written as a minimum output delay of
-20 ps, so data at an output must hold for 20 ps after the edge. A block
without a clock port, such as the mask and row units of the scheduler, is
timed against a virtual clock of the same period, so its budgets constrain
its paths from input to output.

The pins of `lmc_top` (the AXI channels, the APB slave, the PHY pins and
`irq`) are given 40 % of their clock period outside the block, as input or
output delay, both in `lmc_top` and in the unit or submodule that owns them.
Every other port of a block that `make synth` or `make pnr` builds, apart from
the clocks and resets, lies on an interface between blocks and must match
exactly one row of the budget table in `syn/budgets.tcl`, which the
constraint file reads. A row gives the share of the period used on the
driving side, from the clock edge to the port. The driving block must deliver
the signal within that share and the receiving block gets the rest, so the
two shares of every path between blocks add up to exactly one period. Paths
that cross a unit boundary combinationally are also timed whole in the
synthesis of `lmc_top`.

The shares follow the delay on each side. A registered output gets 10 %. For
a combinational output the driving side gets its logic depth over the depth
of both sides, counted in a generic gate mapping of each block, rounded to
5 % and kept between 10 % and 85 %. A port of a layout submodule that its
parent feeds through glue logic from a port with a row gets that row's share
plus the delay of the glue. Outputs that only the bound checkers read get
10 % when registered and 85 % otherwise, because nothing in the logic receives
them.

`python3 syn/check_ports.py` elaborates every block that `make synth` and
`make pnr` build (module or build names select some of them), lists its ports
and fails on a port that is not a clock, a reset or a pin of `lmc_top` and
matches no row or more than one. It takes under a minute for all 34 blocks.
`syn/run` runs the check on the selected blocks before it starts and runs
nothing if one fails, and the constraint file stops with an error on such a
port when the flow loads it.

The APB crossing is timed, not cut by clock groups. The request, the
acknowledge and the resets reach the other clock only through two-flop
synchronizers, and the paths into those flops from the other clock are false
paths. Every other path between `pclk` and `clk` is the payload (address,
write data, direction) into the register block or the response (read data,
error) back. These paths have a maximum data-path delay of one `clk` period
(`set_max_delay -ignore_clock_latency`) and no hold check, so they settle
before the synchronized handshake samples them. The constraint file stops
with an error when it finds no synchronizer flops on both sides.

| Ports | Driving side | Receiving side | Reason |
|---|---|---|---|
| `cfg`, `regs_all_cfg` | 10 % | 90 % | Active configuration registers, changed only at a commit with the request path empty |
| `sched_all_cmd` | 10 % | 90 % | The issue register, which also drives the PHY pins |
| `sched_queue_pick` | 60 % | 40 % | Stage 2 of the scheduler picks combinationally in the cycle that loads the issue register, and the queue only decodes the entry |
| `map_queue_req`, `map_queue_valid` | 10 % | 90 % | Address-map output register, which feeds stage 2 directly on the idle fast path |
| `queue_map_rd_ready`, `queue_map_wr_ready`, `queue_sched_*` (entry view, counts, free, older, due) | 10 % | 90 % | Registers in the queue (per-direction ready and every field of the queue view) |
| `sched_queue_wr_closed` | 10 % | 90 % | Register in the scheduler |
| `bank_sched_*_ok` | 45 % | 55 % | Decoded combinationally in the bank engine from its timers, the timing set and the issue register, and registered per entry by stage 1 of the scheduler. The bank engine needs about 1,250 ps |
| `slot_sched_rd_ok`, `slot_sched_wr_ok` | 60 % | 40 % | Decoded combinationally in the slot engine from the issue register and the timing set, through the slot arithmetic and the gap compares (about 25 logic levels, 1,500 ps). Stage 1 of the scheduler selects them by direction, ANDs them into the column candidates and registers them per entry |
| `phy_slot_rd_beat` | 45 % | 55 % | Passed from the PHY pins through one gate in the PHY interface, and decoded and registered in the slot engine |
| `slot_host_early_cpl` | 80 % | 20 % | The last beat of a burst, decoded at the PHY pins and assembled into the line that the host port loads into its R register in the same cycle. The slot engine needs about 900 ps after the 45 % of `phy_slot_rd_beat`, and the host port only selects the line and its response into the R register |
| `slot_all_cpl`, `slot_scrub_addr` | 50 % | 50 % | Assembled from the decoded capture register of the slot engine and loaded into the R register, the queue and the scrubber. The host port needs about 1,050 ps from the tag to the head of its read tags |
| `slot_host_early_next*` | 55 % | 45 % | The tag of the next cycle's early completion, found in the calendar and read records of the slot engine about 1,150 ps after the configuration. The read tags look it up over 64 tags and register the bypass flags in about 500 ps |
| `slot_phy_frame_start` | 30 % | 70 % | Combinational from the active configuration in the cycle of a frame restart. The PHY interface passes it to `phy_frame_start` through one gate, and that pin keeps its 40 % |
| `queue_slot_wline` | 85 % | 15 % | The write line of the issued entry, from the data buffer's read port and the queue's merge, registered by the slot engine |
| `host_seq_idle`, `map_seq_idle`, `queue_seq_empty`, `scrub_seq_idle` | 10 % | 90 % | Safe-point flags, registered in their units |
| `host_map_rd*`, `host_map_wr*` | 10 % | 90 % | Output registers of the host port, read by the address map's request select |
| `map_host_rd_ready`, `map_host_wr_ready` | 50 %, 55 % | 50 %, 45 % | Read and write grants of the address map's request select, decoded from the queue's ready and the competing requests, and taken into the accept registers of the host port |
| `map_seq_copy_ready`, `map_scrub_ready` | 50 %, 80 % | 50 %, 20 % | Copy and scrub grants of the same select. The copy engine decides its next request and its sparing-table write from its grant, and the scrubber only loads its next state |
| `scrub_map_req*`, `seq_map_copy_req*` | 25 % | 75 % | About six levels of logic after a register in the scrubber and the copy engine, about 600 ps after layout. The address map needs about 2,150 ps after them for the map, the sparing compare, the request select and its output register, and the copy request also reaches the copy grant |
| `seq_map_spare_wr` | 80 % | 20 % | Built in the copy engine from `map_seq_copy_ready` in about 12 levels (about 600 ps), and decoded and written into the sparing table of the address map (about 600 ps) |
| `regs_map_spare_raddr*`, `map_regs_spare_rdata*` | 10 %, 80 % | 90 %, 20 % | The index leaves a register of the register block, the address map reads its 32-entry sparing table, and the entry goes straight into a register of the register block |
| `cdc_regs_*`, `regs_cdc_*` | 10 % | 90 % | Registers on both sides of the APB crossing, which also has its maximum delay of one `clk` period |
| `host_regs_decerr`, `init_regs_state`, `pwr_regs_debt`, `queue_regs_err`, `queue_regs_rd_count`, `queue_regs_wr_count`, `scrub_regs_err`, `seq_regs_spare_done`, `slot_regs_data_slots`, `slot_regs_err`, `slot_regs_total_slots` | 10 % | 90 % | Status, counts and error events for the register block, registered in their units |
| `regs_init_start`, `regs_map_spare_wr`, `regs_seq_commit`, `regs_seq_spare_start` | 10 % | 90 % | Commands of the register block, which are registers |
| `seq_regs_commit_apply`, `seq_regs_busy` | 65 %, 35 % | 35 %, 65 % | The apply step, decoded from the state of the sequencer and the safe-point flags, loads the active configuration. The busy flag is decoded from the state register and read into the status word |
| `pwr_regs_state` | 40 % | 60 % | Encoded from the power-state flags in one gate and decoded into the status word |
| `bank_all_closed`, `bank_all_open`, `host_pwr_idle`, `host_queue_fwd_ready`, `init_all_done`, `init_host_open`, `init_seq_training`, `map_pwr_idle`, `map_seq_copy_restart`, `map_seq_restart_col`, `pwr_sched_yield`, `queue_host_wr_ack`, `queue_sched_rd_same`, `queue_sched_rw_same`, `queue_sched_wr_same`, `queue_slot_rtag`, `queue_slot_rtag_valid`, `sched_pwr_idle`, `scrub_map_valid`, `seq_host_hold`, `seq_init_switch`, `seq_map_copy_valid`, `seq_map_copy_window`, `seq_pwr_block`, `slot_phy_wr_beat` | 10 % | 90 % | Registers in the driving unit, some behind at most two gates (the open flags of the layer engines ORed in the bank engine, the forward ready of the read data) |
| `queue_all_fwd` | 15 % | 85 % | The forward ready of each read entry, decoded from the fill registers of the forward unit in a few gates |
| `bank_all_open_row` | 15 % | 85 % | Open rows of the layer engines, selected per bank in the bank engine and compared with request rows in the queue, the scheduler and the slot engine |
| `bank_pwr_powerdown`, `bank_pwr_selfrefresh` | 10 % | 90 % | The power-down and self-refresh flops of the bank engine, the only copy of the power state, read by the refresh and power unit, the sequencer and the PHY interface |
| `init_sched_cmd*`, `pwr_sched_cmd*`, `seq_sched_cmd*`, their quiesce holds, `bank_sched_powerdown`, `ref_sched_req*` | 10 % | 90 % | Maintenance commands, holds and refresh requests, read by stage 2 and the issue enable with no logic in front, so they are registers in their units |
| `sched_all_quiesced` | 50 % | 50 % | An AND of the scheduler's quiesce hold, `bank_all_closed` and the empty issue stages, from which the PHY interface decides its next state |
| `sched_init_ready`, `sched_pwr_ready`, `sched_seq_ready` | 70 %, 70 %, 65 % | 30 %, 30 %, 35 % | Grants of stage 2 to the maintenance commands, which the wake input can withdraw. The PHY interface, the refresh and power unit and the sequencer advance their state with them |
| `pwr_init_debt_clear`, `init_pwr_training` | 55 %, 85 % | 45 %, 15 % | The refresh and power unit ANDs the cleared debts of the layers, the PHY interface decodes its next training state from it, and the refresh and power unit registers that state at once |
| `pwr_all_active` | 10 % | 90 % | Register in the refresh and power unit, ANDed with the power-state flags in the sequencer and the PHY interface |
| `bank_init_quiet` | 45 % | 55 % | The PDE readiness of the bank engine, decoded like `bank_sched_*_ok` and registered at once by the PHY interface for the retrain grant |
| `host_pwr_wake`, `host_sched_wake` | 45 % | 55 % | Timing exception for power-down exit. The AXI address valids reach the port-0 command register through one OR gate in the host port, so PDX follows ARVALID or AWVALID by one cycle and a PDE or idle SRE decided a cycle before the valid is withheld |
| `phy_seq_rate_ack`, `phy_pwr_temp_rate*` | 10 % | 90 % | PHY status inputs, registered at the boundary of the PHY interface |
| `split_tags_*` but the allocation inside the host port | 65 % | 35 % | The read splitter decodes each access from the AR channel combinationally, and the read tags only write it into the allocated tag |
| `split_tags_alloc` inside the host port | 70 % | 30 % | A few gates after `tags_split_available` in the read splitter, and the write enable of the allocated tag in the read tags |
| `tags_data_bypass_*`, `data_tags_bypass_fire` inside the host port | 15 %, 70 % | 85 %, 30 % | The bypass flags are registers in the read tags. The read data ANDs them with its own registered flags, the R channel's ready and the valid of `slot_all_cpl`, and the read tags retire and promote behind the fire |
| `capacity_log2`, `qos_threshold`, `data_enable`, `accept_enable` inside the host port | 10 %, 10 %, 10 %, 15 % | 90 %, 90 %, 90 %, 85 % | Configuration fields and `init_host_open` passed without logic, and `accept_enable` after one gate with `seq_host_hold` |
| `split_burst_valid` inside the host port | 10 % | 90 % | A register of the read splitter |
| `data_tags_complete*` inside the host port | 30 % | 70 % | Completions decoded from the capture registers of the read data in about 14 levels, which the read tags only write into the flags of the tag |
| `data_tags_select_enable` inside the host port | 35 % | 65 % | Decoded from the capture registers of the read data in a few gates |
| `tags_split_available`, `tags_data_pick_valid` inside the host port | 60 % | 40 % | The read tags find a free tag and pick the next tag to return over their 64 tags. The read splitter ANDs the free flag into its accept, and the read data ANDs the pick into the bypass fire |
| `tags_data_pick_burst_end`, `tags_data_pick_id`, `tags_data_pick_last_beat`, `tags_data_pick_resp`, `tags_data_pick_tag`, `tags_split_tag` inside the host port | 85 % | 15 % | Fields of the picked and the free tag, selected after the picks over 64 tags and only registered by the receiver |
| `split_decerr_event`, `write_decerr_event`, `write_idle_next` inside the host port | 80 %, 80 %, 85 % | 20 %, 20 %, 15 % | Decoded from the AXI channels in the read splitter and the write path. The glue sums the events into the count register and registers `host_seq_idle` |
| `limits*`, `layer_enable`, `ccd_enable` inside the bank engine | 10 % | 90 % | Registers per timing set behind the select by the active set, and the boot configuration |
| `chan_ok_next` inside the bank engine | 20 % | 80 % | A few gates from the issue register and the power-state and exit timers |
| `row_cmd*`, `col_cmd*` inside the bank engine | 15 % | 85 % | A layer compare and a two-way select after the issue register |
| `act_ok*` to `prea_next` of a layer engine | 45 % | 55 % | Leave the bank engine as `bank_sched_*_ok` with at most an AND across layers |
| `closed_next` of a layer engine | 55 % | 45 % | Meets only an AND across layers before the register of the closed flag in the bank engine |
| `open_q`, `open_row_q` of a layer engine | 10 % | 90 % | Registers of the layer engine |
| `capture_beats`, `capture_owner`, `cycle_count`, `slot_base`, `merged` inside the slot engine | 10 % | 90 % | Registers and a boot field passed to the write and read sides without logic |
| `beats_log2`, `layer_mask`, `read_latency`, `step_log2`, `write_latency` inside the slot engine | 15 % | 85 % | Slot geometry and latencies, decoded from the timing set and the boot configuration in a few gates |
| `read_room` inside the slot engine | 35 % | 65 % | A compare of the read records in a few levels, ANDed into `slot_sched_rd_ok` |
| `read_expect*`, `write_beat_index`, `write_beat_layer`, `rd_free_valid`, `wr_pin_count`, `wr_war_count` | 10 % | 90 % | Registers that only the bound checkers read |
| `enq_write_m1`, `fill_write_m1` | 20 % | 80 % | Registers of the data buffer that only the bound checkers read, behind the fan-out of the 512-bit write port |
| `read_done`, `read_pins_expect`, `fwd_busy`, `hold_busy` | 85 % | 15 % | Combinational outputs that only the bound checkers read |
| `rd_alloc`, `rd_drop`, `rd_free_index`, `rd_fwd`, `rd_link`, `rd_picked`, `rd_src_ready`, `rd_tag`, `rd_war`, `war_dec_*`, `wr_addr`, `wr_alloc`, `wr_closed`, `wr_filled`, `wr_first_free_index`, `wr_free_valid`, `wr_full`, `wr_issued`, `wr_newest`, `wr_picked`, `wr_poison`, `wr_strb`, `wr_waw`, `wr_waw_index`, `wr_waw_ready`, `wr_written`, `issue_index`, `issue_read_line`, `sched_closed`, `war_link` inside the command queue | 10 % | 90 % | Registers of the entry arrays and the glue, and fields of the issue register and the closed set passed without logic |
| `alloc_poison`, `alloc_qos_high`, `alloc_strb`, `alloc_tag`, `enq_addr`, `enq_write_data`, `enq_write_strb`, `issue_read_valid`, `issue_valid`, `merge_poison`, `merge_qos_high`, `merge_strb` inside the command queue | 15 % | 85 % | Fields of the address-map request or the issue register behind one or two gates |
| `enq_write_words`, `merge_request` inside the command queue | 20 % | 80 % | The word mask of an enqueued write and the merge request of the fill unit, a few gates after registers |
| `merge_grant`, `wr_needs_fill`, `wr_pinned` inside the command queue | 25 % | 75 % | The merge grant decoded from the request, and fill and pin flags decoded from entry registers |
| `enq_write_valid`, `rd_first_free`, `wr_complete`, `wr_first_free` inside the command queue | 30 % | 70 % | The first free entries, and the data-buffer write enable behind the merge grant |
| `alloc_past_cap`, `entry_line` inside the command queue | 35 % | 65 % | The age compare of a new request and the line that the fill unit serves |
| `pin_claim`, `rd_line_eq`, `wr_line_eq` inside the command queue | 40 % | 60 % | The read and write line compares against the request, and the pin claim built from the write line compare |
| `alloc_drop`, `alloc_link`, `alloc_waw_index`, `merge_index`, `src_done_index`, `fill_data_m1`, `fill_done_index` inside the command queue | 45 % | 55 % | Hazard links chosen from the line compares, and the fill completion and its data |
| `alloc_row_state`, `alloc_supersede`, `alloc_valid`, `enq_write_line`, `merge_valid`, `war_set` inside the command queue | 50 % | 50 % | Allocation and merge decisions for a new request, from the line compares, the free entries and `bank_all_open_row` |
| `alloc_age`, `alloc_war_any`, `alloc_waw`, `enq_write_rmw`, `copy_request`, `entry_hold`, `issue_data_m1` inside the command queue | 55 % | 45 % | Age and hazard fields of a new entry, the copy request and hold of the fill unit, and the data-buffer read of the issued entry |
| `copy_grant`, `copy_start_valid`, `pick_fast`, `pick_index`, `src_done_valid`, `entry_fill_ready`, `fill_done_valid` inside the command queue | 60 % | 40 % | `sched_queue_pick` passed to the entry arrays without logic, and the copy grant and fill completion after a few gates |
| `alloc_due`, `pick_fill_valid`, `pick_valid` inside the command queue | 65 % | 35 % | The pick decoded by direction and the due flag of a new request |
| `alloc_src_ready`, `alloc_waw_ready`, `fill_write_line` inside the command queue | 70 % | 30 % | Readiness of the hazard source of a new request and the line that the fill unit writes |
| `alloc_fwd`, `copy_start_index`, `copy_owner`, `portb_data_m1`, `portb_request` inside the command queue | 75 % | 25 % | The forward decision of a new read, the copy source, and the second data-buffer port |
| `fwd_retire_*`, `pin_dec_*` inside the command queue | 60 % | 40 % | Retire and unpin steps of the forward unit selected in the glue, about 1,150 ps into the cycle, which the entry arrays decode into their entry registers in about 500 ps |
| `portb_grant` inside the command queue | 60 % | 40 % | The grant of the second data-buffer port, about 1,000 ps into the cycle, after which the forward unit needs about 600 ps |
| `alloc_war_count`, `portb_read_valid`, `fill_done_bad`, `fwd_busy_next` inside the command queue | 80 % | 20 % | The hazard count of a new write, the grant of the second data-buffer port and the next busy flag of the forward unit |
| `copy_source`, `fill_write_keep`, `fill_write_valid`, `fill_write_words`, `fwd_denied`, `merge_pending_next`, `hold_busy_next`, `poison_*`, `portb_line`, `portb_read_line`, `rd_free_valid_next`, `retire_*`, `unpin_*`, `wr_free_valid_next` inside the command queue | 85 % | 15 % | The forward unit searches 64 read entries and the entry arrays find their next free entry, while the receiver only registers the result or writes the data buffer |
| `cmd_s1`, `cmd_empty_s1`, `chan_ok_s1`, `chan_refab_ok`, `pre_ok_s1`, `hit_any_s1`, `rd_stage_s1`, `wr_stage_s1`, `rd_class_s1`, `wr_class_s1`, `rd_odd_s1`, `wr_odd_s1`, `col_all_s1`, `col_group_s1`, `mode_write_s1`, `mode_write_s0`, `layer_active`, `eight_layers`, `in_order`, `ref_join_s0`, `sched_cfg`, `page_idle`, `hit_limit`, `all_bank`, `ref_all_bank`, `queue_sched_ent`, `queue_sched_due` inside the scheduler | 10 % | 90 % | The issue register, the stage-1 register, the registered readiness copies and organization, the direction register of the mode unit, the snapshot join flags, configuration fields and the queue view, passed without logic or behind at most two gates |
| `serve_limit`, `quiesce_s0`, `maint_pending_s0`, `entry_hold_s0`, `read_type_s0`, `write_type_s0`, `rd_read_type_s0`, `wr_read_type_s0`, `wr_write_type_s0`, `hit_s0`, `conflict_s0`, `rd_hit_s0`, `wr_hit_s0`, `rd_conflict_s0`, `wr_conflict_s0`, `ref_live_s0`, `bank_s0`, `rd_bank_s0`, `wr_bank_s0`, `qos_s0` inside the scheduler | 15 % | 85 % | The refresh time of the active set, the ORed holds and maintenance commands, the per-entry decode of the queue view, the refresh requests of present layers, and the bank and QoS fields passed across the candidacy units with their fan-out to every same-bank compare, a few gates after registers |
| `dir_valid_s0`, `rd_dir_valid_s0`, `wr_dir_valid_s0`, `odd_port_s0` inside the scheduler | 20 % | 80 % | The direction of each entry decoded against the mode register and its port from the queue view in about eight levels. The bank policy needs about 900 ps after them |
| `ref_rise_s0`, `fast_bank_s0` inside the scheduler | 20 % | 80 % | The rise of a forced refresh and the bank of the fast-path read |
| `rd_head_s0`, `wr_head_s0`, `ref_close_now_s0`, `ref_issued_s1` inside the scheduler | 25 % | 75 % | The in-order heads masked against the issue register, the refresh close compared with its registered request, and the refresh commands decoded from the issue register |
| `act_block_s0`, `pre_block_s0`, `rd_row_cand_s0`, `wr_row_cand_s0`, `rd_col_cand_s0`, `wr_col_cand_s0` inside the scheduler | 30 % | 70 % | The masks of stage 2 against the issue register, about ten levels in a unit whose die is sized by its ports, so the wires from the pins of the issue register take a share of their own |
| `idle_expired_s0` inside the scheduler | 30 % | 70 % | The expiry of the page timers, gated by the idle-close time and fanned out to every bank across a die sized by its ports. The row unit only ANDs it into its idle close |
| `head_found_s0` inside the scheduler | 35 % | 65 % | The OR of the column candidates, read by the row unit for the in-order row command |
| `fast_valid_s0`, `fast_block_s0`, `ref_queued_s0`, `ref_due_s0` inside the scheduler | 40 % | 60 % | The fast-path read checked against the registered open rows and masked against the issue register, and the queued and due requests of the candidacy units summed per layer, from which the refresh unit decides |
| `urgent_s0`, `rd_urgent_s0`, `wr_urgent_s0` inside the scheduler | 45 % | 55 % | The urgent flag of each entry, which the mode unit registers through its direction decision in about 17 levels |
| `rd_class_s0`, `wr_class_s0` inside the scheduler | 50 % | 50 % | The priority class one gate after `urgent_s0`, compared among same-bank peers by the bank policy |
| `ref_serve_s0`, `ref_close_next_s0`, `ref_block_s0`, `head_row_ready_s0`, `head_odd_s0` inside the scheduler | 55 % | 45 % | Serve and close decisions of the refresh unit, looked up per entry and per bank by stage 1, and flags of the column grant, after which the row unit needs about 850 ps |
| `col_issue_s0`, `head_field_s0`, `col_ready_s0`, `forced_cmd_s0`, `polite_cmd_s0`, `forced_chan_s0`, `polite_chan_s0` inside the scheduler | 60 % | 40 % | The valid of `sched_queue_pick` and the fields of its grant, bank readiness ANDed with the refresh close, and the refresh steps, which the refresh unit builds from the masks in about 750 ps and the row unit selects in about 700 ps |
| `ref_blocked_s0`, `rd_blocked_s0`, `wr_blocked_s0` inside the scheduler | 75 % | 25 % | The refresh block of each entry, looked up per bank in about eleven levels, which the mode unit drops from its direction decision in about 500 ps |
| `slot_ok_s0` inside the scheduler | 65 % | 35 % | `slot_sched_rd_ok` or `slot_sched_wr_ok` (60 %) selected by direction, and ANDed into the column candidates in about 400 ps |
| `col_none_s0`, `col_need_s0`, `col_cand_s0`, `row_need_s0`, `ref_joined_s0`, `rd_policy_s0`, `wr_policy_s0`, `hit_any_s0`, `row_issue_s0`, `col_rd_sel_s0`, `col_wr_sel_s0` inside the scheduler | 85 % | 15 % | Candidates, policy bits, row commands and column grants late in the cycle, which stage 1, the issue register and the mode unit register behind a few gates |
| `rst_n`, `preset_n` of a unit | 10 % | 90 % | Driven by a reset synchronizer in `lmc_top`, so the layout checks recovery and removal |

At `lmc_top` the reset ports are false paths, because they only clear the two
reset synchronizers.

The refresh unit of the scheduler receives the bank readiness from registers of
the scheduler, under the names of the bank engine's outputs
(`bank_sched_pre_ok`, `bank_sched_refpb_ok`, `bank_sched_refab_ok`). The budget
table lists these ports as registered copies of that unit, and the constraint
file times them at 10 % there instead of 45 %.

### Synthesis

Each unit is synthesized flat. `lmc_top` is synthesized hierarchically
(`SYNTH_HIERARCHICAL`), so that abc maps each unit on its own, because a flat
full-size top spent over 1.5 hours in abc. Modules below 1,000 gate
equivalents are still flattened into their parent. The hierarchical netlist
is timed whole with the same constraint file, so a path between units is timed
from its launching to its capturing register and the port budgets apply only
at the pins of `lmc_top`.

`make synth` gave these figures at WC, with slack in ps. `lmc_top` at full
size (64+64 entries, eight layers) meets 3.0 ns on commit ca4875c with
+309 ps, from register to register, with no failing endpoint (1,190,047
cells, 70 minutes of synthesis beside up to two layouts). Its worst path runs
from the scheduler's issue register through stage 2 to the switch count of
the direction mode (51 levels). At 16+16 entries the same RTL (commit
ca4875c) meets 3.0 ns with +611 ps. Both ran after the two splits of the
slot engine for layout. Each split is also proved equivalent at the ports of
the module it splits, from reset, with flops without reset starting at zero
on both sides, by a script that reads both commits from git and runs outside
CI:

- The read side into a read control and four data slices (commit 939e294).
  `formal/equiv/slot_read_split.sh` proves `lmc_slot_read` equal to its form
  before the split by induction over the flattened modules (`yosys-abc`
  `dprove` on a miter), in about five minutes.
- The beat ring of the write side into four bit slices (commit 47f4bda).
  `formal/equiv/slot_ring_split.sh` proves `lmc_slot_write` equal to its
  form before the split in the same way, with the line RAM mapped to flops
  on both sides, in about four minutes. Its BMC conflict limit is raised to
  20,000, because with the default limit a fault planted in the ring was
  still undecided after an hour, and with the raised limit it is reported as
  a counterexample in about two minutes.

Later changes to `syn/` alter layout settings of single units only. Minutes
are the elapsed time of the synthesis steps, which depends on the load of the
machine. The scheduler, like the top, is synthesized with its stages kept
apart.

`lmc_scheduler` and `lmc_cmd_queue` alone at 64+64 entries were last
synthesized on commits 4b4283c and 6dded72, whose RTL and budgets both
predate the present tree. The
scheduler then had +478 ps from register to register and missed only on 11
paths from input ports to output ports. The worst ran from the configuration
input through stage 2 to `sched_queue_pick` (51 levels, -679 ps). Within
`lmc_top` those paths start at registers.

<!-- synth table begin -->
| Unit | Entries | Commit | Cells | Worst slack | Failing endpoints | Register to register | Minutes | Worst path |
|---|---|---|---|---|---|---|---|---|
| `lmc_refresh_power` |  | ca4875c | 2,551 | +83 | 0 | +1,619 | 0 | pwr_regs_debt[15]$_DFFE_PN0P_/QN -> pwr_regs_debt[15] (reg2out, 2 levels) |
| `lmc_phy_if` |  | a334881 | 2,001 | +37 | 0 | +2,311 | 0 | init_state_q[3]$_DFF_PN0_/QN -> init_regs_state[0] (reg2out, 4 levels) |
| `lmc_apb_cdc` |  | a334881 | 346 | +155 | 0 | +2,760 | 0 | cdc_regs_req$_DFFE_PN0P_/QN -> cdc_regs_req (reg2out, 1 levels) |
| `lmc_scrub` |  | a334881 | 3,430 | +102 | 0 | +2,197 | 0 | scrub_regs_err[40]$_DFFE_PN0P_/QN -> scrub_regs_err[40] (reg2out, 2 levels) |
| `lmc_regs` |  | a334881 | 16,047 | +92 | 0 | +2,031 | 1 | u_config.config_regs_pending$_DFFE_PN0P_/QN -> regs_seq_commit[3] (reg2out, 3 levels) |
| `lmc_reconfig_seq` |  | ca4875c | 17,355 | +105 | 0 | +2,337 | 0 | seq_pwr_block$_DFFE_PN0P_/QN -> seq_sched_quiesce (reg2out, 2 levels) |
| `lmc_addr_map` |  | a334881 | 41,386 | +142 | 0 | +1,233 | 5 | map_queue_valid$_DFF_PN0_/QN -> map_queue_valid (reg2out, 1 levels) |
| `lmc_axi_host` |  | a334881 | 49,873 | +94 | 0 | +1,747 | 2 | axi_arvalid -> host_pwr_wake (in2out, 1 levels) |
| `lmc_bank_timing` |  | a334881 | 79,812 | +87 | 0 | +2,089 | 5 | g_layer[2].u_layer.open_q[2]$_DFFE_PN0P_/QN -> bank_all_open[34] (reg2out, 3 levels) |
| `lmc_slot_engine` |  | 5118c38 | 118,749 | +47 | 0 | +1,651 | 5 | queue_slot_wline[123] -> u_write.u_line_ram.g_tile[2].u_macro/wdata_in[12] (in2reg, 6 levels) |
| `lmc_scheduler` | 64+64 | 4b4283c | 555,740 | -679 | 11 | +478 | 112 | cfg[682] -> sched_queue_pick[9] (in2out, 51 levels) |
| `lmc_cmd_queue` | 64+64 | 6dded72 | 193,794 | +69 | 0 | +1,163 | 68 | queue_regs_rd_count[3]$_DFF_PN0_/QN -> queue_sched_rd_count[3] (reg2out, 2 levels) |
| `lmc_top` | 64+64 | ca4875c | 1,190,047 | +309 | 0 | +309 | 70 | u_scheduler/sched_all_cmd[23]$_DFF_PN0_/QN -> u_scheduler/u_mode/switch_count_q[3]$_DFFE_PN0P_/D (reg2reg, 51 levels) |
| `lmc_top` | 16+16 | ca4875c | 549,541 | +611 | 0 | +611 | 19 | u_scheduler/sched_all_cmd[23]$_DFF_PN0_/QN -> u_scheduler/u_mode/switch_count_q[3]$_DFFE_PN0P_/D (reg2reg, 47 levels) |
<!-- synth table end -->

The units synthesized on commits a334881 and ca4875c, and the slot engine on
commit 5118c38 after both of its splits, meet their port budgets in their
own synthesis, each under the budgets of its commit. Since commit a334881
the copy request has moved from 25 % to 22 % of the period, which the later
layouts of the sequencer and the address map meet. The slot engine's
closest paths are the write line from the queue into its line buffer
(+47 ps) and the early completion, whose budget rows were set earlier
(commit 45e2400) from the slot engine's own synthesis and are met here (the
slot engine needs about 900 ps from `phy_slot_rd_beat` and
about 1,150 ps from the configuration to the tag of the next early
completion).

The first table below gives the worst path of each combinational crossing
between units in the synthesis of `lmc_top` at full size (commit ca4875c).

<!-- crossing table begin -->
| Path | Slack | Levels | Startpoint | Endpoint |
|---|---|---|---|---|
| stage-2 issue to the queue | +508 | 48 | `u_scheduler/sched_all_cmd[3]$_DFF_PN0_/QN` | `u_cmd_queue/u_wr_entries/wr_pin_count[293]$_DFFE_PN0P_/D` |
| stage-2 issue to the bank engine | +1,535 | 24 | `u_scheduler/sched_all_cmd[69]$_DFF_PN0_/QN` | `u_bank_timing/bank_all_closed$_DFF_PN0_/D` |
| stage-2 issue to the slot engine | +1,356 | 23 | `u_scheduler/sched_all_cmd[23]$_DFF_PN0_/QN` | `u_slot_engine/layer_last_q[8]$_DFF_PN1_/D` |
| idle fast path | +1,537 | 29 | `u_addr_map/map_queue_req[644]$_DFFE_PP_/Q` | `u_scheduler/sched_all_cmd[69]$_DFF_PN0_/D` |
| queue view to stage 1 | +909 | 45 | `u_cmd_queue/u_rd_entries/queue_sched_rd_ent[487]$_DFFE_PP_/Q` | `u_scheduler/u_mode/rd_owed_q[30]$_DFF_PN0_/D` |
| bank readiness to the scheduler | +1,352 | 40 | `u_bank_timing/limits_q[309]$_DFF_PN0_/QN` | `u_scheduler/u_mode/switch_count_q[2]$_DFFE_PN0P_/D` |
| PHY read pins to the R register | +767 | 23 | `phy_rd_data[108]` | `u_axi_host.u_read_data/axi_rresp[1]$_DFFE_PP_/D` |
| PHY read pins to the read capture | +1,118 | 15 | `phy_rd_data[137]` | `u_slot_engine/u_read.g_slice[3].u_slice/capture_q[62]$_DFFE_PP_/D` |
| read completion to the R register | +910 | 35 | `u_slot_engine/cycle_count_q[0]$_DFF_PN0_/QN` | `u_axi_host.u_read_tags/early_now[0]$_DFFE_PP_/D` |
| read completion to the queue | +1,828 | 21 | `u_slot_engine/u_read.u_control/read_expect_beat[6]$_DFF_PN0_/QN` | `u_cmd_queue/u_fill/hold_bad[16]$_DFFE_PP_/D` |
<!-- crossing table end -->

The second table gives the worst path that ends in each unit instance,
wherever it starts.

<!-- top unit table begin -->
| Unit instance | Slack | Levels | Startpoint | Endpoint |
|---|---|---|---|---|
| u_addr_map | +952 | 42 | `u_addr_map/copy_turn_q$_DFF_PN0_/QN` | `u_addr_map/map_queue_req[347]$_DFFE_PP_/D` |
| u_apb_cdc | +2,661 | 6 | `u_regs/regs_cdc_error$_DFFE_PN0P_/QN` | `u_apb_cdc.apb_prdata[0]$_DFFE_PN0P_/D` |
| u_apb_rst_sync | +4,871 | 1 | `u_apb_rst_sync.meta$_DFF_PN0_/QN` | `u_apb_rst_sync.q$_DFF_PN0_/D` |
| u_axi_host | +763 | 23 | `axi_araddr[0]` | `u_axi_host.u_read_split.burst_left_q[6]$_DFFE_PP_/D` |
| u_bank_timing | +1,462 | 29 | `u_regs/u_config/regs_all_cfg[964]$_DFFE_PN0P_/QN` | `u_bank_timing/bank_all_closed$_DFF_PN0_/D` |
| u_cmd_queue | +508 | 48 | `u_scheduler/sched_all_cmd[3]$_DFF_PN0_/QN` | `u_cmd_queue/u_wr_entries/wr_pin_count[293]$_DFFE_PN0P_/D` |
| u_core_rst_sync | +2,871 | 1 | `u_core_rst_sync.meta$_DFF_PN0_/QN` | `u_core_rst_sync.q$_DFF_PN0_/D` |
| u_phy_if | +1,180 | 16 | `axi_arvalid` | `u_phy_if.init_sched_cmd[10]$_DFF_PN0_/D` |
| u_reconfig_seq | +1,139 | 15 | `axi_arvalid` | `u_reconfig_seq/seq_sched_cmd[10]$_DFF_PN0_/D` |
| u_refresh_power | +890 | 24 | `axi_arvalid` | `u_refresh_power/pwr_sched_yield$_DFF_PN0_/D` |
| u_regs | +1,851 | 20 | `u_regs/sel_q[6]$_DFFE_PN0P_/QN` | `u_regs/u_counters/err_count_q[144]$_DFFE_PN0P_/D` |
| u_scheduler | +309 | 51 | `u_scheduler/sched_all_cmd[23]$_DFF_PN0_/QN` | `u_scheduler/u_mode/switch_count_q[3]$_DFFE_PN0P_/D` |
| u_scrub | +1,474 | 29 | `u_slot_engine/u_read.u_control/read_expect_beat[6]$_DFF_PN0_/QN` | `u_scrub/block_q[26]$_DFFE_PN0P_/D` |
| u_slot_engine | +1,118 | 15 | `phy_rd_data[137]` | `u_slot_engine/u_read.g_slice[3].u_slice/capture_q[62]$_DFFE_PP_/D` |
<!-- top unit table end -->

### Layout

`make pnr` lays out the units in the order of `pnr_units` in `syn/run`,
smallest and most settled first. Units above about 50,000 cells are laid
out as their submodules. The scheduler's submodules and the queue's write
entry array are laid out at 16 read and 16 write entries, and the read entry
array (60,319 cells) at full size:

| Unit | Laid out as |
|---|---|
| `lmc_refresh_power`, `lmc_phy_if`, `lmc_apb_cdc`, `lmc_scrub`, `lmc_regs`, `lmc_reconfig_seq`, `lmc_addr_map` | the whole unit |
| `lmc_axi_host` | `lmc_host_read_split`, `lmc_host_read_tags`, `lmc_host_read_data`, `lmc_host_write` |
| `lmc_bank_timing` | `lmc_bank_layer` with the tCCD logic of layer 0 (eight instances in the unit) |
| `lmc_slot_engine` | `lmc_slot_ring` (one of the four ring slices of the write side), `lmc_slot_read_control`, `lmc_slot_read_slice` (one of the four data slices of the read side) |
| `lmc_scheduler` | `lmc_sched_mode`, `lmc_sched_refresh`, `lmc_sched_mask`, `lmc_sched_rows`, `lmc_sched_page`, `lmc_sched_cand` of the write queue, `lmc_sched_policy`, at 16 read and 16 write entries |
| `lmc_cmd_queue` | `lmc_queue_rd_entries` at full size, `lmc_queue_wr_entries` at 16 read and 16 write entries, `lmc_queue_fill`, `lmc_queue_forward`, `lmc_queue_data_buffer` |

The glue logic of a unit laid out as submodules (for example the channel
timers of the bank engine, the SECDED decoders of the read side, or the line
RAM, encoders, due and mask rings and ring select decoders of the write side)
is covered only by the synthesis of the unit and of
`lmc_top`. The die of each layout is sized from its cell area at 40 %
utilization (25 % for `lmc_sched_policy`, whose global route overflowed at
40 %), or larger where the ports need more edge than that gives. The
pin placer puts pins two routing tracks apart, about 0.1 um of edge per port
bit. The pins of `lmc_queue_fill` and `lmc_queue_rd_entries` are placed one
track apart instead, about 0.05 um per port bit. This gives the fill unit's
die a quarter of the core area (26 % utilization instead of 7 %), and on the
larger die its detailed route with six threads grew past 21 GB. The read
entry array's die is then sized by its cells at 40 %.

`make pnr` gives these figures, with slack in ps, and `syn/eco/vt_swap`
those of the bank policy. Each row names the commit that its layout ran on,
and for the bank policy also the commit of the LVT swap. The RTL has not
changed since commit fe4d40a except for the two splits of the slot engine
(commits 939e294 and 47f4bda, with 860ee09 in the read side), which changed
only `lmc_slot_read` and `lmc_slot_write` and added a type to `lmc_pkg`, and
whose layouts ran after them. For every row, the share of each port of the
unit in `syn/budgets.tcl` is the same on that commit as on the present tree
(compared port by port), and later changes to the constraint file and the
flow apply only to blocks without a clock, to the refresh unit's registered
copies, to the depth of the queue's entry arrays, to the utilization and
placement density of the bank policy, to the pin spacing of the fill unit
and the read entry array, and to a setup-repair margin of 60 ps for
`lmc_addr_map`, the slot engine's slices and read control, the queue's entry
arrays and fill unit, and the bank policy.

<!-- pnr table begin -->
| Unit | Parameters | Commit | Cells | Cell area (um^2) | Setup WC | Setup BC | Hold WC | Hold BC | Unrouted nets | DRC | Check |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `lmc_refresh_power` |  | ca4875c | 2,893 | 322 | +66 | +197 | +34 | +24 | 0 | 0 | passed |
| `lmc_phy_if` |  | c7f0c84 | 1,134 | 112 | +20 | +104 | +8 | +6 | 0 | 0 | passed |
| `lmc_apb_cdc` |  | 05d547f | 532 | 69 | +129 | +223 | +20 | +17 | 0 | 0 | passed |
| `lmc_scrub` |  | ac8727d | 4,598 | 575 | +103 | +213 | +48 | +27 | 0 | 0 | passed |
| `lmc_regs` |  | 18fd8cd | 20,595 | 2,861 | +76 | +200 | +10 | +12 | 0 | 0 | passed |
| `lmc_reconfig_seq` |  | ca4875c | 18,199 | 2,267 | +34 | +185 | +22 | +17 | 0 | 0 | passed |
| `lmc_host_read_split` |  | d71ac78 | 1,368 | 174 | +55 | +212 | +19 | +17 | 0 | 0 | passed |
| `lmc_host_read_tags` |  | 98a86fc | 14,809 | 2,021 | +70 | +300 | +25 | +18 | 0 | 0 | passed |
| `lmc_host_read_data` |  | 90ca44e | 15,988 | 2,241 | +97 | +200 | +48 | +8 | 0 | 0 | passed |
| `lmc_host_write` |  | 45e2400 | 22,175 | 3,297 | +109 | +213 | +44 | +28 | 0 | 0 | passed |
| `lmc_bank_layer` | HAS_CCD 1 | fe4d40a | 11,698 | 1,364 | +56 | +196 | +19 | +18 | 0 | 0 | passed |
| `lmc_slot_ring` |  | 5118c38 | 11,408 | 1,689 | +156 | +235 | +23 | +24 | 0 | 0 | passed |
| `lmc_slot_read_control` |  | 4ea3b57 | 23,089 | 2,785 | +34 | +94 | +21 | +19 | 0 | 0 | passed |
| `lmc_slot_read_slice` |  | 4ea3b57 | 9,961 | 1,342 | +91 | +309 | +76 | +45 | 0 | 0 | passed |
| `lmc_addr_map` |  | 4ea3b57 | 46,283 | 5,504 | +12 | +200 | +33 | +24 | 0 | 0 | passed |
| `lmc_sched_mode` | RD_ENTRIES 16, WR_ENTRIES 16 | 90ca44e | 844 | 92 | +114 | +224 | +24 | +21 | 0 | 0 | passed |
| `lmc_sched_refresh` |  | ca4875c | 5,257 | 536 | +29 | +94 | +17 | +18 | 0 | 0 | passed |
| `lmc_sched_mask` | RD_ENTRIES 16, WR_ENTRIES 16 | a6e027c | 3,360 | 355 | +20 | +268 | +85 | +39 | 0 | 0 | passed |
| `lmc_sched_rows` | RD_ENTRIES 16, WR_ENTRIES 16 | 4ed2f37 | 8,123 | 788 | +49 | +436 | +96 | +46 | 0 | 0 | passed |
| `lmc_sched_page` |  | 4ed2f37 | 8,712 | 1,103 | +102 | +353 | +19 | +16 | 0 | 0 | passed |
| `lmc_sched_cand` | ENTRIES 16, WRITE_QUEUE 1 | ca4875c | 11,098 | 1,052 | +11 | +87 | +37 | +18 | 0 | 0 | passed |
| `lmc_sched_policy` | RD_ENTRIES 16, WR_ENTRIES 16 | bfa5137, LVT swap cf37726 | 46,549 | 5,085 | +35 | +546 | +45 | +26 | 0 | 0 | passed |
| `lmc_queue_rd_entries` |  | 81066dd | 60,319 | 8,189 | +33 | +163 | +50 | +32 | 0 | 0 | passed |
| `lmc_queue_wr_entries` | RD_ENTRIES 16, WR_ENTRIES 16 | fccb417 | 23,009 | 2,950 | +62 | +175 | +32 | +20 | 0 | 0 | passed |
| `lmc_queue_fill` |  | 6cff8d8 | 34,890 | 3,679 | +127 | +383 | +64 | +31 | 0 | 0 | passed |
| `lmc_queue_forward` |  | 98a86fc | 10,424 | 1,269 | +182 | +329 | +46 | +33 | 0 | 0 | passed |
| `lmc_queue_data_buffer` |  | 98a86fc | 14,897 | 1,643 | +50 | +226 | +57 | +13 | 0 | 0 | passed |
<!-- pnr table end -->

`lmc_phy_if` places each feedthrough input pin beside the output that it
drives (`syn/io_feedthrough.tcl`), because the floorplan removes the buffers of
about 1,260 feedthrough bits and nothing else tied the two pins together. Its
detailed route had grown past 5 GB with the pins apart, and peaks at 2.1 GB
with them paired. Its hold is repaired without the flow's margin of 15 ps,
because each feedthrough bit meets the output hold margin by its wire delay
alone (about 6 ps), and a repair margin made the resizer stop at its buffer
limit after 470 buffers. The sign-off check is unchanged.

`lmc_bank_layer` decodes the zero flag of each timer load value from the
timing limits ahead of the value select, so that the readiness outputs leave
the layer engine within their share.

Detailed route is the longest step of every layout. It peaked at 19.9 GB for
`lmc_queue_rd_entries` (60,319 cells, six threads, 41 minutes), at 19.8 GB
for `lmc_sched_policy` at 16+16 (46,549 cells, three threads, 2 hours 22
minutes), at 16.7 GB for `lmc_addr_map` (46,283 cells, seven threads, 46
minutes), at 11.7 GB for `lmc_queue_fill` (34,890 cells, three threads, 35
minutes), at 10.6 GB for `lmc_queue_wr_entries` at 16+16 (23,009 cells, six
threads), at 7.1 to 7.4 GB for `lmc_regs`, `lmc_reconfig_seq` and
`lmc_slot_read_control`, and at 4 to 10 GB for the units of about 10,000 to
20,000 cells (10.0 GB for `lmc_slot_ring` with eight threads), with two to
eight threads. Its memory grows with the threads, so `LMC_MEMORY_GB` (16 by
default) must be raised for the first three of them, and the first two need
the 24 GB build machine to themselves. The first pass leaves thousands of
violations (9,459 in the fill unit, 17,010 in the read entry array and
50,825 in the bank policy), the largest group of them end-of-line keep-out
on M2, and later passes clear them.

The worst paths of `lmc_addr_map` run from the scrub and copy requests
(`scrub_map_req` at 25 %, `seq_map_copy_req` at 22 %) through the map, the
sparing compare and the request select into the output register
`map_queue_req` (about 34 levels). They lose 40 to 55 ps from global route to
detailed route, so the address map is repaired with a setup margin of 60 ps,
and the sequencer gives up 3 % of the period on the copy request, which it
meets with +51 ps.

At full size `lmc_queue_wr_entries` has 16,724 port bits and 87,864 cells,
and its die and detailed route (about 29 GB, scaled by cell count from
`lmc_addr_map`) lie beyond the 24 GB build machine, so it is laid out at 16
read and 16 write entries. `lmc_queue_rd_entries` (8,109 port bits) is laid
out at full size. On a die sized for two tracks per pin it missed setup at
WC by 70 ps after global route (`make pnr`, commit 9aca1e2), on its register
outputs `rd_alloc` and `rd_fwd`, which have 10 % of the period and crossed
the die. With its pins one track apart the same outputs keep +33 ps after
detailed route.

`lmc_sched_policy` at 16+16 is routed with no violation. After detailed
route it missed setup at WC by 2.7 ps on one path, from `wr_class_s0[5]` to
`wr_policy_s0[8]` (14 levels, input to output), because its slack fell from
+60 ps after global route, more than the setup-repair margin of 60 ps
covers. The next worst path had +31.6 ps. `syn/eco/vt_swap` (commit
cf37726) then swapped every cell other than a flip-flop on each WC setup
path with less than 10 ps of slack (`LMC_ECO_SLACK`) to its LVT twin, which
here was the 14 cells of that one path, and timed the layout again with the
LVT libraries loaded. The row gives that result. The LVT cells share the footprint and pin shapes of the RVT cells, so
the routes and the extracted parasitics stay valid. You run the script by
hand after `make pnr`, for example `bash syn/eco/vt_swap build/pnr
lmc_sched_policy RD_ENTRIES 16 WR_ENTRIES 16`. It keeps the layout and the
report from before the swap in the build folder (`6_final_before_eco.odb`,
`final_before_eco.rpt`) and rewrites only `6_final.odb`, so the GDS, DEF and
netlist of the build still hold the RVT cells. `make pnr` refuses a build
folder that holds a swapped layout, so lay the bank policy out again in a
new one. The first pass of its detailed route left 50,825 violations,
22,809 of them end-of-line keep-out on M2, and the tenth left none. Packed
at the default placement density of 0.60, with six threads on dies of 25 %
and 30 % utilization, the same route left 84,141 and 86,916 violations after
the first pass, and both runs were stopped unfinished in the second. The
bank policy is therefore placed at a density of 0.35, which spreads its
cells over most of its die.

The budget rows of the bank policy and the fill unit, set before either had
a layout, and those of the slot engine's ports, were compared with the
arrival times at their ports in the synthesis of `lmc_top`, at 16+16 entries
for the scheduler and host units and at full size for the queue and slot
units. Rows that the driving side could not meet before layout were moved to
the measured delay. The rows inside the slot engine between its glue and its
slices were set from the logic depth on each side. The slices' layouts meet
them, and the paths through them, timed whole in the synthesis of
`lmc_slot_engine`, meet the period. In that comparison the tag of the next
early completion (`slot_host_early_next_tag`) arrives at 1,868 ps at full
size against its 55 %, because there the configuration reaches the slot
engine through the timing-set select of the register block rather than at
its 10 %. In the synthesis of `lmc_slot_engine` alone the port meets its
share.

### Gate level

`make gls` checks the netlist of `lmc_top` at 16 read and 16 write entries,
because the full-size netlist is too large to simulate in reasonable time. If
`build/synth` holds no such netlist, the target first synthesizes it
(`LMC_UNITS=lmc_top_RD_ENTRIES_16_WR_ENTRIES_16 bash syn/run synth
build/synth`). To check a netlist synthesized elsewhere, run
`bash syn/gls <synthesis folder> <build folder>`. The script refuses a
netlist whose synthesis log has not closed, and one that was synthesized from
RTL other than that of the checkout or with uncommitted changes.
`LMC_GLS_NETLIST` names a netlist file and skips both refusals. The queue
depth that the testbench expects is read from the design name
(`LMC_GLS_DESIGN`), so set it to match a netlist named this way.

Two checks run one after the other, because each needs several GB:

- Icarus Verilog simulates the netlist with the PDK's RVT cell models from an
  unknown state. After reset is released, every control output (valids,
  readies, `irq`, the PHY handshakes) and every field qualified by a valid must
  be known at each falling clock edge, through initialization and 3,000 further
  cycles.
- Verilator builds the top-level testbench around the netlist and runs
  `ordering_read_after_b` (seed 21, random initial state) against the
  scoreboard and the stack model. The script passes `+rd_entries` and
  `+wr_entries` from the design name, so that the boot read of `REG_QUEUES`
  expects the depth that the netlist was synthesized with.

Before compiling for Icarus, the script removes the specify blocks and the
gates that only feed timing checks from a copy of the cell models, and
connects each delayed copy of a pin to the pin. Every delay and timing limit
in those models is zero and Icarus performs no timing checks, so the
functional gates and UDP tables give the same values with far fewer events to
simulate.

Verilator does not read the UDP tables, and its front end needs about 18 kB
for each cell instance that it inlines, which would put this netlist near
11 GB. Before Verilator reads the netlist, `dv/gls/expand_cells.py` writes
each combinational cell as an assignment of its Liberty function, and each
flip-flop as a register with the clock edge, clear and preset of its Liberty
`ff` group. Latches, clock gates and the register-file macros stay instances,
modeled by Yosys from the same libraries and by `dv/gls/fakeregfile_64x64.v`.
The expanded netlist needs about 7 kB per cell in the front end. Its C++ is
compiled file by file at `-O0` after Verilator has exited.

The expansion was compared with the original cells only on the netlist of
`lmc_regs`, by Yosys over four cycles from an all-zero state, which found no
difference. That netlist has no flip-flop without reset, so the flip-flop
without reset that is most common in the top was not in the comparison. The
netlist test on the top, which gives the same command counts as the RTL, is
the only evidence for it.

A missing netlist, tool or log, a check that does not compile and a check
that passes its time limit are failures, and so is a check left out with
`LMC_GLS_CHECKS` (`reset test` by default). Each step runs under a memory
limit, `LMC_GLS_ICARUS_GB` (10 by default) for Icarus and
`LMC_GLS_VERILATOR_GB` (8 by default) for Verilator and the compiler.

`syn/gls`, the script behind `make gls`, gave these results on the 16+16
netlist of commit ca4875c (549,541 cell instances, 19 minutes of
synthesis, +611 ps at WC). Both checks ran in one `syn/gls` on a copy of
that commit, beside one layout and the end of the full-size synthesis.

| Check | Result | Time | Peak memory |
|---|---|---|---|
| Reset from an unknown state (Icarus) | passed: 3,095 cycles checked, 353 row commands, no unknown control output | 42 s compile, 311 s run | 5.8 GB compile, 2.1 GB run |
| `ordering_read_after_b` (Verilator) | passed: 240 line reads and 272 write bursts checked, no stack-model violation | 309 s Verilator, 395 s compile, 22 s run | 4.5 GB Verilator, 1.7 GB compile, 42 MB run |

## Known issues

Each failing test below is listed in `dv/tests/known_failures.txt`.

- The bank policy of stage 1 (`lmc_sched_policy`) is the largest block of
  the design, 238,013 of the 1,190,047 cells of `lmc_top` at full size. It
  reads same-bank matrices that the queue keeps, in place of a bank decoder
  per entry and a compare of bank indices for every pair of entries. Alone at
  64+64 entries it has 474,659 generic Yosys cells (`synth -flatten -noabc`),
  against 557,219 for the per-bank version it replaces. Nine reductions over 128 peers per entry are most of it and
  cannot go, because each policy quantity still spans every entry against
  every entry.
- Two per-bank sums over every entry remain in `lmc_sched_policy`, outside
  the per-entry path: the waiting conflicts of the current direction, which
  restart the hit-streak count, and the queued hits, which the idle close
  reads. The restart has no exact equivalent from the issue register,
  because a write entry leaves and rejoins the scheduler view on a merge or a
  pin without any command to its bank, and the direction switch changes the
  set for every bank at once.
- The row-sparing target is missed with four merged layers. Under the
  requirement's traffic `sparing_random_merged4` measures 585 cycles against
  392 (507 on commit 9aeb8a5, before reads could pass a write held on the
  full write queue). With 1 % of the requests on the row under copy this lies
  far below every share in the specification's capacity table, and on commit
  9aeb8a5 `sparing_live` missed as well with four merged layers, no copy and
  no request to the row (515 cycles), so the phase with the full write queue
  causes it. No stale read and no stack-model violation was seen. With four
  independent layers `sparing_random_indep4` measures 370 cycles.
- The row-sparing target is missed with four independent layers under
  mixed random traffic at the reset values. `sparing_mixed_indep4` (a
  direction drawn with equal chance in every cycle, a line sent in it while
  fewer than 64 of that direction are open, and 1 % of the traffic on a row
  copied live after 3,000 cycles) measures 488 to 514 cycles during the copy
  on its six seeds, against 392. No read is stale and the stack model sees
  no violation. Writes held at the host port refill the write queue as fast
  as it drains, so the queue stays above `WR_HIGH_MARK`, reads are served
  mostly after age switches, and the direction turns every few tens of
  cycles, with both directions past the cap. The same traffic misses without
  a copy too: `wait_bound_random_indep4` (64 reads and 64 writes open)
  measures 459 to 487 cycles and `wait_bound_copy_indep4` 490 to 656 cycles.
  With half reads and half writes (`wait_bound_random_indep4_balanced`) the
  bound holds without a copy (355 and 357 cycles) and is missed on three of
  four seeds with one (up to 493 cycles).
- Random traffic outside `make test` also misses the bound at the reset
  values: with merged layers in every kind of random traffic measured, and
  with four independent layers when reads and writes are drawn with equal
  chance in every cycle. The table in the specification's section "Default
  age cap and hit limit" gives the traffic and the worst waits. These
  traffic loops are not part of the testbench, and the runs are not in
  `dv/tests/list.txt`.
- With writes held behind the full write queue the bound is missed in
  `reduced_sched_held_write_wait` on four of ten seeds in the 16+16 build at
  the reset marks (reads of 398 to 412 cycles), and in the full-size
  `sched_held_write_wait` and `sched_held_write_wait_low_at_depth`, which set
  `WR_HIGH_MARK` to 127 above the 64 entries (429 and 457 cycles). There the
  marks lowered to the depth make every turn to writes by the mark drain the
  write queue, and the specification derives the bound for the reset marks.
- At the organization's `AGE_CAP` and `HIT_LIMIT` of the wait budget the
  bound is missed below the DRAM's share, and so below the design's share as
  well: `sparing_live_org_indep4` 378 cycles against 257 (320 with no request
  to the row), `sparing_live_org_merged4` 635 against 391 (460 with no
  request to the row), and `sched_hot_row_bank_misses` with four
  independent layers 315 against 257 at a hot share of 5.6 %. In
  `sparing_live_org_indep4` the write queue also peaks at 62 of 64, so its
  full-queue phase is not reached. `sched_hot_row_bank_misses_org` misses with
  four independent layers (351 cycles at a hot share of 59.6 %, above the
  DRAM's 20 %) and meets the bound with four merged layers (365 cycles).
- `sparing_random_indep4` and `sparing_random_merged4` take a column as copied
  from its copy write at the PHY. `STATUS.SPARE_BUSY` clears when the last
  copy writes are enqueued, so three or four of them reach the PHY after the
  test stops recording, and their columns count as uncopied.
- The wait bound of `AGE_CAP` + 64 (392 at the reset values) is also missed
  in two hot-row tests:
  - `sparing_live` 425 cycles (484 on commit 9aeb8a5). The spare row shares the bank of the
    source row, so the mirrored writes pile on two rows of one bank, and both
    directions are past the cap at once. The derivation of the defaults in
    the specification covers neither that pile nor the owed hold of 96 cycles
    that a capped request can then wait for.
  - `sched_hot_row_bank_misses` with four independent layers, 440 cycles, a
    hot-row read (855 before, 430 on the previous scheduler). With four merged
    layers the same test meets the bound (373).
  - The protected new row (a row that has served no column command keeps its
    hits against a request that outranks them by QoS alone) raised
    `perf_slot_use` from 89.6 % to 90.5 % and brought `sched_hot_row_merged`
    within the bound (408 to 359 cycles), but moved `sparing_live` from 466
    to 484 cycles and the independent `sched_hot_row_bank_misses` from 421 to
    440 cycles.
  - Two changes were tried and are not in the design. Holding the direction
    after an age switch only until each owed request's bank has opened
    another row made `sparing_live` worse (1,699 cycles, a write). Serving
    first, after the limit closes a bank, every request that waited for it
    at that moment made the hot-row tests far worse (up to 694 cycles),
    because a low-class request then opened the bank while a request past
    the cap held its hits.
- Read latency with eight independent layers at half rate is 20 cycles beyond
  RL, because the spread of the burst alone is 12 to 15 cycles. The target
  applies at full rate, where all four configurations meet it.
- In `sparing_restart_limit` the copy reads are forwarded from the writes, so
  the copy-read count cannot show that the fifth write is held. The test
  checks that the copy completes and the channel does not hang.
- A request that passes a held request of the other direction is offered a
  cycle later than a request at the head. In the queue unit test with random
  per-cycle readies, 14 % fewer reads went through than before the pass rule.
- The scrubber's error log holds the DRAM row that was read (the spare row
  when spared), not the system address, because the log has no room for it.
- The ECC decoders of the read lanes see the PHY pins every cycle, which
  costs power on idle lanes.
- The two-instance and reduced tests do not run in `make coverage`, because
  they have no coverage build. Their logic is the same `lmc_top`.
- The slot engine's lane placement (`slot_placement`) is a bounded check of
  72 cycles, not a proof. Two attempts at an inductive version were not
  inductive or gave no answer within about 11 minutes. On a heavily loaded
  machine the four placement runs can pass the 600 s limit.
- `make gls` checks the 16+16 netlist only, because the full-size netlist is
  too large to simulate in reasonable time.
- `.ci/run` of commit 8946435 took 1,433 s on this machine, against a limit
  of 2,100 s. Its longest mutant rows (M03, M05, M06 and M29, 462 to 570 s
  each) are those with an equivalence proof or a copy of the top-level
  testbench that the compiler cache serves least, and a run before the
  copies compiled with at least half the cores took 2,245 s. On a machine with fewer cores the run takes longer in
  proportion to its CPU work (see "Continuous integration").
- Layout (see "Layout"): the layout of the bank policy at 16+16 misses
  setup at WC by 2.7 ps on one path after detailed route, so `make pnr` ends
  with one failed unit. It passes only after `syn/eco/vt_swap`, run by hand,
  swaps the 14 cells of that path to LVT, and the GDS, DEF and netlist of
  the build are not written again after the swap. The write entry array is laid out only at
  16 read and 16 write entries, and the inner rows of the slot engine's
  slices are not compared with a synthesis of `lmc_top`. The glue of the
  units laid out as submodules (stage 2 of the scheduler among them) is
  timed only in synthesis.
- The layout check counts no slew, capacitance or fanout limit. The final
  report of the bank policy lists 71 pins on 11 nets above the library's
  maximum slew of 320 ps at WC, by up to 44 ps, before and after the LVT
  swap. A trial that also swapped the 11 drivers to LVT left 12 such pins,
  and one more swap of the remaining driver, an input buffer of high
  fanout, to SLVT left 2, so those nets need buffering and a new route. The
  reports of `lmc_queue_fill`, `lmc_queue_rd_entries`, `lmc_refresh_power`,
  `lmc_sched_refresh`, `lmc_reconfig_seq` and `lmc_sched_cand` list none,
  and the other rows were not checked for them.
- In `sched_hit_conflict_classes` the merged-rank cases run with tWR and
  tWTR_L raised to 40 cycles, because the boot of the merged rank keeps the
  timing set 0 that the independent cases of a capped request beside an
  uncapped one left. The pairs still meet with both requests queued, but
  the merged rank is not covered at the default tWR and tWTR_L.
- In `sched_hit_limit_arrival` a high-QoS conflict is sent only after the
  row's ACT, so in the merged rank, where the first RD follows the ACT by
  tRCD, no hit is allocated before that RD. The hits allocated in and after
  the first RD and the limit command come from the equal-class trials.
- A bank can serve one column command more than `HIT_LIMIT` (two more with
  merged layers at tCCD_L 1) before its hits are held, because the count and
  the hold read views a cycle apart. The specification states it, and the
  scheduler unit test's streak check allows it, while its cycle-by-cycle
  comparison with the reference model is unchanged.
- The PHY interface takes the retrain grant's exit time (tXP after PDX, tXS
  after SRX) from the bank engine's PDE readiness, and
  `lmc_phy_if_checker` and the stack model count both times on their own.
  Only `train_pd_long_txp_indep` and `_merged`, which program tXP 24, show
  the wait. A copy without it (mutant M47) passes `train_pd_entry_indep` and
  `train_pd_entry_merged`, and an earlier such copy passed `train_pd_indep`,
  `train_sr_idle_indep` and `train_sr_soft_indep`, because they run at tXP 3,
  which the power unit's active flag already covers.
- `refresh_debt_sr_idle_indep` and `refresh_debt_sr_idle_merged` do not
  produce their stimulus on the present design. They aim an idle
  self-refresh entry at the quarter refresh interval at a debt of 4 or 5,
  the case in which the switch model found the debt passing 8 after SRX.
  The refresh and power unit now pulls every layer in to -4 before its own
  SRE, so every entry reaches SRE at a debt of -2, and the test corrects its
  aim from that debt, so no entry began above 3 in ten attempts. The
  highest debt after SRX was 5 and the stack model saw no violation. On the
  design before the pull-in rule both tests reached the case and failed
  with a debt of 9. The rule itself is checked by the switch model (fault 5
  keeps the old rule and finds the overrun), by the unit test of the
  refresh and power unit and by the checker assertion `a_sre_pulled_in`.
- A reading of the RTL found the following. None of them has been shown by a
  test or a synthesis yet:
  - The idle-page close in stage 2 (`lmc_sched_rows`) is a priority chain
    over the 128 banks. A bank chosen in stage 1 needs the page timers to
    report an expiry a cycle ahead, or it closes a row one cycle later than
    the specification states.
  - The queue-view entry bits into the pick have not been timed since the
    stage-2 inputs were registered.
  - A polite refresh reads the live queue view (`ref_queued_s0`, an OR over
    128 entries and the address-map request) in the cycle it is decided, so
    this stage-2 input is not a flop. A register of the previous cycle's view
    misses a request that becomes schedulable without passing the
    address-map register. Built together with the idle close chosen in stage
    1, it made `refresh_all_bank_mode` miss with four merged layers (a write
    waited 410 cycles against 392), and which of the two caused it was not
    isolated.
  - The two per-bank sums that remain in `lmc_sched_policy` (waiting
    conflicts for the restart of the hit-limit count, queued hits for the
    idle close) are 128-step OR chains. Both feed only registers.
  - The first offer of the idle fast path still looks up the open row, the
    bank readiness and the slot readiness by the bank of the request in the
    address-map output register, because that bank is not known a cycle
    earlier. Only the retry reads registered lookups.
  - The layer enable is still written out in `lmc_bank_timing` and
    `lmc_refresh_power`, and `lmc_refresh_power` still loads two flops
    (`train_ahead_q`, `state_q`) only when the next value differs from the
    present one.
  - `axi_rid`, `axi_rresp`, `axi_bid` and `axi_bresp` have no reset, so they
    are unknown at the ports until the first response (always qualified by
    their valids).
  - Wide copies of configuration fields are loaded every cycle with no
    enable (`lmc_bank_timing`), and the stage suffixes
    `_s0` and `_s1` do not tell the two scheduler stages apart.
- At the quarter refresh interval every layer reaches a debt of exactly 8,
  the limit, in normal traffic and around switches. Polite refreshes spaced
  tRFCpb apart cannot keep up with the 20-cycle interval, so layers keep
  reaching the forced threshold. The specification's argument for the limit
  leaves the least room with eight layers at set 1 (D = 12): the first
  forced refresh of a layer issues its REFPB 7 cycles before the debt would
  reach 9, less any wait for tRRD, tFAW and the row port that four layers
  share, and two later forced refreshes take up to 39 of the 40 cycles of
  two intervals before those waits. `refresh_debt_forced_chain` runs that
  case on three seeds with about 5,000 forced refreshes at a debt of 6 or
  more each and reaches 8 at most, but the margin does not cover the
  longest of those waits together.
- A commit of `REFRESH.ALL_BANK` while a per-bank forced refresh closes its
  bank widens the refresh target to every bank of the layer in that cycle,
  so the closing PRE can go to another open bank of the layer in the cycle
  in which a column command chosen under the old target goes to it,
  because `lmc_sched_refresh` compares only the refresh request, not the
  mode, before it issues the close. No listed test reaches it. It was seen
  in a build with a changed serve window, where the checker's
  `a_row_col_apart1` fired in `dram_refab_bank_indep4`.
- `lmc_scheduler.sv` and `lmc_cmd_queue.sv` are still above the house limit
  of about 600 lines of logic (807 and 712 lines that are neither blank nor
  a comment). A split
  by function was started and is not in the design, because the top-level
  tests and an equivalence check of the split had not finished.
- With `RREADY` held low and 64 reads complete, a 65th read still receives
  its RD, so a read entry leaves the queue before its R beat is accepted
  (the data wait in the read data buffer). The specification does not state
  when a read entry is freed. Seen in the bank-policy tests, not checked
  further.
