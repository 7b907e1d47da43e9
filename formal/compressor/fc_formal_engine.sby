# fc_formal_engine.sby: fc_engine with its state counter from reset, free source and sink.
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
read -formal -I. fc_state_counter.v fc_engine.v fc_formal_engine.sv
prep -top fc_formal_engine

[files]
rtl/compressor/fc_state_counter.v
rtl/compressor/fc_engine.v
rtl/compressor/fc_defs.vh
formal/compressor/fc_formal_engine.sv
