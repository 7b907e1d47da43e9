# tests.mk: system tests, several blocks together (format: tests/compressor/tests.mk); a
# pseudo-block without a top level, so no lint, elab or pnr of its own.

SYS_T := tests/system

BLOCKS += system
TBS_system := tb_sys_loopback

# The formatter's line into the frame synchronizer, with both blocks' file lists.
RTL_tb_sys_loopback      := rtl/formatter/formatter.f rtl/frame_sync/frame_sync.f
FILES_tb_sys_loopback    := $(SYS_T)/tb_sys_loopback.sv
CHECKERS_tb_sys_loopback := tests/frame_sync/fs_fsm_checker.sv \
    tests/frame_sync/fs_output_checker.sv tests/frame_sync/fs_counter_checker.sv \
    tests/frame_sync/fs_subframe_checker.sv tests/frame_sync/fs_bind.sv
TESTS_tb_sys_loopback    := sys_loopback

PERF_system := verilator/sys_loopback
