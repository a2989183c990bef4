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

This is release 1.0 of the core, `fbd_top`. Every unit of the architecture is built and tested at the top level, and the
figures below were measured on the RTL of this commit, except where a row names an earlier commit. The
release misses one sign-off item of the core, the power target, which is listed with its best figure in
`doc/known_issues.rst`. Both blocks meet timing at full size under both timers of `make synth`, and both layouts,
the equivalence proofs of both routed netlists and both netlist simulations pass (`make pnr`). The temporal denoiser, `fbd_tnr_top`, is built whole and
tested at its top level, and is described in its own section below.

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
arbiter, `make synth` synthesizes and times both blocks at full size, `make netlist-sim` and `make tnr-netlist-sim` run
their synthesized netlists, `make power` measures the power windows, and `make pnr` lays out both blocks, checks
each routed netlist against the RTL and runs both netlist simulations. It fails if any of these fails. The tools behind these steps are listed in `tools/README.rst`.

## Measured results

Every figure names the command that measured it. `make test` runs each of the test commands below.

| Result | Figure | Measured by |
| --- | --- | --- |
| Unit and top-level tests of both blocks | 403 passed, 0 failed, and 2 known failures of the temporal denoiser (see below) | `make test` |
| Reference line program at 3,840 pixels (target at most 2,400 cycles) | 2,314 cycles on every line, seed and pixel pattern, at the 4K60 source rate and under host and DMA traffic | `make refline` |
| Longest data-memory waits in the reference line program under host and DMA traffic (core load, core store, host atomic, DMA write) | 6, 4, 7 and 5 cycles against bounds of 7, 6, 18 and 6, over 54 lines of 6 runs | `make refline` |
| Longest data-memory waits under random arbiter traffic (core vector load, store, atomic) | 6, 5 and 11 cycles against bounds of 7, 6 and 18 | `dv/unit/dmem/run.sh` (`make test`) |
| Gamma error over every 12-bit input, BT.709 OETF | 0.8174 LSB (limit 1) | `python3 dv/py/gamma_accuracy.py` (run by `make test` through `unit_pixel`) |
| Gamma error over every 12-bit input, power 1/2.4 | 0.7015 LSB (limit 1) | as above |
| Line and branch coverage of the RTL of both blocks | 100% of lines (4,377) and 99.8% of branches (1,908 of 1,910), with the written exclusions of `dv/coverage/exclusions.txt` | `make coverage` |
| Cover points (the corner cases of both blocks, opcodes, error causes, loop pushes and exits) | 274 cover points, 273 hit, 1 waived with its reason | `make coverage` |
| Formal proofs | 25 of 25 proved: the core's 18 unbounded (abc pdr, or k-induction at depth 4), the temporal denoiser's 4 unbounded and 3 bounded at depths 10, 14 and 18 | `make formal` |
| Mutant table (deliberate test bugs in copies of the RTL) | 58 rows across the core's nine units and the temporal denoiser's seven: 53 killed, 3 proved equivalent (eqy), 2 survived under written waivers | `make mutants-ci` |
| Full size at the slow corner, synthesis' own path timer (ideal clocks, a lumped wire load per sink scaled by the netlist's area, no wire delay, no buffering yet) | +36.2 ps worst setup slack at 2.778 ns, met, in the scalar register file behind the ALU's register add (see known issues) | `make synth` |
| Full size at the slow corner, OpenSTA (ideal clocks and reset nets, pin loads only, no wire load, preset and clear arcs, recovery and removal on) | +507.7 ps setup and +31.8 ps hold at 2.778 ns, met | `make synth` |
| Full size at the fast corner, OpenSTA as above | +1,429.8 ps setup and +8.1 ps hold, met | `make synth` |
| Core soft reset assertion at full size, OpenSTA as above | +507.7 ps setup and +169.1 ps hold at the slow corner, +1,663.9 ps and +80.9 ps at the fast corner, met | `make synth` |
| Core stall path at the slow corner, OpenSTA as above | +622.0 ps (22.4% of the period left), on a path from the core reset request through the clear arcs | `make synth` |
| Cells, registers, area and clock gates at full size | 526,700 cells, 68,895 registers, 172,607 um2, 144 clock gates | `make synth` |
| Reference line program on the synthesized full-size netlist (`refline_camera_rate`, seed 1) | passed: 28,788 cycles, 6 lines, every pixel and output beat as in the RTL test (netlist built by the second simulator) | `make netlist-sim` (run by `make pnr`) |
| Full-size netlist from unknown register values in the second simulator | passed: every valid, ready, `irq` and status output known in the 64 cycles after 16 cycles of reset | `make netlist-sim` (run by `make pnr`) |
| Dynamic power in blanking against the active line (target below 10%) | not measured: OpenSTA annotated every pin from the netlist run but `report_power` gave no figure within 30 minutes (commit `f91f0c0`, see known issues) | `make power` |
| Layout of the whole block at `LANES=16`, `WIN_ROWS=3`, `MAX_LINE=2048`, timed by the layout's own timer on extracted wires with propagated clocks and the preset and clear arcs on | every net routed (380,559), no router violation, no slew, load or fanout limit violation, worst slack at WC +394.7 ps setup and +46.7 ps hold, at BC +1,263.0 ps setup and +28.4 ps hold at 2.778 ns, 9 minutes | `make pnr` |
| Core soft reset assertion in that layout, same timer | +394.7 ps setup and +203.0 ps hold at WC, +1,263.0 ps setup and +97.3 ps hold at BC, met, through a reset tree of 1 to 14 levels | `make pnr` |
| Equivalence of the routed netlist with the RTL | passed (exit 0), with registers free and compared in one direction and the settings listed in the known issues | `make pnr` |

