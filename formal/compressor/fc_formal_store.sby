# fc_formal_store.sby: fc_store from reset, every input free.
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
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal -I. fc_store.v fc_formal_store.sv
prep -top fc_formal_store

[files]
rtl/compressor/fc_store.v
rtl/compressor/fc_defs.vh
formal/compressor/fc_formal_store.sv
