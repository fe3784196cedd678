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

The specification is `doc/interface.rst`, the microarchitecture `doc/design.rst`, the ordering
models `doc/ordering_models.rst`, and the review findings with their tests
`doc/design_review.rst`. Software uses `sw/pdc_regs.h`, which `scripts/regmap.py` generates
together with `rtl/include/pdc_regmap.vh`. Port widths come from the guarded macros of
`rtl/include/pdc_widths.vh`, which `pdc_params.vh` also takes its values from.

## Build and test

```
make lint test elab formal mutants
```

| Target | What it runs |
|---|---|
| lint | Verilator `-Wall` and slang on the design, the design with its checkers, and the macro build, side by side; waivers with reasons in `rtl/lint.vlt` |
| test | every testbench and test of `dv/tests.tsv` (unit, channel and top level, fixed seeds, random initial state, assertions on), builds and runs from one job pool, longest first |
| elab | Yosys reads the design and rejects latches, loops, undriven and multiply driven nets |
| formal | SymbiYosys on admission and the queues at four entries (bounded, see below) |
| mutants | the deliberate test bugs of `dv/mutants.tsv`, each applied to a copy of the tree |
| model | the Murphi ordering models in `model/` (outside CI, about one minute) |
| synth, sta | ASAP7 synthesis of the whole pdc_top through the OpenROAD flow and its timing before placement (outside CI) |
| syn-units | every unit synthesized and timed alone (outside CI) |

`.ci/run` installs what it needs, runs lint, elab and formal side by side, then test and
mutants, and prints the time of each. From a clean clone with a cold compiler cache it took
246 s on an 8-core machine with 24 GiB (test 156 s, mutants 54 s). A 2-core machine was not
measured. Benches are built without Verilator's data-flow optimizer
(`-fno-dfg`), which had folded the scheduler's reductions into expressions nested thousands deep
that took g++ 11 GiB for one file. A top-bench compile now stays under 1 GiB.

## Features that work

Each item is exercised by the tests named in `dv/tests.tsv` and passes there.

- AXI4 ports with INCR, WRAP and FIXED bursts, narrow and unaligned transfers, per-ID order,
  32 reads and 16 writes outstanding, B in AW order after every granule of the burst has been
  admitted in its channel, DECERR and SLVERR bursts, exclusives answered OKAY (unit bench
  `port`, top bench).
- Read return with the slot-lock rule of the review (`port_lock`, `top_rr_lock`).
- Admission with display class, admission age, urgency and regulators, the same-address hazard
  lookup with forwarding, the in-flight compare and the window clear (`queues_*`, `qos_*`,
  `ch_hazard`, `top_hazard`, `top_partial_hit`, `top_starve_admit`).
- Forwarding from the write buffer with one forward queue per port and a second copy of the
  write data for forwards, so a port that holds off its R channel delays only itself
  (`ch_fwd_stall`, `top_fwd_isolation`).
- Scheduler with registered per-entry candidacy, a pick that ranks registered candidates and
  registers the grant with its bank, row and column commands in either phase, two-part ACT and
  MRW, open, closed and adaptive page policies, read and write batches, age promotion and
  display-critical closes; bank and timing engine checked by the device model in nCK
  (`sched_*`, every `ch_*` test, `top_display_stream`).
- Per-bank and all-bank refresh with pair mode and postponement, refresh caught up before a
  switch and the debt carried across it (`ch_refresh_pair`, `top_lp_switch_postponed`).
- Write buffer, PHY interface with phase alignment, read tags and the PHY update handshake,
  including an update held past its bound (`dfi_*`, `ch_phyupd`, `top_phyupd`,
  `top_lp_phyupd_midburst`, `top_lp_phyupd_lowpower`, `top_lp_phyupd_stuck`).
- Power-down, self-refresh, clock stop and deep sleep from the idle timers, their wake paths,
  entry abort, and the wake latency in QoS (`power_*`, `ch_power`, `top_lp_power_wake`,
  `top_lp_wake_qos`, `top_lp_sr_idle`, `top_lp_disp_tolerance`).
