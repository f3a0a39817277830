# Synthesis and layout

`make synth` synthesizes the full-size default build (`rtl/gl_lsu.f`) with the stock OpenROAD flow on ASAP7 and times the netlist before placement. It needs `FLOW_HOME` to point at the flow's `flow` directory, and it writes everything under `build/synth`:

```
make synth
```

The script runs the flow's `synth` step, then OpenSTA twice on the synthesized netlist: setup with the slow (WC) libraries, which also gives the area table, and hold with the fast (BC) libraries. Synthesis takes about half an hour on two cores, most of it in ABC. The script prints the area of each unit, the ten worst setup paths, the failing endpoints grouped by route and the slack summaries, and leaves the full reports beside the flow's own output:

| file | contents |
| --- | --- |
| `setup_wc.rpt` | area per unit, predictor area share, reset paths, worst setup paths, failing routes, worst path in full |
| `hold_bc.rpt` | the same timing sections for hold |
| `reports/asap7/gl_lsu/base/synth_stat.txt` | Yosys cell statistics per module |
| `flow.log` | the flow's output |

Each listed path gives its logic depth (cells between the launching register and the endpoint), the units it crosses and the unit output ports it leaves by, for example `u_ldq/o_ls3_miss[123]`. A route is the sequence of units that an endpoint's worst path crosses, so one slow interface shows up as one line with the number of endpoints behind it.

The script exits non-zero when the flow fails, when a report or one of its sections is missing, or when the predictor's area share (gl_at, gl_vt and gl_vpf against the whole LSU) cannot be measured or is over the specification's 10%. Negative slack is printed as "NOT MET" but does not stop the script, because timing closure is judged at `make pnr`.

## Flow settings

`config.mk` reads the RTL file list from `rtl/gl_lsu.f` and the lists it includes, so the flow always sees the same files and build defines as lint and simulation. It adds `SYNTHESIS` and `GL_ASAP7_MACROS`, which maps every RAM wrapper over 4,096 bits onto `fakeram_256x64` (one-port) or `fakeregfile_128x64` (1R1W), and the masked 1R1W wrapper's 64 x 64 arrays (the value table's data) onto `fakeregfile_64x64`. The slang frontend reads the design, and Yosys runs without its own ABC pass in `synth` (`SYNTH_ARGS = -noabc`) because the flow maps the logic with ABC afterwards anyway.

Synthesis is hierarchical. `keep_units.tcl` marks every unit module so that it is never flattened into the top, and the area table adds up the cells below each unit's instance. Cells that sit directly in `gl_lsu` are listed as `gl_lsu_top`.

The flow stops when Yosys infers an indexed array above `SYNTH_MEMORY_MAX_BITS`. We raise that limit to 6,144 bits because the load queue keeps 64 entries of 87 bits (5,568 bits) in flops. Yosys finds about a hundred read ports on that array, one per entry and more, so it cannot be a macro. Any larger array still stops the flow.

## Constraints

`constraint.sdc` has one clock, `core_clock` on `i_clk`, at 2,353 ps (425 MHz). Port budgets are set apart for inputs and outputs, each with a maximum and a minimum:

| ports | max delay | min delay | reason |
| --- | --- | --- | --- |
| inputs | 471 ps (20%) | 20 ps | driven from the core's issue and dispatch flops and the L2 link, so they arrive early in the cycle |
| outputs | 706 ps (30%) | -10 ps | wakeup, writeback and completion feed the core's bypass and ROB logic, which needs the larger share |
| `o_pred_value` | 1,653 ps | -10 ps | a late output from the value table's data macro, which the core takes no earlier than 700 ps into the cycle |

The minimum delays assume that the other side launches from a fast flop 20 ps after the edge and needs 10 ps of hold on our outputs. Inputs are driven by a `BUFx2` and every output carries 2 fF.

When a unit is laid out alone, the same file sets that unit's port delays from `unit_budgets.txt` (see below), and any port missing from the table keeps the LSU's budgets above.

## Before placement

The netlist has no wires and ideal clocks, so these figures only show which paths have too much logic. The reset input reaches every control register, and its buffer tree is only built in placement, so its paths are listed in their own section and left out of the slack figures. Hold is reported at BC for reference only, since hold is fixed after the clock tree is built. The fakeram and fakeregfile libraries come in one typical corner, so both analyses use the same macro timing.

## Layout

