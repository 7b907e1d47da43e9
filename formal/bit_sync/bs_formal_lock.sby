# bs_formal_lock.sby: bs_lock from reset, every input free, the sampled configuration held
# between sampling edges; read_slang, as the harness reads the lock detector's registers by
# hierarchical name. Run from the repository root (make formal). Task prove proves every
# assertion by k-induction (smtbmc yices: the harness's lemmas make it inductive at depth 3;
# abc pdr took minutes, which vary with machine load). Task cover reaches the cover points of
# the first windows, every input free (the deepest, a pull-in window that flips, 20 steps);
# task cover_lock (FV_LOCK_PATH) those that need lock or a window past the pull-in span, on the
# harness's lock path (the deepest, W = 64 and a loss after lock, near 70 steps). smtbmc yices:
# bitwuzla took over 8 minutes for the lock points with every input free.
[tasks]
prove
cover
cover_lock

[options]
# An undecided task times out and fails make formal.
timeout 480
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
cover_lock: mode cover
cover_lock: depth 72

[engines]
prove: smtbmc yices
cover: smtbmc yices
cover_lock: smtbmc yices

[script]
prove: read_slang -I. bs_lock.v bs_formal_lock.sv --top bs_formal_lock
cover: read_slang -I. bs_lock.v bs_formal_lock.sv --top bs_formal_lock
cover_lock: read_slang -I. -DFV_LOCK_PATH bs_lock.v bs_formal_lock.sv --top bs_formal_lock
prep -top bs_formal_lock

[files]
rtl/bit_sync/bs_lock.v
rtl/bit_sync/bs_defs.vh
formal/bit_sync/bs_formal_lock.sv
