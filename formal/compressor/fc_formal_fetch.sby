# fc_formal_fetch.sby: fc_fetch from reset, every input free.
# Run from the repository root (make formal): file paths are from there. Task prove
# proves every assertion (abc pdr); task cover reaches every cover point (smtbmc).
[tasks]
prove
cover

[options]
# An undecided task times out and fails make formal.
timeout 120
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal -I. fc_fetch.v fc_formal_fetch.sv
prep -top fc_formal_fetch

[files]
rtl/compressor/fc_fetch.v
rtl/compressor/fc_defs.vh
formal/compressor/fc_formal_fetch.sv
