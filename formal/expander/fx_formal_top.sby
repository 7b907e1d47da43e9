# fx_formal_top.sby: fast_expander from reset with free inputs and reset in operation.
# Run from the repository root (make formal): file paths are from there. Task prove
# proves every assertion (abc pdr); task cover reaches every cover point (smtbmc).
[tasks]
prove
cover

[options]
# An undecided task times out and fails make formal.
timeout 240
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal -I. wp_reset_sync.v wp_stream_slice.v fx_decode.v fx_place.v fast_expander.v
read -formal -I. fx_formal_top.sv
prep -top fx_formal_top

[files]
rtl/common/wp_reset_sync.v
rtl/common/wp_stream_slice.v
rtl/expander/fx_decode.v
rtl/expander/fx_place.v
rtl/expander/fast_expander.v
rtl/expander/fx_defs.vh
formal/expander/fx_formal_top.sv
