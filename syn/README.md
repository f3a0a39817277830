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

The table gives the latest layout of each unit with `make pnr UNITS=<unit>`, one layout at a time. Every
run used the committed `unit_budgets.txt`, which `make budgets` measured on the netlist of the `make
synth` run of 8d82586 (127,417 um2, 758,186 cells, worst setup slack 56.6 ps at WC), so the budgets
predate the changes to the value table's hit (DR-32) and to the ownership requests. The four small units
ran on the RTL of 8d82586, gl_at on 9b84e1c, and the rest on d239463. All of them timed the macros with
the typical library at both corners, before the per-corner copies. The budget check flags this table on
the netlist of `make synth` on 54a6495: gl_ldq's `i_disp` has 480 ps, where `i_disp_ld_pred_used` and
`i_disp_ld_pred_value` reach it with 1,170.6 ps. `make pnr` therefore stops until `make budgets` has
measured the table again. Slack is in ps, and area in um2.

| unit | size | cells | macros | area | setup WC | setup BC | hold WC | hold BC | DRC | routed | measured by, or reason |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gl_agu | whole | 34,524 | 0 | 5,003.1 | 117.9 | 443.6 | 36.8 | 23.6 | 0 | yes | `make pnr UNITS=gl_agu` |
| gl_l2if | whole | 5,084 | 0 | 629.6 | 840.6 | 1,206.5 | 61.0 | 34.0 | 0 | yes | `make pnr UNITS=gl_l2if` |
| gl_vpf | whole | 5,388 | 0 | 705.1 | 10.6 | 159.6 | 43.1 | 34.6 | 0 | yes | `make pnr UNITS=gl_vpf` |
| gl_regs | whole | 8,788 | 0 | 1,200.1 | 64.7 | 105.5 | 26.8 | 21.1 | 0 | yes | `make pnr UNITS=gl_regs` |
| gl_at | whole | 29,505 after synthesis | 8 | | -19.5 after global routing | | | | 9,232 after the first pass | no | stopped in the detailed router (below) |
| gl_vt | whole | 35,677 | 2 | 5,538 | 3.8 after global routing | | | | 1,235 after the third pass | no | stopped in the detailed router (below) |
| gl_mshr | `MSHRS 2 WBB_ENTRIES 1` | 25,878 | 0 | 3,605.8 | 99.7 | 289.5 | 26.5 | 6.5 | 0 | yes | `make pnr UNITS=gl_mshr`, 33 minutes |
| gl_stq | `ENTRIES 12` | 24,203 | 0 | 3,116.6 | -48.2 | 239.9 | 32.5 | 33.5 | 0 | yes | `make pnr UNITS=gl_stq`, 41 minutes, misses setup (below) |
| gl_sbuf | `LINES 2` | | 0 | | | | | | | | not laid out yet |
| gl_mdp | `SSIT_DEPTH 256 LFST_DEPTH 16 STQ_SLOTS 24` | | 4 | | | | | | | | not laid out yet |
| gl_ldq | `ENTRIES 4` | | 0 | | | | | | | | not run: the first try stopped in pin placement, since fixed by a 30% die (below) |
| gl_dc | `SETS 8` | | 44 | | | | | | | | not laid out yet |

A row without routed figures was stopped before the router finished, for the reason given, and its slack
is the flow's own estimate after global routing. `make pnr` without `UNITS` lays out every unit in turn,
and it fails while any row has a negative slack, a DRC violation or an unrouted net.

The small units take 10 to 15 minutes each at a machine load of 5 to 8, and gl_agu (34,524 cells) took 80
minutes and 12.6 GB, most of it in the detailed router. gl_agu's router started from 14,720 violations
and needed six passes to clear them. The units with register-file macros (gl_at, gl_vt) start the router
with about 10,000 violations around the macros' pins and take an hour or more, and the detailed router
of gl_at used 11 GB.

gl_vpf has the least margin of the routed units, 10.6 ps at WC. Its worst path runs from
`i_vt_fill_taken`, which arrives at 1,720 ps, through the drop count to `o_evt_dropped`.

gl_at was laid out twice. In the first layout the predicted value missed its 700 ps by 88.8 ps after
global routing, on the byte select and sign extension behind the value table's macro. After the change
of DR-31 it meets, and the only failing endpoint after global routing is `o_pred_valid[1]`, 19.5 ps
short, on the path from `i_vt_lookup_hit`, whose budget of 1,940 ps was measured before DR-32 moved the
hit earlier. The detailed router started from 9,232 violations and was stopped in its second pass to
free the machine for the units below. gl_vt was also laid out twice. The first layout missed by 98.5 ps
after clock-tree synthesis on `o_lookup_hit`, behind the demand fill (DR-32). The second meets setup and
hold after global routing, and its router was stopped in its fourth pass with 1,235 violations left.

gl_stq at 12 entries is routed without DRC violations and meets hold, but misses setup by 48.2 ps at WC
on `o_ls3_fwd`, the forwarded store data, whose budget of 1,870 ps lets it leave only 483 ps after the
clock. In the whole LSU that output continues through the load queue into the value table's fill and the
data macros' write mask, the route with the least margin in `make synth` (-15.0 ps at WC on 54a6495,
with the macros' setup time at 75 ps), so the forwarding
select has to get faster, or the fill a cycle later, before this unit can close.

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
