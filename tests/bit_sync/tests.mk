# tests.mk: the PCM bit synchronizer's registration with the Makefile (format:
# tests/compressor/tests.mk).

BLOCKS += bit_sync
TOP_bit_sync     := pcm_bit_sync
FLIST_bit_sync   := rtl/bit_sync/bit_sync.f
DEFS_bit_sync    := rtl/bit_sync/bs_defs.vh
WAIVERS_bit_sync := rtl/bit_sync/bs_lint_waivers.vlt

BS_T := tests/bit_sync
TBS_bit_sync := tb_pcm_bit_sync tb_bs_gls_reset tb_bs_lock

# The line generator and the scoreboard check every bit of the top-level tests.
FILES_tb_pcm_bit_sync := $(BS_T)/bs_line_gen.sv $(BS_T)/bs_scoreboard.sv $(BS_T)/tb_pcm_bit_sync.sv
# The 1 kbps rates (50,000 clocks per bit), 10^5 bits of jitter and the loss counter's saturation
# run in the Verilator builds only; the Icarus runs are shorter and print what they left out.
TESTS_tb_pcm_bit_sync  := bs_codes bs_rates bs_offset bs_acquire bs_jitter bs_glitch bs_long_run \
    bs_dropout bs_ambiguity bs_outclk bs_restart bs_reset bs_config bs_counters bs_lock_edges \
    bs_freq_clamp bs_low_clamp bs_dropout_idle bs_config_edges bs_dropout_margin \
    bs_ambiguity_stray bs_flip_edges bs_rate_restart bs_settled_lock bs_biphase_margin \
    bs_kp_steps bs_wide_window bs_gain_jitter_ki5 bs_gain_jitter_ki6 bs_gain_jitter_ki7 \
    bs_gain_jitter
CHECKERS_tb_pcm_bit_sync := $(BS_T)/bs_port_checker.sv $(BS_T)/bs_loop_checker.sv $(BS_T)/bs_bind.sv
CHECKERS_tb_bs_gls_reset := $(CHECKERS_tb_pcm_bit_sync)
# The lock detector alone against a model of "Lock detection", window by window.
FILES_tb_bs_lock := $(BS_T)/tb_bs_lock.sv
TESTS_tb_bs_lock := bs_lock_limits bs_lock_random
FILES_tb_bs_gls_reset    := $(BS_T)/tb_bs_gls_reset.sv
TESTS_tb_bs_gls_reset    := bs_gls_reset
# bs_codes from random flop contents.
XTESTS_tb_pcm_bit_sync := bs_xinit

PERF_bit_sync := verilator/bs_codes verilator/bs_rates verilator/bs_offset verilator/bs_acquire \
    verilator/bs_jitter verilator/bs_glitch verilator/bs_long_run verilator/bs_dropout \
    verilator/bs_outclk verilator/bs_settled_lock verilator/bs_biphase_margin \
    verilator/bs_kp_steps verilator/bs_wide_window \
    verilator/bs_gain_jitter_ki5 verilator/bs_gain_jitter_ki6 verilator/bs_gain_jitter_ki7 \
    verilator/bs_gain_jitter
# bs_reset checks the netlist against the line generator's bits; bs_gls_reset checks every output
# known after reset from X. The block has no parameters, so no GLS_PARAMS_.
GLS_TESTS_bit_sync := bs_gls_reset bs_reset
# Cover points of the test plan, bound to pcm_bit_sync in the Verilator builds.
COVER_bit_sync := $(BS_T)/bs_cover.sv $(BS_T)/bs_cover_bind.sv
# Mutation campaign: 30 drawn faults of the block's own units.
MUTANTS_bit_sync := $(BS_T)/mutants/mutants.tsv
# Hand-made faults of the lock rule, the error sample and the counted band, beside the draw.
MUTANTS_HANDMADE_bit_sync := $(BS_T)/mutants/handmade.tsv
