# Makefile: lint, elab, test, perf, coverage, formal, mutants, pnr and gls of every word-pack block.
# Each block registers its files and tests in tests/<block>/tests.mk (format: tests/compressor/
# tests.mk); BLOCK=<name> selects one. Run from the repository root; products go to build/.

B     := build
LOGS  := $(B)/logs

# Wall-clock limit of one simulation run, in seconds, behind each testbench's cycle watchdog.
export RUN_TIMEOUT ?= 600
# Seed of the random-initial-state builds; +seed=<n> is passed only when SEED is set.
XSEED ?= 1
SEED  ?=
# Known issues: sim:test pairs that still run and are reported but do not fail the exit code.
KNOWN_FAIL :=
# Parallel jobs of each Verilator build (0: one per core); CI lowers it, as builds run side by side.
VL_JOBS ?= 0

export TMPDIR ?= /tmp
.SECONDEXPANSION:

# ---------------------------------------------------------------- registration
BLOCKS :=
include $(sort $(wildcard tests/*/tests.mk))

ifneq ($(words $(BLOCKS)),$(words $(sort $(BLOCKS))))
  $(error a block is registered twice: $(BLOCKS))
endif
BLOCK ?=
ifneq ($(filter-out $(BLOCKS),$(BLOCK))$(word 2,$(BLOCK)),)
  $(error BLOCK=$(BLOCK) is not a registered block; registered: $(BLOCKS))
endif
SEL     := $(or $(BLOCK),$(BLOCKS))
ALL_TBS := $(foreach b,$(BLOCKS),$(TBS_$(b)))
tbs_of   = $(foreach b,$(1),$(TBS_$(b)))
tb_tests = $(TESTS_$(1)) $(XTESTS_$(1)) $(foreach v,$(VARIANTS_$(1)),$(VTESTS_$(1)_$(v)))
# BLOCK_OF_<tb> and TB_OF_<test>; a testbench or test name used twice stops make here.
$(foreach b,$(BLOCKS),$(foreach tb,$(TBS_$(b)), \
  $(if $(BLOCK_OF_$(tb)),$(error testbench $(tb) is registered twice)) \
  $(if $(filter xinit,$(VARIANTS_$(tb))),$(error $(tb): variant name xinit is taken)) \
  $(eval BLOCK_OF_$(tb) := $(b)) \
  $(foreach t,$(sort $(call tb_tests,$(tb))), \
    $(if $(TB_OF_$(t)),$(error test $(t) is registered twice)) \
    $(eval TB_OF_$(t) := $(tb)))))

# A file list's words: +incdir+ lines and sources, comments dropped; a line "-f <list>" names
# another block's list, whose words come in its place (recursively). A missing list stays "-f
# <list>", so that its builds fail. Files named twice (shared rtl/common files) are kept once.
uniq       = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))
flist_words = $(if $(wildcard $(1)),$(foreach w,$(shell sed -e 's://.*$$::' -e 's:\#.*$$::' \
    -e 's:^[[:space:]]*-f[[:space:]][[:space:]]*:-f\::' $(1)),$(if $(filter -f:%,$(w)), \
    $(call flist_words,$(patsubst -f:%,%,$(w))),$(w))),-f $(1))
rtl_args   = $(patsubst +incdir+%,-I%,$(call uniq,$(foreach f,$(1), \
    $(if $(filter %.f,$(f)),$(call flist_words,$(f)),$(f)))))
$(foreach tb,$(ALL_TBS), \
  $(eval RTLARGS_$(tb) := $(call rtl_args,$(or $(RTL_$(tb)),$(FLIST_$(BLOCK_OF_$(tb)))))) \
  $(eval INCS_$(tb) := $(call uniq,-Irtl/$(BLOCK_OF_$(tb)) -Itests/$(BLOCK_OF_$(tb)) -Irtl/common \
      $(patsubst %/,-I%,$(dir $(PKG_$(tb)))))))

# Runs as <sim>/<test>: Icarus runs (the longest) first, so that make -j starts them first.
runs_of = $(foreach tb,$(1),$(addprefix icarus/,$(TESTS_$(tb)))) \
    $(foreach tb,$(1),$(addprefix verilator/,$(TESTS_$(tb)))) \
    $(foreach tb,$(1),$(addprefix verilator-xinit/,$(XTESTS_$(tb)))) \
    $(foreach tb,$(1),$(foreach v,$(VARIANTS_$(tb)), \
      $(addprefix verilator-$(v)/,$(VTESTS_$(tb)_$(v)))))
RUNS     := $(call runs_of,$(call tbs_of,$(SEL)))
ALL_RUNS := $(call runs_of,$(ALL_TBS))

# Blocks of the selection that have what each target needs; the others are named as not run.
has_top   = $(foreach b,$(SEL),$(if $(TOP_$(b)),$(b)))
LINT_BLOCKS := $(call has_top)
NO_TOP      := $(filter-out $(LINT_BLOCKS),$(SEL))
ELAB_BLOCKS := $(call has_top)
cov_runs     = $(foreach tb,$(TBS_$(1)),$(addprefix verilator/,$(TESTS_$(tb))) \
    $(addprefix verilator-xinit/,$(XTESTS_$(tb))))
COV_BLOCKS  := $(foreach b,$(SEL),$(if $(FLIST_$(b)),$(if $(call cov_runs,$(b)),$(b))))
FORMAL_SBY  := $(foreach b,$(SEL),$(sort $(wildcard formal/$(b)/*.sby)))
FORMAL_JOBS := $(patsubst formal/%.sby,formal-run/%,$(FORMAL_SBY))
MUT_BLOCKS  := $(foreach b,$(SEL),$(if $(MUTANTS_$(b)),$(b)))
PERF_RUNS   := $(foreach b,$(SEL),$(PERF_$(b)))
PNR_BLOCKS  := $(foreach b,$(call has_top),$(if $(wildcard flow/$(b)/config.mk),$(b)))
GLS_BLOCKS  := $(foreach b,$(SEL),$(if $(GLS_TESTS_$(b)),$(b)))
# not_run TARGET,BLOCKS_RUN,REASON: names the selected blocks that the target does not run.
not_run = @$(if $(strip $(2)),$(if $(filter-out $(2),$(SEL)),echo "$(1): not run for \
    $(filter-out $(2),$(SEL)) ($(3))",:),echo "$(1): nothing to run for $(SEL) ($(3))")

# ---------------------------------------------------------------- common rules
# Mutant tables and eqy configurations (tests/mutants/, tests/<block>/mutants/) build nothing.
SOURCES := $(shell find rtl/ tests/ -type f ! -path 'tests/mutants/*' ! -path 'tests/*/mutants/*' \
    ! -name '*.sh' 2>/dev/null)
FMT_DIRS := $(strip $(if $(BLOCK),$(wildcard rtl/$(BLOCK)/ tests/$(BLOCK)/ formal/$(BLOCK)/), \
    rtl/ tests/ formal/))
FMT     := $(sort $(shell find $(FMT_DIRS) -type f \
    \( -name '*.v' -o -name '*.vh' -o -name '*.sv' -o -name '*.svh' \) 2>/dev/null))
SEEDARG  = $(if $(SEED),+seed=$(SEED))

# Fails with a clear message when a tool is not on PATH.
need = @for tool in $(1); do \
    command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done
# compile LABEL,TB,COMMAND: the stamp 'built' marks success; a build error is recorded and the
# build's runs fail.
compile = @mkdir -p $(@D) $(LOGS); rm -f $@; echo "build $(1) $(2)"; \
    if $(3) >$(LOGS)/build.$(1).$(2).log 2>&1; then touch $@; \
    else echo "BUILD FAILED $(1) $(2): see $(LOGS)/build.$(1).$(2).log"; fi

.PHONY: help ci lint lint-format lint-mutants elab test perf coverage formal mutants pnr gls gls-netlist clean \
    $(addprefix run/,$(ALL_RUNS)) $(addprefix lint/,$(BLOCKS)) $(addprefix elab/,$(BLOCKS)) \
    $(addprefix coverage/,$(BLOCKS)) $(addprefix pnr/,$(BLOCKS)) $(addprefix gls/,$(BLOCKS)) \
    $(FORMAL_JOBS)
help:
	@echo "make ci                lint elab formal mutants coverage and every run, then test (CI)"
	@echo "make lint test elab    Verilator and slang lint, Verible format; every run; Yosys checks"
	@echo "make perf              the clocks and throughput figures of each block's PERF runs"
	@echo "make coverage          line, branch and cover-point coverage over the Verilator runs"
	@echo "make formal            SymbiYosys proofs and cover tasks, formal/<block>/*.sby"
	@echo "make mutants           each block's deliberate RTL faults against their killing tests"
	@echo "make pnr               release flow, sign-off check and gls (FLOW_HOME, PDK_ROOT)"
	@echo "make gls               gate-level tests of the synthesized netlists (after make pnr)"
	@echo "make clean             remove $(B)/"
	@echo "blocks: $(BLOCKS); BLOCK=<name> selects one"
	@echo "variables: SEED=<n> overrides every test's default seed; XSEED=<n> ($(XSEED))"

# CI: every check side by side under make -j; the test summary waits for all of them, so that
# its closing line comes last. With -k a failing check still lets every run finish.
ci: $(addprefix run/,$(RUNS)) formal mutants coverage lint elab .WAIT test

# ---------------------------------------------------------------- lint
lint: lint-format lint-mutants $(addprefix lint/,$(LINT_BLOCKS))
	@$(if $(NO_TOP),echo "lint: Verilator and slang not run for $(NO_TOP) (no top module)")
	@echo "lint: clean"

lint-format:
	$(call need,verible-verilog-format)
	@test -n "$(FMT)" || { echo "lint: no source files found"; exit 1; }
	@echo "verible-verilog-format --verify: $(words $(FMT)) files under $(FMT_DIRS)"
	@verible-verilog-format --flagfile=.verible-format --verify --inplace $(FMT)

# Every mutant row's old text still on its line, so an RTL edit that moves a line fails here.
lint-mutants:
	@tests/mutants/run_mutants.sh --check $(foreach b,$(BLOCKS),$(MUTANTS_$(b)) $(MUTANTS_HANDMADE_$(b)))

# The shared waivers, then the block's own (WAIVERS_<block>), each waiver with its reason.
# LINT_PARAMS_<block> (name:-GP=V[,-GP=V...] sets) lints the top again at each parameter set with
# both tools; Verilator refuses a parameter the top does not have (slang would ignore it).
lint_vlt = rtl/lint_waivers.vlt $(WAIVERS_$(1))
$(addprefix lint/,$(BLOCKS)): lint/%:
	$(call need,verilator slang)
	verilator --lint-only -Wall -Irtl/$* -Irtl/common $(call lint_vlt,$*) -f $(FLIST_$*) \
	    --top-module $(TOP_$*)
	slang -q -Wextra -Werror -f $(FLIST_$*) --top $(TOP_$*)
	@for set in $(LINT_PARAMS_$*); do \
	  params=$$(echo "$${set#*:}" | tr , ' '); \
	  echo "$* at $${set%%:*} ($$params):"; \
	  echo "verilator --lint-only -Wall ... --top-module $(TOP_$*) $$params"; \
	  verilator --lint-only -Wall -Irtl/$* -Irtl/common $(call lint_vlt,$*) -f $(FLIST_$*) \
	      --top-module $(TOP_$*) $$params || exit 1; \
	  echo "slang -q -Wextra -Werror ... --top $(TOP_$*) $$params"; \
	  slang -q -Wextra -Werror -f $(FLIST_$*) --top $(TOP_$*) $$params || exit 1; \
	done
	@for defs in $(DEFS_$*); do \
	  echo "$$defs on its own, outside any module:"; \
	  echo "verilator --lint-only -Wall $(call lint_vlt,$*) $$defs"; \
	  verilator --lint-only -Wall $(call lint_vlt,$*) $$defs || exit 1; \
	  echo "slang -q -Wextra -Werror -Wno-missing-top $$defs"; \
	  slang -q -Wextra -Werror -Wno-missing-top $$defs || exit 1; \
	done

# ---------------------------------------------------------------- simulation builds
# Verilator builds carry the bound checkers and the block's cover points, and collect line and
# branch coverage (make coverage reads the data of these runs); Icarus builds leave them out.
VERILATE = verilator --binary --timing --assert -j $(VL_JOBS) --coverage-line --coverage-user
vl_args  = $(INCS_$(1)) --top-module $(1) rtl/coverage_waivers.vlt $(RTLARGS_$(1)) \
    $(PKG_$(1)) $(CHECKERS_$(1)) $(FILES_$(1)) $(COVER_$(BLOCK_OF_$(1)))
$(B)/verilator/%/built: $(SOURCES)
	$(call compile,verilator,$*,$(VERILATE) -Mdir $(@D) $(call vl_args,$*))
$(B)/verilator-xinit/%/built: $(SOURCES)
	$(call compile,verilator-xinit,$*,$(VERILATE) --x-initial unique --x-assign unique \
	    -Mdir $(@D) $(call vl_args,$*))
# Variants: the stem is <variant>/<tb>.
$(B)/verilator-%/built: $(SOURCES)
	$(call compile,verilator-$(*D),$(*F),$(VERILATE) $(VPARAMS_$(*F)_$(*D)) -Mdir $(@D) \
	    $(call vl_args,$(*F)))
$(B)/icarus/%/built: $(SOURCES)
	$(call compile,icarus,$*,iverilog -g2012 $(INCS_$*) -s $* -o $(@D)/$*.vvp \
	    $(RTLARGS_$*) $(PKG_$*) $(FILES_$*))

# Each Verilator run writes its own coverage data file, removed first so that none is stale.
COV_DAT  = $(B)/coverage-data/$(subst /,.,$(1)).dat
run_args = $(if $(filter icarus,$(1)),vvp -n $(B)/icarus/$(3)/$(3).vvp +test=$(2) $(SEEDARG), \
    $(B)/$(1)/$(3)/V$(3) +test=$(2) $(SEEDARG) \
    $(if $(filter verilator-xinit,$(1)),+verilator+rand+reset+2 +verilator+seed+$(XSEED)) \
    +verilator+coverage+file+$(call COV_DAT,$(1)/$(2)))
$(addprefix run/,$(ALL_RUNS)): run/%: $(B)/$$(*D)/$$(TB_OF_$$(*F))/built
	@$(if $(filter icarus,$(*D)),,mkdir -p $(B)/coverage-data; rm -f $(call COV_DAT,$*);) \
	tests/run_test.sh $(LOGS)/$(*D).$(*F) $(*F) $< $(call run_args,$(*D),$(*F),$(TB_OF_$(*F)))

# ---------------------------------------------------------------- test and perf
# Prints the figures of the PERF runs, then the closing line, which counts every run of the
# selected blocks; only failures outside KNOWN_FAIL fail the exit code.
test: $(addprefix run/,$(RUNS))
	$(call not_run,test,$(foreach b,$(SEL),$(if $(call runs_of,$(TBS_$(b))),$(b))),no tests registered)
	@pass=0; fail=0; known=; bad=; \
	for run in $(RUNS); do \
	  pair=$$(echo $$run | tr / :); res=$(LOGS)/$$(echo $$run | tr / .).res; \
	  if grep -qx "PASS $$pair" $$res 2>/dev/null; then pass=$$((pass + 1)); continue; fi; \
	  fail=$$((fail + 1)); \
	  case " $(KNOWN_FAIL) " in *" $$pair "*) known="$$known $$pair";; *) bad="$$bad $$pair";; esac; \
	done; \
	for run in $(PERF_RUNS); do \
	  grep -hE '^(CLOCKS|PERF) ' $(LOGS)/$$(echo $$run | tr / .).log 2>/dev/null \
	    || echo "no figures from $$run"; \
	done; \
	[ -z "$$bad" ] || echo "failing:$$bad"; \
	[ -z "$$known" ] || echo "known issues failing:$$known"; \
	for pair in $(KNOWN_FAIL); do \
	  case " $$known " in *" $$pair "*) ;; *) echo "known issue not failing now: $$pair";; esac; \
	done; \
	echo "$$pass passed, $$fail failed"; [ -z "$$bad" ]

perf: $(addprefix run/,$(PERF_RUNS))
	$(call not_run,perf,$(foreach b,$(SEL),$(if $(PERF_$(b)),$(b))),no PERF_ runs registered)
	@for run in $(PERF_RUNS); do \
	  pair=$$(echo $$run | tr / :); log=$(LOGS)/$$(echo $$run | tr / .); \
	  grep -qx "PASS $$pair" $$log.res || { echo "perf: $$pair failed"; exit 1; }; \
	  grep -E '^(CLOCKS|PERF)' $$log.log || { echo "perf: $$pair printed no figures"; exit 1; }; \
	done

# ---------------------------------------------------------------- coverage
# Per block, over the data of its Verilator runs (verilator/ and verilator-xinit/, the runs of
# make test, on the seeds make test used): tests/coverage_report.sh with the block's file list
# (flattened into $(B)/coverage-report/<block>/flist.f, nested lists in place), its cover-point
# file and the exclusions of rtl/coverage_waivers.vlt. Variant runs are not counted. Verilator
# 5.052 files each decision arm once, as a line or a branch point: "line" counts procedural
# blocks, case items and the arms of an if that is followed by an else if or ends such a chain
# with an explicit else; "branch" counts the then and else arms (implicit else included) of every
# other if and both arms of every ?:. Continuous assignments without ?: have no points; toggle
# and expression coverage are not collected.
coverage: $(addprefix coverage/,$(COV_BLOCKS))
	$(call not_run,coverage,$(COV_BLOCKS),no file list or no Verilator runs)
	@$(if $(COV_BLOCKS),echo "coverage: PASS for $(strip $(COV_BLOCKS))")

# Only passing runs give data; a run failing outside KNOWN_FAIL fails the target, after the report.
$(addprefix coverage/,$(BLOCKS)): coverage/%: $$(addprefix run/,$$(call cov_runs,$$*))
	$(call need,verilator_coverage)
	@echo "coverage of $*:"; bad=; dats=; \
	for run in $(call cov_runs,$*); do \
	  pair=$$(echo $$run | tr / :); \
	  if grep -qx "PASS $$pair" $(LOGS)/$$(echo $$run | tr / .).res 2>/dev/null; then \
	    dats="$$dats $(B)/coverage-data/$$(echo $$run | tr / .).dat"; continue; fi; \
	  case " $(KNOWN_FAIL) " in \
	    *" $$pair "*) echo "known issue, data left out: $$pair";; \
	    *) bad="$$bad $$pair";; esac; \
	done; \
	[ -z "$$bad" ] || echo "coverage: FAIL failing runs:$$bad"; \
	mkdir -p $(B)/coverage-report/$*; \
	printf '%s\n' $(call rtl_args,$(FLIST_$*)) >$(B)/coverage-report/$*/flist.f; \
	tests/coverage_report.sh $(B)/coverage-report/$* $(B)/coverage-report/$*/flist.f \
	    "$(firstword $(COVER_$*))" $$dats && [ -z "$$bad" ]

# ---------------------------------------------------------------- formal
# Each .sby has a prove task (unbounded: abc pdr, or k-induction with smtbmc) and a cover task
# (smtbmc); each .sby is one job, recording its verdict. A task passes only with sby's PASS
# status; a failure, an undecided or timed-out task, a missing status or a .sby without tasks
# fails the target. A bmc task would pass only as bounded, and say so.
formal: $(FORMAL_JOBS)
	$(call not_run,formal,$(patsubst formal/%/,%,$(sort $(dir $(FORMAL_SBY)))),no formal/<block>/*.sby)
	@test -n "$(FORMAL_JOBS)" || exit 0; bad=; \
	for job in $(FORMAL_JOBS); do \
	  res=$(B)/formal/$${job#formal-run/}.res; \
	  grep -qx PASS $$res 2>/dev/null || bad="$$bad $${job#formal-run/}"; \
	done; \
	[ -z "$$bad" ] || { echo "formal: failing:$$bad"; exit 1; }; \
	echo "formal: every task passed ($(words $(FORMAL_JOBS)) harnesses)"

# Stem <block>/<name>; runs from the repository root, as the .sby files expect.
$(FORMAL_JOBS): formal-run/%:
	$(call need,sby yosys yosys-abc yices-smt2 bitwuzla)
	@mkdir -p $(B)/formal/$(*D) $(LOGS); res=$(B)/formal/$*.res; rm -f $$res; \
	sby=formal/$*.sby; name=$(*F); log=$(LOGS)/formal.$(*D).$(*F).log; start=$$(date +%s); bad=; \
	tasks=$$(sby --dumptasks $$sby); \
	if [ -z "$$tasks" ]; then echo "$$name: no tasks"; echo "FAIL no tasks" >$$res; exit 0; fi; \
	sby -f -j 2 --prefix $(B)/formal/$* $$sby >$$log 2>&1; \
	for task in $$tasks; do \
	  dir=$(B)/formal/$*_$$task; status=; \
	  [ -f $$dir/status ] && read -r status rest <$$dir/status; \
	  mode=$$(awk '$$1 == "mode" {print $$2}' $$dir/config.sby 2>/dev/null); \
	  depth=$$(awk '$$1 == "depth" {print $$2}' $$dir/config.sby 2>/dev/null); \
	  case "$$mode:$$status" in \
	    prove:PASS) what="proved (unbounded)";; \
	    bmc:PASS)   what="BOUNDED ONLY: no failure within depth $${depth:-20}, not a proof";; \
	    cover:PASS) what="every cover point reached within depth $${depth:-20}";; \
	    *)          what="FAILED: $${status:-no status} (see $$log)"; bad="$$bad $$task";; \
	  esac; \
	  printf '%-34s %s\n' "$$name:$$task" "$$what"; \
	done; \
	echo "$$name: $$(($$(date +%s) - start)) s"; \
	if [ -z "$$bad" ]; then echo PASS >$$res; else echo "FAIL$$bad" >$$res; fi

# ---------------------------------------------------------------- elab
# No latch, combinational loop, undriven or multiply driven net, or register initial value.
elab_script = read_slang -f $(FLIST_$(1)); hierarchy -check -top $(TOP_$(1)); proc; flatten; \
    select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr t:$$_DLATCH_* t:$$_SR_*; \
    scc -select; select -assert-none %; select -clear; check -assert; \
    select -assert-none a:init; opt; tee -q -o $(B)/elab/$(1).stat stat
elab: $(addprefix elab/,$(ELAB_BLOCKS))
	$(call not_run,elab,$(ELAB_BLOCKS),no top module)
$(addprefix elab/,$(BLOCKS)): elab/%:
	$(call need,yosys)
	@mkdir -p $(LOGS) $(B)/elab
	yosys -q -l $(LOGS)/elab.$*.log -p '$(call elab_script,$*)'
	@echo "elab: no latch, loop, undriven or multiply driven net, or initial value in $(TOP_$*)"
	@grep -E '^ +[0-9]+ +cells$$' $(B)/elab/$*.stat

# ---------------------------------------------------------------- mutants
# Mutation campaign: each row of a block's table (MUTANTS_<block>) is one job, applied to a copy
# of rtl/ under $(B)/mutants/<block> and run against its killing test (or proved equivalent with
# eqy); the named tests finish in seconds, so a shorter wall-clock limit keeps a hung mutant
# cheap. The summary takes the named tests' results on the unchanged RTL from this build's own
# runs of them (the runs of make test), and fails if one of them does not pass. Each table's eqy
# configurations sit in the table's own folder. MUTANTS_HANDMADE_<block>: a table of faults made
# by hand beside the drawn one (same columns), run the same way in build/mutants/<block>-handmade
# but outside the 30-row count; each row must be killed or proved equivalent, none waived.
mutant_ids   = $(shell awk -F'\t' '!/^\#/ && NF && $$1 != "id" { print $$1 }' $(1) 2>/dev/null)
mutant_tests = $(shell awk -F'\t' '!/^\#/ && NF && $$1 != "id" && $$7 !~ /^eqy:/ { print $$7 }' \
    $(1) 2>/dev/null | sort -u | tr : /)
$(foreach b,$(MUT_BLOCKS),$(eval MUTANT_IDS_$(b) := $(call mutant_ids,$(MUTANTS_$(b)))) \
  $(eval MUTANT_BASE_$(b) := $(call mutant_tests,$(MUTANTS_$(b)))))
MUTANT_JOBS := $(foreach b,$(MUT_BLOCKS),$(addprefix mutant/$(b)/,$(MUTANT_IDS_$(b))))
HM_BLOCKS   := $(foreach b,$(SEL),$(if $(MUTANTS_HANDMADE_$(b)),$(b)))
$(foreach b,$(HM_BLOCKS),$(eval HM_IDS_$(b) := $(call mutant_ids,$(MUTANTS_HANDMADE_$(b)))) \
  $(eval HM_BASE_$(b) := $(call mutant_tests,$(MUTANTS_HANDMADE_$(b)))))
HM_JOBS     := $(foreach b,$(HM_BLOCKS),$(addprefix mutant-handmade/$(b)/,$(HM_IDS_$(b))))
.PHONY: $(MUTANT_JOBS) $(HM_JOBS)
mutants: $(MUTANT_JOBS) $(HM_JOBS) $(addprefix run/,$(filter $(ALL_RUNS), \
    $(foreach b,$(MUT_BLOCKS),$(MUTANT_BASE_$(b))) $(foreach b,$(HM_BLOCKS),$(HM_BASE_$(b)))))
	$(call not_run,mutants,$(sort $(MUT_BLOCKS) $(HM_BLOCKS)),no mutant table)
	@status=0; $(foreach b,$(MUT_BLOCKS),B=$(B) tests/mutants/run_mutants.sh $(B)/mutants/$(b) \
	    $(MUTANTS_$(b)) || status=1;) \
	$(foreach b,$(HM_BLOCKS),n=0; \
	  for pair in $(subst /,:,$(HM_BASE_$(b))); do \
	    grep -qx "PASS $$pair" $(LOGS)/$$(echo $$pair | tr : .).res 2>/dev/null || \
	      { echo "baseline: $$pair does not pass on the unchanged RTL"; status=1; }; \
	  done; \
	  for id in $(HM_IDS_$(b)); do \
	    res=$(B)/mutants/$(b)-handmade/$$id.res; n=$$((n + 1)); \
	    result=$$(cut -f1 $$res 2>/dev/null); reason=$$(cut -f2- $$res 2>/dev/null); \
	    case "$$result" in (killed|equivalent) ;; (*) status=1;; esac; \
	    echo "$(b) hand-made $$id: $${result:-error}: $${reason:-no verdict}"; \
	  done; \
	  [ $$n -gt 0 ] || { echo "$(MUTANTS_HANDMADE_$(b)): no rows"; status=1; };) exit $$status
$(MUTANT_JOBS): mutant/%:
	$(call need,iverilog vvp eqy sby yosys yices-smt2)
	@RUN_TIMEOUT=120 B=$(B) tests/mutants/run_mutants.sh $(B)/mutants/$(*D) $(MUTANTS_$(*D)) $(*F)
$(HM_JOBS): mutant-handmade/%:
	$(call need,iverilog vvp eqy sby yosys yices-smt2)
	@RUN_TIMEOUT=120 B=$(B) tests/mutants/run_mutants.sh $(B)/mutants/$(*D)-handmade \
	    $(MUTANTS_HANDMADE_$(*D)) $(*F)

# ---------------------------------------------------------------- pnr
# Release flow, not run by CI, per block with flow/<block>/config.mk, in build/pnr/<block> (the
# flow writes relative folders). The folder is emptied first: the flow's own dependencies miss
# a change to an included file or to config.mk, and a kept folder could pass an older layout.
# The flow runs without this make's flags and command-line variables (make -n does not start
# it). Then the sign-off check, flow/signoff.tcl, in the flow's environment (its "run" target):
# setup and hold slack at the slow and fast corners, unrouted nets, router DRC; then make gls on
# the netlist just synthesized. Every step runs; any failure fails the target. The figures are
# printed at the end; logs in build/logs/pnr.<block>.*.log and build/pnr/<block>/logs/.
NUM_CORES ?= 4
SIGNOFF_TCL := flow/signoff.tcl
pnr_flow     = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u BLOCK make -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(CURDIR)/flow/$(1)/config.mk NUM_CORES=$(NUM_CORES)
pnr_reports  = $(B)/pnr/$(1)/reports/ihp-sg13g2/$(TOP_$(1))/base
pnr_results  = $(B)/pnr/$(1)/results/ihp-sg13g2/$(TOP_$(1))/base

pnr: $(addprefix pnr/,$(PNR_BLOCKS))
	$(call not_run,pnr,$(PNR_BLOCKS),no top module or no flow/<block>/config.mk)

$(addprefix pnr/,$(BLOCKS)): pnr/%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "pnr: PDK_ROOT is not set"; exit 1; }
	$(call need,openroad yosys iverilog vvp)
	rm -rf $(B)/pnr/$* $(B)/gls/$* $(LOGS)/pnr.$*.*
	@mkdir -p $(B)/pnr/$* $(LOGS)
	cd $(B)/pnr/$* && $(call pnr_flow,$*)
	@echo "pnr $*: sign-off check, $(SIGNOFF_TCL) (log $(LOGS)/pnr.$*.signoff.log)"
	@(cd $(B)/pnr/$* && $(call pnr_flow,$*) run RUN_SCRIPT=$(CURDIR)/$(SIGNOFF_TCL) \
	    RUN_LOG_NAME_STEM=7_signoff) >$(LOGS)/pnr.$*.signoff.log 2>&1; \
	echo $$? >$(LOGS)/pnr.$*.signoff.rc
	@$(MAKE) --no-print-directory gls/$* BLOCK=$*; echo $$? >$(LOGS)/pnr.$*.gls.rc
	@status=0; \
	[ "$$(cat $(LOGS)/pnr.$*.signoff.rc 2>/dev/null)" = 0 ] || status=1; \
	grep -qx 'SIGNOFF: PASS' $(LOGS)/pnr.$*.signoff.log || status=1; \
	[ "$$(cat $(LOGS)/pnr.$*.gls.rc 2>/dev/null)" = 0 ] || status=1; \
	echo "pnr figures of $* (make pnr, IHP SG13G2):"; \
	cells=$$(sed -n -E 's/^ *([0-9]+) +[0-9.E+-]+ +cells$$/\1/p' $(call pnr_reports,$*)/synth_stat.txt); \
	if [ "$$(echo "$$cells" | grep -c .)" -eq 1 ]; then echo "  synthesized cells $$cells"; \
	else echo "  FAIL: no cell count in $(call pnr_reports,$*)/synth_stat.txt"; status=1; fi; \
	grep '^SIGNOFF: ' $(LOGS)/pnr.$*.signoff.log | sed 's/^/  /' || \
	    { echo "  FAIL: the sign-off check printed no figures"; status=1; }; \
	for test in $(GLS_TESTS_$*); do \
	  cat $(LOGS)/gls.$$test.res 2>/dev/null || echo "FAIL gls:$$test no result"; \
	done | sed 's/^/  /'; \
	if [ $$status -eq 0 ]; then echo "pnr $*: PASS"; else echo "pnr $*: FAIL"; exit 1; fi

# ---------------------------------------------------------------- gls
# Gate-level tests of the netlist that make pnr synthesized, in Icarus with the kit's standard-cell
# models and -gno-specify (zero delay), every flop starting at X. The netlist is the flow's
# synthesis output, 1_2_yosys.v (this flow writes no 1_synth.v): the one the requirement names,
# and the logic that placement and routing start from. GLS_NETLIST=<file> (with BLOCK=<name>)
# runs another, such as the final 6_final.v (with the clock tree, resizing and hold buffers).
# Tests: GLS_TESTS_<block>, each built from its testbench's packages and files (no checkers),
# with WP_GLS defined, for a bench that must observe the netlist otherwise than the RTL.
# A block with a hard macro names the kit's Verilog model files of the macro in GLS_MODELS_<block>
# and the defines they need in GLS_DEFINES_<block> (the IHP SRAM models take -DFUNCTIONAL, their
# behavioural mode without the specify block's delayed nets); both enter only its gls builds.
# The build fails, naming them, on cell types of the netlist that no module of the kit's
# standard-cell models, of GLS_MODELS_<block> or of the netlist itself defines.
GLS_NETLIST ?=
ifneq ($(GLS_NETLIST),)
  ifneq ($(words $(GLS_BLOCKS)),1)
    $(error GLS_NETLIST=$(GLS_NETLIST) names one netlist: select its block with BLOCK=<name>)
  endif
endif
gls_netlist = $(or $(GLS_NETLIST),$(call pnr_results,$(1))/1_2_yosys.v)
GLS_CELLS    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_RUNS    := $(foreach b,$(BLOCKS),$(addprefix run-gls/,$(GLS_TESTS_$(b))))
# Icarus reads the cells' specify blocks before -gno-specify drops them, and prints this line for
# each of their ifnone edge paths; any other line of the compile output fails the build.
# The kit's SRAM models print nothing with these flags, -DFUNCTIONAL or not (Icarus 13, checked on
# RM_IHPSG13_1P_1024x16_c2_bm_bist.v with its core model), so this stays the only accepted line.
GLS_CELL_NOTE = ^$(GLS_CELLS)/sg13g2_stdcell\.v:[0-9]+: sorry: ifnone with an edge-sensitive path is not supported\.$$

.PHONY: $(GLS_RUNS)
gls-netlist: ;
# The flattened netlist has lost its parameters; the copy in build/gls/<block> declares each of
# GLS_PARAMS_<block> (parameter:port) again, at the width of that port of the netlist; no logic
# changes. A testbench that sets another width meets a port width mismatch, which Icarus reports
# and the build check refuses. The copy is made again on every call (from whichever netlist is
# named, closed by a comment naming GLS_MODELS_<block> and GLS_DEFINES_<block>) and replaced only
# when it differs, so the builds follow the netlist's content and those two settings.
$(B)/gls/%/netlist.v: gls-netlist
	@netlist=$(call gls_netlist,$*); \
	[ -f $$netlist ] || { echo "gls: $$netlist not found; run make pnr first"; exit 1; }; \
	mkdir -p $(@D); cp $$netlist $@.tmp; what=; \
	for pair in $(GLS_PARAMS_$*); do \
	  param=$${pair%%:*}; port=$${pair#*:}; \
	  msb=$$(sed -n -E "s/^ *(input|output) +\[([0-9]+):0\] +$$port;\$$/\2/p" $$netlist); \
	  [ "$$(echo "$$msb" | grep -c .)" -eq 1 ] || \
	      { echo "gls: no port $$port in $$netlist"; rm -f $@.tmp; exit 1; }; \
	  awk -v top='$(TOP_$*)' -v decl="  parameter integer $$param = $$((msb + 1));" \
	      'at == 0 && $$0 ~ ("^module " top " *[(]") { at = 1 } at == 1 && /[)];$$/ { print; print decl; at = 2; next } { print }' \
	      $@.tmp >$@.tmp2 && mv $@.tmp2 $@.tmp; \
	  [ "$$(grep -c "^  parameter integer $$param = " $@.tmp)" -eq 1 ] || \
	      { echo "gls: could not declare $$param in $$netlist"; rm -f $@.tmp; exit 1; }; \
	  what="$$what, $$param = $$((msb + 1))"; \
	done; \
	echo "// gls models: $(GLS_MODELS_$*); defines: $(GLS_DEFINES_$*)" >>$@.tmp; \
	if cmp -s $@.tmp $@; then rm -f $@.tmp; else mv $@.tmp $@; fi; \
	echo "gls: $$netlist$$what"

# Stem <block>/<tb>.
$(B)/gls/%/built: $(B)/gls/$$(*D)/netlist.v $(SOURCES)
	@mkdir -p $(@D) $(LOGS); rm -f $@; echo "build gls $(*F)"; log=$(LOGS)/build.gls.$(*F).log; \
	if [ ! -f $(GLS_CELLS)/sg13g2_stdcell.v ] || [ ! -f $(GLS_CELLS)/sg13g2_udp.v ]; then \
	  echo "BUILD FAILED gls $(*F): no cell models in $(GLS_CELLS)"; \
	elif ! ls $(GLS_MODELS_$(*D)) >/dev/null 2>&1; then \
	  echo "BUILD FAILED gls $(*F): a macro model of GLS_MODELS_$(*D) is missing"; \
	elif cells=$$(sed -n -E 's/^ +([A-Za-z_][A-Za-z0-9_$$]*) +[^ ]+ +[(]([.].*)?$$/\1/p' $<); \
	    [ -z "$$cells" ]; then echo "BUILD FAILED gls $(*F): no cell instance found in $<"; \
	elif defined=$$(sed -n -E 's/^[[:space:]]*module[[:space:]]+([A-Za-z_][A-Za-z0-9_$$]*).*/\1/p' \
	    $(GLS_CELLS)/sg13g2_stdcell.v $(GLS_MODELS_$(*D)) $<); \
	    unmodelled=$$(echo "$$cells" | sort -u | grep -vxF "$$defined"); [ -n "$$unmodelled" ]; then \
	  echo "BUILD FAILED gls $(*F): no model of cell type(s)" $$unmodelled \
	      "in the kit's standard cells, GLS_MODELS_$(*D) or the netlist"; \
	elif iverilog -g2012 -gno-specify -DWP_GLS $(GLS_DEFINES_$(*D)) $(INCS_$(*F)) -s $(*F) \
	    -o $(@D)/$(*F).vvp $(GLS_CELLS)/sg13g2_udp.v $(GLS_CELLS)/sg13g2_stdcell.v \
	    $(GLS_MODELS_$(*D)) $(B)/gls/$(*D)/netlist.v \
	    $(PKG_$(*F)) $(FILES_$(*F)) >$$log 2>&1 && ! grep -v -E '$(GLS_CELL_NOTE)' $$log | grep -q .; then \
	  touch $@; \
	else echo "BUILD FAILED gls $(*F): see $$log"; fi

gls_dir = $(B)/gls/$(BLOCK_OF_$(TB_OF_$(1)))/$(TB_OF_$(1))
$(GLS_RUNS): run-gls/%: $$(call gls_dir,$$*)/built
	@tests/run_test.sh $(LOGS)/gls.$* $* $< \
	    vvp -n $(call gls_dir,$*)/$(TB_OF_$*).vvp +test=$* $(SEEDARG)

gls: $(addprefix gls/,$(GLS_BLOCKS))
	$(call not_run,gls,$(GLS_BLOCKS),no GLS_TESTS_ registered)

# The closing line counts the runs; only failures outside KNOWN_FAIL (as gls:<test>) fail it. A
# block without GLS_TESTS_<block> fails here, so make pnr never passes with no gate-level test.
$(addprefix gls/,$(BLOCKS)): gls/%: $$(addprefix run-gls/,$$(GLS_TESTS_$$*))
	@test -n "$(strip $(GLS_TESTS_$*))" || { echo "gls $*: no GLS_TESTS_$* registered"; exit 1; }
	@pass=0; fail=0; known=; bad=; \
	for test in $(GLS_TESTS_$*); do \
	  if grep -qx "PASS gls:$$test" $(LOGS)/gls.$$test.res 2>/dev/null; then \
	    pass=$$((pass + 1)); continue; fi; \
	  fail=$$((fail + 1)); \
	  case " $(KNOWN_FAIL) " in *" gls:$$test "*) known="$$known gls:$$test";; \
	    *) bad="$$bad gls:$$test";; esac; \
	done; \
	[ -z "$$bad" ] || echo "gls failing:$$bad"; \
	[ -z "$$known" ] || echo "gls known issues failing:$$known"; \
	echo "gls $*: $$pass passed, $$fail failed, netlist $(call gls_netlist,$*)"; [ -z "$$bad" ]

clean:
	rm -rf $(B)
