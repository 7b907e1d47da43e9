# fc_formal_counter.sby: fc_state_counter from reset, free load, mode and step.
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
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal -I. fc_state_counter.v fc_formal_counter.sv
prep -top fc_formal_counter

[files]
rtl/compressor/fc_state_counter.v
rtl/compressor/fc_defs.vh
formal/compressor/fc_formal_counter.sv
tests/compressor/fc_state_sequences.svh
