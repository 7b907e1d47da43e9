# M24.eqy: equivalence of mutant M24 (reset value of the sampled check tolerance) with fs_frame_fsm.
# Run by run_mutants.sh from the mutant's scratch folder: gold/ is the unchanged RTL, rtl/ the mutant.
# The register, the nets read from it and the first-sample flop are left unmatched. The state
# register, the sample strobe and the next-state nets that read the tolerance form one partition,
# small enough for pdr: the value is read in CHECK only, and the sample at the first edge after
# reset, before CHECK can be reached, overwrites it. Every other net is its own partition.
[gold]
read_verilog -Igold/frame_sync gold/frame_sync/fs_frame_fsm.v
prep -top fs_frame_fsm

[gate]
read_verilog -Irtl/frame_sync rtl/frame_sync/fs_frame_fsm.v
prep -top fs_frame_fsm

[match *]
gold-nomatch fm_check_tol_q
gold-nomatch fm_tol
gold-nomatch fm_true_ok
gold-nomatch fm_cmpl_ok
gold-nomatch fm_hit
gold-nomatch fm_hit_err
gold-nomatch fm_started_q

[collect *]
group fm_state,fm_state_q,fm_state_d,fm_cfg_load,fm_search_entry,*_d,fm_*_inc

[strategy sby]
use sby
depth 5
engine abc pdr
