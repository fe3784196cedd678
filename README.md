# Pontarlier-DMC

Pontarlier-DMC is a two-channel LPDDR5X-class memory controller: four 256-bit AXI4 ports, two
channel engines with 48 read and 32 write queue entries each, three frequency set points
switched in operation, and a command-level PHY interface at a 1:2 ratio. The RTL is Verilog-2005
with bound SystemVerilog checkers, and the testbench is class-based SystemVerilog run in
Verilator. The reference flow is ASAP7 at 468.75 MHz.

```
 AXI p0..p3                                                        PHY ch0 / ch1
    |                                                                   ^
 pdc_port_rd/wr x4 --> pdc_addr_map --> pdc_channel x2 ------------------+
 (split, merge, B)                      admit, read queue 48, write queue 32,
    ^                                   scheduler, bank timing, refresh, power,
 pdc_rd_return x4 <---- read data ----- write buffer, PHY interface
 (reorder, R)
 pdc_apb_cdc + pdc_regs (APB), pdc_maint (command list, maintenance), pdc_freq_chg
```

The specification is `doc/interface.rst`, the microarchitecture `doc/design.rst`, the
testbenches, coverage, proofs and mutants `doc/verification.rst`, the ordering models
`doc/ordering_models.rst`, and the review findings with their tests `doc/design_review.rst`.
Software uses `sw/pdc_regs.h`, which `scripts/regmap.py` generates together with
`rtl/include/pdc_regmap.vh`. Port widths come from the guarded macros of
`rtl/include/pdc_widths.vh`.

## Features

Each item is exercised by tests of `dv/tests.tsv` that pass. The tests that fail are in the
known issues.

- AXI4 ports with INCR, WRAP and FIXED bursts, narrow and unaligned transfers, per-ID order,
  32 reads and 16 writes outstanding, B in AW order once every granule of the burst is admitted,
  DECERR and SLVERR bursts, exclusives answered OKAY.
- Admission by display class, admission age, urgency and token regulators, with a
  same-address hazard lookup, forwarding from the write buffer and one forward queue per port,
  so a port that holds off its R channel delays only itself.
- A pipelined scheduler (candidacy, pick, issue) that assigns the phase of every command it
  grants, with open, closed and adaptive page policies, write batches between watermarks, age
  promotion and display-critical closes. A bank and timing engine counts every
  constraint in nCK.
- Per-bank and all-bank refresh with pair mode, pull-in and postponement, a `REF_CTRL` write
  that takes effect for the refreshes chosen after it, MR4 rate scaling with
  the share of the interval kept, and refresh caught up before a switch.
- Power-down, self-refresh, clock stop and deep sleep from idle timers, with entry abort and the
  wake latency added to QoS.
- Set-point switches from every power state, with full queues and refresh at its limit, and
  every spacing that a switch leaves running held to the larger of its two values.
- Command-list engine for init and retraining, periodic ZQ, MR4 and oscillator readouts with
  drift to retraining, MRR timeouts, and the DRAM reset pin.
- PHY interface with phase alignment, read tags, and the PHY update and frequency handshakes
  with their timeouts. APB register file behind a crossing that survives an APB reset in mid-write.
- `SCHED_DROP` counts the commands that each channel's issue stage dropped.

## Build and test

