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

# Events through the payload, its line into the frame synchronizer, the packets' codes through
# the expander, with the three file lists.
TBS_system += tb_sys_payload
RTL_tb_sys_payload   := rtl/payload/payload.f rtl/frame_sync/frame_sync.f rtl/expander/expander.f
PKG_tb_sys_payload   := tests/compressor/fc_ref_pkg.sv
FILES_tb_sys_payload := tests/payload/pl_event_model.sv tests/payload/pl_packet_parser.sv \
    $(SYS_T)/tb_sys_payload.sv
CHECKERS_tb_sys_payload := $(CHECKERS_tb_fast_payload)
TESTS_tb_sys_payload := sys_payload

# The formatter's line alone through the bit synchronizer into the frame synchronizer, with the
# three file lists; the bit synchronizer's and the frame synchronizer's checkers.
TBS_system += tb_sys_bitsync
RTL_tb_sys_bitsync      := rtl/formatter/formatter.f rtl/bit_sync/bit_sync.f \
    rtl/frame_sync/frame_sync.f
FILES_tb_sys_bitsync    := $(SYS_T)/tb_sys_bitsync.sv
CHECKERS_tb_sys_bitsync := tests/bit_sync/bs_port_checker.sv tests/bit_sync/bs_loop_checker.sv \
    tests/bit_sync/bs_bind.sv $(CHECKERS_tb_sys_loopback)
TESTS_tb_sys_bitsync    := sys_bitsync
PERF_system += verilator/sys_bitsync

# The whole chain: events through the payload, its line alone through the bit synchronizer into
# the frame synchronizer, the packets' codes through the expander, with the four file lists.
TBS_system += tb_sys_chain
RTL_tb_sys_chain     := rtl/payload/payload.f rtl/bit_sync/bit_sync.f rtl/frame_sync/frame_sync.f \
    rtl/expander/expander.f
PKG_tb_sys_chain     := tests/compressor/fc_ref_pkg.sv
FILES_tb_sys_chain   := tests/payload/pl_event_model.sv tests/payload/pl_packet_parser.sv \
    $(SYS_T)/tb_sys_chain.sv
CHECKERS_tb_sys_chain := $(CHECKERS_tb_fast_payload) tests/bit_sync/bs_port_checker.sv \
    tests/bit_sync/bs_loop_checker.sv tests/bit_sync/bs_bind.sv
TESTS_tb_sys_chain   := sys_chain
PERF_system += verilator/sys_chain
