# Synthesis and layout

`make synth` synthesizes the full-size default build (`rtl/gl_lsu.f`) with the stock OpenROAD flow on ASAP7 and times the netlist before placement. It needs `FLOW_HOME` to point at the flow's `flow` directory, and it writes everything under `build/synth`:

```
make synth
```

The script runs the flow's `synth` step, then OpenSTA twice on the synthesized netlist: setup with the slow (WC) libraries, which also gives the area table, and hold with the fast (BC) libraries. Synthesis took 40 to 60 minutes on three cores in `make synth` (2,360 s on d985cbf beside other work), most of it in ABC. The script prints the area of each unit, the ten worst setup paths, the failing endpoints grouped by route and the slack summaries, and leaves the full reports beside the flow's own output:

| file | contents |
| --- | --- |
| `setup_wc.rpt` | area per unit, predictor area share, reset paths, worst setup paths, failing routes, the margin of `o_pred_value` with its worst path, worst path in full |
| `hold_bc.rpt` | the same timing sections for hold |
| `reports/asap7/gl_lsu/base/synth_stat.txt` | Yosys cell statistics per module |
| `flow.log` | the flow's output |

Each listed path gives its logic depth (cells between the launching register and the endpoint), the units it crosses and the unit output ports it leaves by, for example `u_ldq/o_ls3_miss[123]`. A route is the sequence of units that an endpoint's worst path crosses, so one slow interface shows up as one line with the number of endpoints behind it.

The script exits non-zero when the flow fails, when a report or one of its sections is missing, or when the predictor's area share (gl_at, gl_vt and gl_vpf against the whole LSU) cannot be measured or is over the specification's 10%. Negative slack is printed as "NOT MET" but does not stop the script, because timing closure is judged at `make pnr`.

## Flow settings

`config.mk` reads the RTL file list from `rtl/gl_lsu.f` and the lists it includes, so the flow always sees the same files and build defines as lint and simulation. It adds `SYNTHESIS` and `GL_ASAP7_MACROS`, which maps every RAM wrapper over 4,096 bits onto `fakeram_256x64` (one-port) or `fakeregfile_128x64` (1R1W), and the masked 1R1W wrapper's 64 x 64 arrays (the value table's data) onto `fakeregfile_64x64`. The slang frontend reads the design, and Yosys runs without its own ABC pass in `synth` (`SYNTH_ARGS = -noabc`) because the flow maps the logic with ABC afterwards anyway.

Synthesis is hierarchical. `keep_units.tcl` marks every unit module so that it is never flattened into the top, and the area table adds up the cells below each unit's instance. Cells that sit directly in `gl_lsu` are listed as `gl_lsu_top`.

The flow stops when Yosys infers an indexed array above `SYNTH_MEMORY_MAX_BITS`. We raise that limit to 6,144 bits because the load queue keeps 64 entries of 87 bits (5,568 bits) in flops. Yosys finds about a hundred read ports on that array, one per entry and more, so it cannot be a macro. Any larger array still stops the flow.

### Macro timing