```
make lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| lint | Verilator `-Wall` and slang on the design, the design with its checkers, and the macro build; waivers with reasons in `rtl/lint.vlt` |
| test | every test of `dv/tests.tsv` (unit, channel and top level, fixed seeds, random initial state, assertions on), or `TESTS=<regex>` |
| elab | Yosys reads the design and rejects latches, loops, undriven and multiply driven nets |
| coverage | every bench rebuilt with line and branch coverage and the top bench's covergroups, the whole test list run and merged; exclusions in `dv/coverage_exclusions.tsv` |
| formal | SymbiYosys tasks of the default list in `formal/` |
| mutants | the one-line faults of `dv/mutants.tsv`, each applied to a copy of the tree |
| soak | every `top_soak_*` test at seeds 1 to 10 (outside CI) |
| model | the Murphi ordering models in `model/` (outside CI) |
| synth, sta | ASAP7 synthesis of pdc_top, or of one unit with `DESIGN_NAME=u FLOW_VARIANT=u`, and its timing before placement (outside CI) |
| syn-units | every unit synthesized and timed alone (outside CI) |
| pnr | layout of one unit (`UNIT=u`), checked by `syn/pnr_check.py` (outside CI) |
| gate-reset, gate-reset-units, gate-smoke | a netlist started from X in Icarus, and top_smoke with the whole netlist or one unit's netlist in pdc_top (`GATE_UNIT=u`) (outside CI) |

`.ci/run` installs what it needs and runs lint with elab and formal beside it, then test (formal
still running beside it), coverage and mutants, and prints the time of each. On the RTL of this
release, from a clean clone with an empty HOME on an 8-core machine with 24 GiB that was also
running a unit layout, lint took 20 s, elab 30 s, test 522 s, formal 572 s, coverage 612 s and
mutants 48 s, 1,236 s in all. A 2-core machine was not measured.
Benches are built without Verilator's data-flow optimizer (`-fno-dfg`), which folded the
scheduler's reductions into expressions that took g++ 11 GiB for one file.

## Measured results

Utilization is the share of command clocks with read or write data on the bus, both channels,
over 20,000 cycles after 3,000 cycles of warm-up, with refresh enabled and the recommended
watermarks of 28 and 8. Figures are from the RTL of this release unless the row names an
earlier commit.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| Linear 4 KB reads, four ports, utilization | at least 90% | 90.6% at seed 1, 82.7% at seed 2, 85.6% at seed 3 (missed at seeds 2 and 3) | `make test TESTS=top_perf_linear` |
| Random 64-byte, two reads per write, utilization | at least 65% | 45.0% at seed 1 (missed) | `make test TESTS=top_perf_random` |
| Display worst read latency, three ports saturating | at most 400 cycles | 324 cycles at seed 1, 305 at seed 3 | `make test TESTS=top_perf_display` |
| Switch with full queues, request to first command (0 to 1, 1 to 2, 2 to 0) | at most 1,200 cycles | 62, 59, 43 cycles | `make test TESTS=top_lp_switch_full` |
| Same, request to first column command | no target | 159, 108, 194 cycles | `make test TESTS=top_lp_switch_full` |
| Switch with refresh postponed to its limit and writes above the high watermark (seed 3) | at most 1,200 cycles | 62, 301, 139 cycles | `make test TESTS=top_lp_switch_postponed` |
| Display read to a bank streamed by another port | at most 400 cycles | 204 cycles | `make test TESTS=top_display_stream` |
| Scattered row misses on one channel, closed policy | every ACT1 at the tRRD and tFAW limit | all 1,736 checked ACT1s at seeds 1 and 2, no PREPB | `make test TESTS=ch_act_cadence` |
| Linear row hits over two bank groups, one channel | one column command per cycle | 98.1% | `make test TESTS=ch_linear_util` |
| Masked-write pairs among full writes, one channel | one column command per cycle | 1.000 | `make test TESTS=ch_mwr_rate` |
| Soak runs with switches, power states, refresh, maintenance and resets | every run passes | 90 of 90 runs | `make soak` |
| Line and branch coverage, design and each unit | at least 90% | design 99.4% of lines, 99.0% of branches; lowest unit pdc_sched_grant at 93.3% of lines | `make coverage` |
| Cover points | every point hit | 88 of 89 (DSX in phase 1 unreachable) | `make coverage` |
| Mutants | none survives, at most two waived | 28 of 30 killed, 2 waived as equivalent | `make mutants` |
| Same-address ordering, four read and four write entries | proved | unbounded | `make formal` |
| Scheduler age cap, first queued entries, one port | proved | bounded at depth 149 (run by hand) | `make formal FORMAL_PROOFS=pdc_sched:cap:abc-bmc3:149:pass FORMAL_TIMEOUT=3600` |
| Read return, every slot once in split order | proved | bounded at depth 11 | `make formal` |
| Timing engine, a held command legal again within its bound from the timing set, every bank and the channel | proved | unbounded, at the three test timing sets and at any fields up to 7 nCK | `make formal` |
| Promotion, every entry promoted exactly at `CAP - LEAD`, at most 3 of its own queue and 4 of the other ahead | proved | unbounded, four read and four write entries | `make formal` |
| Scheduler alone on ASAP7, setup at WC before placement | 468.75 MHz (2.133 ns) | +144.1 ps (port path from `wrq_full`, 17 levels), register paths +683.0 ps at up to 29 levels, no failing endpoint of 9,667; hold at BC +31.8 ps | `make synth sta DESIGN_NAME=pdc_sched FLOW_VARIANT=pdc_sched` |
| Whole pdc_top before placement, commit 6cb060b (before this release's last refresh, maintenance and scheduler changes) | 468.75 MHz | setup +639.9 ps at WC, no failing endpoint of 116,059; hold -1.7 ps at BC on 64 write-buffer macro pins | `make synth sta` |
| Layout of single units, after routing | no negative slack at WC and BC, every net routed, no DRC violation | thirteen units pass, table below | `make pnr UNIT=<unit>` |
| Gate-level reset from X, whole pdc_top netlist of commit 6cb060b | every control output known | pass | `make gate-reset` |
| top_smoke on the whole pdc_top netlist, commit 4123b77 | pass | pass at seed 1 (2,394 checks, 0 errors) | `make gate-smoke` |
| Gate-level reset from X, unit netlists | every control output known | 10 of 10 units | `make gate-reset-units` |
| top_smoke with one unit's netlist in pdc_top | pass | 9 of 9 units, and the routed pdc_wr_buf | `make gate-smoke GATE_UNIT=<unit>` |

The hold miss of the whole pdc_top is on write-data pins driven straight from admission
registers. Layout gives pdc_wr_buf a minimum input delay of 0 on those inputs, and hold repair
then leaves +12.7 ps at BC. Units are placed and routed alone, each from the RTL shown.

| Unit | Cells | Area (um2) | Utilization | Setup WNS at WC (ps) | Hold WNS at BC (ps) | Nets routed | DRC | RTL |
|---|---|---|---|---|---|---|---|---|
| pdc_wr_buf | 8,575 and 13 macros | 2,404 | 44.8% | +653.9 | +12.7 | 9,374 of 9,374 | 0 | earlier, unchanged since |
| pdc_port_rd | 12,617 | 1,770 | 41.3% | +561.5 | +38.4 | 12,635 of 12,635 | 0 | this release |
| pdc_port_wr | 14,290 | 2,025 | 42.3% | +655.2 | +36.4 | 14,557 of 14,557 | 0 | this release |
| pdc_apb_cdc | 738 | 92 | 49.8% | +1,191.6 | +28.5 | 812 of 812 | 0 | earlier, unchanged since |
| pdc_addr_map | 442 | 44 | 2.4% | +381.9 | +106.7 | 576 of 576 | 0 | earlier, unchanged since |
| pdc_freq_chg | 597 | 70 | 3.8% | +1,046.3 | +36.4 | 640 of 640 | 0 | this release |
| pdc_qos | 1,766 | 200 | 10.9% | +341.5 | +42.9 | 1,861 of 1,861 | 0 | this release |
| pdc_chan_arb | 1,223 | 144 | 47.6% | +499.1 | +43.8 | 1,408 of 1,408 | 0 | this release |
| pdc_power | 2,387 | 306 | 16.8% | +485.0 | +33.4 | 2,593 of 2,593 | 0 | this release |
| pdc_dfi_if | 17,360 | 2,282 | 43.4% | +512.6 | +30.9 | 17,909 of 17,909 | 0 | earlier, unchanged since |
| pdc_admit | 20,818 | 3,095 | 43.0% | +43.7 | +34.1 | 22,279 of 22,279 | 0 | earlier, unchanged since |
| pdc_regs | 34,465 | 4,261 | 43.1% | +126.7 | +30.6 | 34,425 of 34,425 | 0 | this release |
| pdc_maint, with its periodic unit | 4,775 | 568 | 24.9% | +496.1 | +37.0 | 5,049 of 5,049 | 0 | this release |

pdc_addr_map has no clock, so it is timed against a virtual clock. Its die and those of
pdc_freq_chg, pdc_qos, pdc_power and pdc_maint are sized by their pins.

## Known issues

- Random 64-byte utilization is 45.0% against 65% (`top_perf_random`). The activation account
  shows the ACT stream waiting for closed and ready banks rather than for tRRD. A queue entry
  still holds one 32-byte granule, so the 48 read and 32 write entries hold half as many
  64-byte accesses, and too few of them find a ready bank. Entries of one line are not in this
  release.
- Linear utilization misses 90% at seeds 2 and 3 (82.7% and 85.6%), listed as known in
  `dv/tests.tsv`. The cause of the low figure at seed 2 was not found.
- The performance figures depend on the seed, and CI runs only the seeds in `dv/tests.tsv`.
- `ch_prepb_protect` fails. At a change of direction a PREpb can close a row that the oldest
  promoted entry of the new direction hits, which costs a row cycle but does not break the cap.
- `sched_act_stream` fails at seeds 1 and 2 (3 of 3,371 ACT1s 1 nCK late, by the phase
  exception) and `sched_turn_rows` at seed 1 (five write rows open against a count of 3).
- `ch_turn_ahead` and `ch_turn_autopre` fail at seeds 1 and 2. Fewer read rows than the
  turnaround covers are opened before a change to reads, and some rows close by PREPB that
  could have carried an auto-precharge.
- A forced miss closes its row after two column grants to the bank even when older promoted
  hits remain, which then reopen it. The limit of two was not tuned.
- The age cap is proved only for the entries queued at the first step, with one port, and not
  within the CI budget. Later entries rely on simulation.
- The read-return proof is bounded at depth 11 and does not reach the second return of a slot
  (cycle 15). Its induction closes for seven of nine parts only.
- `top_verify_refresh_walk_switch` and `top_verify_mr4_edges` fail at seeds 1 to 3. Pull-in is
  judged on the whole debt, and a switch that changes TREFIPB drops the ticks of the round under
  way, so the debt ends up to a round share below minus `PULLIN`. A refresh pulled in for a
  dropped tick is also never matched by an interval, which gives one bank 97 refreshes over 95
  intervals at seed 3.
- The device's worst debt in the refresh soak reached 7 per bank against 8, not traced. The
  debt limits of the device model are on only in the verify tests.
- Two `TIMING_LOAD`s of another TREFIPB less than 45 cycles apart lose the first correction
  of the interval (a bound assertion reports it). A load inside a switch handshake is untested.
- The residual offset between the controller's and the device's round boundary after an MR4
  code change was not measured.
- The refresh rate relies on the device reporting MR4 with a margin of one read interval, so
  `MAINT_MR4` must be programmed within the device's read interval.
- While a request waits for sequence room, refresh is urgent and can close busy banks. The cost
  in bandwidth was not measured.
- The refresh due flag is set for any debt off zero, so a pulled-in REFpb gets the priority of
  an owed one. It stays because a strictly positive flag lowered `top_perf_linear`.
- The QoS wake latency of power-down, `ceil(TXP / 2)`, leaves out the two cycles to the PDX and
  the CAS (found by reasoning). The specification is left as it is.
- The read queues fill to 48 only with display ports, because four entries are kept for display
  reads, so `top_reset_full` resets with 44.
- `top_fwd_isolation` needs write watermarks of 31 and 28 to keep enough writes queued.
- `SCHED_DROP` saturation at 0xFFFF is not reached by any test, and `top_regs_drop` checks the
  count, not whether each drop was right.
- The soak tests write no field that the specification forbids under traffic, and never write
  `PAIR`, `QOS_DISPLAY`, `REF_RATE`, the `MAINT_*` and `LIST_*` registers, `PHY_TIMEOUT`,
  `INT_ENABLE` or a timing bank under traffic.
- Scheduler register paths reach 29 levels against the 25-level guideline, with positive slack.
- pdc_rd_return has no layout after two attempts: both were stopped in detailed routing after
  more than two hours (best figure 6,322 violations left in the second pass, at 15.9 GB). Both
  queues and the scheduler units have no layout, so release 1.0 is not declared.
- top_smoke was not run on the whole netlist of commit 6cb060b. At gate level the top bench
  leaves out its covergroups and drop count, so `top_regs_drop` and the `top_cov_` tests run on
  the RTL only.
- The cover point of DSX in phase 1 cannot be hit and is listed in `dv/coverage_known.tsv`.
