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

The specification is `doc/interface.rst`, the microarchitecture `doc/design.rst`, and the
review findings with their tests `doc/design_review.rst`.

## Build and test

```
make lint test elab mutants
```

| Target | What it runs |
|---|---|
| lint | Verilator `-Wall` and slang on the shipped builds, waivers in `rtl/lint.vlt` |
| test | every testbench and test of `dv/tests.tsv` |
| elab | Yosys reads the design and rejects latches, loops, undriven and multiply driven nets |
| mutants | the deliberate test bugs of `dv/mutants.tsv`, each applied to a copy |
| model | the Murphi ordering models in `model/` (outside CI) |
| synth | ASAP7 synthesis through the OpenROAD flow (outside CI) |

`.ci/run` installs what it needs and runs the command above.

## Features that work

None of the RTL units is integrated yet.

## Measured results

Nothing has been measured yet.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Linear 4 KB reads, four ports, utilization | at least 90% | not measured | |
| Random 64-byte, two reads per write, utilization | at least 65% | not measured | |
| Display worst read latency, three ports saturating | at most 400 cycles | not measured | |
| Set-point switch with full queues | at most 1,200 cycles | not measured | |
| Clock on ASAP7 | 468.75 MHz | not measured | synth |

## Known issues

- Every unit below the register map is still being written.
