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
together with `rtl/include/pdc_regmap.vh`.

## Build and test

```
make lint test elab formal mutants
```

| Target | What it runs |
|---|---|
| lint | Verilator `-Wall` and slang on the design, the design with its checkers, and the macro build; waivers with reasons in `rtl/lint.vlt` |
| test | every testbench and test of `dv/tests.tsv` (unit, channel and top level, fixed seeds, random initial state, assertions on) |
| elab | Yosys reads the design and rejects latches, loops, undriven and multiply driven nets |
| formal | SymbiYosys on admission and the queues at four entries (bounded, see below) |
| mutants | the deliberate test bugs of `dv/mutants.tsv`, each applied to a copy of the tree |
| model | the Murphi ordering models in `model/` (outside CI, about one minute) |
| synth, sta | ASAP7 synthesis through the OpenROAD flow and a timing report (outside CI) |

`.ci/run` installs what it needs and runs the command above. It takes well over the ten minutes
we aim at, because single generated C++ files of the scheduler, channel and top benches need
about 9 GiB each to compile, so at most two compiles run at once.

## Features that work

Each item is exercised by the tests named in `dv/tests.tsv` and passes there.

- AXI4 ports with INCR, WRAP and FIXED bursts, narrow and unaligned transfers, per-ID order,
  32 reads and 16 writes outstanding, B in AW order, DECERR and SLVERR bursts, exclusives
  answered OKAY (unit bench `port`, top bench).
- Read return with the slot-lock rule of the review (`port_lock`, `top_rr_lock`).
- Admission with display class, admission age, urgency and regulators, the same-address hazard
  lookup with forwarding, the in-flight compare and the window clear (`queues_*`, `qos_*`,
  `ch_hazard`, `top_hazard`, `top_starve_admit`).
- Scheduler with row and column commands in either phase, two-part ACT and MRW, open, closed and
  adaptive page policies, read and write batches, age promotion and display-critical closes;
  bank and timing engine checked by the device model in nCK (`sched_*`, every `ch_*` test).
- Per-bank and all-bank refresh with pair mode and postponement (`ch_refresh_pair`).
- Write buffer, PHY interface with phase alignment, read tags and the PHY update handshake
  (`dfi_*`, `ch_phyupd`, `top_phyupd`).
- Power-down, self-refresh, clock stop and deep sleep with their handshakes and the low-power
  handshake timeout (`power_*`, `ch_power`).
- APB crossing that survives an APB reset in mid-write, register file, command-list engine,
  periodic ZQ, MR4 and oscillator reads, and set-point switches (`regs_*`, `maint_*`,
  `top_freq`, `top_apb_reset`, `top_reset_*`).

## Measured results

| Target | Requirement | Measured | Test (make target) |
|---|---|---|---|
| Linear 4 KB reads, four ports, data-bus utilization | at least 90% | 89.96% (printed 0.900), missed | `make test TESTS=top_perf_linear` |
| Random 64-byte, two reads per write, utilization | at least 65% | 40.5%, missed | `make test TESTS=top_perf_random` |
| Display worst read latency, three ports saturating | at most 400 cycles | 423 cycles, missed | `make test TESTS=top_perf_display` |
| Set-point switch with full queues | at most 1,200 cycles | 40 to 62 cycles | `make test TESTS=top_perf_switch` |
| Linear row hits over two bank groups, one channel | one column command per cycle | 98.1% | `make test TESTS=ch_linear_util` |
| Clock on ASAP7 | 468.75 MHz | not measured, see known issues | `make synth` |

Utilization is the share of command clocks with read or write data on the bus, both channels,
over 20,000 cycles after 3,000 cycles of warm-up, with refresh enabled and seed 1.

The 30 deliberate test bugs of `dv/mutants.tsv` (15 in control logic) were each applied to a
copy of the tree and run against the test named in their row: 19 are killed, 2 are waived as
equivalent with their reasons, and 9 survive as test gaps that the table notes and the
known-issues list below carries.

The formal run proves no counterexample to the ordering properties within 12 cycles from reset
(abc bmc3) for two ports, four read and four write entries and a three-bit address set. It is a
bounded result, and the unbounded run (abc pdr) did not converge.

## Known issues

- Linear, random and display targets are missed (table above). The random figure is limited by
  activations: about one ACT per 4.8 cycles against the 2.5-cycle limit of tRRD.
- Timing is not closed. The scheduler's pick of one 48-entry queue and its issue stage each
  measure about 38 two-input gate levels against about 13 that fit in 2.133 ns (Yosys and ABC
  depth per module). ASAP7 synthesis of the whole pdc_top did not finish: Yosys's SHARE pass does
  not end on the flattened scheduler. pdc_admit and pdc_rd_queue synthesized alone with no
  failing endpoint before placement, but the report script stopped before its path tables, so
  that figure is not confirmed. No placement or routing was run.
- A frequency switch with one channel in power-down times out (`top_freq_powerdown`, known).
  The rule that power exits are granted while a global request is pending is built in the
  channel arbiter, but the switch still does not complete.
- Self-refresh exit straight into a switch breaks TXSR: SRX is followed by a command after
  188 nCK where the new set point needs 270 (`top_sr_switch`, known).
- `top_random` seed 2 stops on the APB crossing checker's `a_payload_stable` at the first pclk
  edge, before the reset has settled the flops from their random initial state (known).
- Nine mutants survive their tests (`dv/mutants.tsv` rows with a `known:` note): the MR4 valid
  pulse, the write high watermark, a pick readiness mask, a spurious list start after reset,
  the REFpb pair flag outside pair mode, the first cycle of ref_due, power-down re-entry, PHY
  outputs during reset in the dfi unit bench, and the open-row table after reset.
- The formal properties' concurrent-SVA twins (`rtl/chk/pdc_queues_fv_chk.sv`) have not been
  compiled in Verilator, so they are not in `rtl/pdc_chk.f`.
- The test plan's cases "switch with refresh postponed to its limit and the write queue above
  its high watermark" and "read hitting a partial write still in the buffer" at the top level
  are not written yet (the partial-write case is covered in the channel and queue benches).
- The coverage target (90% of lines and branches) and `make pnr` are not built.
- Scheduler limits: one close report per cycle (an auto-precharge in the cycle of a PREpb
  closes its hit bits late), a non-urgent REFpb waits for its bank to be idle, sequencer
  commands go out at most every other cycle, and the write-mode drain input is not defined.
- The forward FIFO of the write buffer is shared by the four ports, so a port with its skid
  buffer full holds up forwards to the others.
- Reads sent while `dfi_reset_n` is low keep their tags, because the PHY drops their data. Firmware
  must raise the reset pin before traffic.
- A request that arrives between the last command of a power entry and the entry itself causes
  an entry followed at once by an exit.
- The periodic maintenance engine has no timeout on MRR data.
