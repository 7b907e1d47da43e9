# M26.eqy: equivalence of mutant M26 (reset value of the sampled subframe ID limit) with fs_subframe.
# Run by run_mutants.sh from the mutant's scratch folder: gold/ is the unchanged RTL, rtl/ the mutant.
# The limit and the nets computed from it are left unmatched. The two mode flags, sampled with the
# limit, and the next-value nets that read it form one partition: both modes are off from reset to
# the sample, and with both off the limit is never read. Every other net is its own partition.
[gold]
read_verilog -Igold/frame_sync gold/frame_sync/fs_subframe.v
prep -top fs_subframe

[gate]
read_verilog -Irtl/frame_sync rtl/frame_sync/fs_subframe.v
prep -top fs_subframe

[match *]
gold-nomatch sf_id_max_q
gold-nomatch sf_id_valid
gold-nomatch sf_pred

[collect *]
group sf_id_mode_q,sf_comp_mode_q,sf_id_seen,sf_id_match,sf_*_id,sf_*_d

[strategy sby]
use sby
depth 5
engine abc pdr
