# Makefile: lint, test, perf and elab of the FAST compressor; pnr runs the release flow.
# Run from the repository root. Build products go to build/, logs to build/logs/.

B     := build
LOGS  := $(B)/logs
FLIST := rtl/compressor/compressor.f
T     := tests/compressor
INCS  := -Irtl/compressor -Irtl/common -I$(T)
TOP   := fast_compressor

# Wall-clock limit of one simulation run, in seconds, behind each testbench's cycle watchdog.
export RUN_TIMEOUT ?= 600
# Seed of the random-initial-state build; +seed=<n> is passed only when SEED is set.
XSEED ?= 1
SEED  ?=
# Known issues: sim:test pairs that still run and are reported but do not fail the exit code.
KNOWN_FAIL :=

# Testbenches, their own files after the reference model package, their checkers and tests.
PKG := $(T)/fc_ref_pkg.sv
TBS := tb_fast_compressor tb_fc_engine tb_fc_state_counter tb_fc_fetch tb_fc_store tb_gls_reset
FILES_tb_fc_state_counter := $(T)/tb_fc_state_counter.sv
FILES_tb_fc_engine        := $(T)/tb_fc_engine.sv
FILES_tb_fc_fetch         := $(T)/tb_fc_fetch.sv
FILES_tb_fc_store         := $(T)/tb_fc_store.sv
FILES_tb_gls_reset        := $(T)/tb_gls_reset.sv
FILES_tb_fast_compressor  := $(T)/fc_mem_model.sv $(T)/fc_sink_model.sv \
    $(wildcard $(T)/fc_scoreboard.sv) $(T)/tb_fast_compressor.sv
UNIT_CHECKERS := $(T)/fc_counter_checker.sv $(T)/fc_engine_checker.sv $(T)/fc_unit_bind.sv
CHECKERS_tb_fc_state_counter := $(UNIT_CHECKERS)
CHECKERS_tb_fc_engine        := $(UNIT_CHECKERS)
CHECKERS_tb_fc_fetch         := $(T)/fc_fetch_checker.sv $(T)/fc_ctrl_bind.sv
CHECKERS_tb_fc_store         := $(T)/fc_store_checker.sv $(T)/fc_ctrl_bind.sv
CHECKERS_tb_gls_reset         = $(CHECKERS_tb_fast_compressor)
CHECKERS_tb_fast_compressor  := $(UNIT_CHECKERS) $(T)/fc_port_checker.sv $(T)/fc_top_bind.sv \
    $(T)/fc_fetch_checker.sv $(T)/fc_store_checker.sv $(T)/fc_job_ctrl_checker.sv \
    $(T)/fc_ctrl_bind.sv
TESTS_tb_fc_state_counter := counter_sequences
TESTS_tb_fc_engine        := engine_exhaustive engine_backpressure engine_reset
TESTS_tb_fc_fetch         := fetch_cycles
TESTS_tb_fc_store         := store_cycles
TESTS_tb_gls_reset        := gls_reset
TESTS_tb_fast_compressor  := top_exhaustive top_corners top_jobs top_random top_reset top_perf
XTESTS_tb_fast_compressor := top_xinit
# Also run with a 4-bit address space, where wrap and full-length jobs come often; top_corners
# needs more words than 16 and top_exhaustive is covered by the default build.
NARROW_W := 4
NTESTS_tb_fast_compressor := top_jobs top_random top_reset

# Runs as sim/test: each test in Icarus and Verilator, the XTESTS in the random-initial-state
# Verilator build. Icarus runs, the longest, come first so that make -j starts them first.
TESTS := $(foreach tb,$(TBS),$(TESTS_$(tb)))
RUNS  := $(addprefix icarus/,$(TESTS)) $(addprefix verilator/,$(TESTS)) \
    $(foreach tb,$(TBS),$(addprefix verilator-xinit/,$(XTESTS_$(tb)))) \
    $(foreach tb,$(TBS),$(addprefix verilator-narrow/,$(NTESTS_$(tb))))
tb_of = $(firstword $(foreach tb,$(TBS),$(if $(filter $(1),$(TESTS_$(tb)) $(XTESTS_$(tb))),$(tb))))

