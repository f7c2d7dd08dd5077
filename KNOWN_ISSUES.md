# Known issues

One line each: what, and why. Tests that fail stay in the suite and are listed here.

## Open

- Cycle counts not confirmed by a legible source: NOP; ORL and XRL (all forms); INC A, DEC A,
  CLR A, CPL A, DA A, SWAP A, RL A, RLC A, RR A, RRC A; IN A,P0/P1/P2; OUTL P0/P1/P2,A;
  MOVD, ANLD, ORLD; INC Rr, INC @Ri; JMP, JMPP, DJNZ, JC, JNC, JZ, JT0, JT1, JTF, CALL, RET,
  RETI; CLR C, CPL C; every MOV form; XCH, XCHD, MOVP; MOV A,T, MOV T,A, STRT T, STRT CNT,
  STOP TCNT; EN I, DIS I, EN TCNTI, DIS TCNTI; SEL AN0, SEL AN1, RAD; and the flags column of
  every row but ADD, ADDC and ANL (and AC on ADD/ADDC). The stored copies of the 8022
  Instruction Set Summary end after ADDC A,@Ri and the MCS-48 summary page's cycle column is
  illegible; these rows keep the MCS-48 counts (RETI as RETR, SEL AN as the one-byte selects,
  RAD as IN). Confirmed: ADD/ADDC (register, indirect, immediate), ANL (register, indirect,
  immediate), JNT0, JNT1, JNZ (specification, "Opcode table", sources per row).
- The RTL's own concurrent assertions (ASSERT macro, with implications) are dropped by Yosys's
  read_slang, so every SymbiYosys proof rests on the properties of its harness in formal/; the
  RTL assertions run in simulation only.
