# M08.eqy: equivalence of mutant M08 (reset value of the alternate-candidate flag) with fs_frame_fsm.
# Run by run_mutants.sh from the mutant's scratch folder: gold/ is the unchanged RTL, rtl/ the mutant.
# The flag and its next value are left unmatched. The state register, the sample strobe and the
# next-state nets that read the flag form one partition, small enough for pdr: the flag is read in
# CHECK only, and the search hit that enters CHECK clears it. Every other net is its own partition.
[gold]
read_verilog -Igold/frame_sync gold/frame_sync/fs_frame_fsm.v
prep -top fs_frame_fsm

[gate]
read_verilog -Irtl/frame_sync rtl/frame_sync/fs_frame_fsm.v
prep -top fs_frame_fsm

[match *]
gold-nomatch fm_alt_valid_q
gold-nomatch fm_alt_valid_d

[collect *]
group fm_state,fm_state_q,fm_state_d,fm_cfg_load,fm_search_entry,*_d,fm_*_inc

[strategy sby]
use sby
depth 5
engine abc pdr
