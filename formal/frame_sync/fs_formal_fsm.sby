# fs_formal_fsm.sby: fs_frame_fsm from reset, every input free (correlator results included).
# Run from the repository root (make formal): file paths are from there. Task prove
# proves every assertion (abc pdr); task cover reaches every cover point (smtbmc).
[tasks]
prove
cover

[options]
# An undecided task times out and fails make formal.
timeout 480
prove: mode prove
cover: mode cover
cover: depth 44

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal -I. fs_frame_fsm.v fs_formal_fsm.sv
prep -top fs_formal_fsm

[files]
rtl/frame_sync/fs_frame_fsm.v
rtl/frame_sync/fs_defs.vh
formal/frame_sync/fs_formal_fsm.sv
