# bedrock-mcu

A cycle-exact, 8022-compatible microcontroller block in SystemVerilog for a line-card ASIC:
legacy 8022 supervisory firmware runs unchanged, with every instruction taking the original's
number of machine cycles (one machine cycle = 30 `xtal_clk`, marked by ALE). Three clock
domains (xtal_clk: CPU, timer, interrupts, 2K program memory with SECDED; conv_clk: SAR
sequencer; sys_clk: five valid/ready streams to the card fabric) and one asynchronous RESET
pin. Target library ASAP7, sys_clk 500 MHz, xtal_clk and conv_clk 300 MHz.

Release 1.0 of the MCU block. Four companion blocks for the same line card sit beside it, each
usable alone with its own top, file list, specification and tests:

| block | top | specification | test plan |
| --- | --- | --- | --- |
| MCU | `bedrock_mcu` (`rtl/sim.f`, `rtl/synth.f`) | [doc/spec.rst](doc/spec.rst) | [doc/testplan.rst](doc/testplan.rst) |
| 8243-style port expander | `bedrock_exp8243` (`rtl/exp8243/exp8243.f`) | [doc/exp8243.rst](doc/exp8243.rst) | [doc/exp8243_testplan.rst](doc/exp8243_testplan.rst) |
| 580VV55-style parallel interface | `bedrock_ppi` (`rtl/ppi/ppi.f`) | [doc/ppi.rst](doc/ppi.rst) | [doc/ppi_testplan.rst](doc/ppi_testplan.rst) |
| ALE-watching supervisor | `bedrock_supervisor` (`rtl/supervisor/supervisor.f`) | [doc/supervisor.rst](doc/supervisor.rst) | [doc/supervisor_testplan.rst](doc/supervisor_testplan.rst) |
| line-side input scanner | `bedrock_scanner` (`rtl/scanner/scanner.f`) | [doc/scanner.rst](doc/scanner.rst) | [doc/scanner_testplan.rst](doc/scanner_testplan.rst) |

Open problems and unmet targets are in [KNOWN_ISSUES.md](KNOWN_ISSUES.md).

## Layout

| path | contents |
| --- | --- |
| `rtl/` | the MCU; `sim.f` and `synth.f` are its file lists for simulation and synthesis |
| `rtl/cdc/`, `rtl/mem/` | clock-domain-crossing library, memory wrappers and the SECDED codec, shared by all blocks |
| `rtl/core/`, `rtl/conv/`, `rtl/stream/` | CPU core, converter, stream units of the MCU |
| `rtl/<block>/` | a companion block with its file list `<block>.f` |
| `tb/` | one folder per test (`files.f`, `tb_<name>.sv`, optional `runs` with fixed seeds); shared testbench code in `tb/common/` (MCU) and `tb/<block>_common/` |
| `tests/cases/` | test programs (Intel HEX with their assembly source; `mkhex.py` writes the HEX) |
| `tests/mutants/` | the planted-fault tables (deliberate test bugs), one per block, and their runner |
| `formal/` | SymbiYosys jobs and their harnesses |
| `flow/` | OpenROAD flow settings and timing constraints (`flow/` for the MCU, `flow/<block>/` for a companion) |
| `doc/` | specifications and test plans |

## Build and test

Tools, used where they are installed: Verilator 5.052, slang, Verible, Yosys with read_slang,
SymbiYosys with abc pdr and yices, eqy, Icarus Verilog 13 for `make gls` and
`make gls-<block>`, and the OpenROAD flow with its ASAP7 platform (`FLOW_HOME`) for
`make synth`, `make synth-<block>`, `make pnr` and `make pnr-<block>`. `.ci/run` installs the
Debian packages it needs (make, mawk, and ccache, the object cache of Verilator's C++
compiles, kept in `build/ccache`) and stops if a tool is missing.

The test command, which CI (`.ci/run`) runs on a clean clone with an empty HOME:

    make -j$(nproc) formal lint test elab && make coverage && make mutants

- `make lint`: Verilator `--lint-only -Wall` on the MCU's simulation list and each companion's
  file list; slang (`-Werror`) on those lists and on their SYNTHESIS variants (`rtl/synth.f`
  for the MCU); Verible's format check on every RTL, testbench and formal file. Each waiver is
  a comment pair on its line, with its reason above it or above the first waiver of its kind
  in the file.
