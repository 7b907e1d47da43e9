# M07.eqy: equivalence of mutant M07 (fc_fetch, outstanding flag cleared on rd_valid) with fc_fetch.
# Run by run_mutants.sh from the mutant's scratch folder: gold/ is the unchanged RTL, rtl/ the mutant.
# fe_arrive is left unmatched so that its relation to the outstanding flag stays inside the proof.
[gold]
read_verilog -Igold/compressor gold/compressor/fc_fetch.v
prep -top fc_fetch

[gate]
read_verilog -Irtl/compressor rtl/compressor/fc_fetch.v
prep -top fc_fetch

[match *]
gold-nomatch fe_arrive

[strategy sby]
use sby
depth 5
engine smtbmc yices
