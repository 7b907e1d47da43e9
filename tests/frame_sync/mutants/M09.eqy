# M09.eqy: equivalence of mutant M09 (fs_frame_fsm, sync length 4 taken by the general branch of
# the clamp) with fs_frame_fsm. Run by run_mutants.sh from the mutant's scratch folder: gold/ is
# the unchanged RTL, rtl/ the mutant. 4 minus 1 in two bits is 3, the value the clamp gives.
[gold]
read_verilog -Igold/frame_sync gold/frame_sync/fs_frame_fsm.v
prep -top fs_frame_fsm

[gate]
read_verilog -Irtl/frame_sync rtl/frame_sync/fs_frame_fsm.v
prep -top fs_frame_fsm

[strategy sby]
use sby
depth 5
engine smtbmc yices