- `make test`: every test under `tb/` (unit tests, formal-property simulations, core-level,
  top-level and companion tests), fixed seeds from each test's `runs` file, assertions on,
  random initial state (`+verilator+rand+reset+2`). A run fails on any error, on a missing
  pass line or when it made no checks, and a test fails when its runs file has no run.
  `make test-<name>` runs one test. Each test is built
  with Verilator's line, branch and cover-property points, and each passed run leaves its
  coverage data file (`TEST_COVERAGE=0` builds without them).
- `make elab`: Yosys reads every block (the MCU's synthesis list) and fails on any latch,
  combinational loop, undriven or multiply driven net; slang elaborates the top with each
  out-of-range parameter of `tests/elab/bad_params.tsv`, which must fail with its message,
  and with each boundary value, which must elaborate.
- `make formal`: every `formal/*.sby`; anything but PASS fails.
- `make coverage`, after `make test`: the coverage data that every test's passed runs left,
  merged; it runs nothing itself. It fails when a test was never built, when a file under
  `rtl/`, `tb/`, `formal/` or `tests/cases/` or the Makefile changed after a test's build
  began, or when a run left no data file; then when a block's lines or branches fall below 90%
  or when any cover point of the RTL or the testbenches (the test plans' points) is never hit.
- `make mutants`: every table in `tests/mutants/` (deliberate test bugs, applied to a copy of
  the tree, never to the product), each fault run against its test, built without coverage
  points.
- `make random-long`: the 2,000 random programs at the top level (outside CI), built without
  coverage points in `build/random_long/`.
- `make synth`, `make synth-<block>`: synthesis and floorplan with per-clock timing (outside CI).
- `make pnr`: place and route of the MCU and the sign-off check `flow/pnr_check.tcl` (outside
  CI); `make gls`: the routed netlist in Icarus (outside CI, after `make pnr`).
- `make pnr-<block>`: place and route of one companion block and the same sign-off check
  (outside CI), in `build/pnr-<block>`.
- `make gls-<block>`: a companion block's netlist in Icarus with the ASAP7 cell models (outside
  CI): every input and flop at X, reset values at once, every control output known after reset,
  then one directed scenario checked against the block's specification (`tb/gls_<block>/`); a
  build-log line other than the cell models' "sorry: ifnone" lines, or a run without the
  scenario's `directed:` line and a pass line, fails the target. The netlist is
  `GLS_NETLIST_<block>`, by default the routed one of `make pnr-<block>`
  (`$(BUILD)/pnr-<block>/results/asap7/bedrock_<block>/<block>/6_final.v`); without it the
  target stops with "not found: run make pnr-<block> first". Any other netlist of the block's
  default parameters runs the same way, for example the synthesized one:
  `make gls-ppi GLS_NETLIST_ppi=build/synth-ppi/results/asap7/bedrock_ppi/ppi/1_2_yosys.v`.

Wall time of `.ci/run` on a clean clone with an empty HOME and an empty object cache, on this
8-core machine with each run pinned to a share of its cores (`taskset`, so that `nproc` gives
the share), two runs side by side:

| run | cores | formal, lint, test and elab | coverage | mutants | whole run | build folder at the end |
| --- | --- | --- | --- | --- | --- | --- |
| this release's code | 6 | 33.6 min | 0.3 min | 19.5 min (70 faults and 19 baselines) | 53.0 min | 3.8 GB |
| an earlier state of this release: its first build change, before the later build checks, tests and documents | 2 | 76.3 min | 0.3 min | 48.4 min | 124.8 min | 3.7 GB |

The 2-core run had the other run beside it for its last 67 minutes and other test and layout
runs of this release beside it before that; the 6-core run had the 2-core run beside it
throughout. The 2-core time is over the 120 minutes the requirements allow, and neither run
meets the half hour they aim at on 8 cores (known issues). With the command before this
release's build changes, which ran every test twice (once without and once with the coverage
points), the same code as the release before took 42.6 minutes alone on 8 cores; the 2-core
time of that command was not measured on it. The build folder of that command grew to about
25 GB, with two precompiled headers of about 93 MB kept by every Verilator build.

## Measured figures

Each figure names the make target that printed it; targets are the requirements'.

### MCU

