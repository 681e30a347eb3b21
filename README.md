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

It calls these targets, which you can also run alone:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and reduced builds |
| `make test` | unit testbenches and the top-level tests of `dv/tests/list.txt` |
| `make elab` | Yosys elaboration of the whole design, rejecting latches, loops and bad drivers |
| `make mutants` | the deliberate faults of `dv/mutants/table.tsv` against their tests |

Outside CI, `make model` runs the Murphi ordering models (Debian package
`rumur`) and `make formal` the SymbiYosys proof of the commit point. The
`make synth` and `make pnr` targets of the OpenROAD flow have no script yet
(see the known issues).

## Measured results

Figures come from `make test` (the top-level tests named below, printed as
`MEASURE` lines) with the default timing set 0.

| Target | Test | Measured | Requirement |
|---|---|---|---|
| Slot use, four independent layers, random 64-byte reads, 64 outstanding, refresh on | `perf_slot_use` | 90.1 % | at least 85 %, met |
| Idle row-hit read latency beyond RL, four independent layers, full rate, from power-down | `perf_read_latency` | 9 cycles | at most 12, met |
| Same, eight independent layers, full rate | `perf_read_latency` | 13 cycles | at most 12, missed |
| Same, merged four and eight layers, full rate | `perf_read_latency` | 6 and 7 cycles | at most 12, met |
| Same at half rate: independent 4 and 8, merged 4 and 8 (reported only) | `perf_read_latency` | 13, 21, 8, 10 cycles | reported |
| Worst read wait under a saturating write stream, age cap 128 | `sched_write_stream_age_cap` | 179 cycles | age cap + 64 = 192, met |

The timing-set switch and row-sparing targets are not measured yet at the top
level. The sequencer's unit test measures its own switch overhead at 6 to 67
cycles beyond tCKESR and tXS against its own models of the neighbouring
units.

## Known issues

- `ecc_dbe_in_rmw` fails: a fill read that finds a word already poisoned logs
  a POISON event, which the specification forbids. The completion bus marks a
  word uncorrectable but does not say whether it holds the poison pattern.
  Data and responses are correct.
- `sched_refresh_age_cap` fails: a request to a bank whose refresh starts can
  wait past the age cap plus 64 cycles (167 cycles against a bound of 128
  seen), although the queues flag requests near their cap to the scheduler.
- `decerr_capacity` fails: the end-of-test `ERR_DECERR` total (167) is below
  the testbench's expected range (178 to 262). The per-burst checks pass, and
  the range was computed before a FIXED burst was specified as one access.
- Read latency with eight independent layers at full rate is 13 cycles, one
  above the requirement. At half rate the independent organizations miss as
  the architecture predicts for eight layers (burst spread alone 12 to 15).
- Not yet covered by top-level tests, though built and covered by unit tests:
  timing-set and rate switch, commit at safe points, live row sparing,
  patrol scrub, PHY-requested retraining, temperature rate, and two
  controllers on one APB bus.
- A forward has no per-word poison, so a copy read answered from a write entry
  that holds one poisoned word poisons every word of the copied line.
- The scrubber logs the address produced by the active map, not the spare row,
  and cannot tell the poison pattern from a real uncorrectable word.
- The address-map commit waits for four consecutive idle cycles of the host
  port, pipeline and queues rather than one exact empty signal.
- The APB crossing resets its handshake flops with the AND of both resets, so
  their reset release is not synchronized to `pclk`.
- The bank engine is one cycle more conservative than the specification for
  write recovery and write-to-read, and applies tCCD across directions.
- The queue is about 174,000 cells at full size in Yosys, three times the plan's
  estimate. The script behind `make synth` and `make pnr` is not written yet,
  so neither target runs. Coverage and the formal proofs of slot exclusivity
  and queue conservation are not run yet.
- The scheduler's single-cycle column pick is estimated at about 10 ns at the
  slow corner (a rough placed run of the 16+16 build), far over the 3.0 ns
  clock. It needs splitting over two cycles.
- The mutants run against unit tests only; their CI run takes longer than the
  ten-minute aim. Two survivors (M05, M27) change the reset value of a flag
  that is never read before it is loaded; they are waived as equivalent by
  reading the code, not proved with eqy or mcy.
