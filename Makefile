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
TBS := tb_fast_compressor tb_fc_engine tb_fc_state_counter
FILES_tb_fc_state_counter := $(T)/tb_fc_state_counter.sv
FILES_tb_fc_engine        := $(T)/tb_fc_engine.sv
FILES_tb_fast_compressor  := $(T)/fc_mem_model.sv $(T)/fc_sink_model.sv \
    $(wildcard $(T)/fc_scoreboard.sv) $(T)/tb_fast_compressor.sv
UNIT_CHECKERS := $(T)/fc_counter_checker.sv $(T)/fc_engine_checker.sv $(T)/fc_unit_bind.sv
CHECKERS_tb_fc_state_counter := $(UNIT_CHECKERS)
CHECKERS_tb_fc_engine        := $(UNIT_CHECKERS)
CHECKERS_tb_fast_compressor  := $(UNIT_CHECKERS) $(T)/fc_port_checker.sv $(T)/fc_top_bind.sv \
    $(T)/fc_fetch_checker.sv $(T)/fc_store_checker.sv $(T)/fc_job_ctrl_checker.sv \
    $(T)/fc_ctrl_bind.sv
TESTS_tb_fc_state_counter := counter_sequences
TESTS_tb_fc_engine        := engine_exhaustive engine_backpressure engine_reset
TESTS_tb_fast_compressor  := top_exhaustive top_corners top_jobs top_random top_reset top_perf
XTESTS_tb_fast_compressor := top_xinit

# Runs as sim/test: each test in Icarus and Verilator, the XTESTS in the random-initial-state
# Verilator build. Icarus runs, the longest, come first so that make -j starts them first.
TESTS := $(foreach tb,$(TBS),$(TESTS_$(tb)))
RUNS  := $(addprefix icarus/,$(TESTS)) $(addprefix verilator/,$(TESTS)) \
    $(foreach tb,$(TBS),$(addprefix verilator-xinit/,$(XTESTS_$(tb))))
tb_of = $(firstword $(foreach tb,$(TBS),$(if $(filter $(1),$(TESTS_$(tb)) $(XTESTS_$(tb))),$(tb))))

SOURCES  := $(wildcard rtl/*/*.v rtl/*/*.vh $(FLIST) $(T)/*.sv $(T)/*.svh)
FMT      := $(wildcard rtl/*/*.v rtl/*/*.vh tests/*/*.sv tests/*/*.svh tests/*/*.v formal/*/*.sv)
VERILATE := verilator --binary --timing --assert -j 0 $(INCS)
SEEDARG   = $(if $(SEED),+seed=$(SEED))
RUN_verilator       = $(B)/verilator/$(2)/V$(2) +test=$(1) $(SEEDARG)
RUN_verilator-xinit = $(B)/verilator-xinit/$(2)/V$(2) +test=$(1) $(SEEDARG) \
    +verilator+rand+reset+2 +verilator+seed+$(XSEED)
RUN_icarus          = vvp -n $(B)/icarus/$(2)/$(2).vvp +test=$(1) $(SEEDARG)

# Fails with a clear message when a tool is not on PATH.
need = @for tool in $(1); do \
    command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done
# Compiles; the stamp 'built' marks success. A build error is recorded, and its runs fail.
compile = @mkdir -p $(@D) $(LOGS); rm -f $@; echo "build $(1) $*"; \
    if $(2) >$(LOGS)/build.$(1).$*.log 2>&1; then touch $@; \
    else echo "BUILD FAILED $(1) $*: see $(LOGS)/build.$(1).$*.log"; fi

export TMPDIR ?= /tmp

.PHONY: help lint test perf elab coverage formal mutants pnr clean $(addprefix run/,$(RUNS))
help:
	@echo "make lint test elab   CI: lint, every simulation run, Yosys elaboration checks"
	@echo "make perf             clocks per word (engine) and per job (top level), Verilator"
	@echo "make coverage         line and branch coverage of rtl/ and the cover points, Verilator"
	@echo "make formal           SymbiYosys proofs and cover points, formal/compressor/*.sby"
	@echo "make mutants          30 deliberate RTL faults against their killing tests (eqy for equivalents)"
	@echo "make pnr              release flow to routed layout (needs FLOW_HOME)"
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
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(B)/pnr
	cd $(B)/pnr && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/compressor/config.mk

clean:
	rm -rf $(B)
