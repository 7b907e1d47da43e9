# M04.eqy: equivalence of mutant M04 (the sequencer's first-word flag reset to 1) with the frame
# formatter. Run by run_mutants.sh from the mutant's scratch folder: gold/ is the unchanged RTL,
# rtl/ the mutant. The flag, the word-load flag (the sequencer's pending decision) and the nets
# between them are left unmatched, so the partitions that read them hold both, and the proof
# sees that the flag is read only with a word load, which reset clears as well.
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
gold-nomatch u_sequencer.sq_first_q
gold-nomatch u_sequencer.sq_pend_q
gold-nomatch u_sequencer.sq_word_first
gold-nomatch u_sequencer.sq_word_load
gold-nomatch u_serializer.sq_word_first
gold-nomatch u_serializer.sq_word_load
gold-nomatch sq_word_first
gold-nomatch sq_word_load


[strategy sby]
use sby
depth 5
engine abc pdr
