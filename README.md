# Frostburg-DSP

Frostburg-DSP is a three-slot VLIW vector pixel processor for camera pipelines, written in SystemVerilog. A
128-bit bundle carries one instruction for the scalar slot, one for the vector (multiply-accumulate) slot and one
for the pixel slot. Every latency is exposed and fixed, so the cycle count of a line program does not depend on
pixel data. Lines reach the core through a sliding-window register file fed from line buffers, so a 5x5 filter
reads each stored line once per pass.

```
                 +------------------------------- fbd_top --------------------------------+
  s_axis ------> | fbd_stream_in --pop--> +-------------- fbd_core ---------------+        |
  (128-bit)      |  64-beat FIFO          | fbd_fetch  32 KB imem, 3 loops,       |        |
                 |  unpacker              |            64-bundle loop buffer      |        |
                 |                        | fbd_scalar decode, 16 x 32 bits,      |        |
  m_axis <------ | fbd_stream_out <-push- |            load-store port ---------+ |        |
  (128-bit)      |  16-beat FIFO          | fbd_vector 32 x LANES x 16 bits,    | |        |
                 |                        |            5 MACs per lane          | |        |
                 |                        | fbd_window WIN_ROWS x WIN_COLS      | |        |
                 |                        | fbd_pixel  gamma, 4:2:2, pack       | |        |
                 |                        +-------------------------------------|-+        |
  s_axil ------> | fbd_host registers,  ----host port--> fbd_dmem 128 KB, 8 banks,         |
  irq    <------ |  windows, coefficients                split-phase arbiter             |
  m_axi  <-----> | fbd_dma  one channel, 16-beat bursts, 4 reads outstanding ---> imem,  |
                 |          data memory and gamma shadow bank                             |
                 +------------------------------------------------------------------------+
```

## Release

This is release 1.0 of the block. Every unit of the architecture is built and tested at the top level, and the
figures below were measured on the RTL of this commit, except where a row names an earlier commit. The
release misses two sign-off items, the equivalence proof of the routed netlist and the power target, which are
listed with their best figures in `doc/known_issues.rst`.

## Features

- Fetch from a 32 KB instruction memory of 128-bit bundles, branches with two delay slots, three nested
  zero-overhead loops and a 64-bundle loop buffer with a valid bit per entry.
- Scalar slot with sixteen 32-bit registers, address generation with post-increment and a modulo region, and a
  load-store port whose plain, synchronisation and atomic accesses each take a fixed latency.
- Vector slot with 32 registers of `LANES` x 16 bits, five 16x12 multipliers and four 40-bit accumulators per
  lane, three- and five-term dot products from window rows, window columns or registers, and a vector ALU.
- Sliding window of `WIN_ROWS` rows fed from `WIN_ROWS - 1` line-buffer macros, each stored word read once per
  pass, with border replication at both line ends and at the top and bottom of a frame.
- Pixel slot with four interpolated gamma tables in active and shadow banks swapped at a frame start, 4:4:4 to
  4:2:2 and 4:2:2 to 4:4:4 resampling, and Y/C pack and unpack.
- 128 KB data memory in eight 64-bit banks behind a split-phase arbiter with a pending-address table, so every
  access meets a derived bound, including test-and-set and fetch-and-add from the core and the host.
- AXI4-Stream input with a 64-beat FIFO and line framing, AXI4-Stream output, and an AXI4-Lite host slave with
  the control registers, the instruction and data memory windows, the atomic aliases and the gamma window.
- One-channel DMA engine on a 128-bit AXI4 master that loads programs into instruction memory, tables into the
  gamma shadow bank and data into data memory, and writes data memory out, with INCR bursts of up to 16 beats
  that never cross 4 KB or the top of the 4 GB space, up to four reads outstanding, error reporting and a soft
  reset that drains the bus.
- Clock gates through one wrapper on every datapath register group, each opened only by its flop enable, and a
  `test_mode` input that opens all of them.
- Every asynchronous reset pin is driven by a register. Every program error halts the core with a cause code and
  the faulting PC.

## Parameters

| Parameter | Default | Tested |
| --- | --- | --- |
| `LANES` | 32 | 16, 32 |
| `WIN_ROWS` | 5 | 3, 5, 7 |
| `MAX_LINE` | 4096 | 2048, 4096, 8192 |

## Running

The test command is

```
make lint elab test coverage formal mutants-ci
```

`make lint` runs Verilator `-Wall` and slang on every shipped build, `make elab` runs the synthesis tool's
checks for latches, loops and undriven or multiply driven nets, `make test` runs the unit and top-level tests
and ends with a line `test: N passed, N failed`, `make coverage` measures line and branch coverage of the RTL and
counts the cover points, `make formal` runs the SymbiYosys proofs, and `make mutants-ci` runs the mutant table
(deliberate test bugs planted in copies of the RTL). Verilator 5.052, slang, Python 3 with NumPy and SciPy,
SymbiYosys with Yosys, eqy and the solvers, and the synthesis tool named in `tools/README.rst` are needed.
`.ci/run` installs the Python packages and runs the same command.

Outside CI, `make refline` measures the reference line program, `make model` runs the Murphi models of the
arbiter, `make synth` synthesizes and times the full-size build, `make netlist-sim` runs the synthesized netlist,
`make power` measures the power windows, and `make pnr` lays out the smallest build and checks the routed netlist
against the RTL. The tools behind these steps are listed in `tools/README.rst`.

## Measured results

Every figure names the command that measured it. `make test` runs each of the test commands below.