- Set-point switches from every power state, straight out of self-refresh, with full queues,
  with refresh at its limit, meeting retraining, maintenance and PHY updates, refused requests
  (set point 3, during a list or a switch) and the PHY handshake timeout (`top_freq`,
  `top_sr_switch`, `top_freq_powerdown`, `top_lp_switch_*`, `top_lp_setpoint3`,
  `top_lp_freq_timeout`).
- APB crossing that survives an APB reset in mid-write, register file, command-list engine,
  periodic ZQ, MR4 with refresh-rate scaling and alarm, oscillator drift to retraining, MRR
  timeout in the list engine and in periodic reads, which keep their grant until the data is
  back so that a lost MRR burst never shifts port data (`regs_*`, `maint_*`, `top_lp_zq_mr4`,
  `top_lp_mr4_alarm`, `top_lp_osc_retrain`, `top_lp_mrr_timeout`, `top_apb_reset`).
- Each reset alone in mid-traffic with every queue full and an access in the first cycle after
  it, and no AXI or APB ready while the logic behind it is in reset (bound assertions in
  `pdc_top_chk`, `top_reset_*`, `top_lp_reset_list`).
- The DRAM reset pin: traffic and refresh are held while it is low, a list that ends with it
  low is a list error, and the timing engine closes every bank and stops WCK, so the first
  column command afterwards, MRR included, follows a CAS (`sched_reset_pin`,
  `top_lp_reset_pin`, `top_lp_mrr_timeout_list`).

## Measured results

| Target | Requirement | Measured | Test (make target) |
|---|---|---|---|
| Linear 4 KB reads, four ports, data-bus utilization | at least 90% | 91.4% | `make test TESTS=top_perf_linear` |
| Random 64-byte, two reads per write, utilization | at least 65% | 40.9%, missed | `make test TESTS=top_perf_random` |
| Display worst read latency, three ports saturating | at most 400 cycles | 318 cycles | `make test TESTS=top_perf_display` |
| Set-point switch with full queues, request to first command (0 to 1, 1 to 2, 2 to 0) | at most 1,200 cycles | 103, 50, 39 cycles | `make test TESTS=top_lp_switch_full` |
| Same, request to first column command | none | 188, 87, 183 cycles | `make test TESTS=top_lp_switch_full` |
| Switch with refresh postponed to its limit and writes above the high watermark (0 to 1, 1 to 2, 2 to 0) | at most 1,200 cycles | 61, 40, 138 cycles | `make test TESTS=top_lp_switch_postponed` |
| Display read to a bank streamed by another port | at most 400 cycles | 204 cycles | `make test TESTS=top_display_stream` |
| Linear row hits over two bank groups, one channel | one column command per cycle | 98.1% | `make test TESTS=ch_linear_util` |
| Pairs of masked writes between full writes over two other bank groups, one channel | one column command per cycle | 95.8% | `make test TESTS=ch_mwr_rate` |
| Clock on ASAP7, whole pdc_top, setup at WC before placement | 468.75 MHz (2.133 ns) | +107.2 ps worst slack, no failing endpoint | `make synth sta` |
| Hold at BC before placement | no negative slack | -1.7 ps on 64 write-buffer macro data pins | `make synth sta` |

Utilization is the share of command clocks with read or write data on the bus, both channels,
over 20,000 cycles after 3,000 cycles of warm-up, with refresh enabled and seed 1. The
performance tests also print a cycle account, the reason the device model sees for every
command clock without data. For random traffic on channel 0 it gives 10,182 clocks of
read/write turnaround, 5,464 waiting for an activation or a close, 4,512 held by tCCD,
3,418 where a legal row hit or ACT was not picked, and 8 with the row slot busy, out of 23,584
clocks without data.

