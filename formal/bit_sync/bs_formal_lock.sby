# bs_formal_lock.sby: bs_lock from reset, every input free, the sampled configuration held
# between sampling edges; read_slang, as the harness reads the lock detector's registers by
# hierarchical name. Run from the repository root (make formal). Tasks: prove (k-induction),
# cover (the first windows, every input free) and cover_lock (FV_LOCK_PATH: lock, the mean limit
# at kp 3 to 6, the window before from kp 4, the pull-in span and the out-of-phase bound in lock,
# on the lock path).
[tasks]
prove
cover
cover_lock

[options]
# An undecided task times out and fails make formal. Task prove: smtbmc yices, inductive at depth
# 3 by the harness's lemmas (abc pdr took minutes, varying with machine load). Task cover: the
# deepest point, a pull-in window that flips, at 20 steps. Task cover_lock: the deepest at 68
# steps (W = 64 from the first window, W = 32 and kp 5 from the second, kp 4 from the fourth
# window after a refused third, a loss after lock); bitwuzla took over 8 minutes for the lock
# points with every input free. The cover tasks keep each trace as a Yosys witness file (.yw: yosys-witness
# display reads it, Yosys sim -r replays it to a VCD) and write no VCD, which doubled cover_lock's
# time.
timeout 480
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
cover_lock: mode cover
cover_lock: depth 72
cover: vcd off
cover_lock: vcd off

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