The whole LSU is far past the 40,000 cells that one layout can take beside other work, so `make pnr` lays it out unit by unit. Each unit module of the default build becomes the top of its own run of the flow, from RTL to a routed and extracted layout, with the same `config.mk` and `constraint.sdc` as `make synth`. `GL_UNIT` in the config selects the unit. A list of units can be given, and without one every unit is taken in turn:

```
make budgets                      # after make synth, refreshes unit_budgets.txt
make pnr UNITS="gl_regs gl_l2if"  # one layout at a time, NUM_CORES=4 by default
```

Each unit runs under `build/pnr/<unit>` at 40% core utilization and 0.60 placement density. gl_l2if has about 1,500 port bits on 480 um2 of logic, so its die is sized for the pins at 10%. Hold is repaired to 10 ps past zero. After the flow's final report, `corner_report.tcl` writes `6_corners.rpt` with the worst setup and hold slack at WC and at BC on the extracted layout and the number of signal nets that have no wire. `pnr_summary.py` then prints one line per unit from that report and the flow's own `6_report.json` and `5_2_route.json`:

| column | meaning |
| --- | --- |
| size | `whole`, or the top parameters of a reduced unit |
| cells, area | placed cells and their area without filler (tap cells, clock tree and repair buffers included) |
| macros | SRAM macros in the unit |
| setup, hold | worst slack at WC and BC in ps |
| DRC | violations left by the detailed router |
| routed | every signal net has a wire |

`make pnr` fails when a report or one of its lines is missing or cannot be parsed, when a slack is negative, when any DRC violation or unrouted net is left, when a unit was not laid out, and when the worst of the two corners differs from the flow's own worst slack.

### Port budgets

A unit on its own sees only its ports, so each port gets the share of the cycle that the rest of the LSU leaves it. `unit_budgets.txt` is generated by `make budgets`: `unit_budgets.sh` runs `unit_budgets.tcl` in OpenSTA on the netlist and SDC that `make synth` left, with the WC and BC libraries and ideal clocks. For every port of every unit instance it looks at the cells on the far side of the port:

| port | max delay | min delay |
| --- | --- | --- |
| input | latest arrival at its drivers | earliest arrival at its drivers |
| output | cycle minus the earliest required time at its loads | minus the latest hold requirement at its loads |

The bits of one port are taken together, and every value is rounded to 10 ps against the unit (maximum delays up, minimum delays down). A top-level port on the far side brings the LSU's own budget with it, so gl_l2if's `i_l2_rsp` keeps the 480 ps and 20 ps of the link. Every unit's reset input, and the five ports that no timed path crosses in the whole LSU (such as gl_ldq's `o_empty`), are listed as comments and keep the LSU's budgets. A delay can exceed the cycle. For example gl_regs' `i_event` gets 2,210 ps because some of the event counts that the top level adds up arrive that late in `make synth`, so a unit that passes alone does not hide a failing path between units.

The budgets were measured with ideal clocks, where both ends of a path between units are clocked at the same time. To keep that relation after clock tree synthesis, a unit's port delays are given relative to the clock pin of one of its own flops (`-reference_pin`, the first flop by name), so the neighbours count as clocked through the same tree. The table must be regenerated with `make budgets` whenever `make synth` runs on changed RTL. It reads `build/synth` unless `SYNTH_DIR` names another synthesis build, for example `make budgets SYNTH_DIR=/scratch/synth`.

### Results

The table gives the figures of `make pnr UNITS=<unit>`, run for one unit at a time with `NUM_CORES=3` on the RTL of 8d82586, beside other work on the machine. The port budgets are those of the committed `unit_budgets.txt`, which `make budgets` measured on the netlist of a `make synth` run of the same RTL (127,417 um2, 758,186 cells, worst setup slack 56.6 ps at WC). Slack is in ps, and area in um2.

