# M16.eqy: equivalence of mutant M16 (reset value of the sampled search tolerance) with fs_frame_fsm.
# Run by run_mutants.sh from the mutant's scratch folder: gold/ is the unchanged RTL, rtl/ the mutant.
# The register, the search nets read from it and the first-sample flop are left unmatched. The
# state register, the sample strobe, the bit fill count and the next-state nets form one partition,
# small enough for pdr: the value is read in SEARCH once the window is full, and the sample at the
# first edge after reset, while the fill count is still 0, overwrites it. Every other net is its
# own partition.
[gold]
read_verilog -Igold/frame_sync gold/frame_sync/fs_frame_fsm.v
prep -top fs_frame_fsm

[gate]
read_verilog -Irtl/frame_sync rtl/frame_sync/fs_frame_fsm.v
prep -top fs_frame_fsm

[match *]
gold-nomatch fm_search_tol_q
gold-nomatch fm_srch_*
gold-nomatch fm_started_q

[collect *]
group fm_state,fm_state_q,fm_state_d,fm_cfg_load,fm_search_entry,fm_fill_q,fm_win_full,*_d,fm_*_inc

[strategy sby]
use sby
depth 5
engine abc pdr
