# tests.mk: the FAST expander's registration with the Makefile (format: tests/compressor/tests.mk).

FX_T := tests/expander

BLOCKS += expander
TOP_expander   := fast_expander
FLIST_expander := rtl/expander/expander.f
DEFS_expander  := rtl/expander/fx_defs.vh
WAIVERS_expander := rtl/expander/fx_lint_waivers.vlt
TBS_expander   := tb_fast_expander tb_fx_gls_reset

# The compressor's reference model, read only, for the round trip; then the table model.
PKG_tb_fast_expander      := tests/compressor/fc_ref_pkg.sv $(FX_T)/fx_table_pkg.sv
FILES_tb_fast_expander    := $(FX_T)/tb_fast_expander.sv
FILES_tb_fx_gls_reset     := $(FX_T)/tb_fx_gls_reset.sv
# The shared slice checker (tests/common) is left out: it holds the slice's whole input payload
# to the stream rule, and rule_mid, which may change at any time, is part of that payload here.
FX_CHECKERS := $(FX_T)/fx_port_checker.sv $(FX_T)/fx_stage_checker.sv $(FX_T)/fx_bind.sv
CHECKERS_tb_fast_expander := $(FX_CHECKERS)
CHECKERS_tb_fx_gls_reset  := $(FX_CHECKERS)

TESTS_tb_fast_expander  := fx_exhaustive fx_corners fx_round_trip fx_stream fx_reserved_stream \
    fx_reset fx_perf
XTESTS_tb_fast_expander := fx_xinit
TESTS_tb_fx_gls_reset   := fx_gls_reset
# A one-bit tag, where all-zero and all-ones tags are every other beat.
VARIANTS_tb_fast_expander     := tag1
VPARAMS_tb_fast_expander_tag1 := -GTAG_W=1
VTESTS_tb_fast_expander_tag1  := fx_stream fx_reset

PERF_expander  := verilator/fx_perf
COVER_expander := $(FX_T)/fx_cover.sv $(FX_T)/fx_cover_bind.sv
# fx_corners and fx_reset check the netlist against the table model; fx_gls_reset checks every
# output known after reset from X.
GLS_TESTS_expander  := fx_gls_reset fx_corners fx_reset
# The flattened netlist has lost TAG_W, which the testbenches set.
GLS_PARAMS_expander := TAG_W:code_tag
# Deliberate one-line RTL faults (test bugs, applied to a copy) and their eqy configurations.
MUTANTS_expander := $(FX_T)/mutants/mutants.tsv
MUTANTS_HANDMADE_expander := $(FX_T)/mutants/handmade.tsv