| unit | size | cells | macros | area | setup WC | setup BC | hold WC | hold BC | DRC | routed | measured by, or reason |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gl_agu | whole | 34,524 | 0 | 5,003.1 | 117.9 | 443.6 | 36.8 | 23.6 | 0 | yes | `make pnr UNITS=gl_agu` |
| gl_ldq | not run | | | | | | | | | | over 40,000 cells with no size parameter (below) |
| gl_stq | not run | | | | | | | | | | over 40,000 cells with no size parameter (below) |
| gl_sbuf | not run | | | | | | | | | | over 40,000 cells with no size parameter (below) |
| gl_mdp | not run | | | | | | | | | | over 40,000 cells with no size parameter (below) |
| gl_dc | not run | | | | | | | | | | over 40,000 cells with no size parameter (below) |
| gl_mshr | not run | | | | | | | | | | over 40,000 cells with no size parameter (below) |
| gl_l2if | whole | 5,084 | 0 | 629.6 | 840.6 | 1,206.5 | 61.0 | 34.0 | 0 | yes | `make pnr UNITS=gl_l2if` |
| gl_at | not finished | | 8 | | | | | | | | routing had not finished when this table was written (below) |
| gl_vt | not run | | | | | | | | | | the machine time went to the units before it |
| gl_vpf | whole | 5,388 | 0 | 705.1 | 10.6 | 159.6 | 43.1 | 34.6 | 0 | yes | `make pnr UNITS=gl_vpf` |
| gl_regs | whole | 8,788 | 0 | 1,200.1 | 64.7 | 105.5 | 26.8 | 21.1 | 0 | yes | `make pnr UNITS=gl_regs` |

A row that reads "not run" has no layout on this RTL, for the reason given. `make pnr` without `UNITS` lays out every unit under 40,000 cells and reports the others as not laid out, so it fails.

The small units take 10 to 15 minutes each at a machine load of 5 to 8, and gl_agu (34,524 cells) took 80 minutes and 12.6 GB, most of it in the detailed router. gl_agu's router started from 14,720 violations and needed six passes to clear them. End-of-line keep-out on M2 was the largest group, so a larger unit may need a lower placement density.

gl_regs and gl_l2if were first laid out with the budgets of an earlier `make synth`. gl_l2if met timing with them as well (857.0 ps of setup slack at WC). In that netlist gl_regs' `i_event` arrived at 2,490 ps, and gl_regs was routed without DRC violations but missed setup by 212.6 ps at WC, on the event inputs alone (the worst path between two of its own flops had 1,608 ps of slack). With the current budgets it meets timing, as listed above.

gl_vpf has the least margin, 10.6 ps at WC. Its worst path runs from `i_vt_fill_taken`, which arrives at 1,720 ps, through the drop count to `o_evt_dropped`, so it is a path from the value table through the prefetch engine to the event registers of gl_regs. In the whole LSU it had no more than the 56.6 ps of the `make synth` run, and the unit's share of that path leaves little room for wires.

gl_at was started last and was still in the detailed router when this table was written, so it has no routed figures. After global routing, with estimated wires, the flow's own report gave -88.8 ps of setup slack at WC on 67 endpoints (-3,541 ps in total) and 10.6 ps of hold slack. Every failing endpoint is a bit of `o_pred_value`, on the path from `i_vt_lookup_data` through the byte select and sign extension. The data arrives from gl_vt's macro at 220 ps and must leave by 693 ps (the table's 1,660 ps, which rounds the LSU's 1,653 ps against the unit), and the eleven cells of that path (three of them buffers) and the wire from the input pin took 562 ps. The path has to be shortened in the RTL, or the value table's data has to reach gl_at earlier, before gl_at can close.

### Units not laid out

Six units are over 40,000 cells at full size in `make synth`, and none of them has a module parameter that would make it smaller. The sizes of gl_ldq, gl_stq, gl_sbuf and gl_mshr come from package constants in `gl_pkg` (`LDQ_DEPTH`, `STQ_DEPTH`, `SBUF_LINES`, `MSHR_NUM`) that also set the width of ports between units, for example gl_ldq's `o_at_key` and gl_mshr's `o_mshr_way_set`. gl_dc takes its set count from the same package and the per-line and per-MSHR vectors of gl_sbuf and gl_mshr at its ports. gl_mdp's table sizes (`SSIT_ENTRIES`, `LFST_ENTRIES`) reach none of its ports, but they are package constants too, so the config cannot set them. The six units are listed as `GL_UNITS_TOO_LARGE` in `config.mk`, and `make pnr` reports each as not laid out and fails:

| unit | cells in `make synth` | area in `make synth` | of which macros |
| --- | --- | --- | --- |
| gl_ldq | 194,885 | 23,374 | none |
| gl_sbuf | 121,646 | 14,592 | none |
| gl_dc | 112,197 | 42,394 | 30,271 (44 fakeram_256x64) |
| gl_stq | 85,481 | 11,217 | none |
| gl_mshr | 67,958 | 9,075 | none |
| gl_mdp | 59,951 | 8,350 | 1,101 (4 fakeregfile_128x64) |
