# H1.eqy: equivalence of hand-made fault H1 (period and line code reloaded at every word take) with
# the frame formatter, flattened at the top. Every net is matched: the serializer's copy of the
# settings equals the gold one at every step, because a take inside a frame reloads what it holds.
# The copy, the word register's full/first flags, run and take, and the sequencer's committed
# period/code, pend/first/run flags and commit strobe form one partition (pdr); flops start at 0.
[gold]
read_verilog -Igold/formatter -Igold/common gold/common/wp_reset_sync.v gold/common/wp_randomizer.v
read_verilog -Igold/formatter -Igold/common gold/formatter/ff_line_encoder.v gold/formatter/ff_serializer.v
read_verilog -Igold/formatter -Igold/common gold/formatter/ff_sequencer.v gold/formatter/fast_frame_formatter.v
prep -top fast_frame_formatter
flatten
setundef -zero -init

[gate]
read_verilog -Irtl/formatter -Irtl/common rtl/common/wp_reset_sync.v rtl/common/wp_randomizer.v
read_verilog -Irtl/formatter -Irtl/common rtl/formatter/ff_line_encoder.v rtl/formatter/ff_serializer.v
read_verilog -Irtl/formatter -Irtl/common rtl/formatter/ff_sequencer.v rtl/formatter/fast_frame_formatter.v
prep -top fast_frame_formatter
flatten
setundef -zero -init

[collect *]
group u_serializer.sr_period_m_q,u_serializer.sr_half_q,u_serializer.sr_code_q,u_serializer.sr_half_d,u_serializer.sr_code,sr_code,u_serializer.sr_word_full_q,u_serializer.sr_word_first_q,u_serializer.sr_run_q,u_serializer.sr_run,sr_run,u_serializer.sr_take_now,u_serializer.sr_take,sr_take,u_serializer.sq_*,u_sequencer.sq_period_m_q,u_sequencer.sq_code_q,u_sequencer.sq_period_m,u_sequencer.sq_line_code,sq_period_m,sq_line_code,u_sequencer.sq_pend_q,u_sequencer.sq_first_q,u_sequencer.sq_run_q,u_sequencer.sq_commit,u_sequencer.sq_start,u_sequencer.sq_decide,u_sequencer.sq_stop,u_sequencer.sq_frame_edge,u_sequencer.sq_next_slot,u_sequencer.sq_word_load,u_sequencer.sq_word_first,sq_word_load,sq_word_first,u_sequencer.sr_take,u_sequencer.sr_run,u_line_encoder.sr_code,u_line_encoder.sr_run

[strategy sby]
use sby
depth 5
engine abc pdr