SOURCES  := $(wildcard rtl/*/*.v rtl/*/*.vh $(FLIST) $(T)/*.sv $(T)/*.svh)
FMT      := $(wildcard rtl/*/*.v rtl/*/*.vh tests/*/*.sv tests/*/*.svh tests/*/*.v formal/*/*.sv)
VERILATE := verilator --binary --timing --assert -j 0 $(INCS)
SEEDARG   = $(if $(SEED),+seed=$(SEED))
RUN_verilator       = $(B)/verilator/$(2)/V$(2) +test=$(1) $(SEEDARG)
RUN_verilator-xinit = $(B)/verilator-xinit/$(2)/V$(2) +test=$(1) $(SEEDARG) \
    +verilator+rand+reset+2 +verilator+seed+$(XSEED)
RUN_verilator-narrow = $(B)/verilator-narrow/$(2)/V$(2) +test=$(1) $(SEEDARG)
RUN_icarus          = vvp -n $(B)/icarus/$(2)/$(2).vvp +test=$(1) $(SEEDARG)

# Fails with a clear message when a tool is not on PATH.
need = @for tool in $(1); do \
    command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done
# Compiles; the stamp 'built' marks success. A build error is recorded, and its runs fail.
compile = @mkdir -p $(@D) $(LOGS); rm -f $@; echo "build $(1) $*"; \
    if $(2) >$(LOGS)/build.$(1).$*.log 2>&1; then touch $@; \
    else echo "BUILD FAILED $(1) $*: see $(LOGS)/build.$(1).$*.log"; fi

export TMPDIR ?= /tmp

.PHONY: help lint test perf elab coverage formal mutants pnr gls clean $(addprefix run/,$(RUNS))
help:
	@echo "make lint test elab   CI: lint, every simulation run, Yosys elaboration checks"
	@echo "make perf             clocks per word (engine) and per job (top level), Verilator"
	@echo "make coverage         line and branch coverage of rtl/ and the cover points, Verilator"
	@echo "make formal           SymbiYosys proofs and cover points, formal/compressor/*.sby"
	@echo "make mutants          30 deliberate RTL faults against their killing tests (eqy for equivalents)"
	@echo "make pnr              release flow to routed layout, sign-off check and gls (FLOW_HOME)"
	@echo "make gls              gate-level tests of the synthesized netlist (after make pnr)"
	@echo "make clean            remove $(B)/"
	@echo "variables: SEED=<n> overrides every test's default seed; XSEED=<n> ($(XSEED))"

lint:
	$(call need,verilator slang verible-verilog-format)
	@test -n "$(FMT)" || { echo "lint: no source files found"; exit 1; }
	verilator --lint-only -Wall $(INCS) rtl/lint_waivers.vlt -f $(FLIST) --top-module $(TOP)
	slang -q -Wextra -Werror -f $(FLIST) --top $(TOP)
	@echo "fc_defs.vh on its own, outside any module:"
	verilator --lint-only -Wall rtl/lint_waivers.vlt rtl/compressor/fc_defs.vh
	slang -q -Wextra -Werror -Wno-missing-top rtl/compressor/fc_defs.vh
	@echo "verible-verilog-format --verify: $(words $(FMT)) files under rtl/, tests/ and formal/"
	@verible-verilog-format --flagfile=.verible-format --verify --inplace $(FMT)
	@echo "lint: clean"

# Verilator builds carry the bound checkers; Icarus builds leave them out.
VL_FILES = -f $(FLIST) $(PKG) $(CHECKERS_$*) $(FILES_$*)
$(B)/verilator/%/built: $(SOURCES)
	$(call compile,verilator,$(VERILATE) --top-module $* -Mdir $(@D) $(VL_FILES))
$(B)/verilator-xinit/%/built: $(SOURCES)
	$(call compile,verilator-xinit,$(VERILATE) --x-initial unique --x-assign unique \
	    --top-module $* -Mdir $(@D) $(VL_FILES))
$(B)/verilator-narrow/%/built: $(SOURCES)
	$(call compile,verilator-narrow,$(VERILATE) -GADDR_W=$(NARROW_W) \
	    --top-module $* -Mdir $(@D) $(VL_FILES))
$(B)/icarus/%/built: $(SOURCES)
	$(call compile,icarus,iverilog -g2012 $(INCS) -s $* -o $(@D)/$*.vvp \
	    -f $(FLIST) $(PKG) $(FILES_$*))

.SECONDEXPANSION:
$(addprefix run/,$(RUNS)): run/%: $(B)/$$(*D)/$$(call tb_of,$$(*F))/built
	@tests/run_test.sh $(LOGS)/$(*D).$(*F) $(*F) $< \
	    $(call RUN_$(*D),$(*F),$(call tb_of,$(*F)))

# Prints the clocks-per-word and per-job figures, then the closing line, which counts every
# run; only failures outside KNOWN_FAIL fail the exit code.
test: $(addprefix run/,$(RUNS))
	@pass=0; fail=0; known=; bad=; \
	for run in $(RUNS); do \
	  pair=$$(echo $$run | tr / :); res=$(LOGS)/$$(echo $$run | tr / .).res; \
	  if grep -qx "PASS $$pair" $$res 2>/dev/null; then pass=$$((pass + 1)); continue; fi; \
	  fail=$$((fail + 1)); \
	  case " $(KNOWN_FAIL) " in *" $$pair "*) known="$$known $$pair";; *) bad="$$bad $$pair";; esac; \
	done; \
	for run in verilator/engine_exhaustive verilator/top_perf; do \
	  grep -hE '^(CLOCKS|PERF) ' $(LOGS)/$$(echo $$run | tr / .).log 2>/dev/null \
	    || echo "no figures from $$run"; \
	done; \
	[ -z "$$bad" ] || echo "failing:$$bad"; \
	[ -z "$$known" ] || echo "known issues failing:$$known"; \
	for pair in $(KNOWN_FAIL); do \
	  case " $$known " in *" $$pair "*) ;; *) echo "known issue not failing now: $$pair";; esac; \
	done; \
	echo "$$pass passed, $$fail failed"; [ -z "$$bad" ]

perf: run/verilator/engine_exhaustive run/verilator/top_perf
	@for test in engine_exhaustive top_perf; do \
	  log=$(LOGS)/verilator.$$test; \
	  grep -qx "PASS verilator:$$test" $$log.res || { echo "perf: $$test failed"; exit 1; }; \
	  grep -E '^(CLOCKS|PERF)' $$log.log || { echo "perf: $$test printed no figures"; exit 1; }; \
	done

# Code and functional coverage, Verilator only: each testbench built with --coverage-line and
# --coverage-user, with its bound checkers, fc_cover and the exclusions of
# rtl/coverage_waivers.vlt; every test of the test list on its default seed (SEED is not passed),
# top_xinit in its random-initial-state build on XSEED; then tests/coverage_report.sh over the
# data of the passing runs. Verilator 5.052 files each decision arm once, as a line or a branch
# point: "line" counts procedural blocks, case items and the arms of an if that is followed by an
# else if or ends such a chain with an explicit else; "branch" counts the then and else arms
# (implicit else included) of every other if and both arms of every ?:. Continuous assignments
# without ?: have no points; toggle and expression coverage are not collected.
COV_RUNS  := $(addprefix coverage/,$(TESTS)) \
    $(foreach tb,$(TBS),$(addprefix coverage-xinit/,$(XTESTS_$(tb))))
COV_BUILT := $(foreach tb,$(TBS),$(B)/coverage/$(tb)/built) \
    $(foreach tb,$(TBS),$(if $(XTESTS_$(tb)),$(B)/coverage-xinit/$(tb)/built))
COV_FLAGS := --coverage-line --coverage-user
COV_FILES  = rtl/coverage_waivers.vlt $(VL_FILES) $(T)/fc_cover.sv $(T)/fc_cover_bind.sv
COV_DAT    = $(B)/coverage-data/$(subst /,.,$(1)).dat
RUNCOV_coverage       = $(B)/coverage/$(2)/V$(2) +test=$(1)
RUNCOV_coverage-xinit = $(B)/coverage-xinit/$(2)/V$(2) +test=$(1) \
    +verilator+rand+reset+2 +verilator+seed+$(XSEED)

.PHONY: $(addprefix cov-run/,$(COV_RUNS))
$(B)/coverage/%/built: $(SOURCES) rtl/coverage_waivers.vlt
	$(call compile,coverage,$(VERILATE) $(COV_FLAGS) --top-module $* -Mdir $(@D) $(COV_FILES))
$(B)/coverage-xinit/%/built: $(SOURCES) rtl/coverage_waivers.vlt
	$(call compile,coverage-xinit,$(VERILATE) $(COV_FLAGS) --x-initial unique --x-assign unique \
	    --top-module $* -Mdir $(@D) $(COV_FILES))

# Runs wait for all coverage builds; each starts from no data file, so none is stale.
$(addprefix cov-run/,$(COV_RUNS)): cov-run/%: $(COV_BUILT)
	@mkdir -p $(B)/coverage-data; rm -f $(call COV_DAT,$*)
	@tests/run_test.sh $(LOGS)/$(*D).$(*F) $(*F) $(B)/$(*D)/$(call tb_of,$(*F))/built \
	    $(call RUNCOV_$(*D),$(*F),$(call tb_of,$(*F))) +verilator+coverage+file+$(call COV_DAT,$*)

# Only passing runs give data; a run failing outside KNOWN_FAIL fails the target, after the report.
coverage: $(addprefix cov-run/,$(COV_RUNS))
	$(call need,verilator_coverage)
	@bad=; dats=; \
	for run in $(COV_RUNS); do \
	  pair=$$(echo $$run | tr / :); test=$${run#*/}; \
	  if grep -qx "PASS $$pair" $(LOGS)/$$(echo $$run | tr / .).res 2>/dev/null; then \
	    dats="$$dats $(B)/coverage-data/$$(echo $$run | tr / .).dat"; continue; fi; \
	  case " $(KNOWN_FAIL) " in \
	    *" verilator:$$test "*|*" verilator-xinit:$$test "*) echo "known issue, data left out: $$pair";; \
	    *) bad="$$bad $$pair";; esac; \
	done; \
	[ -z "$$bad" ] || echo "coverage: FAIL failing runs:$$bad"; \
	tests/coverage_report.sh $(B)/coverage-report $$dats && [ -z "$$bad" ]

