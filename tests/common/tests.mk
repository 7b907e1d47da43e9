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
