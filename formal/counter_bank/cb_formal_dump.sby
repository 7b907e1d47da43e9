# cb_formal_dump.sby: cb_dump with NUM_CH 2 and ADDR_W 3 from reset, every input free.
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
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal -I. wp_ram_1r1w.v wp_stream_slice.v cb_dump.v cb_formal_dump.sv
prep -top cb_formal_dump

[files]
rtl/common/wp_ram_1r1w.v
rtl/common/wp_stream_slice.v
rtl/counter_bank/cb_dump.v
rtl/counter_bank/cb_defs.vh
formal/counter_bank/cb_formal_dump.sv
