# H1.eqy: equivalence of hand-made fault H1 (period and line code reloaded at every word take)
# with the frame formatter. Run by run_mutants.sh from the fault's scratch folder: gold/ is the
# unchanged RTL, rtl/ the faulty copy. Internal nets are left unmatched and the ports form one
# partition, so the proof runs from the ports alone, over every reachable state, and sees that
# at every take inside a frame the sequencer still holds that frame's period and code (the next
# frame commits at the take of the last word, after the serializer has sampled them).
[gold]
read_verilog -Igold/formatter -Igold/common gold/common/wp_reset_sync.v gold/common/wp_randomizer.v
read_verilog -Igold/formatter -Igold/common gold/formatter/ff_line_encoder.v gold/formatter/ff_serializer.v
read_verilog -Igold/formatter -Igold/common gold/formatter/ff_sequencer.v gold/formatter/fast_frame_formatter.v
prep -flatten -top fast_frame_formatter

[gate]
read_verilog -Irtl/formatter -Irtl/common rtl/common/wp_reset_sync.v rtl/common/wp_randomizer.v
read_verilog -Irtl/formatter -Irtl/common rtl/formatter/ff_line_encoder.v rtl/formatter/ff_serializer.v
read_verilog -Irtl/formatter -Irtl/common rtl/formatter/ff_sequencer.v rtl/formatter/fast_frame_formatter.v
prep -flatten -top fast_frame_formatter

[match *]
gold-nomatch u_*
gold-nomatch rs_*
gold-nomatch sq_*
gold-nomatch sr_*

[collect *]
group *

[strategy sby]
use sby
depth 5
engine abc pdr