The fakeram and fakeregfile libraries of the platform come in one typical corner. Every corner therefore reads its own copy of them, which `scale_macro_lib.py` writes into the work folder (`macro_libs/` under `build/synth` or the unit's layout folder) before the flow starts, through the config's `gl_macro_libs` target. The copy multiplies every delay, output slew and setup and hold time of the typical library by one factor per corner:

| corner | factor | a macro read (typical 218 ps) | setup and hold (typical 50 ps) |
| --- | --- | --- | --- |
| WC | 1.5 | 327 ps | 75 ps |
| BC | 0.7 | 153 ps | 35 ps |

We took the factors from the platform's own standard cells. Over the whole delay table of the RVT DFFHQNx1 clock-to-QN arc, the median ratio of the SS library to the TT library is 1.48 and that of FF to TT is 0.70 to 0.71. The BUFx2 delay gives 1.41 to 1.48 and 0.71 to 0.74, and the flop's setup times 1.22 to 1.59 and 0.62 to 0.78. A macro is a flop array with a slow clock-to-output, so the flop and buffer ratios were rounded to 1.5 and 0.7.

The copies are used rather than `set_timing_derate`, because OpenSTA has no corner option on a derate. A late derate applies to the setup checks of both corners and an early one to the hold checks of both, and a hold check is scaled by the early factor. A fast early factor would therefore shrink the macros' hold times at WC too, which is optimistic rather than pessimistic.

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

The netlist has no wires and ideal clocks, so these figures only show which paths have too much logic. The reset input reaches every control register, and its buffer tree is only built in placement, so its paths are listed in their own section and left out of the slack figures. Hold is reported at BC for reference only, since hold is fixed after the clock tree is built. Both analyses time the macros with the copy for their own corner (see Macro timing above).

The predicted value leaves the value table's data macro and must reach `o_pred_value` by 700 ps after the edge, which is what its output budget of 1,653 ps leaves. The report prints its slack against that budget on its own line (`o_pred_value slack`, with the arrival after the edge and the required time), followed by the worst path through the macro.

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

`make pnr` fails before any layout when the budget check below flags a port, and afterwards when a report or one of its lines is missing or cannot be parsed, when a slack is negative, when any DRC violation or unrouted net is left, when a unit was not laid out, and when the worst of the two corners differs from the flow's own worst slack.

### Port budgets

A unit on its own sees only its ports, so each port gets the share of the cycle that the rest of the LSU leaves it. `unit_budgets.txt` is generated by `make budgets`: `unit_budgets.sh` runs `unit_budgets.tcl` in OpenSTA on the netlist and SDC that `make synth` left, with the WC and BC libraries and ideal clocks. For every port of every unit instance it looks at the cells on the far side of the port:

| port | max delay | min delay |
| --- | --- | --- |
| input | latest arrival at its drivers | earliest arrival at its drivers |
| output | cycle minus the earliest required time at its loads | minus the latest hold requirement at its loads |

The bits of one port are taken together, so a port gets the budget of its worst bit, and every value is rounded to 10 ps against the unit (maximum delays up, minimum delays down). A top-level port that reaches a unit port with no cell between is itself the driver or load on the far side, so it brings its own budget with it, with the delay of the driving `BUFx2` on inputs. gl_l2if's `i_l2_rsp` keeps the 480 ps and 20 ps of the link this way. gl_ldq's `i_disp` gets the late budget of `i_disp_ld_pred_used` and `i_disp_ld_pred_value` (1,171 ps), which arrive in two of its fields, and the other fields of the port get it too. That is pessimistic for them but never early. Every unit's reset input, and the five ports that no timed path crosses in the whole LSU (such as gl_ldq's `o_empty`), are listed as comments and keep the LSU's budgets. A delay can exceed the cycle. For example gl_regs' `i_event` gets 2,210 ps because some of the event counts that the top level adds up arrive that late in `make synth`, so a unit that passes alone does not hide a failing path between units.

The budgets were measured with ideal clocks, where both ends of a path between units are clocked at the same time. To keep that relation after clock tree synthesis, a unit's port delays are given relative to the clock pin of one of its own flops (`-reference_pin`, the first flop by name), so the neighbours count as clocked through the same tree. The table must be regenerated with `make budgets` whenever `make synth` runs on changed RTL. It reads `build/synth` unless `SYNTH_DIR` names another synthesis build, for example `make budgets SYNTH_DIR=/scratch/synth`.

A stale table can give a unit port a budget that is looser than the top-level port wired straight to it, so the unit's layout would time those paths early. `make budgets`, after it has written the table, and `make pnr`, before its first layout, therefore check the table against the netlist and the SDC of the same synthesis build (`unit_budgets.sh --check`). The check finds every unit port that a timed top-level port reaches without a cell and stops the target when the table gives it a smaller maximum delay or a larger minimum delay than the SDC gives that top-level port, or no row at all. Each such port is printed on a line that starts with `flagged:`, and the log is `build/unit_budgets.log` or `build/pnr/budget_check.log`. The check reads the SDC delays from the flow's canonical copy (`1_synth.sdc`) without the driving cell, so it compares the budgets themselves.

### Results

The table gives the latest layout of each unit with `make pnr UNITS=<unit>`, one layout at a time, with
the per-corner macro libraries. gl_regs, gl_vpf, gl_l2if, gl_stq and gl_mshr ran on 7335ad8, with the
budgets that `make budgets` measured on the netlist of the `make synth` run of 8e9da4f, whose RTL of
those five units is that of the release (6955369). gl_sbuf and gl_ldq ran on 6506778, with the budgets
of the release's own `make synth` (128,193.0 um2, 764,092 cells, worst setup slack 110.1 ps at WC). The
budget check passed before both runs. Slack is in ps, and area in um2.

