# tests.mk: the PCM frame synchronizer's registration with the Makefile (format:
# tests/compressor/tests.mk).

FS_T := tests/frame_sync

BLOCKS += frame_sync
TOP_frame_sync   := pcm_frame_sync
FLIST_frame_sync := rtl/frame_sync/frame_sync.f
DEFS_frame_sync  := rtl/frame_sync/fs_defs.vh
WAIVERS_frame_sync := rtl/frame_sync/fs_lint_waivers.vlt
TBS_frame_sync   := tb_pcm_frame_sync tb_fs_bit_in tb_fs_correlator tb_fs_frame_fsm \
    tb_fs_gls_reset

FILES_tb_pcm_frame_sync := $(FS_T)/tb_pcm_frame_sync.sv
FILES_tb_fs_gls_reset   := $(FS_T)/tb_fs_gls_reset.sv
FILES_tb_fs_bit_in      := $(FS_T)/tb_fs_bit_in.sv
FILES_tb_fs_correlator  := $(FS_T)/tb_fs_correlator.sv
FILES_tb_fs_frame_fsm   := $(FS_T)/tb_fs_frame_fsm.sv
FS_CHECKERS := $(FS_T)/fs_fsm_checker.sv $(FS_T)/fs_output_checker.sv \
    $(FS_T)/fs_counter_checker.sv $(FS_T)/fs_subframe_checker.sv $(FS_T)/fs_bind.sv
CHECKERS_tb_pcm_frame_sync := $(FS_CHECKERS)
CHECKERS_tb_fs_gls_reset   := $(FS_CHECKERS)
# The state machine alone carries its own two checkers (the others bind to absent units).
CHECKERS_tb_fs_frame_fsm   := $(FS_CHECKERS)

TESTS_tb_pcm_frame_sync  := fs_acquire fs_tolerance_edges fs_flywheel fs_slip fs_false_sync \
    fs_polarity fs_line_codes fs_bit_errors fs_subframe_id fs_subframe_comp fs_restart \
    fs_config fs_reset fs_random_data fs_counters fs_window_fill
# fs_bit_errors' stimulus from random flop contents.
XTESTS_tb_pcm_frame_sync := fs_xinit
# The test plan's 10^7 bits of fs_random_data, in a build of its own: four runs of 2.5 x 10^6
# bits on four seeds (one run of 10^7 takes longer than the run time limit on a loaded machine);
# the default builds keep their shorter runs.
VARIANTS_tb_pcm_frame_sync     := long
VPARAMS_tb_pcm_frame_sync_long := -GRANDOM_BITS=2500000
VTESTS_tb_pcm_frame_sync_long  := fs_random_data fs_random_data_2 fs_random_data_3 \
    fs_random_data_4
TESTS_tb_fs_gls_reset    := fs_gls_reset
TESTS_tb_fs_bit_in       := fs_bit_in_codes
TESTS_tb_fs_correlator   := fs_correlator_counts
TESTS_tb_fs_frame_fsm    := fs_fsm_transitions

PERF_frame_sync  := verilator/fs_acquire verilator/fs_tolerance_edges verilator/fs_flywheel \
    verilator/fs_slip verilator/fs_false_sync verilator/fs_bit_errors verilator/fs_random_data \
    verilator-long/fs_random_data verilator-long/fs_random_data_2 \
    verilator-long/fs_random_data_3 verilator-long/fs_random_data_4 verilator/fs_counters
COVER_frame_sync := $(FS_T)/fs_cover.sv $(FS_T)/fs_cover_bind.sv
MUTANTS_frame_sync := $(FS_T)/mutants/mutants.tsv
MUTANTS_HANDMADE_frame_sync := $(FS_T)/mutants/handmade.tsv
# fs_polarity checks the netlist against the model; fs_gls_reset checks every output known after
# reset from X.
GLS_TESTS_frame_sync := fs_gls_reset fs_polarity
