# H1.eqy: equivalence of hand-made fault H1 (skid-before-input priority swapped) with
# wp_stream_slice, so with every block that uses it. Run by run_mutants.sh from the fault's
# scratch folder: gold/ is the unchanged RTL, rtl/ the faulty copy. Internal nets are left
# unmatched and the ports form one partition, so the proof runs from the ports alone, over
# every reachable state, and sees that a full skid entry holds in_ready low.
[gold]
read_verilog -Igold/common gold/common/wp_stream_slice.v
prep -top wp_stream_slice

[gate]
read_verilog -Irtl/common rtl/common/wp_stream_slice.v
prep -top wp_stream_slice

[match *]
gold-nomatch ss_*

[collect *]
group *

[strategy sby]
use sby
depth 5
engine abc pdr