| figure | target | measured | make target |
| --- | --- | --- | --- |
| ALE period, every machine cycle of every core-level program | exactly 30 xtal_clk | min 30, max 30 | `make test-core_programs` |
| instructions whose cycle count matches the model, every directed program | all | all (0 errors) | `make test-core_programs`, `make test-top_programs` |
| random 256-instruction programs matching the model in every instruction's cycle count and effects, top level, 2,000 programs | at least 98% | 2,000 of 2,000 (100%), 1,296,428 instructions, 9,411 interrupt entries | `make random-long` (run on this release: 23 minutes with nothing else running; 14 on earlier code) |
| ALE period over those 2,118,537 machine cycles | exactly 30 xtal_clk | min 30, max 30 | `make random-long` |
| cfg WRITE in effect after acceptance, every accepted WRITE (4 seeds, about 4,500 WRITEs each): isolated, bursts of CFG_DEPTH + 2 and more, behind HOLD, RUN and READ, during a full-rate load, with cfg_rsp stalled 1,000 sys_clk, sys_clk slower and faster | at most 60 xtal_clk, only at a boundary | min 6, max 37 xtal_clk (isolated max 35, bursts 37, behind HOLD 37, RUN 37, READ 37, during a load 37, cfg_rsp stalled 36) | `make test-top_cfg_latency` |
| prog load of 2,048 words, cfg_rsp always ready | at least 1 beat per 2 xtal_clk | 0.999 xtal_clk per beat (sys 2 ns), 1.500 (sys 5 ns: one beat per sys_clk) | `make test-top_loader` |
| prog readback of 2,048 words | equal to the image | all equal, 0.999 / 1.500 xtal_clk per beat | `make test-top_loader` |
| CRR with an ideal comparator, 769 inputs (every code centre and both sides of every edge) | floor(256 Vin/VAREF), clipped | every firmware RAD equal to the model | `make test-top_conv` |
| conversion start period, measured on the sample/hold output | 120 xtal_clk | 119.6 .. 121.3 xtal_clk (conv_clk phase) | `make test-top_conv` |
| single-bit errors in opcode, second-byte and table words, every bit position | corrected, scrubbed, one event | all, 52 words per run | `make test-top_ecc` |
| SECDED codec: every value, every single and double error | single corrected, double detected | 3,328 corrected, 19,968 detected | `make test-ecc_codec`, `make formal-ecc_codec` |

CRR itself changes only at window boundaries, exactly every 120 xtal_clk; the spread above is
the conv_clk-side start seen through the handshake.

### Companion blocks

| figure | measured | make target |
| --- | --- | --- |
| expander: clock ratio f_clk / f_xtal exercised at both limits of its specification (defaults) | 0.6211 and 1.5998 pass; 0.5 and 2.0 fail the protocol check as expected | `make test-exp8243_unit`, `make test-exp8243_mcu` |
| supervisor: detection latency beyond the configured time, every fault kind (SYNC_STAGES 2) | 3 < L <= 4 clk_i, as specified | `make test-supervisor_unit` |
| supervisor with the MCU: 100,000 machine cycles of good operation | no fault | `make test-supervisor_mcu` |
| scanner: scan period and detection latency | equal to the formula at every scan start; every latency inside the formula's bounds | `make test-scanner_unit` |
| parallel interface, back-to-back transfers at 300 MHz (SYNC_STAGES 2) | mode 1 in 37.5, mode 1 out 33.3, mode 2 in 37.5, mode 2 out 27.3 Mtransfers/s, each equal to its formula | `make test-ppi_rate` |

### Checks

| check | target | measured | make target |
| --- | --- | --- | --- |
| lines / branches per block over every test run | 90% | MCU 100.0% / 100.0%, exp8243 100% / 100%, ppi 100% / 100%, supervisor 98.3% / 98.3%, scanner 98.3% / 100% | `make coverage` |
| test-plan cover points (RTL and testbenches) | all hit | 1,371 of 1,371 | `make coverage` |
| SymbiYosys jobs | all PASS | all 14 PASS | `make formal` |
| planted faults killed or proved equivalent by eqy | no survivor, at most 2 waived per table | MCU 29 killed + 1 equivalent of 30; exp8243 9 + 1 of 10; supervisor 9 + 1 of 10; scanner 9 + 1 of 10; ppi 10 of 10; 0 waived | `make mutants` |

