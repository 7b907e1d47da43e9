# H1.eqy: equivalence of hand-made fault H1 (the delivery flag is never dropped in SEARCH) with the
# unchanged design, at the top level, flattened: the flag is read at word ends, and the first word
# end after SEARCH is a frame start in CHECK, which reloads the flag. Run by run_mutants.sh from the
# fault's scratch folder: gold/ is the unchanged RTL, rtl/ the copy with the fault. The flag is left
# unmatched; the state machine and the word output unit, under every name their nets have in the
# flattened top, form one partition (the status counters apart). Every flop starts at 0 in both
# copies (setundef -init), so the two start from one state; reset is a free input at every step.
[gold]
read_verilog -Igold/frame_sync -Igold/common gold/common/wp_reset_sync.v gold/common/wp_sync_bit.v gold/common/wp_derandomizer.v gold/frame_sync/fs_bit_in.v gold/frame_sync/fs_correlator.v gold/frame_sync/fs_frame_fsm.v gold/frame_sync/fs_word_out.v gold/frame_sync/fs_subframe.v gold/frame_sync/pcm_frame_sync.v
prep -top pcm_frame_sync
flatten
setundef -zero -init

[gate]
read_verilog -Irtl/frame_sync -Irtl/common rtl/common/wp_reset_sync.v rtl/common/wp_sync_bit.v rtl/common/wp_derandomizer.v rtl/frame_sync/fs_bit_in.v rtl/frame_sync/fs_correlator.v rtl/frame_sync/fs_frame_fsm.v rtl/frame_sync/fs_word_out.v rtl/frame_sync/fs_subframe.v rtl/frame_sync/pcm_frame_sync.v
prep -top pcm_frame_sync
flatten
setundef -zero -init

[match *]
gold-nomatch u_word_out.wo_active_q

[collect *]
nogroup u_frame_fsm.fm_frames_locked_q,u_frame_fsm.fm_lock_losses_q,u_frame_fsm.fm_slips_q,stat_frames_locked,stat_lock_losses,stat_slips
group u_frame_fsm.*,u_word_out.*,fm_*,out_*,stat_state,u_correlator.fm_*,u_subframe.fm_*,u_subframe.out_*,u_bit_in.fm_*

[strategy sby]
use sby
depth 5
engine abc pdr
