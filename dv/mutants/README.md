# Mutants

Every row of `table.csv` is a deliberate test bug. It is a one-line RTL fault that is planted only in a copy of the
repository, never in the design, to measure whether the unit tests notice it. The first 30 lines were drawn once with
`shuf` across the fetch, scalar, vector, window, stream and host units, 15 in control logic and 15 in the datapath.
Rows 32 to 41 were drawn later from the pixel slot and the data memory, five per unit, with five control and five
datapath rows in all, and rows 42 to 46 from the DMA engine, three in control logic and two in the datapath.
Row 47 was written by hand rather than drawn. It ties the enable of one clock gate of the vector slot high, a fault
that changes no register value and that only the gate checks of the bound checkers can see.

Rows 48 to 61 come from the seven units of the temporal denoiser, one control and one datapath row per unit. They were
drawn with `dv/mutants/draw.sh 1 1 UNIT`, run once for each of `tnr_input`, `tnr_fetch`, `tnr_cache`, `tnr_motion`,
`tnr_blend`, `tnr_output` and `tnr_host` in that order. The cache and motion rows run their unit testbenches. The other
rows run a top-level test of `dv/tests/lists/tnr.txt`, which builds the whole block from the copy. The draw gave them
the random test with seed 2, and rows 51, 60 and 61 were moved to the soft reset, write error and register tests because
the random test does not catch them. A unit without a testbench of its own is linted with the waivers of the cache
testbench, and the second lint of every temporal denoiser row is that of `fbd_tnr_top` instead of `fbd_top`.

## Table

| Column | Contents |
| ------ | -------- |
| `id` | Row number, never reused |
| `unit` | Unit that owns the file |
| `file` | RTL file, relative to the repository root |
| `line` | Line number of the fault |
| `class` | `control` or `datapath` |
| `old` | Text of the line in the design, without indentation |
| `new` | Text of the line with the fault |
| `test` | Command from `dv/tests/lists` that must catch the fault |

Rows 1 to 30 come from the first draw. A later draw only appends rows (31 onward), and ids of removed rows are not
given again. A row is removed only when its mutant does not build or its line is no longer in the design. When a
line has moved, the row keeps its fault and takes the new line number.

## Draw

`draw.sh` draws from the last commit, so edits in progress never reach the table. It exports `rtl/` and `dv/` of `HEAD`
into `build/mutants/draw/tree`, lists the candidate lines of each unit, shuffles the control and datapath lists with
`shuf --random-source=dv/mutants/seed`, and takes lines from the top of each list. With a table present it must be
given the number of control and datapath rows to add, and it may be given the units to draw from (for example
`dv/mutants/draw.sh 0 1`, or `dv/mutants/draw.sh 3 2 pixel`). It then first moves the rows whose line has moved,
removes the rows whose text is gone, and skips lines that already have a row. A row follows its line through the
changes of its file since the table was last committed, and when that line was edited it takes the one line elsewhere
that still holds its text. `draw.sh 0 0` moves the rows without drawing. The table must be committed again before the
new rows are run. Rows 32 to 36 were drawn with
`draw.sh 3 2 pixel`, rows 37 to 41 with `draw.sh 2 3 dmem` and rows 42 to 46 with `draw.sh 3 2 dma`.

The units, their files and their lint sources are listed in `mutate.py`. A unit is linted with the waivers and
packages of its own testbench, every wrapper in `rtl/common` and every file of the unit. Verilator drops the modules
that the top does not use, so a wrapper added to a unit later needs no change here. The DMA unit is listed by pattern
(every file in `rtl/dma` except packages).

Blank, comment, declaration, port, instance, `begin`/`end`, loop header and reset-condition lines are never candidates,
and neither are the lint sinks for unused fields. A line is control when it is an `if` condition, when its expression
compares or combines conditions, when it assigns a flag constant, a one-bit signal or an enumerated state, or when the
assigned name marks a valid, ready, enable, counter, pointer, state, fault or similar control signal. Every other
candidate line is datapath. The split is made by these rules alone and is not reviewed by hand.

The fault of a row is the first operator in the list below that applies to the line, starting at the position drawn
for the row id (`shuf -r -i 0-999`, taken modulo 12) and wrapping around. An operator applies when it changes the text
and the changed design still passes `verilator --lint-only -Wall`, both for the unit alone with its testbench waivers
and for `fbd_top`. A line where no operator applies is passed over.

| Order | Operator | Example |
| ----- | -------- | ------- |
| 1 | Invert an `if` condition | `if (a)` to `if (!a)` |
| 2 | Swap `&&` and `\|\|` | `a && b` to `a \|\| b` |
| 3 | Swap `==` and `!=` | `a == b` to `a != b` |
| 4 | Move a relational bound | `a < b` to `a <= b` |
| 5 | Add one to a constant, modulo its width | `1'b1` to `1'b0`, `'0` to `'1` |
| 6 | Drop a term of a sum | `a + b` to `a` |
| 7 | Replace an enable with `1'b1` | `if (load)` to `if (1'b1)` |
| 8 | Swap the arms of a multiplexer | `s ? a : b` to `s ? b : a` |
| 9 | Stick a bit or a copied value at 0 | `a[3]` to `1'b0`, `x = y` to `x = '0` |
| 10 | Swap bitwise operators | `a \| b` to `a & b` |
| 11 | Swap `+` and `-` | `a + b` to `a - b` |
| 12 | Drop a negation | `!a` to `a` |

