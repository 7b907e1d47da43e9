# bs_formal_nco.sby: bs_nco from reset, its inputs free inside the ranges the other units give.
# Run from the repository root (make formal): file paths are from there. Task prove proves every
# assertion (k-induction, smtbmc: no time slices, so no dependence on the machine's load); task
# cover reaches every cover point (smtbmc). read_slang: the harness's
# lemmas read the NCO's registers by hierarchical name.
[tasks]
prove
cover

[options]
# An undecided task times out and fails make formal.
timeout 240
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I. bs_nco.v bs_formal_nco.sv --top bs_formal_nco
prep -top bs_formal_nco

[files]
rtl/bit_sync/bs_nco.v
rtl/bit_sync/bs_defs.vh
formal/bit_sync/bs_formal_nco.sv