Coverage counts Verilator's line and branch points in rtl/ per block (a point is covered when
any instance in any run hits it; `ifndef SYNTHESIS check code is left out; unreachable arms
are excluded in the RTL with `coverage_off` comments and their reasons, but for the
supervisor's state default, which its proof shows unreachable and which counts as missed).

### Place and route of the MCU (`make pnr`, outside CI)

The stock OpenROAD flow with `flow/config.mk` and `flow/constraints.sdc` through detailed
routing and fill, then `flow/pnr_check.tcl` on the final database with its extracted
parasitics. Run on this release's MCU RTL (86 minutes on 8 cores, beside other test runs
and `.ci/run`; the flow's own stages 83 minutes), as was `make gls` below.

Sign-off margins, from the constraints and checked in the final constraints by the sign-off
script: a setup clock uncertainty of 100 ps and a hold clock uncertainty of 20 ps on every
clock; every port has a maximum delay (a fifth of its clock's period) and a minimum delay
(0 ps on inputs; on outputs minus a 35 ps receiver hold), so the hold checks at the ports are
real. The crossing bounds are each clock pair's shorter period less the 100 ps setup margin. The flow's
hold repair aims 30 ps above each requirement (`HOLD_SLACK_MARGIN`). The slacks below
include these margins.

| figure | value |
| --- | --- |
| signal nets without a routed wire | 0 |
| router DRC violations | 0 |
| worst setup slack, slow corner: sys_clk (2.000 ns) / xtal_clk (3.333 ns) / conv_clk (3.333 ns) | +555.9 / +1849.6 / +2298.4 ps |
| worst hold slack, fast corner: sys_clk / xtal_clk / conv_clk | +28.5 / +3.3 / +28.7 ps (xtal_clk: the program memory macro's address inputs from the port register, against the macro's 50 ps hold time) |
| ports, each on its own: worst setup (slow) / hold (fast) from the 85 timed inputs | +555.9 / +85.6 ps |
| ports, each on its own: worst setup (slow) / hold (fast) to the 143 outputs | +1073.5 / +45.3 ps |
| reset recovery (slow) / removal (fast) | +1294.0 / +29.7 ps |
| bounded crossing paths (max delay) | +1519.5 ps |
| cells (fill and tap included) / design area | 55,377 / 6,600 um^2 (61% utilization) |

The hold repair's 30 ps margin is there because the repair works on estimated parasitics:
with the default margin of 0, a layout of an earlier version of this block came out 15.5 ps
short of hold at the macro's enables once routed and extracted. The macro's pins are
driven by the port register's flops through hold buffers only.

### Gate-level simulation (`make gls`, outside CI)

The routed netlist in Icarus with the ASAP7 cell models and the program memory model: from X,
every one of the 17 control outputs is known after RESET; `tests/cases/gls_mix` loaded
through prog and run: 43 of 43 port_evt beats and 44 pad states equal to the reference
model's, 168 responses, 1,010 ALE periods of 30 xtal_clk; the program memory macro's inputs
stable at all 30,516 of its clock edges.

### Gate-level simulation of the companion blocks (`make gls-<block>`, outside CI)

Run on the routed netlists of `make pnr-<block>` of this RTL (the layouts below) and on the
synthesized netlists of `make synth-<block>` (`1_2_yosys.v`, the cell counts of the synthesis
table below, with `GLS_NETLIST_<block>` pointing at them), zero delay; the check counts below
are the same on both, and each run took 6 s or less. Every bench:

- fails unless every control output is unknown before reset is first asserted (the start from
  X is real);
- raises `reset_i` between clock edges and, an eighth of a period later with no edge between
  and every other input still unknown, requires every output with a specified reset value to
  have it (reset acts at once); reset is held 8 clocks, every other input unknown for at
  least the first 4;
- leaves unknown what the specification does not sample: between APB transfers every APB
  input but `psel_i` and `penable_i`, `pwdata_i` in reads, `pprot_i` throughout; the
  expander's bus outside the command's and the write data's capture windows (from one period
  before PROG's fall or rise until 2 T after it); the ppi's port A outside the strobe's data
  window and the sample edge of its mode 0 read;
- returns the block's own pad outputs to its inputs a quarter period after each edge (the
  scanner's rows through the contact matrix, the ppi's ports, the expander's bus and ports),
  so that no input changes at a clock edge;
- compares every output with the specification's value at every clock edge from the last
  clock of reset to the end, and fails on an expected value with unknown bits, except where
  the specification gives no value: `prdata_o` in an accepted write's access phase is only
  required known, and the scanner's `evt_data_o` is compared only while a beat is valid.

The scanner's `irq_o` must change at the edge at which its IRQ_STATUS bit sets or clears, as
its specification gives it (section 7, "Registers").

| block | control outputs unknown before reset, known after | every output with a reset value, at once and after reset | directed scenario | checks |
| --- | --- | --- | --- | --- |
| exp8243 | 6 of 6: bus_oe_o, p4_oe_o .. p7_oe_o, short_prog_o | 11 of 11 | MOVD P6,A; MOVD, ORLD and ANLD P4,A; MOVD A,P6 from the pins; a short PROG pulse recorded and cleared; each change at its edge of the protocol | 5,044 |
| ppi | 7 of 7: pready_o, pslverr_o, irq_o, pa_oe_o, pb_oe_o, pc_oe_o, pc_o | 10 of 10 | mode 0 reads of ports A, B and C, a refused PORT_A write, mode set B1H, PORT_B write, bit set/reset, a mode 1 strobe into port A (IBFA, INTRA, irq_o at their take edges), status and byte read back; mode set 95H, INTE B set (INTRB at once), a mode 1 output on port B: OBFB_N and INTRB low at the write's access edge, OBFB_N high at the take edge of ACKB's fall, INTRB and irq_o at that of its rise | 2,147 |
| supervisor | 4 of 4: pready_o, pslverr_o, reset_req_o, irq_o | 5 of 5 | reset values read, a refused PULSE_LEN, commit, ALE at 30 clocks (armed, period 30 read back), ALE stopped: reset request from C + S + STALL + 1 for PULSE_LEN clocks, cause, count and interrupt, cause cleared | 2,294 |
| scanner (8 x 8) | 6 of 6: pready_o, pslverr_o, evt_valid_o, irq_o, scan_oe_o, scan_o | 7 of 7 | a refused SETTLE, configuration, commit; the row drive of 4 scans; one contact closed and opened: each event at the edge of the latency formula with its stamp, irq_o at the edge of IRQ_STATUS.EVENT, STATE and IRQ_STATUS read back | 3,281 |

`evt_data_o` of the scanner, which has no specified reset value, is still unknown after reset.

### Synthesis of the companion blocks (`make synth-<block>`, floorplan stage, outside CI)

Ideal clocks and no wires; resets unbuffered before placement; no hold repair yet (the flow
repairs hold after clock-tree synthesis, which these runs do not reach). Clock 300 MHz
(3.333 ns), with the constraints' margins and minimum port delays as for the MCU.

| block | cells | area | worst setup, slow corner | worst hold, fast corner |
| --- | --- | --- | --- | --- |
| exp8243 | 558 | 62 um^2 | +2413.4 ps | -15.4 ps (short_prog_o: flop straight to the pin) |
| supervisor | 3,120 | 393 um^2 | +2052.7 ps | -16.5 ps (irq_o: flop straight to the pin; APB inputs -15.1 ps) |
| scanner (8 x 8) | 8,062 | 1,046 um^2 | +2117.1 ps | -16.5 ps (irq_o: flop straight to the pin; APB inputs -15.6 ps) |
| ppi | 1,198 | 124 um^2 | +2199.1 ps | -16.5 ps (irq_o: flop straight to the pin; APB inputs -15.1 ps) |

The negative hold figures are port paths of one flop or one or two gates, before any hold
buffering and without the clock tree's insertion delay; the layouts below repair them.

### Place and route of the companion blocks (`make pnr-<block>`, outside CI)

The stock OpenROAD flow with `flow/<block>/config.mk` and `flow/<block>/constraints.sdc`
through detailed routing and fill, then `flow/pnr_check.tcl` on the final database with its
extracted parasitics, with the block's one clock `clk` (300 MHz, 3.333 ns) and its
asynchronous inputs, which the constraints cut, as the untimed inputs. The margins and port
delays are those of the MCU: a setup clock uncertainty of 100 ps and a hold clock uncertainty
of 20 ps, both found in each block's final constraints by the check; a maximum delay of a
fifth of the period and a minimum delay (0 ps on inputs, minus a 35 ps receiver hold on
outputs) on every port. The hold repair runs with the flow's default margin of 0. The flow
settings are the synthesis runs' own, unchanged: every block passed on its first layout. Run
on this release's RTL with the flow's `NUM_CORES` at 2 per block (`nproc` limited to 2 through
`OMP_NUM_THREADS`), two blocks side by side (expander with parallel interface, then supervisor
with scanner), beside other work on the machine.

A port without a timed path passes the check only where the layout shows that it has none to
time, and the check names each one: `pprot_i[2:0]`, which the specifications ignore, drives no
cell in the parallel interface, the supervisor and the scanner; `prdata_o[31:8]` of the
parallel interface (its registers are 8 bits wide, the rest reads 0) and `evt_data_o[23:22]`
of the 8 x 8 scanner (the line index of 64 lines needs 6 of its 8 bits) are tie cells. Every
input of the expander but `clk_i` is asynchronous and cut, so it has no timed input.

| figure | exp8243 (`make pnr-exp8243`) | ppi (`make pnr-ppi`) | supervisor (`make pnr-supervisor`) | scanner, 8 x 8 (`make pnr-scanner`) |
| --- | --- | --- | --- | --- |
| check result | PNR CHECK PASSED | PNR CHECK PASSED | PNR CHECK PASSED | PNR CHECK PASSED |
| signal nets without a routed wire | 0 | 0 | 0 | 0 |
| router DRC violations | 0 | 0 | 0 | 0 |
| worst setup slack, slow corner, clk | +2296.9 ps | +2076.8 ps | +1723.4 ps | +1803.2 ps |
| worst hold slack, fast corner, clk | +7.8 ps (a synchronizer's second flop) | +5.4 ps (`paddr_i[11]` into a strobe unit's state flop) | +0.8 ps (`psel_i` into the `pready_o` flop) | +6.4 ps (a synchronizer's second flop) |
| inputs, each on its own: worst setup (slow) / hold (fast) | none timed (24 asynchronous inputs cut) | +2076.8 / +5.4 ps over 51 inputs | +1723.4 / +0.8 ps over 51 inputs | +1803.2 / +19.7 ps over 52 inputs |
| outputs, each on its own: worst setup (slow) / hold (fast) | +2296.9 / +48.1 ps over 38 outputs | +2270.1 / +47.0 ps over 59 outputs | +2274.0 / +66.0 ps over 36 outputs | +2248.0 / +68.5 ps over 76 outputs |
| reset recovery (slow) / removal (fast) | +2805.3 / +20.4 ps | +2878.7 / +27.6 ps | +2593.5 / +22.1 ps | +2643.3 / +27.6 ps |
| cells (fill and tap included) | 2,185 | 4,477 | 7,913 | 18,774 |
| design area (utilization) | 66 um^2 (17%) | 142 um^2 (18%) | 426 um^2 (42%) | 1,099 um^2 (48%) |
| die / core | 30 x 30 / 20 x 20 um | 36 x 36 / 28 x 28 um | 36 x 36 / 32 x 32 um | 52 x 52 / 48 x 48 um |
| wall time of the flow's stages | 5.7 minutes | 7.7 minutes | 18.7 minutes | 41.3 minutes (detailed routing 30.2) |

The whole `make pnr-supervisor` took 20.1 minutes and `make pnr-scanner` 42.7. The check
alone (`make pnr-<block>` on a finished layout) was run again on all four layouts after its
last change, which fails a port with no net at all, and printed PNR CHECK PASSED for each. No
block has a second clock, so none has a bounded crossing path. The thinnest hold slack,
the supervisor's +0.8 ps, is on top of the 20 ps hold margin.

### What was not run

The scanner at 16 x 16 in synthesis or layout; the whole `make pnr` of the MCU with the
check's present handling of ports without a timed path (its sign-off script alone,
`flow/pnr_check.tcl`, was run again on the MCU layout above and printed the same figures and
PNR CHECK PASSED); `.ci/run` alone on all 8 cores, or on a machine of 2 cores; metastability
(no synchronizer flop resolves late in simulation); `make random-long` in CI.
