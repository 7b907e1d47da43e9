# bs_formal_lock.sby: bs_lock from reset, every input free, the sampled configuration held
# between sampling edges; read_slang, as the harness reads the lock detector's registers by
# hierarchical name. Run from the repository root (make formal). Task prove proves every
# assertion by k-induction (smtbmc yices: the harness's lemmas make it inductive at depth 3;
# abc pdr took minutes, which vary with machine load); task cover reaches every cover point
# (smtbmc bitwuzla; the deepest, a loss by a poor window, needs 36 steps).
[tasks]
prove
cover

[options]
# An undecided task times out and fails make formal.
timeout 480
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -I. bs_lock.v bs_formal_lock.sv --top bs_formal_lock
prep -top bs_formal_lock

[files]
rtl/bit_sync/bs_lock.v
rtl/bit_sync/bs_defs.vh
formal/bit_sync/bs_formal_lock.sv