## Run

`make mutants` runs `dv/mutants/run.py`. It refuses a table that differs from the last commit. Each row gets its own
copy of `rtl/` and `dv/` under `build/mutants/<id>/`, the line is replaced, the copy is linted as in the draw, and the
row's test runs in the copy with `BUILD_ROOT` inside it. The test is the unit testbench, which builds only the unit's
own files. Four rows run at a time, and every test is stopped after 1800 s of wall time.

CI runs `make mutants MUTANT_FLAGS=--ci` after `make test`, so the unit testbenches are known to pass on the
unchanged design. With `--ci` (or `--first-kill` alone) the logs of a test are read every 2 s, and the test is
stopped as soon as a check, an assertion or a watchdog has failed, which leaves the remaining parameter sets of a
killed row unbuilt. Only survivors run their testbench to the end. The wall-time limit is then 600 s, and the
testbench builds of killed rows are deleted.

| Result | Meaning | Counts as |
| ------ | ------- | --------- |
| killed | The test failed on a check, an assertion or its own cycle watchdog | killed |
| equivalent | The test passed and the row was proved equivalent to the design | equivalent |
| survived | The test passed and the row has no proof | survived, unless waived |
| not proved | The test passed and the row's proof failed or could not run | survived |
| waived | The test passed and the row is listed in `waivers.csv` | survived, not a failure |
| not applied | The old text is not at that line | not run |
| build error | The copy does not lint or the test did not build | not run |
| time-out | The wall-clock limit was reached by the test or the proof | not run |
| error | The test failed without a check, assertion or build message | not run |

The run ends with `mutants: N killed, N equivalent, N survived, N not run` and fails when any row survived without a
waiver or could not run. `--revision REV` takes the copy from a commit instead of the working tree, `--ids` runs a
subset, and `--baseline` first runs every test once without a mutant and stops if one of them fails. Rows that share
a test share its baseline run. `--work DIR` places the row copies in `DIR` instead of `build/mutants`.

## Proofs

A survivor whose fault cannot change what its module does is proved equivalent to the design by eqy.
Each such row has one line in `proofs.csv`.

| Column | Contents |
| ------ | -------- |
| `id` | Row of `table.csv` |
| `top` | Module compared, which must contain the row's line |
| `unmatched` | Signals left unmatched on both sides, separated by spaces |
| `strategy` | eqy strategy, `sat` or `sby` |
| `depth` | Step limit of the strategy |
| `reason` | Why the fault cannot reach an output or a matched register |

The proof runs only after the row's test has passed. The unchanged `rtl/` is copied to `gold/` in the row's directory,
from the same commit as the mutated copy when `--revision` is given. `proof.eqy` in the row's directory reads the unit's
sources from `gold/` as the gold design and from the mutated copy as the gate design, both with the row's top module,
and `proof.log` holds the output of eqy. The row is equivalent only when eqy exits with 0 and its log reports the
designs equivalent. Any other ending is `not proved`, and the proof has the same wall-time limit as the test. Both sides
read the open clock gate of the formal proofs instead of `fbd_clock_gate`, because the proofs run on one clock, so a row
on a clock gate port is never proved. Small arrays are mapped to flops before the match, because eqy compares the write
data of a memory even in cycles without a write.

Both strategies prove each partition by induction, and a partition that needs more steps than the depth is left
unknown and fails the proof. The strategy and depth are printed with every proof result. An unmatched signal must be
internal to the top module, because every output and every register that is not listed is proved equal.

## Waivers

`waivers.csv` holds at most two rows, as `id,reason`, and a row with a proof is never waived. A survivor may be waived
only with a written reason, for example that it changes only a state that the specification leaves undefined, which
eqy cannot prove. Every other survivor needs a new test case in its unit testbench.

## Results

The whole table was run by `make mutants-ci` in a CI run on a clean clone of commit `dff6aa3`, which took 437 s of
wall time with four rows in parallel, after a baseline run of every unit's testbench without a mutant. Row 13 has
left the table because its line was edited, and row 27 because the scalar ALU's add moved into the package's
prefix adder and its line was gone.

| Unit | Rows | Killed | Equivalent | Waived |
| ---- | ---- | ------ | ---------- | ------ |
| fetch | 4 | 4 | 0 | 0 |
| scalar | 7 | 7 | 0 | 0 |
| vector | 5 | 5 | 0 | 0 |
| window | 4 | 3 | 0 | 1 (row 6) |
| stream | 5 | 5 | 0 | 0 |
| host | 4 | 4 | 0 | 0 |
| pixel | 5 | 4 | 0 | 1 (row 32) |
| dmem | 5 | 4 | 1 (row 38) | 0 |
| dma | 5 | 5 | 0 | 0 |
| tnr_input | 2 | 2 | 0 | 0 |
| tnr_fetch | 2 | 2 | 0 | 0 |
| tnr_cache | 2 | 1 | 1 (row 53) | 0 |
| tnr_motion | 2 | 2 | 0 | 0 |
| tnr_blend | 2 | 1 | 1 (row 56) | 0 |
| tnr_output | 2 | 2 | 0 | 0 |
| tnr_host | 2 | 2 | 0 | 0 |
| all | 58 | 53 | 3 | 2 |

Row 47 was added after that run and was run alone with `python3 dv/mutants/run.py --jobs 2 --ids 47`. The vector
testbench killed it in every build on the quiet-gate assertion of the product gate, in 1,380 s of wall time on a
shared machine.
