# tests.mk: the compressor's registration with the Makefile: file lists, testbenches, tests.
# The Makefile includes every tests/<block>/tests.mk (sorted by block name); a block or a
# pseudo-block of tests only (common, system) registers itself in its own file as below.
#
# Format, for block <b>, testbench <tb> and Verilator variant <v> (names without spaces):
#   BLOCKS += <b>
#   TOP_<b>       top module; absent for a pseudo-block: no lint, elab or pnr
#   FLIST_<b>     file list rtl/<b>/<b>.f: +incdir+ lines and sources, // or # comments, and
#                 "-f <list>" lines naming another block's list (its words come in place);
#                 lint, elab, coverage and every testbench without RTL_<tb> use it
#   DEFS_<b>      localparam include files, each linted alone as well (optional)
#   WAIVERS_<b>   the block's own Verilator lint waiver files, read after rtl/lint_waivers.vlt;
#                 each waiver with its reason (optional)
#   LINT_PARAMS_<b> parameter sets at which make lint lints the top again with Verilator -Wall
#                 and slang, each <name>:-G<param>=<value>[,-G<param>=<value>...] (optional)
#   TBS_<b>       testbench top modules of the block
#   RTL_<tb>      .f and .v files compiled instead of FLIST_<b> (optional); a file named by
#                 two lists (a shared rtl/common file) is compiled once
#   PKG_<tb>      packages compiled before the testbench files (optional)
#   FILES_<tb>    testbench files, both simulators
#   CHECKERS_<tb> bound checkers and bind files, Verilator builds only
#   TESTS_<tb>    tests run in Icarus (icarus/<test>) and in Verilator (verilator/<test>)
#   XTESTS_<tb>   tests of the random-initial-state Verilator build (verilator-xinit/<test>)
#   VARIANTS_<tb> Verilator builds with parameter overrides, each run as verilator-<v>/<test>:
#     VPARAMS_<tb>_<v>  the overrides (-G...)
#     VTESTS_<tb>_<v>   its tests
#   PERF_<b>      runs (<sim>/<test>) whose CLOCKS and PERF lines make perf and make test print
#   COVER_<b>     cover-point file (labels cp_*), then its bind file; compiled into every
#                 Verilator build of the block, read by make coverage (optional)
#   MUTANTS_<b>   mutant table for make mutants: 30 drawn faults; eqy configurations of its
#                 eqy:<config> rows sit in the table's folder (optional)
#   MUTANTS_HANDMADE_<b> a table of faults made by hand, same columns, run by make mutants
#                 outside the 30-row count; each must be killed or proved, none waived (optional)
#   GLS_TESTS_<b> gate-level tests of the synthesized netlist, make gls and make pnr (optional)
#   GLS_PARAMS_<b> parameter:port pairs: the gate-level copy of the netlist declares each
#                 parameter again, at the width of that port (optional)
#   GLS_MODELS_<b> Verilog model files of the hard macros in the netlist, from the kit, compiled
#                 in the block's gate-level builds only (optional)
#   GLS_DEFINES_<b> defines of those builds, such as -DFUNCTIONAL for the kit's SRAM models
#                 (optional)
# Test names are unique across the project. Every testbench compiles with -I of rtl/<b>,
# tests/<b>, rtl/common and the folder of each of its packages. Helper variables of a file
# take its block's prefix (FC_ here), since all files share one namespace.

FC_T := tests/compressor

BLOCKS += compressor
TOP_compressor   := fast_compressor
FLIST_compressor := rtl/compressor/compressor.f
DEFS_compressor  := rtl/compressor/fc_defs.vh
TBS_compressor   := tb_fast_compressor tb_fc_engine tb_fc_state_counter tb_fc_fetch tb_fc_store \
    tb_gls_reset

# Every testbench reads the reference model package first.
$(foreach tb,$(TBS_compressor),$(eval PKG_$(tb) := $(FC_T)/fc_ref_pkg.sv))
FILES_tb_fc_state_counter := $(FC_T)/tb_fc_state_counter.sv
FILES_tb_fc_engine        := $(FC_T)/tb_fc_engine.sv
FILES_tb_fc_fetch         := $(FC_T)/tb_fc_fetch.sv
FILES_tb_fc_store         := $(FC_T)/tb_fc_store.sv
FILES_tb_gls_reset        := $(FC_T)/tb_gls_reset.sv
FILES_tb_fast_compressor  := $(FC_T)/fc_mem_model.sv $(FC_T)/fc_sink_model.sv \
    $(wildcard $(FC_T)/fc_scoreboard.sv) $(FC_T)/tb_fast_compressor.sv

FC_UNIT_CHECKERS := $(FC_T)/fc_counter_checker.sv $(FC_T)/fc_engine_checker.sv \
    $(FC_T)/fc_unit_bind.sv
CHECKERS_tb_fc_state_counter := $(FC_UNIT_CHECKERS)
CHECKERS_tb_fc_engine        := $(FC_UNIT_CHECKERS)
CHECKERS_tb_fc_fetch         := $(FC_T)/fc_fetch_checker.sv $(FC_T)/fc_ctrl_bind.sv
CHECKERS_tb_fc_store         := $(FC_T)/fc_store_checker.sv $(FC_T)/fc_ctrl_bind.sv
CHECKERS_tb_fast_compressor  := $(FC_UNIT_CHECKERS) $(FC_T)/fc_port_checker.sv \
    $(FC_T)/fc_top_bind.sv $(FC_T)/fc_fetch_checker.sv $(FC_T)/fc_store_checker.sv \
    $(FC_T)/fc_job_ctrl_checker.sv $(FC_T)/fc_ctrl_bind.sv
CHECKERS_tb_gls_reset        := $(CHECKERS_tb_fast_compressor)

TESTS_tb_fc_state_counter := counter_sequences
TESTS_tb_fc_engine        := engine_exhaustive engine_backpressure engine_reset
TESTS_tb_fc_fetch         := fetch_cycles
TESTS_tb_fc_store         := store_cycles
TESTS_tb_gls_reset        := gls_reset
TESTS_tb_fast_compressor  := top_exhaustive top_corners top_jobs top_random top_reset top_perf
XTESTS_tb_fast_compressor := top_xinit
# Also run with a 4-bit address space, where wrap and full-length jobs come often; top_corners
# needs more words than 16 and top_exhaustive is covered by the default build.
VARIANTS_tb_fast_compressor        := narrow
VPARAMS_tb_fast_compressor_narrow  := -GADDR_W=4
VTESTS_tb_fast_compressor_narrow   := top_jobs top_random top_reset

PERF_compressor      := verilator/engine_exhaustive verilator/top_perf
COVER_compressor     := $(FC_T)/fc_cover.sv $(FC_T)/fc_cover_bind.sv
MUTANTS_compressor   := tests/mutants/mutants.tsv
# top_corners, top_jobs and top_reset check the netlist against the reference model;
# gls_reset checks every output known after reset from X.
GLS_TESTS_compressor  := top_corners top_jobs top_reset gls_reset
# The flattened netlist has lost ADDR_W, which the testbenches set.
GLS_PARAMS_compressor := ADDR_W:rd_addr
