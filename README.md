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

## Features in this release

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
  that never cross 4 KB, up to four reads outstanding, error reporting and a soft reset that drains the bus.
- Clock gates through one wrapper on every datapath register group, each opened only by its flop enable.
- Every program error halts the core with a cause code and the faulting PC.

## Not in this release

Layout and the equivalence check of a routed netlist are not done. See `doc/known_issues.rst` for these, the
timing and power figures, and every weakness found.

## Parameters

| Parameter | Default | Tested |
| --- | --- | --- |
| `LANES` | 32 | 16, 32 |
| `WIN_ROWS` | 5 | 3, 5, 7 |
| `MAX_LINE` | 4096 | 2048, 4096, 8192 |

## Running

The test command is

```
make lint elab test coverage mutants-ci
```

`make lint` runs Verilator `-Wall` and slang on every shipped build, `make elab` runs the synthesis tool's
checks for latches, loops and undriven or multiply driven nets, `make test` runs the unit and top-level tests
and ends with a line `test: N passed, N failed`, `make coverage` measures line and branch coverage of the RTL,
and `make mutants-ci` runs the mutant table (deliberate test bugs planted in copies of the RTL). Verilator 5.052, slang, Python 3 with NumPy and SciPy,
SymbiYosys with eqy, and the synthesis tool named in `tools/README.rst` are needed. `.ci/run` installs the Python packages and runs
the same command.

## Measured results

Every figure names the command that measured it. `make test` runs each of the test commands below.

| Result | Figure | Measured by |
| --- | --- | --- |
| Unit and top-level tests | 301 passed, 0 failed, no known failures | `make test` |
| Reference line program at 3,840 pixels (target at most 2,400 cycles) | 2,314 cycles on every line, seed and pixel pattern, at the 4K60 source rate and under host and DMA traffic | `make refline` |
| Longest data-memory waits in the reference line program under host and DMA traffic (core load, core store, host atomic, DMA write) | 6, 4, 7 and 5 cycles against bounds of 7, 6, 18 and 6, over 54 lines of 6 runs | `make refline` |
| Longest data-memory waits under random arbiter traffic (core vector load, store, atomic) | 6, 5 and 11 cycles against bounds of 7, 6 and 18 | `dv/unit/dmem/run.sh` (`make test`) |
| Gamma error over every 12-bit input, BT.709 OETF | 0.8174 LSB (limit 1) | `python3 dv/py/gamma_accuracy.py` (run by `make test` through `unit_pixel`) |
| Gamma error over every 12-bit input, power 1/2.4 | 0.7015 LSB (limit 1) | as above |
| Line and branch coverage of the RTL | 99.9% of lines and 99.7% of branches, every unit at or above 98.4%, 65 written exclusions | `make coverage` |
| Mutant table (deliberate test bugs in copies of the RTL) | 44 rows across nine units: 41 killed, 1 proved equivalent (eqy), 2 survived under written waivers | `make mutants-ci` |
| Arbiter ownership and bound properties | proved, unbounded (abc pdr), at a reduced size | `dv/formal/sby/run.sh` (`make test`) |
| Worst setup slack at the slow corner, full size, no wires | -33.1 ps, target 2.778 ns missed on the host shadow-write data to the gamma zero registers (see known issues) | `make synth` |
| Worst hold slack at the slow corner, setup and hold at the fast corner | +67.2 ps, +1,443.2 ps and +8.6 ps | `make synth` |
| Core stall path at the slow corner | +900.6 ps (32.4% of the period left) | `make synth` |
| Cells, registers, area and clock gates at full size | 473,754 cells, 69,408 registers, 166,427 um2, 144 clock gates | `make synth` |
| Dynamic power in blanking against the active line | not measured, the power run does not complete (see known issues) | `make power` |

Worst slow-corner setup slack per unit, from `make synth`:

| Unit | Cells | Clock gates | Setup slack at SS (ps) |
| --- | --- | --- | --- |
| fetch | 2,853 | 0 | +582.2 |
| scalar | 8,748 | 16 | +641.2 |
| vector | 264,453 | 45 | +480.3 |
| window | 33,337 | 8 | +639.6 |
| pixel | 97,721 | 18 | -33.1 |
| host | 18,641 | 0 | +87.8 |
| stream in | 26,078 | 48 | +608.2 |
| stream out | 8,240 | 0 | +794.7 |
| data memory | 8,250 | 9 | +440.7 |
| DMA | 5,356 | 0 | +43.1 |

The synthesis and timing figures come from the tools named in `tools/README.rst`, on ideal clocks before
placement, with wires estimated by fan-out and no buffering of high-fan-out nets.

## Documents

The reference manual is `doc/spec.rst`, the ports and registers are in `doc/interface.rst`, the unit
boundaries in `doc/microarchitecture.rst`, the verification plan in `doc/verification.rst`, the review table in
`doc/design_review.rst` and the known issues in `doc/known_issues.rst`. The register header for software is
`include/fbd_regs.h`. The tools behind each flow step are listed in `tools/README.rst`.