- The scanner's proof (formal/scanner.sby) assumes an always-ready event sink and unwritten
  masks; with back-pressure, or with the "configuration only at a scan start" property, abc pdr
  had not finished after 15 minutes. Those properties are checked in simulation only
  (tb/fv_scanner as SVA with random back-pressure, and the unit tests' model compare).
- The expander's proof (formal/exp8243.sby) assumes RESET only at the start; RESET in operation
  is covered in simulation only.
- Simulation has no metastability model: every first synchronizer flop takes a pin change at
  the first edge, so the "one edge late" half of each latency bound in the companion
  specifications and the MCU's handshake latencies is never exercised.
- CI time: pinned to 2 of this machine's 8 cores (`taskset`), beside other runs, `.ci/run`
  took 124.8 minutes (formal, lint, test and elab 76.3; mutants 48.4), over the 120 minutes
  the requirements allow on 2 cores; pinned to 6 cores, beside that run, 53.0 minutes (33.6;
  19.5), over the half hour they aim at on 8 cores. Neither was measured alone or on a 2- or
  6-core machine. Most of the time is the tests with their coverage points: Verilator's
  cover-property points make a run several times slower (one top_programs run: 0.6 s
  without, 3.4 s with), and the mutants' baselines, built without them, compile without the
  tests' objects in the cache. A probe outside the tree showed the cost is per process: 300
  single-clock covers each in its own process ran 2 million clocks in 31 s, the same 300 as
  immediate covers in one process in 2 s; the cover macros were not restructured for it.
- Verilator 5.052 can skip an edge of an `always @(edge sig)` block (either edge, a design
  flop's too) when a timed process has changed `sig` and, in the same time step, another
  timed process resumes from a delay and waits on `sig`, unless some timed process in the
  model waits on that same edge; it can also commit such a process's nonblocking assignment
  late. Each test's generated code was read for the pattern, and the flagged tests were run
  once with a drop counter patched into it (nothing in the tree repeats that audit): drops
  were seen only in tb/ram_write_stage, where the block that misses the edge is run by the
  same time step's delay anyway, so no check or release moved, and in the top-depth tests at
  time 0 (sys_clk's random initial 1 set to 0); those tests can also drop a sys_clk falling
  edge when a RESET pulse ends on one. Guarded in the tree: tb/progmem keeps its RESET changes
  off the falling edge and counts its mid-clock comparisons; the FIFO occupancy models (the
  falling edges of both clocks after the first rise) and the top-level harness (xtal_clk's
  falling edges) fail on a dropped edge. Rising edges, other clocks and late nonblocking
  commits are not guarded; tb/conv_ctrl and tb/sar_seq are safe only because every delay in
  them ends 1 ps after a rising edge.
- Tests that read `tests/cases` (and tb/refmodel, which reads `tb/core_programs/runs`) find
  them by walking up from their run folder, so a `BUILD` folder outside the repository fails
  them; the default `build/` works.
- Each formal job runs `sby -j 4` in one make job slot, so on 2 cores the formal jobs run
  more solvers than cores.
- `make random-long` (the 2,000 random programs, 23 minutes on this release) runs outside CI; CI runs 20 random programs at core level and 20 at the
  top level.
- Gate-level simulation from X (`make gls`) spreads unknowns that silicon would not have: a
  firmware that reads never-written data RAM (DA A with an unwritten register operand) gives X;
  the gate-level program clears the RAM first.
- `ecc` lines in a `.stim` file mark words in the reference model only; the top-level runner does
  not flip the memory array for them (tb/top_ecc injects its errors itself).
- Testbench files are format-checked but not linted by `make lint` (lint covers the RTL file
  lists, as the requirements ask); slang rejects some testbench files on timescale order.
- The 580VV55 operation description at hand covers the control word and mode 0; the mode 1,
  mode 2 and port C status facts of the parallel interface's specification come from the
  8255's published behaviour.
- Test-plan row without a test (MCU test plan, "Rows without a test", SP3): a top-level build with non-default
  SYNC_STAGES or SAR lengths (the FIFO depths are run at both limits; the converter's lengths
  only at unit level).
- A RUN accepted in the window between an uncorrectable fetch (its MEM_UNCORRECTABLE event at
  S11) and the core's being held acts once the core has been held, and its response, released
  after it acted, shows mem_error 0 as the specification says (the flag lasts until a RUN
  acts). No response then carries the error; only the port_evt event (or, with the event FIFO
  full, its overflow bit) reports it, and the firmware restarts at 000H. A design change would
  let a RUN's response carry the flag as it stood when the RUN acted.
- The data RAM write stage's commit enable and the program memory port register's two
  enables sample rst_ni as it falls, like a one-flop synchronizer with a whole xtal_clk
  period to resolve; "stored whole or not at all" is an MTBF argument there, not a
  certainty, and simulation has no metastability model. RESET pulses narrower than the
  specification's 400 ps minimum are outside it; the zero-delay tests still use pulses down
  to 100 ps, which every flop sees whole.
- Companion blocks: each passes `make pnr-<block>` (every net routed, no router DRC violation,
  no negative slack), but with the flow's hold repair at its default margin of 0, which works
  on estimated parasitics, the extracted hold slacks are thin: supervisor +0.8 ps (`psel_i`
  into the `pready_o` flop), ppi +5.4, scanner +6.4, exp8243 +7.8 ps, each above the 20 ps
  hold margin. Before that repair, at the floorplan stage with ideal clocks (`make
  synth-<block>`), they were negative (exp8243 -15.4, ppi -16.5, supervisor -16.5, scanner
  -16.5 ps). The sign-off check lets a port without a timed path pass only as an input that
  drives no cell or an output driven by a tie cell, and names each one (`pprot_i`, the ppi's
  `prdata_o[31:8]`, the scanner's `evt_data_o[23:22]`).
- The loader's first access in the very clock the port passes to it (possible only after an
  uncorrectable fetch's automatic hold with a prog request already waiting) is not reached by
  any test; the assertion loader_port_owned in bedrock_mcu would catch a wrong owner there.
- The loader proof's lemmas (formal/fv_loader.sv) tie the harness to the units' internal
  queues; they are proof aids, proved by k-induction with the properties, and are not repeated
  as concurrent SVA in tb/fv_loader (the properties are).
