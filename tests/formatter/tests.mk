# tests.mk: the frame formatter's registration with the Makefile (format: tests/compressor/tests.mk).

FF_T := tests/formatter

BLOCKS += formatter
TOP_formatter   := fast_frame_formatter
FLIST_formatter := rtl/formatter/formatter.f
DEFS_formatter  := rtl/formatter/ff_defs.vh
WAIVERS_formatter := rtl/formatter/ff_lint_waivers.vlt
TBS_formatter   := tb_fast_frame_formatter tb_ff_line_encoder tb_ff_serializer tb_ff_gls_reset

# The receiver model checks every frame of the top-level tests.
FILES_tb_fast_frame_formatter := $(FF_T)/ff_receiver.sv $(FF_T)/tb_fast_frame_formatter.sv
FILES_tb_ff_line_encoder      := $(FF_T)/tb_ff_line_encoder.sv
FILES_tb_ff_serializer        := $(FF_T)/tb_ff_serializer.sv
FILES_tb_ff_gls_reset         := $(FF_T)/tb_ff_gls_reset.sv
FF_CHECKERS := $(FF_T)/ff_stream_checker.sv $(FF_T)/ff_line_checker.sv \
    $(FF_T)/ff_serializer_checker.sv $(FF_T)/ff_sequencer_checker.sv $(FF_T)/ff_frame_checker.sv \
    $(FF_T)/ff_bind.sv
CHECKERS_tb_fast_frame_formatter := $(FF_CHECKERS)
CHECKERS_tb_ff_gls_reset         := $(FF_CHECKERS)

# ff_random's last phase, 65,536 frames for the frames_sent saturation (4.2 million clocks), runs in
# the Verilator builds only (ff_random, ff_xinit); the Icarus run prints that it was left out.
TESTS_tb_fast_frame_formatter  := ff_line_codes ff_line_codes_new ff_input_gaps ff_sync_lengths \
    ff_frame_lengths ff_config_change ff_config_clamp ff_enable ff_reset ff_random
XTESTS_tb_fast_frame_formatter := ff_xinit
TESTS_tb_ff_line_encoder       := ff_encoder_codes
TESTS_tb_ff_serializer         := ff_serializer_cells
TESTS_tb_ff_gls_reset          := ff_gls_reset

COVER_formatter := $(FF_T)/ff_cover.sv $(FF_T)/ff_cover_bind.sv
# ff_gls_reset checks every output known after reset from X; ff_enable and ff_reset check the
# netlist's line with the receiver model.
GLS_TESTS_formatter := ff_gls_reset ff_enable ff_reset
# Deliberate one-line RTL faults (test bugs, applied to a copy) and their eqy configurations.
MUTANTS_formatter := $(FF_T)/mutants/mutants.tsv
# The hand-made fault H1 of mutants/handmade.tsv, proved equivalent by mutants/H1.eqy.
MUTANTS_HANDMADE_formatter := $(FF_T)/mutants/handmade.tsv
