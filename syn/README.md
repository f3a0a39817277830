# Synthesis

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

## Before placement

The netlist has no wires and ideal clocks, so these figures only show which paths have too much logic. The reset input reaches every control register, and its buffer tree is only built in placement, so its paths are listed in their own section and left out of the slack figures. Hold is reported at BC for reference only, since hold is fixed after the clock tree is built. The fakeram and fakeregfile libraries come in one typical corner, so both analyses use the same macro timing.