# Each .sby has a prove task (abc pdr, unbounded) and a cover task (smtbmc). A task passes
# only with sby's PASS status; a failure, an undecided or timed-out task, a missing status
# or a .sby without tasks fails the target. A bmc task would pass only as bounded, and say so.
FORMAL_SBY := $(wildcard formal/compressor/*.sby)
formal:
	$(call need,sby yosys yosys-abc yices-smt2)
	@test -n "$(FORMAL_SBY)" || { echo "formal: no .sby files found"; exit 1; }
	@mkdir -p $(B)/formal $(LOGS)
	@bad=; for sby in $(FORMAL_SBY); do \
	  name=$$(basename $$sby .sby); start=$$(date +%s); \
	  tasks=$$(sby --dumptasks $$sby); \
	  [ -n "$$tasks" ] || { echo "$$name: no tasks"; bad="$$bad $$name"; continue; }; \
	  sby -f -j 2 --prefix $(B)/formal/$$name $$sby >$(LOGS)/formal.$$name.log 2>&1; \
	  for task in $$tasks; do \
	    dir=$(B)/formal/$${name}_$$task; status=; \
	    [ -f $$dir/status ] && read -r status rest <$$dir/status; \
	    mode=$$(awk '$$1 == "mode" {print $$2}' $$dir/config.sby 2>/dev/null); \
	    depth=$$(awk '$$1 == "depth" {print $$2}' $$dir/config.sby 2>/dev/null); \
	    case "$$mode:$$status" in \
	      prove:PASS) what="proved (unbounded)";; \
	      bmc:PASS)   what="BOUNDED ONLY: no failure within depth $${depth:-20}, not a proof";; \
	      cover:PASS) what="every cover point reached within depth $${depth:-20}";; \
	      *)          what="FAILED: $${status:-no status} (see $(LOGS)/formal.$$name.log)"; \
	                  bad="$$bad $$name:$$task";; \
	    esac; \
	    printf '%-34s %s\n' "$$name:$$task" "$$what"; \
	  done; \
	  echo "$$name: $$(($$(date +%s) - start)) s"; \
	done; \
	[ -z "$$bad" ] || { echo "formal: failing:$$bad"; exit 1; }; \
	echo "formal: every task passed"

# No latch, combinational loop, undriven or multiply driven net, or register initial value.
ELAB_SCRIPT := read_slang -f $(FLIST); hierarchy -check -top $(TOP); proc; flatten; \
    select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr t:$$_DLATCH_* t:$$_SR_*; \
    scc -select; select -assert-none %; select -clear; check -assert; \
    select -assert-none a:init; opt; tee -q -o $(B)/elab.stat stat
elab:
	$(call need,yosys)
	@mkdir -p $(LOGS)
	yosys -q -l $(LOGS)/elab.log -p '$(ELAB_SCRIPT)'
	@echo "elab: no latch, loop, undriven or multiply driven net, or initial value in $(TOP)"
	@grep -E '^ +[0-9]+ +cells$$' $(B)/elab.stat

# Mutation campaign: the deliberate faults of tests/mutants/mutants.tsv, each applied to a copy of
# rtl/ under $(B)/mutants and run against its killing test (or proved equivalent with eqy).
# The named tests finish in seconds, so a shorter wall-clock limit keeps a hung mutant cheap.
mutants:
	$(call need,iverilog vvp eqy sby yosys yices-smt2)
	RUN_TIMEOUT=120 B=$(B) tests/mutants/run_mutants.sh

# Release flow, not run by CI; the flow writes relative folders, so it runs inside build/pnr.
# build/pnr is emptied first: the flow's own dependencies miss a change to an included file
# (fc_defs.vh) or to config.mk, and a kept folder could pass an older layout.
# Then the sign-off check, flow/compressor/signoff.tcl, in the flow's environment (its "run"
# target): setup and hold slack at the slow and fast corners, unrouted nets, router DRC; then
# make gls on the netlist just synthesized. Every step runs; any failure fails the target.
# The figures are printed at the end; logs in build/logs/pnr.*.log and build/pnr/logs/.
NUM_CORES ?= 4
PNR         := $(B)/pnr
PNR_FLOW     = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/compressor/config.mk \
    NUM_CORES=$(NUM_CORES)
PNR_RESULTS := $(PNR)/results/ihp-sg13g2/$(TOP)/base
PNR_REPORTS := $(PNR)/reports/ihp-sg13g2/$(TOP)/base

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "pnr: PDK_ROOT is not set"; exit 1; }
	$(call need,openroad yosys iverilog vvp)
	rm -rf $(PNR) $(GLS)
	@mkdir -p $(PNR) $(LOGS)
	cd $(PNR) && $(PNR_FLOW)
	@echo "pnr: sign-off check, flow/compressor/signoff.tcl (log $(LOGS)/pnr.signoff.log)"
	@status=0; \
	(cd $(PNR) && $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/flow/compressor/signoff.tcl \
	    RUN_LOG_NAME_STEM=7_signoff) >$(LOGS)/pnr.signoff.log 2>&1 || status=1; \
	grep -qx 'SIGNOFF: PASS' $(LOGS)/pnr.signoff.log || status=1; \
	$(MAKE) --no-print-directory $(addprefix -f ,$(MAKEFILE_LIST)) gls || status=1; \
	echo "pnr figures (make pnr, IHP SG13G2):"; \
	cells=$$(sed -n -E 's/^ *([0-9]+) +[0-9.E+-]+ +cells$$/\1/p' $(PNR_REPORTS)/synth_stat.txt); \
	if [ "$$(echo "$$cells" | grep -c .)" -eq 1 ]; then echo "  synthesized cells $$cells"; \
	else echo "  FAIL: no cell count in $(PNR_REPORTS)/synth_stat.txt"; status=1; fi; \
	grep '^SIGNOFF: ' $(LOGS)/pnr.signoff.log | sed 's/^/  /' || \
	    echo "  FAIL: the sign-off check printed no figures"; \
	for test in $(GLS_TESTS); do \
	  cat $(LOGS)/gls.$$test.res 2>/dev/null || echo "FAIL gls:$$test no result"; \
	done | sed 's/^/  /'; \
	if [ $$status -eq 0 ]; then echo "pnr: PASS"; else echo "pnr: FAIL"; exit 1; fi

# Gate-level tests of the netlist that make pnr synthesized, in Icarus with the kit's standard-cell
# models and -gno-specify (zero delay), every flop starting at X. The netlist is the flow's
# synthesis output, 1_2_yosys.v (this flow writes no 1_synth.v): the one the requirement names,
# and the logic that placement and routing start from. GLS_NETLIST=<file> runs another, such as
# the final 6_final.v (with the clock tree, resizing and hold buffers).
# Tests: top_corners, top_jobs and top_reset of tb_fast_compressor (the scoreboard against the
# reference model), and gls_reset of tb_gls_reset (every output known after reset from X).
GLS         := $(B)/gls
GLS_NETLIST ?= $(PNR_RESULTS)/1_2_yosys.v
GLS_CELLS    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_TESTS   := top_corners top_jobs top_reset gls_reset
GLS_RUNS    := $(addprefix run-gls/,$(GLS_TESTS))
gls_tb       = $(if $(filter gls_reset,$(1)),tb_gls_reset,tb_fast_compressor)
GLS_FILES_tb_fast_compressor = $(PKG) $(FILES_tb_fast_compressor)
GLS_FILES_tb_gls_reset       = $(T)/tb_gls_reset.sv
# Icarus reads the cells' specify blocks before -gno-specify drops them, and prints this line for
# each of their ifnone edge paths; any other line of the compile output fails the build.
GLS_CELL_NOTE = ^$(GLS_CELLS)/sg13g2_stdcell\.v:[0-9]+: sorry: ifnone with an edge-sensitive path is not supported\.$$

.PHONY: gls gls-netlist $(GLS_RUNS)
gls-netlist: ;
# The flattened netlist has lost the parameter ADDR_W that the testbenches set. The copy in
# build/gls declares it again, at the width of the netlist's own rd_addr port; no logic changes.
# A testbench that sets another width meets a port width mismatch, which Icarus reports and the
# build check refuses. The copy is made again on every call (from whichever GLS_NETLIST is
# named) and replaced only when it differs, so the builds follow the netlist's content.
$(GLS)/netlist.v: gls-netlist
	@[ -f $(GLS_NETLIST) ] || { echo "gls: $(GLS_NETLIST) not found; run make pnr first"; exit 1; }
	@mkdir -p $(@D); rm -f $@.tmp
	@msb=$$(sed -n -E 's/^ *output +\[([0-9]+):0\] +rd_addr;$$/\1/p' $(GLS_NETLIST)); \
	[ "$$(echo "$$msb" | grep -c .)" -eq 1 ] || \
	    { echo "gls: no rd_addr port in $(GLS_NETLIST)"; exit 1; }; \
	sed -E '/^module $(TOP) *\(/,/\);$$/ s/\);$$/);\n  parameter integer ADDR_W = '$$((msb + 1))';/' \
	    $(GLS_NETLIST) >$@.tmp; \
	[ "$$(grep -c '^  parameter integer ADDR_W = ' $@.tmp)" -eq 1 ] || \
	    { echo "gls: could not declare ADDR_W in $(GLS_NETLIST)"; rm -f $@.tmp; exit 1; }; \
	if cmp -s $@.tmp $@; then rm -f $@.tmp; else mv $@.tmp $@; fi; \
	echo "gls: $(GLS_NETLIST) with ADDR_W = $$((msb + 1))"

$(GLS)/%/built: $(GLS)/netlist.v $(SOURCES)
	@mkdir -p $(@D) $(LOGS); rm -f $@; echo "build gls $*"; log=$(LOGS)/build.gls.$*.log; \
	if [ ! -f $(GLS_CELLS)/sg13g2_stdcell.v ] || [ ! -f $(GLS_CELLS)/sg13g2_udp.v ]; then \
	  echo "BUILD FAILED gls $*: no cell models in $(GLS_CELLS)"; \
	elif iverilog -g2012 -gno-specify $(INCS) -s $* -o $(@D)/$*.vvp \
	    $(GLS_CELLS)/sg13g2_udp.v $(GLS_CELLS)/sg13g2_stdcell.v $(GLS)/netlist.v \
	    $(GLS_FILES_$*) >$$log 2>&1 && ! grep -v -E '$(GLS_CELL_NOTE)' $$log | grep -q .; then \
	  touch $@; \
	else echo "BUILD FAILED gls $*: see $$log"; fi

$(GLS_RUNS): run-gls/%: $(GLS)/$$(call gls_tb,$$*)/built
	@tests/run_test.sh $(LOGS)/gls.$* $* $< \
	    vvp -n $(GLS)/$(call gls_tb,$*)/$(call gls_tb,$*).vvp +test=$* $(SEEDARG)

# The closing line counts the runs; only failures outside KNOWN_FAIL (as gls:<test>) fail it.
gls: $(GLS_RUNS)
	@pass=0; fail=0; known=; bad=; \
	for test in $(GLS_TESTS); do \
	  if grep -qx "PASS gls:$$test" $(LOGS)/gls.$$test.res 2>/dev/null; then \
	    pass=$$((pass + 1)); continue; fi; \
	  fail=$$((fail + 1)); \
	  case " $(KNOWN_FAIL) " in *" gls:$$test "*) known="$$known gls:$$test";; \
	    *) bad="$$bad gls:$$test";; esac; \
	done; \
	[ -z "$$bad" ] || echo "gls failing:$$bad"; \
	[ -z "$$known" ] || echo "gls known issues failing:$$known"; \
	echo "gls: $$pass passed, $$fail failed, netlist $(GLS_NETLIST)"; [ -z "$$bad" ]

clean:
	rm -rf $(B)
