# bedrock-mcu build: lint, test, elab, formal, coverage and mutants run in CI; the flow targets
# run by hand (see README).
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
TOP := bedrock_mcu
SIM_F := rtl/sim.f
SYN_F := rtl/synth.f
# Stand-in for the program memory macro, whose real model comes from the PDK's LEF and Liberty
MACRO_STUB := rtl/mem/fakeram7_2048x39_stub.sv

# Companion blocks: rtl/<block>/<block>.f lists a block whose top module is bedrock_<block>
COMPANIONS := $(sort $(foreach f,$(wildcard rtl/*/*.f),$(if $(filter $(notdir $(patsubst %/,%,$(dir $(f)))),$(basename $(notdir $(f)))),$(basename $(notdir $(f))))))

# Every folder tb/<name>/ with a files.f is one test whose top module is tb_<name>. Its optional
# runs file holds one line of plusargs per run (fixed seeds); without it the test runs once.
TESTS ?= $(sort $(patsubst tb/%/files.f,%,$(wildcard tb/*/files.f)))
FORMAL_JOBS := $(sort $(patsubst formal/%.sby,%,$(wildcard formal/*.sby)))
FORMAT_FILES := $(shell find rtl tb formal tests -name '*.sv' -o -name '*.svh' | sort)

VERILATOR_SIM := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -Irtl -Itb -O1 -CFLAGS -O1
RUN_ARGS := +verilator+rand+reset+2
# Every test is built with Verilator's line, branch and cover-property points, and each passed
# run leaves its own data file, so that make coverage reports on the runs of make test without
# building and running them a second time. TEST_COVERAGE=0 builds without the points: the
# cover-property points make a run several times slower, so make mutants and make random-long
# build without them.
TEST_COVERAGE ?= 1
COV_POINTS = $(if $(filter 1,$(TEST_COVERAGE)),--coverage-line --coverage-user)

# Verilator's C++ compiles go through ccache where it is installed (CI installs it): one cache in
# the build folder for make test, make random-long and the mutants' copies of the tree (the
# generated code and its compile lines name no path of the tree, so a copy's unchanged files hit
# the baseline's objects), in depend mode, which runs no preprocessor on a miss
CCACHE := $(shell command -v ccache)
OBJCACHE ?= $(if $(CCACHE),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_DEPEND ?= 1
export OBJCACHE CCACHE_DIR CCACHE_DEPEND

.PHONY: all lint test elab elab-params formal coverage mutants random-long synth pnr gls clean $(addprefix synth-,$(COMPANIONS)) $(addprefix pnr-,$(COMPANIONS)) $(addprefix gls-,$(COMPANIONS)) $(addprefix formal-,$(FORMAL_JOBS)) $(addprefix test-,$(TESTS))
all: lint test elab

lint:
	verilator --lint-only -Wall -Irtl -f $(SIM_F) --top-module $(TOP)
	slang -Irtl -f $(SIM_F) --top $(TOP) -Werror
	slang -Irtl -D SYNTHESIS -f $(SYN_F) $(MACRO_STUB) --top $(TOP) -Werror
	@for b in $(COMPANIONS); do \
	  echo "lint $$b: verilator -Wall, slang"; \
	  verilator --lint-only -Wall -Irtl -f rtl/$$b/$$b.f --top-module bedrock_$$b || exit 1; \
	  slang -q -Irtl -f rtl/$$b/$$b.f --top bedrock_$$b -Werror || exit 1; \
	  slang -q -Irtl -D SYNTHESIS -f rtl/$$b/$$b.f --top bedrock_$$b -Werror || exit 1; \
	done
	@bad=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "needs formatting: $$f"; bad=1; }; \
	done; [ $$bad -eq 0 ] && echo "format: $(words $(FORMAT_FILES)) files verified"

# The tests that take longest (build and runs, with the coverage points) start first under
# make -j, so that none of them is left running alone at the end
LONG_TESTS := exp8243_unit top_programs top_loader ppi_mode1 ppi_mode2
TEST_ORDER = $(filter $(TESTS),$(LONG_TESTS)) $(filter-out $(LONG_TESTS),$(TESTS))

test: $(addprefix test-,$(TEST_ORDER))
	@echo "all $(words $(TESTS)) tests passed: $(TESTS)"

# Build one test, run each line of its runs file, and require a pass line with a nonzero
# number of checks from every run. A run's coverage data file takes its name only once the run
# has passed; build.start marks the start of the build for make coverage's age check. The
# precompiled headers (about 190 MB a test) are deleted once the build has ended.
$(addprefix test-,$(TESTS)): test-%:
	@mkdir -p $(BUILD)/$*; rm -f $(BUILD)/$*/coverage*.dat*; touch $(BUILD)/$*/build.start
	$(VERILATOR_SIM) $(COV_POINTS) -f tb/$*/files.f --top-module tb_$* -Mdir $(BUILD)/$*/obj \
	  -o $(abspath $(BUILD)/$*/sim) > $(BUILD)/$*/build.log 2>&1 || \
	  { rm -f $(BUILD)/$*/obj/*.gch; tail -n 40 $(BUILD)/$*/build.log; echo "BUILD FAILED: $*"; exit 1; }
	@rm -f $(BUILD)/$*/obj/*.gch
	@runs=tb/$*/runs; n=0; \
	while IFS= read -r args || [ -n "$$args" ]; do \
	  n=$$((n+1)); log=$(BUILD)/$*/run$$n.log; data=$(BUILD)/$*/coverage$$n.dat; \
	  if ! (cd $(BUILD)/$* && ./sim $(RUN_ARGS) $(if $(COV_POINTS),+verilator+coverage+file+$$(basename $$data).part) \
	    $$args) > $$log 2>&1; then \
	    tail -n 30 $$log; echo "FAILED: $* run $$n ($$args)"; exit 1; fi; \
	  if ! grep -Eq '^TEST PASSED checks=[1-9][0-9]*' $$log; then \
	    tail -n 30 $$log; echo "NO PASS LINE OR NO CHECKS: $* run $$n ($$args)"; exit 1; fi; \
	  $(if $(COV_POINTS),mv $$data.part $$data;) \
	  grep -E '^TEST PASSED' $$log | sed "s/^/$*[$$n]: /"; \
	done < <(if [ -f $$runs ]; then grep -v '^#' $$runs; else echo; fi); \
	[ $$n -gt 0 ] || { echo "NO RUNS: $*"; exit 1; }

# Every formal/*.sby, run from the repository root; any task not PASS (FAIL, UNKNOWN, ERROR,
# TIMEOUT, unreached cover) fails the target. The jobs run in parallel under make -j.
SBY_JOBS ?= 4
formal: $(addprefix formal-,$(FORMAL_JOBS))
	@echo "formal: all $(words $(FORMAL_JOBS)) jobs passed: $(FORMAL_JOBS)"

$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@mkdir -p $(BUILD)/formal; rm -rf $(BUILD)/formal/$*_*; log=$(BUILD)/formal/$*.log; rc=0; \
	sby -f -j $(SBY_JOBS) --prefix $(BUILD)/formal/$* formal/$*.sby > $$log 2>&1 || rc=$$?; \
	pass=$$(grep -c 'DONE (PASS, rc=0)' $$log || true); done_n=$$(grep -c 'DONE (' $$log || true); \
	if [ $$rc -ne 0 ] || [ $$pass -eq 0 ] || [ $$pass -ne $$done_n ]; then \
	  grep -E 'DONE|failed|nreached|ERROR' $$log | tail -n 20; echo "FORMAL FAILED: $*"; exit 1; \
	else echo "formal $*: $$pass task(s) PASS"; fi

# Coverage: the data files that the passed runs of make test left, merged; it runs no test
# itself. The target fails when a test was never built, when a file under rtl/, tb/, formal/ or
# tests/cases/ or the Makefile changed after a test's build began, or when a run left no data
# file (run make test first); then when a block's lines or branches fall below COV_MIN percent,
# or when a cover point of the RTL or the testbenches (the test plans' points) is never hit.
# The merged data are reported per source point for rtl/ only, without `ifndef SYNTHESIS check
# code and the arms excluded in the RTL with coverage_off comments and their reasons, and per
# block: the MCU (rtl/sim.f) and each companion (its own file list; a shared file counts
# in every block that lists it).
COV := $(BUILD)/cov
COV_MIN ?= 90

ifneq ($(filter coverage,$(MAKECMDGOALS)),)
ifneq ($(filter test test-%,$(MAKECMDGOALS)),)
$(error make coverage reads the data of a finished make test: run the two one after the other)
endif
endif

coverage:
	@mkdir -p $(COV); status=0; data=; \
	for t in $(TESTS); do \
	  start=$(BUILD)/$$t/build.start; \
	  if [ ! -f $$start ]; then echo "coverage: $$t was never built (run make test)"; status=1; continue; fi; \
	  newer=$$(find rtl tb formal tests/cases Makefile -newer $$start -print -quit) || \
	    { echo "coverage: the age check could not run"; exit 1; }; \
	  if [ -n "$$newer" ]; then echo "coverage: $$newer changed after $$t was built (run make test)"; status=1; continue; fi; \
	  runs=1; [ ! -f tb/$$t/runs ] || runs=$$(grep -vc '^#' tb/$$t/runs || true); \
	  for n in $$(seq $$runs); do f=$(BUILD)/$$t/coverage$$n.dat; \
	    if [ -f $$f ]; then data="$$data $$f"; \
	    else echo "coverage: no data file $$f of a passed run (run make test)"; status=1; fi; \
	  done; \
	done; \
	[ $$status -eq 0 ] || exit 1; \
	verilator_coverage --write $(COV)/merged.dat $$data > /dev/null; \
	rm -rf $(COV)/annotated; \
	verilator_coverage --annotate $(COV)/annotated --annotate-min 1 $(COV)/merged.dat > /dev/null; \
	awk -v min=$(COV_MIN) -v gaps=$(COV)/uncovered.txt -f - $(SIM_F) \
	  $(foreach b,$(COMPANIONS),rtl/$(b)/$(b).f) $(COV)/merged.dat \
	  <<< "$$COV_AWK" || status=1; \
	echo "coverage: annotated sources in $(COV)/annotated, uncovered points in $(COV)/uncovered.txt"; \
	exit $$status

# A point is keyed by file, line, column and arm, so a hit in any instance or run covers it;
# `ifndef SYNTHESIS code is check-only.
define COV_AWK
BEGIN { FS = "\001" }
FILENAME ~ /\.f$$/ { if ($$0 !~ /^rtl\/.*\.sv$$/) next; blk = FILENAME == ARGV[1] ? "mcu" : FILENAME
  sub(/.*\//, "", blk); sub(/\.f$$/, "", blk); blocks[blk]; member[$$0] = member[$$0] " " blk
  if ($$0 in listed) next; listed[$$0]; ln = 0; skip = 0
  while ((getline src < $$0) > 0) { ln++; if (src ~ /^ *`ifndef SYNTHESIS/) skip = 1
    else if (src ~ /^ *`(else|endif)/) skip = 0; if (skip) checks[$$0 ":" ln] }; close($$0); next }
/^C '/ { delete p; for (i = 2; i <= NF; i++) { split($$i, kv, "\002"); p[kv[1]] = kv[2] }
  c = $$NF; sub(/.*' /, "", c); f = p["f"]; t = p["t"]; k = f ":" p["l"]
  if (t == "user") { u[k " " p["o"]] += c; next }
  if (f !~ /^rtl\// || (t != "line" && t != "branch")) next
  if (k in checks) { left[k SUBSEP p["n"] SUBSEP p["o"]]; next }
  hit[f SUBSEP p["l"] SUBSEP p["n"] SUBSEP p["o"] SUBSEP t] += c }
function pct(k, t) { return n[k, t] ? sprintf("%5.1f%% %4d/%-4d", 100 * h[k, t] / n[k, t], h[k, t], n[k, t]) : "     -         " }
END { for (k in hit) { split(k, a, SUBSEP); files[a[1]]; n[a[1], a[5]]++; if (hit[k] > 0) h[a[1], a[5]]++
        else print a[1] ":" a[2] " " a[5] " " a[4] | "sort -t: -k1,1 -k2n > " gaps
        nb = split(member[a[1]], bl, " "); for (i = 1; i <= nb; i++) { n["block " bl[i], a[5]]++
          if (hit[k] > 0) h["block " bl[i], a[5]]++ } }
  close("sort -t: -k1,1 -k2n > " gaps)
  for (f in files) printf "%-36s lines %s  branches %s\n", f, pct(f, "line"), pct(f, "branch") | "sort"; close("sort")
  for (f in listed) if (!(f in files)) print f ": no line or branch point in any run"
  for (k in left) nleft++; printf "coverage: %d points in `ifndef SYNTHESIS check code left out\n", nleft
  for (k in u) { printf "cover %-6s %10d  %s\n", u[k] ? "hit" : "MISSED", u[k], k | "sort -k4"; if (!u[k]) bad = 1 }; close("sort -k4")
  for (b in blocks) { printf "coverage block %-10s lines %s  branches %s\n", b, pct("block " b, "line"), pct("block " b, "branch")
    for (t = 1; t <= 2; t++) { k = t == 1 ? "line" : "branch"
      if (!n["block " b, k] || 100 * h["block " b, k] < min * n["block " b, k]) { print "coverage: block " b " " k "s below " min "%"; bad = 1 } } }
  if (bad) exit 1 }
endef
export COV_AWK

# Planted faults (deliberate test bugs), each applied to a copy of the tree and run against its
# test; fails on a survivor, an error or more than two waivers in a table. Every table
# tests/mutants/*.tsv (the MCU's mutants.tsv and one per companion block) in one pool of as many
# jobs as the machine has cores, whose compiles share the cores through one make job server; the
# companions' tables, with the longest builds, first. The report is per table.
MUTANT_TABLES := $(filter-out %/mutants.tsv,$(sort $(wildcard tests/mutants/*.tsv))) \
  $(wildcard tests/mutants/mutants.tsv)
MUTANT_JOBS ?= $(shell nproc)
mutants:
	@MUTANT_TABLE='$(MUTANT_TABLES)' MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_DIR=$(abspath $(BUILD))/mutants \
	  tests/mutants/run_mutants.sh

# The 2,000 random 256-instruction programs at the top level (outside CI: about 23 minutes);
# fails below a 98% match in every instruction's cycle count and effects
RANDOM_LONG := $(BUILD)/random_long/top_random
random-long:
	$(MAKE) --no-print-directory test-top_random TEST_COVERAGE=0 BUILD=$(BUILD)/random_long
	cd $(RANDOM_LONG) && ./sim $(RUN_ARGS) +verilator+seed+5 +seed=1 +count=2000 \
	  +min_match=98 > random_long.log 2>&1 || { tail -n 20 random_long.log; exit 1; }
	grep -E '^(programs matched|mismatching seeds)' $(RANDOM_LONG)/random_long.log
	grep -Eq '^TEST PASSED checks=[1-9]' $(RANDOM_LONG)/random_long.log

ELAB_CHECK = hierarchy -check -top $(1); proc; flatten; opt_clean; check -assert; \
  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr
# Elaboration checks of the parameter ranges: slang elaborates the top once per row of the
# table; a row with a message must fail with that message, a row with "-" must elaborate
ELAB_PARAMS := tests/elab/bad_params.tsv

elab: elab-params
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p "read_slang -Irtl -D SYNTHESIS -f $(SYN_F) $(MACRO_STUB) \
	  --top $(TOP); $(call ELAB_CHECK,$(TOP))"
	@for b in $(COMPANIONS); do \
	  yosys -q -l $(BUILD)/elab/$$b.log -p "read_slang -Irtl -D SYNTHESIS -f rtl/$$b/$$b.f \
	    --top bedrock_$$b; $(call ELAB_CHECK,bedrock_$$b)" || exit 1; \
	done
	@echo "elab: no latch, loop, undriven or multiply driven net in $(TOP) $(addprefix bedrock_,$(COMPANIONS))"

elab-params:
	@mkdir -p $(BUILD)/elab_params; n=0; bad=0; \
	while IFS=$$'\t' read -r overrides message; do \
	  n=$$((n+1)); log=$(BUILD)/elab_params/row$$n.log; rc=0; \
	  [ -n "$$message" ] || { echo "elab-params: row $$n has no message column"; bad=1; continue; }; \
	  slang -q -Irtl -f $(SIM_F) --top $(TOP) -G $${overrides// / -G } > $$log 2>&1 || rc=$$?; \
	  if [ "$$message" = "-" ]; then \
	    [ $$rc -eq 0 ] || { echo "elab-params: $$overrides must elaborate (see $$log)"; bad=1; }; \
	  elif [ $$rc -eq 0 ] || ! grep -qF -- "$$message" $$log; then \
	    echo "elab-params: $$overrides must fail with \"$$message\" (see $$log)"; bad=1; \
	  fi; \
	done < <(grep -v '^#' $(ELAB_PARAMS)); \
	[ $$bad -eq 0 ] && echo "elab-params: $$n rows as expected"

# Synthesis and floorplan with the stock OpenROAD flow (FLOW_HOME set, outside CI), then the
# per-clock timing summary at the slow (setup) and fast (hold) corners
SYNTH_RESULTS = $(BUILD)/synth/results/asap7/bedrock_mcu/bedrock
synth:
	@mkdir -p $(BUILD)/synth
	TMPDIR=/tmp TERM=$${TERM:-xterm} $(MAKE) -C $(BUILD)/synth -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath flow/config.mk) FLOW_VARIANT=bedrock synth floorplan
	ODB_FILE=$(SYNTH_RESULTS)/2_floorplan.odb SDC_FILE=$(SYNTH_RESULTS)/2_floorplan.sdc \
	  MACRO_LIBS=$(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib \
	  openroad -no_init -exit flow/report_timing.tcl | tee $(BUILD)/synth/timing.rpt

# The same for a companion block with its own flow/<block>/ settings (synth-<block>)
$(addprefix synth-,$(COMPANIONS)): synth-%:
	@mkdir -p $(BUILD)/synth-$*
	TMPDIR=/tmp TERM=$${TERM:-xterm} $(MAKE) -C $(BUILD)/synth-$* -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath flow/$*/config.mk) FLOW_VARIANT=$* synth floorplan
	ODB_FILE=$(BUILD)/synth-$*/results/asap7/bedrock_$*/$*/2_floorplan.odb \
	  SDC_FILE=$(BUILD)/synth-$*/results/asap7/bedrock_$*/$*/2_floorplan.sdc MACRO_LIBS= \
	  openroad -no_init -exit flow/report_timing.tcl | tee $(BUILD)/synth-$*/timing.rpt

# Place and route with the stock OpenROAD flow through detailed routing and fill (FLOW_HOME set,
# outside CI), then flow/pnr_check.tcl: every net routed, no router DRC violation, no negative
# setup (slow corner) or hold (fast corner) slack per clock; any miss or missing report fails
PNR_DIR = $(BUILD)/pnr
# The flow's threads: every core unless NUM_CORES is given
NUM_CORES ?= $(shell nproc)
PNR_RESULTS = $(PNR_DIR)/results/asap7/bedrock_mcu/bedrock
pnr:
	@mkdir -p $(PNR_DIR)
	TMPDIR=/tmp TERM=$${TERM:-xterm} $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath flow/config.mk) FLOW_VARIANT=bedrock NUM_CORES=$(NUM_CORES)
	RESULTS_DIR=$(PNR_RESULTS) REPORTS_DIR=$(PNR_DIR)/reports/asap7/bedrock_mcu/bedrock \
	  MACRO_LIBS=$(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib \
	  PNR_CLOCKS="sys_clk xtal_clk conv_clk" PNR_UNTIMED_INPUTS="reset_i t0_i t1_i adc_comp_i" \
	  openroad -no_init -exit flow/pnr_check.tcl \
	  2>&1 | grep -Ev '^\[WARNING|^ +[A-Z0-9]+_ASAP7' | tee $(PNR_DIR)/pnr_check.rpt

# The same for a companion block with its own flow/<block>/ settings (pnr-<block>, outside CI),
# in $(BUILD)/pnr-<block>: each block has one clock, clk, and the asynchronous inputs that its
# constraints cut (listed bit by bit, as the sign-off script names ports) are left untimed
PORT_BITS = $(foreach p,$(1),$(foreach i,$(2),$(p)[$(i)]))
PNR_UNTIMED_exp8243 = reset_i prog_i cs_ni short_prog_clear_i \
  $(call PORT_BITS,bus_i p4_i p5_i p6_i p7_i,0 1 2 3)
PNR_UNTIMED_ppi = reset_i $(call PORT_BITS,pa_i pb_i pc_i,0 1 2 3 4 5 6 7)
PNR_UNTIMED_supervisor = reset_i ale_i kick_i
PNR_UNTIMED_scanner = reset_i $(call PORT_BITS,sense_i,0 1 2 3 4 5 6 7)
$(addprefix pnr-,$(COMPANIONS)): pnr-%:
	@mkdir -p $(BUILD)/pnr-$*
	TMPDIR=/tmp TERM=$${TERM:-xterm} $(MAKE) -C $(BUILD)/pnr-$* -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath flow/$*/config.mk) FLOW_VARIANT=$* NUM_CORES=$(NUM_CORES)
	RESULTS_DIR=$(BUILD)/pnr-$*/results/asap7/bedrock_$*/$* \
	  REPORTS_DIR=$(BUILD)/pnr-$*/reports/asap7/bedrock_$*/$* MACRO_LIBS= \
	  PNR_CLOCKS="clk" PNR_UNTIMED_INPUTS="$(PNR_UNTIMED_$*)" \
	  openroad -no_init -exit flow/pnr_check.tcl \
	  2>&1 | grep -Ev '^\[WARNING|^ +[A-Z0-9]+_ASAP7' | tee $(BUILD)/pnr-$*/pnr_check.rpt

# Gate-level simulation of the routed netlist in Icarus Verilog (zero delay) with the ASAP7
# cell models and the program memory macro model: the start from X, then tests/cases/gls_mix
# loaded, run and checked against the reference model's values (written by tb/gls_expect).
# A netlist whose port_evt is 22 bits has the stream layout before program memory ECC.
GLS_NETLIST ?= $(PNR_RESULTS)/6_final.v
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
gls:
	@[ -f $(GLS_NETLIST) ] || { echo "$(GLS_NETLIST) not found: run make pnr first"; exit 1; }
	@$(MAKE) --no-print-directory test-gls_expect
	@mkdir -p $(BUILD)/gls; pre=0; \
	grep -q 'output \[21:0\] port_evt_data_o;' $(GLS_NETLIST) && pre=1; \
	iverilog -g2012 -DSYNTHESIS -Irtl -s tb_gls -Ptb_gls.PRE_ECC_PORTS=$$pre -o $(BUILD)/gls/tb_gls.vvp \
	  tb/gls/tb_gls.sv $(GLS_NETLIST) rtl/mem/fakeram7_2048x39_model.sv $(GLS_CELLS) \
	  > $(BUILD)/gls/build.log 2>&1 || { tail -n 20 $(BUILD)/gls/build.log; echo "BUILD FAILED: gls"; exit 1; }
	@for check in xstart program; do \
	  log=$(BUILD)/gls/$$check.log; start=$$(date +%s); \
	  vvp -n $(BUILD)/gls/tb_gls.vvp +check=$$check +seed=1 \
	    +expect=$(BUILD)/gls_expect/gls_expected.txt > $$log 2>&1 && \
	    grep -Eq '^TEST PASSED checks=[1-9]' $$log || { tail -n 30 $$log; echo "FAILED: gls $$check"; exit 1; }; \
	  grep -E '^(  |before|during|data|control|netlist|load|run|checked|program|TEST PASSED)' $$log | \
	    sed "s/^/gls $$check: /"; \
	  echo "gls $$check: $$(( $$(date +%s) - start )) s"; \
	done

# Gate-level simulation of a companion block's netlist in Icarus Verilog (zero delay) with the
# ASAP7 cell models (gls-<block>, outside CI): tb/gls_<block> starts every input and flop at X,
# checks the reset values at once and every control output known after reset, then runs one
# directed scenario against the block's specification. GLS_NETLIST_<block> picks the netlist;
# the default is the routed one of make pnr-<block>, and a synthesized netlist runs the same way.
# The build log may hold only the cell models' known "sorry: ifnone" lines (specify paths Icarus
# does not support; the runs are zero delay); the run must print the scenario's "directed:"
# summary and a pass line with a nonzero number of checks.
GLS_BLOCK_NETLIST = $(or $(GLS_NETLIST_$*),$(BUILD)/pnr-$*/results/asap7/bedrock_$*/$*/6_final.v)
GLS_KNOWN_BUILD_LINE := ^$(FLOW_HOME)/platforms/asap7/verilog/stdcell/[^:]+:[0-9]+: sorry: ifnone with an edge-sensitive path is not supported\.$$
$(addprefix gls-,$(COMPANIONS)): gls-%:
	@[ -f $(GLS_BLOCK_NETLIST) ] || { echo "$(GLS_BLOCK_NETLIST) not found: run make pnr-$* first"; exit 1; }
	@[ -d "$(FLOW_HOME)/platforms/asap7" ] || { echo "FLOW_HOME does not hold the ASAP7 platform"; exit 1; }
	@mkdir -p $(BUILD)/gls-$*; log=$(BUILD)/gls-$*/run.log; blog=$(BUILD)/gls-$*/build.log; \
	start=$$(date +%s); \
	echo "gls-$*: netlist $(GLS_BLOCK_NETLIST)"; \
	iverilog -g2012 -Itb -s tb_gls_$* -o $(BUILD)/gls-$*/tb_gls_$*.vvp tb/gls_$*/tb_gls_$*.sv \
	  $(GLS_BLOCK_NETLIST) $(GLS_CELLS) > $$blog 2>&1 || \
	  { tail -n 20 $$blog; echo "BUILD FAILED: gls-$*"; exit 1; }; \
	if grep -Evq '$(GLS_KNOWN_BUILD_LINE)' $$blog; then \
	  grep -Ev '$(GLS_KNOWN_BUILD_LINE)' $$blog | head -n 20; \
	  echo "BUILD LOG NOT CLEAN: gls-$*"; exit 1; fi; \
	vvp -n $(BUILD)/gls-$*/tb_gls_$*.vvp > $$log 2>&1 && grep -Eq '^TEST PASSED checks=[1-9]' $$log || \
	  { tail -n 30 $$log; echo "FAILED: gls-$*"; exit 1; }; \
	grep -Eq '^directed: ' $$log || { tail -n 30 $$log; echo "NO SCENARIO SUMMARY: gls-$*"; exit 1; }; \
	grep -v '\$$finish called' $$log | sed "s/^/gls-$*: /"; \
	echo "gls-$*: $$(( $$(date +%s) - start )) s"

clean:
	rm -rf $(BUILD)
