# fc_formal_top.sby: fast_compressor from reset with free inputs, the real engine inside.
# Run from the repository root (make formal): file paths are from there. Task prove
# proves every assertion (abc pdr); task cover reaches every cover point (smtbmc).
[tasks]
prove
cover

[options]
# An undecided task times out and fails make formal; the proof takes about 20 s alone.
timeout 240
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal -I. wp_reset_sync.v fc_state_counter.v fc_engine.v fc_job_ctrl.v fc_fetch.v
read -formal -I. fc_store.v fast_compressor.v fc_formal_top.sv
prep -top fc_formal_top

[files]
rtl/common/wp_reset_sync.v
rtl/compressor/fc_state_counter.v
rtl/compressor/fc_engine.v
rtl/compressor/fc_job_ctrl.v
rtl/compressor/fc_fetch.v
rtl/compressor/fc_store.v
rtl/compressor/fast_compressor.v
rtl/compressor/fc_defs.vh
formal/compressor/fc_formal_top.sv
