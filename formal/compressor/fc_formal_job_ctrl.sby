# fc_formal_job_ctrl.sby: fc_job_ctrl from reset against a model of the Job model.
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
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read -formal -I. fc_job_ctrl.v fc_formal_job_ctrl.sv
prep -top fc_formal_job_ctrl

[files]
rtl/compressor/fc_job_ctrl.v
rtl/compressor/fc_defs.vh
formal/compressor/fc_formal_job_ctrl.sv
tests/compressor/fc_job_model.svh