| unit | size | cells | macros | area | setup WC | setup BC | hold WC | hold BC | DRC | routed | measured by, or reason |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gl_regs | whole | 9,645 | 0 | 1,279.3 | 347.8 | 392.0 | 47.5 | 37.1 | 0 | yes | `make pnr UNITS=gl_regs`, 13 minutes |
| gl_vpf | whole | 5,317 | 0 | 705.8 | 58.1 | 454.7 | 49.3 | 37.0 | 0 | yes | `make pnr UNITS=gl_vpf`, 11 minutes |
| gl_l2if | whole | 5,090 | 0 | 631.5 | 863.1 | 1,162.6 | 62.1 | 36.0 | 0 | yes | `make pnr UNITS=gl_l2if`, 7 minutes |
| gl_mshr | `MSHRS 2 WBB_ENTRIES 1` | 28,371 | 0 | 3,923.7 | 147.5 | 312.4 | 26.0 | 12.9 | 0 | yes | `make pnr UNITS=gl_mshr`, 46 minutes |
| gl_stq | `ENTRIES 12` | 24,374 | 0 | 3,132.2 | -105.9 | 176.7 | 20.5 | 25.1 | 0 | yes | `make pnr UNITS=gl_stq`, 44 minutes, misses setup (below) |
| gl_sbuf | `LINES 2` | 25,995 | 0 | 3,307.4 | 16.4 | 262.5 | 68.9 | 34.7 | 0 | yes | `make pnr UNITS=gl_sbuf`, 35 minutes |
| gl_ldq | `ENTRIES 4` | 19,507 | 0 | 2,310.8 | 13.3 | 288.1 | 31.2 | 32.7 | 0 | yes | `make pnr UNITS=gl_ldq`, 18 minutes |
| gl_agu | whole | | 0 | | | | | | | | not laid out on this RTL. On 8d82586 it met at both corners (117.9 ps setup at WC with typical macro timing) in 80 minutes and 12.6 GB |
| gl_at | whole | | 8 | | | | | | | | not laid out again. The second layout, on 9b84e1c, was stopped in the detailed router with 9,232 violations, -19.5 ps at WC after global routing |
| gl_vt | whole | | 2 | | | | | | | | not laid out on this RTL. The second layout, on d239463, was stopped in the detailed router with 1,235 violations, +3.8 ps at WC after global routing |
| gl_mdp | `SSIT_DEPTH 256 LFST_DEPTH 16 STQ_SLOTS 24` | | 4 | | | | | | | | not laid out yet |
| gl_dc | `SETS 8` | | 44 | | | | | | | | not laid out yet |

`make pnr` without `UNITS` lays out every unit in turn, and it fails while any row has a negative slack,
a DRC violation or an unrouted net. The units with register-file macros (gl_at, gl_vt) start the
detailed router with about 10,000 violations around the macros' pins and take an hour or more, and the
detailed router of gl_at used 11 GB.

gl_stq at 12 entries is routed without DRC violations and meets hold, but misses setup by 105.9 ps at WC
on `o_ls3_fwd`, the forwarded store data, whose budget of 1,930 ps lets it leave only 423 ps after the
clock. Its earlier layout missed by 48.2 ps with a budget of 1,870 ps and typical macro timing. The
budget takes the worst bit of the port on both sides, and the bit with the longest route through the load
queue is not the bit with the latest select in the store queue. In `make synth` every route through
`o_ls3_fwd` has at least 110.1 ps, so the miss comes from the port budget, and a budget per bit would
be needed to lay this unit out alone.

### Reduced sizes

Six units are far over 40,000 cells at full size in `make synth`, so `make pnr` lays them out at the
reduced sizes that `config.mk` gives as `GL_PARAMS_<unit>`. The parameters default to the package sizes,
leave the ports and their widths as they are, and hold no state for the entries above the reduced size,
so the budgets apply unchanged. What a reduced layout leaves out is listed in the README's known issues.

| unit | cells in `make synth` (d239463) | reduced size | cells at that size (flow's synthesis) |
| --- | --- | --- | --- |
| gl_ldq | 196,066 | `ENTRIES 4` of 64 | 17,696 |
| gl_sbuf | 122,640 | `LINES 2` of 16 | 24,193 |
| gl_dc | 113,486 | `SETS 8` of 256 (the 44 macros keep their size) | 34,328 |
| gl_stq | 86,197 | `ENTRIES 12` of 48 | 22,876 |
| gl_mshr | 70,629 | `MSHRS 2` of 16, `WBB_ENTRIES 1` of 8 | 24,459 |
| gl_mdp | 59,592 | `SSIT_DEPTH 256` of 1,024, `LFST_DEPTH 16` of 64, `STQ_SLOTS 24` of 48 | 23,888 |

The load queue at 4 entries keeps all 3,325 of its port bits, which do not fit on the edge of a die of
40% utilization, so its die is sized at 30%.
