# M28.eqy: equivalence of mutant M28 (cb_counters, a counter reset to 16,383, not 0) with
# the top level.
# Run by run_mutants.sh from the mutant's scratch folder: gold/ is the unchanged RTL, rtl/ the
# mutant. Every other net is matched and cuts the proof into small partitions; the counters and the
# run flag, boundary and take that gate the snapshot are left unmatched, so that the proof sees the
# counters cleared at the first edge after reset, before any boundary. NUM_CH 2 and ADDR_W 3 keep
# the proof small; the fault does not depend on either. memory_map turns the accumulator RAM into
# flops, which the proof engine takes.

[gold]
read_verilog -Igold/counter_bank -Igold/common gold/common/wp_reset_sync.v gold/common/wp_sync_bit.v
read_verilog -Igold/counter_bank -Igold/common gold/common/wp_ram_1r1w.v gold/common/wp_stream_slice.v
read_verilog -Igold/counter_bank -Igold/common gold/counter_bank/cb_event_in.v gold/counter_bank/cb_interval.v
read_verilog -Igold/counter_bank -Igold/common gold/counter_bank/cb_counters.v gold/counter_bank/cb_dump.v
read_verilog -Igold/counter_bank -Igold/common gold/counter_bank/fast_counter_bank.v
chparam -set NUM_CH 2 -set ADDR_W 3 fast_counter_bank
prep -flatten -top fast_counter_bank
memory_map

[gate]
read_verilog -Irtl/counter_bank -Irtl/common rtl/common/wp_reset_sync.v rtl/common/wp_sync_bit.v
read_verilog -Irtl/counter_bank -Irtl/common rtl/common/wp_ram_1r1w.v rtl/common/wp_stream_slice.v
read_verilog -Irtl/counter_bank -Irtl/common rtl/counter_bank/cb_event_in.v rtl/counter_bank/cb_interval.v
read_verilog -Irtl/counter_bank -Irtl/common rtl/counter_bank/cb_counters.v rtl/counter_bank/cb_dump.v
read_verilog -Irtl/counter_bank -Irtl/common rtl/counter_bank/fast_counter_bank.v
chparam -set NUM_CH 2 -set ADDR_W 3 fast_counter_bank
prep -flatten -top fast_counter_bank
memory_map

[match *]
gold-nomatch *cn_count_q*
gold-nomatch *iv_run*
gold-nomatch *iv_bnd*
gold-nomatch *dm_take*

# Most partitions are the same logic on both sides: a quick SAT induction settles them, and the
# rest (the ones with the unmatched nets) go to abc pdr, unbounded.
[strategy simple]
use sat
depth 3

[strategy sby]
use sby
depth 5
engine abc pdr
