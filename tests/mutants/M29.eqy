# M29.eqy: equivalence of mutant M29 (fc_store, st_done_illegal not gated by st_done) with the top level.
# Run by run_mutants.sh from the mutant's scratch folder: gold/ is the unchanged RTL, rtl/ the mutant.
# st_done_illegal differs by design, so it is left unmatched; every other net is compared, in one
# partition, so that the proof sees how job control uses the flag.
[gold]
read_verilog -Igold/compressor gold/common/wp_reset_sync.v gold/compressor/fc_state_counter.v gold/compressor/fc_engine.v gold/compressor/fc_job_ctrl.v gold/compressor/fc_fetch.v gold/compressor/fc_store.v gold/compressor/fast_compressor.v
prep -flatten -top fast_compressor

[gate]
read_verilog -Irtl/compressor rtl/common/wp_reset_sync.v rtl/compressor/fc_state_counter.v rtl/compressor/fc_engine.v rtl/compressor/fc_job_ctrl.v rtl/compressor/fc_fetch.v rtl/compressor/fc_store.v rtl/compressor/fast_compressor.v
prep -flatten -top fast_compressor

[match *]
gold-nomatch *st_done_illegal

[collect *]
group *

[strategy sby]
use sby
depth 5
engine smtbmc yices
