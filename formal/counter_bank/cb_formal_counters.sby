# cb_formal_counters.sby: cb_counters with NUM_CH 2 from reset, every input free.
# Run from the repository root (make formal): file paths are from there. Task prove
# proves every assertion (abc pdr); task cover reaches every cover point (smtbmc). A full
# counter needs 16,383 counting edges, beyond any cover depth here: saturation is held by
# the proof (the reference count saturates), not shown by a cover trace.
[tasks]
prove
cover

[options]
# An undecided task times out and fails make formal.
timeout 300
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal -I. cb_counters.v cb_formal_counters.sv
prep -top cb_formal_counters

[files]
rtl/counter_bank/cb_counters.v
rtl/counter_bank/cb_defs.vh
formal/counter_bank/cb_formal_counters.sv
