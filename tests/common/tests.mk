# tests.mk: the shared wrappers' registration with the Makefile: unit testbenches and tests of
# rtl/common (format: tests/compressor/tests.mk). A pseudo-block of tests only.

COMMON_T := tests/common

BLOCKS += common
# no TOP_common / FLIST_common: the wrappers are linted inside each block that uses them
TBS_common := tb_wp_stream_slice tb_wp_sync_bit tb_wp_ram_1r1w

RTL_tb_wp_stream_slice      := rtl/common/wp_stream_slice.v
FILES_tb_wp_stream_slice    := $(COMMON_T)/tb_wp_stream_slice.sv
CHECKERS_tb_wp_stream_slice := $(COMMON_T)/wp_slice_checker.sv $(COMMON_T)/wp_common_bind.sv
TESTS_tb_wp_stream_slice    := wp_slice_stream

RTL_tb_wp_sync_bit   := rtl/common/wp_sync_bit.v
FILES_tb_wp_sync_bit := $(COMMON_T)/tb_wp_sync_bit.sv
TESTS_tb_wp_sync_bit := wp_sync_levels

RTL_tb_wp_ram_1r1w   := rtl/common/wp_ram_1r1w.v
FILES_tb_wp_ram_1r1w := $(COMMON_T)/tb_wp_ram_1r1w.sv
TESTS_tb_wp_ram_1r1w := wp_ram_rw

# Each test again from random initial state: the RAM's contents are never reset and the slice's
# skid data flops are not either, so none may be read before it is written.
XTESTS_tb_wp_stream_slice := wp_slice_stream
XTESTS_tb_wp_sync_bit     := wp_sync_levels
XTESTS_tb_wp_ram_1r1w     := wp_ram_rw

# One beat a clock through the slice with out_ready high, per width.
PERF_common := verilator/wp_slice_stream

# The one-port RAM wrapper: ADDR_W 3 and 10 against an array model, and again from random
# initial state (its contents and read data are never reset, so no word is read before written).
TBS_common           += tb_wp_ram_1p
RTL_tb_wp_ram_1p     := rtl/common/wp_ram_1p.v
FILES_tb_wp_ram_1p   := $(COMMON_T)/tb_wp_ram_1p.sv
TESTS_tb_wp_ram_1p   := wp_ram_1p_rw
XTESTS_tb_wp_ram_1p  := wp_ram_1p_rw

# The randomizer and derandomizer, against a model of the register of 1 + x^14 + x^15, the
# randomizer's output feeding the derandomizer; the stream test again from random initial state.
TBS_common               += tb_wp_randomizer
RTL_tb_wp_randomizer     := rtl/common/wp_randomizer.v rtl/common/wp_derandomizer.v
FILES_tb_wp_randomizer   := $(COMMON_T)/tb_wp_randomizer.sv
TESTS_tb_wp_randomizer   := wp_rand_example wp_rand_stream wp_derand_sync
XTESTS_tb_wp_randomizer  := wp_rand_stream
