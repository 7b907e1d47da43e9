# tests.mk: the FAST counter bank's registration with the Makefile (format:
# tests/compressor/tests.mk).

CB_T := tests/counter_bank

BLOCKS += counter_bank
TOP_counter_bank     := fast_counter_bank
FLIST_counter_bank   := rtl/counter_bank/counter_bank.f
DEFS_counter_bank    := rtl/counter_bank/cb_defs.vh
WAIVERS_counter_bank := rtl/counter_bank/cb_lint_waivers.vlt
TBS_counter_bank     := tb_fast_counter_bank tb_cb_gls_reset
# The specification's limits of NUM_CH, linted as well as the default.
LINT_PARAMS_counter_bank := ch1:-GNUM_CH=1 ch64:-GNUM_CH=64

FILES_tb_fast_counter_bank := $(CB_T)/cb_sink_model.sv $(CB_T)/tb_fast_counter_bank.sv
FILES_tb_cb_gls_reset      := $(CB_T)/tb_cb_gls_reset.sv
CB_CHECKERS := $(CB_T)/cb_port_checker.sv $(CB_T)/cb_counter_checker.sv \
    $(CB_T)/cb_interval_checker.sv $(CB_T)/cb_dump_checker.sv $(CB_T)/cb_bind.sv
CHECKERS_tb_fast_counter_bank := $(CB_CHECKERS)
CHECKERS_tb_cb_gls_reset      := $(CB_CHECKERS)

TESTS_tb_fast_counter_bank := cb_latency cb_max_rate cb_narrow cb_random_phase cb_counter_sat \
    cb_acc_sat cb_avg_len cb_banks cb_strobe cb_timer cb_enable cb_overrun cb_overrun_sat \
    cb_reset cb_random cb_perf cb_last_post
XTESTS_tb_fast_counter_bank := cb_xinit
TESTS_tb_cb_gls_reset       := cb_gls_reset
# The test plan's parameter builds: one channel, 64 channels, and a 6-bit address space where
# the regions wrap often.
VARIANTS_tb_fast_counter_bank      := ch1 ch64 aw6
VPARAMS_tb_fast_counter_bank_ch1   := -GNUM_CH=1
VTESTS_tb_fast_counter_bank_ch1    := cb_latency cb_max_rate cb_overrun cb_random cb_perf \
    cb_last_post
VPARAMS_tb_fast_counter_bank_ch64  := -GNUM_CH=64
VTESTS_tb_fast_counter_bank_ch64   := cb_latency cb_max_rate cb_overrun cb_random cb_perf \
    cb_last_post
VPARAMS_tb_fast_counter_bank_aw6   := -GADDR_W=6
VTESTS_tb_fast_counter_bank_aw6    := cb_banks

PERF_counter_bank  := verilator/cb_perf verilator-ch1/cb_perf verilator-ch64/cb_perf \
    verilator/cb_max_rate verilator-ch1/cb_max_rate verilator-ch64/cb_max_rate
COVER_counter_bank := $(CB_T)/cb_cover.sv $(CB_T)/cb_cover_bind.sv
# 30 drawn one-line faults, their killing tests and eqy configurations (tests/counter_bank/mutants).
MUTANTS_counter_bank := $(CB_T)/mutants/mutants.tsv
# cb_gls_reset checks every output known after reset from X and one dump; cb_latency, a short
# top-level test, checks the netlist against the reference model.
GLS_TESTS_counter_bank  := cb_gls_reset cb_latency
# The flattened netlist has lost NUM_CH and ADDR_W, which the testbenches set.
GLS_PARAMS_counter_bank := NUM_CH:ev_in ADDR_W:wr_addr