| Result | Figure | Measured by |
| --- | --- | --- |
| Unit and top-level tests | 315 passed, 0 failed, none marked as a known failure | `make test` |
| Reference line program at 3,840 pixels (target at most 2,400 cycles) | 2,314 cycles on every line, seed and pixel pattern, at the 4K60 source rate and under host and DMA traffic | `make refline` |
| Longest data-memory waits in the reference line program under host and DMA traffic (core load, core store, host atomic, DMA write) | 6, 4, 7 and 5 cycles against bounds of 7, 6, 18 and 6, over 54 lines of 6 runs | `make refline` |
| Longest data-memory waits under random arbiter traffic (core vector load, store, atomic) | 6, 5 and 11 cycles against bounds of 7, 6 and 18 | `dv/unit/dmem/run.sh` (`make test`) |
| Gamma error over every 12-bit input, BT.709 OETF | 0.8174 LSB (limit 1) | `python3 dv/py/gamma_accuracy.py` (run by `make test` through `unit_pixel`) |
| Gamma error over every 12-bit input, power 1/2.4 | 0.7015 LSB (limit 1) | as above |
| Line and branch coverage of the RTL | 100% of lines (2,367) and 99.8% of branches (1,153 of 1,155), 65 written exclusions | `make coverage` |
| Cover points (the requirements' corner cases, opcodes, error causes, loop pushes and exits) | 224 cover points, 223 hit, 1 waived with its reason | `make coverage` |
| Formal proofs | 18 of 18 proved, all unbounded (abc pdr, or k-induction at depth 4) | `make formal` |
| Mutant table (deliberate test bugs in copies of the RTL) | 45 rows across nine units: 42 killed, 1 proved equivalent (eqy), 2 survived under written waivers | `make mutants-ci` |
| Worst setup and hold slack at the slow corner, full size, before placement | +427.8 ps setup and +70.9 ps hold at 2.778 ns, met (commit `f91f0c0`) | `make synth` |
| Worst setup and hold slack at the fast corner, full size, before placement | +1,369.9 ps setup and +10.1 ps hold, met (commit `f91f0c0`) | `make synth` |
| Core stall path at the slow corner | +1,023.4 ps (36.8% of the period left) | `make synth` |
| Cells, registers, area and clock gates at full size | 479,254 cells, 70,321 registers, 166,853 um2, 144 clock gates | `make synth` |
| Reference line program on the synthesized full-size netlist (`refline_camera_rate`, seed 1) | passed: 28,788 cycles, 6 lines, every pixel and output beat as in the RTL test (commit `f91f0c0`, netlist built by the second simulator) | `make netlist-sim` |
| Full-size netlist from unknown register values in the second simulator | passed: every valid, ready, `irq` and status output known in the 64 cycles after 16 cycles of reset | `make netlist-sim` |
| Dynamic power in blanking against the active line (target below 10%) | not measured: OpenSTA annotates every pin from the netlist run but `report_power` gives no figure within 30 minutes (see known issues) | `make power` |
| Layout of the whole block at `LANES=16`, `WIN_ROWS=3`, `MAX_LINE=2048` | every net routed (341,107), no router violation, worst slack at WC +69.2 ps setup and +34.5 ps hold, at BC +1,136.0 ps setup and +7.4 ps hold at 2.778 ns, 21 minutes (commit `f91f0c0`) | `make pnr` |
| Equivalence of the routed netlist with the RTL | not passed: the checker reports a difference at `s_axis_tready` with 619 registers unpaired, undecided between a pairing fault and a design fault (see known issues) | `make pnr` |

The formal proofs run at small sizes: the FIFO at a depth of four, the window at 16 and 32 lanes with three rows
and lines of four words, the input stream FIFO at 16 lanes, the output stream FIFO and the arbiter at 16 and 32
lanes (the arbiter with a reduced address space), and the DMA staging buffer, reader, writer and the host merges at
their full size. They prove that no request touches a word between the two phases of an atomic, that every
data-memory request completes within its bound, that the FIFOs keep order and lose or duplicate nothing, that
the DMA buffer's credits never exceed its depth and its beats leave in order, that the DMA never has more than
four reads outstanding or a burst longer than 16 beats or across 4 KB, that every host or DMA write into the
instruction memory and the shadow-write register lands once within a stated wait, and that each stored
line-buffer word is read once per pass. `doc/verification.rst` lists each proof with its size and engine.

Worst slow-corner setup slack per unit, from `make synth` on commit `f91f0c0`:

| Unit | Cells | Clock gates | Setup slack at SS (ps) |
| --- | --- | --- | --- |
| fetch | 2,902 | 0 | +664.5 |
| scalar | 9,008 | 16 | +546.1 |
| vector | 265,331 | 45 | +461.2 |
| window | 33,331 | 8 | +888.8 |
| pixel | 97,644 | 18 | +468.6 |
| host | 18,717 | 0 | +780.0 |
| stream in | 29,286 | 48 | +850.4 |
| stream out | 8,889 | 0 | +992.0 |
| data memory | 8,470 | 9 | +427.8 |
| DMA | 5,572 | 0 | +759.5 |

The synthesis and timing figures come from the tools named in `tools/README.rst`, on ideal clocks before
placement, with wires estimated by fan-out and no buffering of high-fan-out nets. The layout is of the whole
block at the smallest build rather than unit by unit, because a layout per unit would leave the macros' placement
against each other and the paths between the units untimed. `syn/README.rst` gives the layout settings.

## Documents

The reference manual is `doc/spec.rst`, the ports and registers are in `doc/interface.rst`, the unit
boundaries in `doc/microarchitecture.rst`, the verification plan in `doc/verification.rst`, the review table in
`doc/design_review.rst` and the known issues in `doc/known_issues.rst`. The register header for software is
`include/fbd_regs.h`. The tools behind each flow step are listed in `tools/README.rst`.
