# H2.eqy: equivalence of hand-made fault H2 (reserved-mode mask on the value removed) with the
# FAST expander. Run by run_mutants.sh from the fault's scratch folder: gold/ is the unchanged
# RTL, rtl/ the faulty copy. Internal nets are left unmatched and the ports form one partition, so
# the proof runs from the ports alone, over every reachable state, and sees that a reserved-mode
# beat is decoded to a row whose placed value is 0.
[gold]
read_verilog -Igold/expander -Igold/common gold/common/wp_reset_sync.v gold/common/wp_stream_slice.v
read_verilog -Igold/expander -Igold/common gold/expander/fx_decode.v gold/expander/fx_place.v
read_verilog -Igold/expander -Igold/common gold/expander/fast_expander.v
prep -flatten -top fast_expander

[gate]
read_verilog -Irtl/expander -Irtl/common rtl/common/wp_reset_sync.v rtl/common/wp_stream_slice.v
read_verilog -Irtl/expander -Irtl/common rtl/expander/fx_decode.v rtl/expander/fx_place.v
read_verilog -Irtl/expander -Irtl/common rtl/expander/fast_expander.v
prep -flatten -top fast_expander

[match *]
gold-nomatch u_*
gold-nomatch rs_*
gold-nomatch fx_*

[collect *]
group *

[strategy sby]
use sby
depth 5
engine abc pdr