The formal proofs run at small sizes: the FIFO at a depth of four, the window at 16 and 32 lanes with three rows
and lines of four words, the input stream FIFO at 16 lanes, the output stream FIFO and the arbiter at 16 and 32
lanes (the arbiter with a reduced address space), and the DMA staging buffer, reader, writer and the host merges at
their full size. They prove that no request touches a word between the two phases of an atomic, that every
data-memory request completes within its bound, that the FIFOs keep order and lose or duplicate nothing, that
the DMA buffer's credits never exceed its depth and its beats leave in order, that the DMA never has more than
four reads outstanding or a burst longer than 16 beats or across 4 KB, that every host or DMA write into the
instruction memory and the shadow-write register lands once within a stated wait, and that each stored
line-buffer word is read once per pass. `doc/verification.rst` lists each proof with its size and engine.

Worst slow-corner setup slack per unit, from `make synth` (OpenSTA with the settings above):

| Unit | Cells | Clock gates | Setup slack at SS (ps) |
| --- | --- | --- | --- |
| fetch | 2,882 | 0 | +927.5 |
| scalar | 9,667 | 16 | +664.1 |
| vector | 267,213 | 45 | +622.0 |
| window | 33,093 | 8 | +916.1 |
| pixel | 143,876 | 18 | +507.6 |
| host | 19,484 | 0 | +870.4 |
| stream in | 29,244 | 48 | +898.5 |
| stream out | 8,714 | 0 | +949.8 |
| data memory | 7,043 | 9 | +656.5 |
| DMA | 5,414 | 0 | +886.7 |

The synthesis and timing figures come from the tools named in `tools/README.rst`, before placement, where no net
is buffered yet. OpenSTA takes the clock and the synchronized reset nets as ideal and loads every net with its
pins alone. Synthesis' own timer adds a lumped wire load per sink, scaled by the netlist's area, and no wire
delay. The preset and clear arcs are timed, so the core soft reset's assertion through the clear pins is checked
at both corners, before placement and in the layout. Both blocks are past the 40,000 cells at which a layout may be split, and
each is laid out whole, so every unit is placed and routed: the core at its smallest build (`LANES=16`,
`WIN_ROWS=3`, `MAX_LINE=2048`) and the denoiser at its full size. A layout per unit would leave the macros'
placement against each other and the paths between the units untimed. `syn/README.rst` gives the constraints, the timing exceptions and the layout
settings.

## Temporal denoiser

The repository also holds the core's companion block, `fbd_tnr_top`, a motion-compensated temporal denoiser for
the core's 4:2:2 output stream. It estimates a vector for every block of 8 pixels by 4 lines against the previous
denoised frame by a 3-D recursive search, and blends each pixel with its motion-compensated reference pixel. The
reference of a frame is the previous output frame, read back from system memory through a tile cache, so every
reference line is read once per frame. It shares the core's RAM, clock-gate, reset-synchronizer, FIFO and
AXI4-Lite slave modules, and no state or port with the core.

```
                  +------------------------------ fbd_tnr_top ------------------------------+
  s_axis -------> | fbd_tnr_input   framing, 2 current block-row buffers                    |
  (128-bit)       |      | rows                                                             |
                  |      v                                                                  |
                  | fbd_tnr_motion  7 candidates a block in 8 cycles, vector rows <-----+   |
                  |      | reads         ^ windows                                      |   |
                  |      v               |                                              |   |
                  | fbd_tnr_cache  S tile rows, 2 x S luma and chroma banks             |   |
                  |      ^ tiles                                                        |   |
  m_axi AR/R <--> | fbd_tnr_fetch  3 strips, 12 reads outstanding, vector rows ---------+   |
                  |      | blocks                                                           |
                  | fbd_tnr_blend  activity, weights, SAD factor, rounding                  |
                  |      v                                                                  |
  m_axis <------- | fbd_tnr_output  2 output buffers, release by OUTPUT_DELAY,              |
  m_axi AW/W/B <->|                 write-back of lines and motion field rows               |
  s_axil, irq <-> | fbd_tnr_host  registers, frame sets, status, soft reset                 |
                  +-------------------------------------------------------------------------+
```

Features:

- Blocks of 8 x 4 pixels, seven candidates each (zero, two temporal, two spatial and two updated from a cyclic
  table) with a penalty per kind, integer vectors within +/-64 pixels and +/-`RANGE_Y` lines.
