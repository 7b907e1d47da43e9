# fc_formal_counter_any.sby: fc_state_counter from any state and latched mode.
# expose adds the mode flop as an output port so that the harness can qualify the
# 12->8 terminal rule; the RTL itself is read unchanged.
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
cover: depth 22

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal -I. fc_state_counter.v
expose fc_state_counter/w:sc_mode_q
read_verilog -formal -sv fc_formal_counter_any.sv
prep -top fc_formal_counter_any

[files]
rtl/compressor/fc_state_counter.v
rtl/compressor/fc_defs.vh
formal/compressor/fc_formal_counter_any.sv
