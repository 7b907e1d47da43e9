# cb_formal_interval.sby: cb_interval from reset, every input free (24-bit length, 5-bit N).
# Run from the repository root (make formal): file paths are from there. Task prove
# proves every assertion (abc pdr); task cover reaches every cover point (smtbmc).
[tasks]
prove
cover

[options]
# An undecided task times out and fails make formal.
timeout 300
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal -I. cb_interval.v cb_formal_interval.sv
prep -top cb_formal_interval

[files]
rtl/counter_bank/cb_interval.v
rtl/counter_bank/cb_defs.vh
formal/counter_bank/cb_formal_interval.sv