- Reference tile cache of `RANGE_Y / 2 + 2` tile rows, banked by column parity and slot so that any 8 x 4
  window is read in one cycle, with clamping at all four frame borders.
- Luma and chroma blend with weights from programmable activity tables, scaled by a factor from the block's SAD,
  rounded and clamped to 10 bits. Chroma follows the vector with its x rounded to an even pixel.
- Output lines released a programmable number of cycles after their input lines, so the delay is the same for
  every line.
- Register sets taken at each frame start and carried with the frame, reference validity rules, line and frame
  framing errors, response errors tied to lines, a soft reset that drains the bus.

| Parameter | Default | Tested |
| --- | --- | --- |
| `MAX_LINE` | 4096 | 2048, 4096, 8192 |
| `RANGE_Y` | 4 | 4, 8 |

`make lint`, `make elab` and `make test` include the denoiser's four builds, its unit testbenches and its
top-level tests. `make tnr-targets` measures its throughput, memory traffic and noise reduction, and
`make tnr-synth` synthesizes and times it at full size. The specification is `doc/tnr.rst`, the ports and
registers `doc/tnr_interface.rst`, the unit boundaries `doc/tnr_microarchitecture.rst` and the verification
plan `doc/tnr_verification.rst`. The register header is `include/fbd_tnr_regs.h`.

### Measured results of the temporal denoiser

Every figure names the command that measured it. The figures were measured on the RTL of this commit.

| Result | Figure | Measured by |
| --- | --- | --- |
| Top-level, unit and model tests of the denoiser | 77 passed, 0 failed, 2 known failures (`throughput_4k60` and `back_to_back_4k60` at the architecture's output delay of 14,600) | `make test` |
| Output bit-exact with the reference model (pixels, vectors through memory, memory writes) | every top-level test, at `MAX_LINE` 2048, 4096 and 8192 and `RANGE_Y` 4 and 8 | `make test` |
| Throughput at the 4K60 line period (2,666 cycles), 3,840-pixel lines, read latency 275 +/- 25 cycles, `OUTPUT_DELAY` 20,000 | `s_axis_tready` never low inside a frame, every line out exactly 20,000 cycles after its input line (480 lines of 5 runs), no late line, with 2 lines of blanking and with none | `make tnr-targets` |
| The same at the architecture's estimate of `OUTPUT_DELAY` 14,600 | missed: lines out 14,600 to 19,361 cycles after their input lines, late lines (see known issues) | `make tnr-targets` |
| Memory traffic per frame | every reference line and motion field row read once and written once | `make tnr-targets` |
| Luma PSNR gain after 8 frames, static scene, noise sigma 8 (target at least 6 dB) | 7.33 dB | `make tnr-targets` |
| Luma PSNR gain after 8 frames, pan of (3, 1) (target at least 4 dB) | 5.76 dB, with 99.4% of textured blocks on the true vector from the fourth frame (target 90%) | `make tnr-targets` |
| Line and branch coverage of the denoiser's seven units | 100% of lines (1,939) and 100% of branches (719) after written exclusions, 50 cover points all hit | `make coverage` |
| Full size (`MAX_LINE` 4096, `RANGE_Y` 4) at the slow corner, OpenSTA (ideal clocks and reset nets, pin loads only, no wire load, preset and clear arcs, recovery and removal on) | +781.5 ps setup and +36.7 ps hold at 2.778 ns, met | `make tnr-synth` |
| Full size at the fast corner, OpenSTA as above | +1,033.0 ps setup and +0.4 ps hold, met | `make tnr-synth` |
| Full size at the slow corner, synthesis' own path timer (ideal clocks, a lumped wire load per sink scaled by the netlist's area, no wire delay) | +161.6 ps worst setup slack, met | `make tnr-synth` |
| Cells, registers, area and clock gates at full size | 160,710 cells, 34,150 registers, 174,650 um2, 72 clock gates | `make tnr-synth` |
| Layout of the whole block at full size | every net routed (259,737), no router violation, no slew, load or fanout limit violation, worst slack at WC +170.3 ps setup and +51.2 ps hold, at BC +692.8 ps setup and +10.2 ps hold at 2.778 ns, and the routed netlist proved equal to the RTL | `make pnr` |
| `moving_object` (six 192 by 32 frames, seed 1) on the synthesized full-size netlist | passed: 16,391 cycles, output beats, memory and status as in the model | `make tnr-netlist-sim` (run by `make pnr`) |
| Full-size netlist from unknown register values | passed: all 13 handshake and interrupt outputs unknown before reset and known in the 256 cycles after 16 cycles of reset | `make tnr-netlist-sim` (run by `make pnr`) |

`tools/tnr_synth.rst` gives the figures per unit of an earlier run.

## Documents

The reference manual is `doc/spec.rst`, the ports and registers are in `doc/interface.rst`, the unit
boundaries in `doc/microarchitecture.rst`, the verification plan in `doc/verification.rst`, the review table in
`doc/design_review.rst` and the known issues in `doc/known_issues.rst`. The register header for software is
`include/fbd_regs.h`. The tools behind each flow step are listed in `tools/README.rst`.
