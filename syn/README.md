# Synthesis and Timing

## 1. Flow

The design is synthesized hierarchically, because a flat run of `hv_top`
does not fit the build machines in reasonable time. Each unit of the table
below is synthesized by Yosys (read_slang) to the ASAP7 cells of the slow
corner and timed on its own by OpenSTA. `hv_top` is then synthesized with
those units as black boxes, which leaves the top-level logic, the E and R
stage wrappers, the slice parameter table, the coefficient buffer and the
E-to-R record FIFO. Finally the top-level netlist and every unit netlist are
linked and timed together as one design, so the paths between units are
timed through the real logic on both sides.

The units synthesized on their own are listed in the following table.

| Unit | Stage |
|---|---|
| `hv_regs`, `hv_sched`, `hv_mem` | Control and memory |
| `hv_bsfe`, `hv_picmgr`, `hv_mbsyn`, `hv_cavlc`, `hv_cabad`, `hv_mvp` | E |
| `hv_iqit`, `hv_intra`, `hv_mc` | R |
| `hv_dbf` | D |

A unit whose run fails or exceeds `SYN_TIMEOUT` (3,600 s by default) leaves
its status in `build/syn/<unit>/status.txt`. The whole-design timing then
links a port-only stub in its place, and the paths through that unit are not
timed. `make synth` fails in that case.

## 2. Targets

The make targets are listed in the following table. Every target needs the
OpenROAD flow scripts in `FLOW_HOME` for the ASAP7 libraries.

| Target | Action |
|---|---|
| `make synth` | `synth-ram`, every unit, `synth-top`, `sta-top`, then `syn/summary.py` |
| `make synth-<unit>` | One unit, synthesis and timing |
| `make synth-top` | `hv_top` with the units as black boxes |
| `make sta-top` | Whole-design timing with the netlists at hand |
| `make synth-ram` | The RAM wrappers on the macro models against a reference array |

The units run `SYN_JOBS` (2) at a time. In the recorded run, on a shared
machine at a load average near 30, `hv_mc` took the most: 2.2 GB and
5,369 s, of which 645 s were CPU time. `hv_dbf`, `hv_mvp`, `hv_cabad` and
`hv_mem` took 1,755 to 3,059 s. At that load `hv_mc` needs a
`SYN_TIMEOUT` above the default.

## 3. Constraints

The clock is 3,000 ps at the slow corner. Every input except the clock has
an input delay of 600 ps from a BUFx2 driver, and every output has an output
delay of 600 ps into a 2 fF load. These port delays are the budget of the
unit runs. In the whole-design run they apply only to the ports of `hv_top`.

Two timing exceptions are set, because the reset tree is not buffered
before placement:

1. The `rst_ni` input is a false path.
2. Recovery and removal checks are off, so only data pins are timed.

## 4. Checks

`syn/summary.py` fails the target in each of the following cases:

1. A unit did not finish, or a report of a unit or of the top level is
   missing or cannot be parsed.
2. An array over 4,096 bits is left in flip-flops. Arrays are found as
   Yosys memories before mapping and as flip-flops grouped by register name
   in the netlist. A ROM over that size becomes logic and is only listed.
3. A unit is timed as a stub in the whole-design run.
4. The worst setup slack of a unit or of the whole design is negative.

The summary prints, for each unit, the cell count, flip-flops, area, RAM
macros and their bits, worst setup slack, failing endpoints, run time and
worst path. For the whole design it prints the cells, flip-flops, RAM macro
bits and area of every unit and of the top-level logic outside the units,
the RAM macros by type, the worst setup slack and the ten worst paths by
start and end point. RAM macro bits are the full capacity of the macros
placed, so they include the columns and rows that a wrapper leaves unused. The failing paths of every run are written to
`build/syn/failing_paths.txt`.