The whole-design synthesis gives 706,238 cells, 105,079 registers and 103,234 um2 (SS
libraries, before placement, clocks ideal). It took 44 minutes of Yosys on 8 cores. The worst
setup path runs from the scheduler's registered grant into the bank-timing load (36 levels),
and the next are the write queue (+272 ps) and the PHY interface (+276 ps). The hold misses are
the write-buffer macro inputs, fed straight from admission flops, and are left to hold repair
after clock-tree synthesis. This run was made on the design as it stood after the pipelined
pick was merged, before the last changes to the channel arbiter, the maintenance sequencer,
the reset-pin handling and the port lists. The earlier run, before the pipelined pick, failed
setup by 102.2 ps in the scheduler. The figures per unit are in `doc/design.rst`, "Synthesis
and timing".

The 30 deliberate test bugs of `dv/mutants.tsv` (15 in control logic) were each applied to a
copy of the tree and run against the test named in their row (`make mutants`): 26 are killed,
2 are waived as equivalent with their reasons, and 2 survive as test gaps that the table notes
and the known-issues list below carries. One of the survivors, a pick readiness mask for masked
writes (m015), has since been run alone against `ch_mwr_rate` and is killed there.

The formal run proves no counterexample to the ordering properties within 12 cycles from reset
(abc bmc3) for two ports, four read and four write entries and a three-bit address set. It is a
bounded result, and the unbounded run (abc pdr) did not converge. The same properties, written
as concurrent assertions, are bound into every channel in simulation.

## Known issues

- Random 64-byte utilization is 40.9% against 65%, after two attempts (the first gave 40.5%).
  The cycle account above shows turnaround and activation waits, not tRRD or tFAW. The
  scheduler holds ACT candidates back while an ACT-2 goes out, so ACTs come at best every four
  cycles, and the device model counts tRRD from ACT-2, which allows one ACT-1 every three
  cycles at 7500 MT/s. A mode that put ACT-2 in phase 0 reached 42 to 44% and was left out
  because two tests failed with it.
- Timing is met before placement only, with ideal clocks. The worst path (+107.2 ps) still runs
  from the scheduler's grant through the field mux and phase placement into the bank-timing
  load, 36 levels deep, so it is the first to fail once wires are added. The write-buffer macro
  inputs miss hold at BC by 1.7 ps before clock-tree synthesis. Placement and routing were not
  run.
- The write high watermark mutant (m004) survives its test (`dv/mutants.tsv` row with a
  `known:` note).
- A `TIMING_LOAD` that lands within TXSR of a power exit holds sequencer commands to the new
  TXSR but not traffic.
- `top_fwd_isolation` needs write watermarks of 31 and 28 to keep enough writes queued. At 30
  and 20 the pipelined scheduler drains writes so early that port 1 saw 16 forwards in 570
  reads. Its latency bound is relative to a control phase of the same traffic.
- Several RTL files keep non-ANSI port lists or literal port widths, and most internal signals
  of pdc_sched are not yet named with unit prefixes and stage suffixes.
- The queue unit benches do not carry the bound ordering assertions, which only the channel
  and top benches bind.
- Weak spots found by reasoning and not tested: a controller reset in the cycle that PREADY
  is already high (the response now carries PSLVERR), a DRAM reset pulse taken from
  self-refresh (power state and refresh debt are kept), and a switch when
  `REF_CTRL2.URGENT` lies above `POSTPONE` less `SEQ_DEBT`. The PREAB that a switch sends to
  hurry refresh was measured with the open page policy only, and the power-entry abort has a
  unit test but no top-level test.
- `top_weak_switch_urgent` fails. Its last round runs with `URGENT` 48 above `POSTPONE` 32,
  which is taken with `PB_EN` set, and traffic after the switch takes the debt past
  `POSTPONE` (`REF_OVERFLOW` is correct there). Once that has happened, no refresh goes out
  while the banks are idle, and the device debt climbs past 8.
- The specification does not say whether the oscillator drift is measured from the first
  readout after training or from the previous one, and `top_lp_osc_retrain` sets both.
- Forwards read a second 32 x 256 copy of the write data in each channel, which costs six
  more register-file macros per channel, so that a write-data fetch never blocks a forward.
- The coverage target (90% of lines and branches) and `make pnr` are not built.
