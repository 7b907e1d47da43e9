# wp_formal_slice.sby: wp_stream_slice from reset with free inputs and reset in operation.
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
read -formal wp_stream_slice.v wp_formal_slice.sv
prep -top wp_formal_slice

[files]
rtl/common/wp_stream_slice.v
formal/common/wp_formal_slice.sv
