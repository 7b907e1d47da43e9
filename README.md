# word-pack

Digital blocks, in Verilog-2005, for the data chain of the FAST particle instrument: a
bit-true rebuild of its 1993 data compressor and the companion blocks around it. Each block
has its own RTL folder and file list, specification, tests and flow settings, and is usable
alone; the only files they share are the small wrappers in `rtl/common/`.

| block | top module | what it does | specification | state |
| --- | --- | --- | --- | --- |
| compressor | `fast_compressor` | 14-, 16- and 12-bit (BBF) count words to 8-bit quasi-log codes, over request/grant ports | `doc/compressor.rst` | release 1.0 |
| expander | `fast_expander` | ground side: code byte and mode back to a 16-bit count, step and error, valid/ready streams | `doc/expander.rst` | first version |
| counter bank | `fast_counter_bank` | `NUM_CH` 14-bit event counters, snapshot at each interval boundary, burst and averaged words to a write port | `doc/counter_bank.rst` | first version |
| formatter | `fast_frame_formatter` | telemetry minor frames (sync, ID, data or fill) serialized in NRZ-L, NRZ-M, NRZ-S or Bi-phase-L | `doc/formatter.rst` | first version |
| frame synchronizer | `pcm_frame_sync` | ground side: finds and holds minor-frame lock in a serial PCM stream, delivers each frame's words | `doc/frame_sync.rst` | first version |
| shared wrappers | -- | reset synchronizer, bit synchronizer, stream slice, 1R1W RAM | `doc/common.rst` | used by the blocks |

"First version" means: specification, RTL, lint and elab clean, the specification's tests
in Icarus and Verilator, bound checkers and cover points in Verilator, `make coverage` at its
thresholds, and one `make pnr` with gate-level tests. Formal proofs and a mutation campaign
exist for the compressor only.

## Compressor, release 1.0

A bit-true rebuild of the 1993 FAST particle-count data compressor. A job names a run of
16-bit count words in an accumulation memory; the block reads each word over a
request/grant read port, reduces it to one 8-bit quasi-log code with a single serial engine
(a shift register steered by a 5-bit cyclic state counter) and writes the code byte over a
request/grant write port. Three modes, chosen per job and held for the job: 14->8, 16->8
and 12->8 (BBF). The bytes follow *FAST Compression Maps* (D. W. Curtis, 7 April 1993);
where the maps leave a gap, the specification settles it (`doc/compressor.rst`, section
"Settled gaps").

Release 1.0 contains the seven units of `rtl/compressor/compressor.f` (job control, fetch,
engine, state counter, store, the top level and the shared reset synchronizer), the
specification, the tests, formal harnesses, mutant table and flow settings listed below. Its
entries in the known-issues list hold no data corruption and no hang for a memory and a sink
that keep the port rules of the specification (section "Top-level ports"; the memory is
reset with the block). The read port takes an answer in the grant cycle itself (read
latency 0) or any number of cycles later.

Parameter `ADDR_W` (default 10). One clock `clk` (50 MHz), active-low reset `rst_n`
(asynchronous assert, synchronized release). Every output comes from a flop.

| group | ports | role |
| --- | --- | --- |
| job | `job_valid`, `job_ready`, `job_mode`, `job_src_addr`, `job_dst_addr`, `job_count` | descriptor handshake: mode, first word, first byte, word count |
| done | `done_valid`, `done_illegal`, `done_error`, `busy` | one done pulse per accepted job, in order, with its status |
| read | `rd_req`, `rd_addr`, `rd_gnt`, `rd_data`, `rd_valid` | count words from the accumulation memory, one read in flight, latency 0 or more |
| write | `wr_req`, `wr_addr`, `wr_data`, `wr_illegal`, `wr_last`, `wr_gnt` | code bytes to the sink |

Figures (what ran on the released RTL):

- `make test BLOCK=compressor`: 30 runs, all passing (13 tests in Icarus, the same 13 in
  Verilator with the bound checkers, `top_xinit` from random initial state, `top_jobs`,
  `top_random` and `top_reset` with `ADDR_W` = 4). Every 16-bit word of every mode is
  checked against the table model through the engine (`engine_exhaustive`) and through the
  top level (`top_exhaustive`); `top_corners` runs its corner words again at read latency 0.
- Clocks per word (`make perf BLOCK=compressor`, `engine_exhaustive`): worst case 12
  (14->8), 14 (16->8), 8 (12->8). Per job (`top_perf`, grant every cycle, words of zero):
  with read data one cycle after the grant, first byte posted at clock 17 / 19 / 13 and a
  64-word job done at 774 / 902 / 518; with read latency 0, 16 / 18 / 12 and 773 / 901 /
  517; the limit is 20 clocks per word. A one-word 16->8 job at latency 1 is done at clock
  20, on the limit.
- `make coverage BLOCK=compressor`: 40/40 lines and 52/52 branches of its RTL, 68 of 68
  cover points hit.
- `make formal BLOCK=compressor`: seven harnesses, every property proved unbounded (abc
  pdr), every cover task reached.
- `make mutants BLOCK=compressor`: 30 faults, 28 killed by their tests, 2 proved
  equivalent by `eqy`, none waived.
- `make pnr BLOCK=compressor` (IHP SG13G2, 20 ns clock, 6 ns input and output delays): 875
  synthesized cells, 18,990 um2 placed; worst setup slack +11.774 ns (slow) and +12.995 ns
  (fast), worst hold slack +0.310 ns (slow) and +0.131 ns (fast); 0 of 1,143 signal nets
  unrouted, 0 router DRC violations; its gate-level tests `top_corners`, `top_jobs`,
  `top_reset` and `gls_reset` pass on the synthesized netlist.

## Expander

The ground-side inverse of the compression maps: a code byte and its mode (the compressor's
mode codes) give back a 16-bit count, the code's step (log2 of the counts it stands for) and
an error flag for the reserved mode. Two-stage pipeline (characteristic decode into the
stage-1 skid buffer, then one shifter for all modes into the output register); no table of
codes or values. Reconstruction rule per beat: floor (the smallest count that compresses to
the code) or mid-step. Specification: `doc/expander.rst`.

Parameter `TAG_W` (default 8). Ports: input stream `code_valid`, `code_ready`, `code_byte`,
`code_mode`, `code_last`, `code_tag`, with `rule_mid` sampled at each accepted beat; output
stream `count_valid`, `count_ready`, `count_value`, `count_step`, `count_error`,
`count_last`, `count_tag`. `code_ready` is a flop: no combinational path from `count_ready`.

Figures:

- `make test BLOCK=expander`: 19 runs, all passing: `fx_exhaustive` (every code of every
  mode, both rules, against a table model typed from the maps), `fx_corners`,
  `fx_round_trip` (every word of each mode's legal range against the compressor's reference
  model, and every code back through it), `fx_stream`, `fx_reserved_stream`, `fx_reset`,
  `fx_perf` and `fx_gls_reset` in Icarus and Verilator; `fx_xinit` from random initial
  state; `fx_stream` and `fx_reset` with `TAG_W` = 1.
- `make perf BLOCK=expander` (`fx_perf`): latency 2 clocks (target: at most 3); 1,000 codes
  back to back in 1,002 clocks (one code per clock).
- `make coverage BLOCK=expander`: 50/50 lines, 22/22 branches, 79 of 79 cover points.
- `make pnr BLOCK=expander`: 456 synthesized cells; worst setup slack +12.296 ns (slow) and
  +13.170 ns (fast), worst hold slack +0.309 ns (slow) and +0.131 ns (fast); 0 of 583
  signal nets unrouted, 0 router DRC violations; `fx_gls_reset`, `fx_corners` and
  `fx_reset` pass on the synthesized netlist.

## Counter bank

`NUM_CH` 14-bit saturating counters of asynchronous discriminator pulses (`ev_in`, through
`wp_sync_bit`); at each interval boundary (internal timer or `intv_strobe`) every count is
copied to a snapshot bank and the counter restarts in the same edge. A dump sequencer then
writes the snapshot as 16-bit burst words and, on the N-th interval of an averaging period,
the 16-bit saturating sums of an accumulator RAM (`wp_ram_1r1w`), into two ping-pong banks
per region, over a request/grant write port with the compressor's hold-until-grant rule.
Specification: `doc/counter_bank.rst`.

Parameters `NUM_CH` (default 16, 1 to 64) and `ADDR_W` (default 10). Ports: `ev_in`,
`enable`, `intv_strobe`; configuration `intv_len` (24 bits, 0 selects the strobe),
`avg_len` (N, 1 to 16), `burst_base`, `avg_base`; write port `wr_req`, `wr_addr`,
`wr_data`, `wr_gnt`; dump status `dump_valid` with `dump_bank`, `dump_avg`,
`dump_avg_bank`, `dump_seq`, `dump_sat`, `dump_partial`; `overrun`, `overrun_count`, `busy`.

Figures:

- `make test BLOCK=counter_bank`: 46 runs, all passing: 16 tests and `cb_gls_reset` in
  Icarus and Verilator, `cb_xinit` from random initial state, five tests each at
  `NUM_CH` = 1 and 64, `cb_banks` at `ADDR_W` = 6.
- `make perf BLOCK=counter_bank` (`cb_perf`, `cb_max_rate`; from the boundary edge to the
  edge where `dump_valid` is sampled high, grant every cycle): burst dump 19 clocks at
  `NUM_CH` = 16 (target 20), with averages 35 (target 38); at 1: 4 (5) and 5 (8); at 64: 67
  (68) and 131 (134). Every channel at f_clk/4 at once: no event lost (48,167 events at 16
  channels, 562,013 at 64).
- `make coverage BLOCK=counter_bank`: 32/32 lines, 72/72 branches, 50 of 50 cover points.
- `make pnr BLOCK=counter_bank` at `NUM_CH` = 16: 4,725 synthesized cells (975 flops, the
  accumulator RAM among them); worst setup slack +11.040 ns (slow) and +12.663 ns (fast),
  worst hold slack +0.301 ns (slow) and +0.123 ns (fast); 0 of 5,361 signal nets unrouted,
  0 router DRC violations; `cb_gls_reset` and `cb_latency` pass on the synthesized netlist.

## Formatter

Builds fixed-length telemetry minor frames (Class I structure of *Complex Format
Synchronization and Decommutation*, "Simple PCM frame formats"): a sync pattern of 2 to 4
words, a subframe ID word, then data bytes from an input stream, or the fill byte where no
byte is ready at the slot's sampling edge; optionally the complemented sync on the frame
whose ID is 0. Serialized MSB first at a bit period of 2 to 65,536 clocks in NRZ-L, NRZ-M,
NRZ-S or Bi-phase-L. Configuration is sampled once per frame; an out-of-range setting is
clamped and flagged, never a frame of the wrong length. Specification: `doc/formatter.rst`.

Ports: input stream `in_valid`, `in_ready`, `in_data`; configuration `cfg_enable`,
`cfg_sync_pattern`, `cfg_sync_len`, `cfg_frame_len`, `cfg_subframe_len`,
`cfg_sync_complement`, `cfg_fill`, `cfg_line_code`, `cfg_bit_period` (0 = 65,536); line
`line_out`, `bit_clk`, `bit_strobe`; status `frame_start`, `frame_id`, `frame_clamped`,
`fill_count`, `frames_sent`.

Figures:

- `make test BLOCK=formatter`: 25 runs, all passing: nine top-level tests against an
  independent receiver model (every line code at bit periods 2, 3, 4 and 65,536; input
  always, never and randomly ready; every sync length; shortest and longest frames;
  subframe lengths 1 and 256; configuration changes, clamping, enable and reset mid-frame;
  a random test), two unit tests and `ff_gls_reset`, in Icarus and Verilator; `ff_xinit` from
  random initial state.
- `make coverage BLOCK=formatter`: 52/52 lines, 46/46 branches, 52 of 52 cover points.
- `make pnr BLOCK=formatter`: 1,516 synthesized cells; worst setup slack +10.824 ns (slow)
  and +12.591 ns (fast), worst hold slack +0.311 ns (slow) and +0.131 ns (fast); 0 of 1,839
  signal nets unrouted, 0 router DRC violations; `ff_gls_reset`, `ff_enable` and `ff_reset`
  pass on the synthesized netlist.

## Frame synchronizer

The ground-side frame synchronizer for playback: it takes a serial PCM stream (`pcm_clk` and
`pcm_data`, asynchronous, through `wp_sync_bit`, up to 10 Mbps at 50 MHz), decodes NRZ-L,
NRZ-M or NRZ-S, finds the minor frames by correlating the last 32 bits with the sync
pattern within a bit-error tolerance (SEARCH, CHECK, LOCK, FLYWHEEL, after *USB Input-based
PCM Decommutation by Software*, sections 4.2 and 4.3), keeps lock through bit errors,
missing syncs and, with the slip window, one-bit slips, and delivers every word of each
frame in LOCK and FLYWHEEL with its index, frame number, subframe index and frame quality.
Subframe lock by consecutive ID words or by the complemented sync. Specification:
`doc/frame_sync.rst`.

Ports: `pcm_clk`, `pcm_data`, `restart`; configuration (sampled on entry to SEARCH)
`cfg_sync_pattern`, `cfg_sync_len`, `cfg_frame_len`, `cfg_search_tol`, `cfg_check_tol`,
`cfg_lock_tol`, `cfg_check_frames`, `cfg_flywheel_frames`, `cfg_polarity`, `cfg_line_code`,
`cfg_slip_window`, `cfg_sf_mode`, `cfg_sf_id_pos`, `cfg_subframe_len`, `cfg_sf_check_frames`;
words (no backpressure) `out_valid`, `out_word`, `out_word_index`, `out_frame_start`,
`out_frame_num`, `out_sf_index`, `out_sf_lock`, `out_sync_found`, `out_sync_errors`,
`out_inverted`; status `stat_state`, `stat_sf_lock`, `stat_frames_locked`,
`stat_lock_losses`, `stat_slips`.

Figures:

- `make test BLOCK=frame_sync`: 39 runs, all passing: 15 top-level tests against a bit-level
  model of the specification's state machine (every transition, every tolerance edge,
  flywheel, slips both ways, false syncs, polarity, line codes, bit errors, subframe lock by
  ID and by complemented sync, restart, configuration, reset, random data, counters), three
  unit tests and `fs_gls_reset`, in Icarus and Verilator; `fs_xinit` from random initial
  state. The stream generator runs the bit clock at 5 clocks per bit and slower, at random
  phase with jitter.
- `make perf BLOCK=frame_sync`: lock at bit n0 + C x F (the sync of the (C+1)-th frame) in
  all 17 cases of `fs_acquire` (C = 1 to 7); t errors accepted and t + 1 refused for t = 0
  to 7 in SEARCH, CHECK and LOCK; W missing syncs held and SEARCH at the (W+1)-th, for W =
  1, 7, 11, 15; 8 one-bit slips recovered in LOCK with the window on, no lock lost;
  `fs_random_data`: 500,000 bits of random data at zero tolerance, no CHECK entered.
- `make test BLOCK=system` (`sys_loopback`, Icarus and Verilator): the formatter's line into
  the synchronizer in nine rounds (NRZ-L, NRZ-M, NRZ-S, bit periods 5 to 26 clocks, sync
  lengths 2 to 4, ID word or complemented sync, bit errors in the syncs): every round locks
  at the 4th frame with no loss, and every data byte and fill slot of every delivered frame
  is checked in order.
- `make coverage BLOCK=frame_sync`: 62/62 lines, 120/120 branches, 60 of 60 cover points.
- `make pnr BLOCK=frame_sync`: 2,362 synthesized cells; worst setup slack +11.087 ns (slow)
  and +12.699 ns (fast), worst hold slack +0.303 ns (slow) and +0.129 ns (fast); 0 of 2,551
  signal nets unrouted, 0 router DRC violations; `fs_gls_reset` and `fs_polarity` pass on the
  synthesized netlist.

## Shared wrappers

`rtl/common/`: `wp_reset_sync` (asynchronous assert, release two edges after `rst_n`
rises), `wp_sync_bit` (two-flop synchronizer per independent bit), `wp_stream_slice`
(valid/ready slice, a two-entry skid buffer with every output from a flop) and
`wp_ram_1r1w` (one synchronous write and one synchronous read port, read-first, flops at
these sizes). Specification: `doc/common.rst`. `make test BLOCK=common`: `wp_slice_stream`,
`wp_sync_levels` and `wp_ram_rw` in Icarus, Verilator and from random initial state, 9
runs, all passing; the bound slice checker runs in the slice's own test.

## Build and test

Run from the repository root; everything is built under `build/` (logs in `build/logs/`).
Each block registers its file list, testbenches and tests in `tests/<block>/tests.mk` (the
format is described at the top of `tests/compressor/tests.mk`); `common` and `system` register
tests only. Each target runs every registered block that has the files for it and names the
blocks it does not run, with the reason; `BLOCK=<name>` runs one block, and an unknown name fails.

    make -k -j$(nproc) --output-sync=target VL_JOBS=2 ci    # what CI runs (.ci/run)
    make lint elab test    # also each of coverage, formal, mutants, perf; BLOCK=<name> for one
    make pnr               # release flow only, not per landing; needs FLOW_HOME, PDK_ROOT
    make clean

`.ci/run` on a fresh clone of this release, on an 8-core machine: 560 s wall, lint, elab,
formal, mutants and coverage passing, and `170 passed, 0 failed` (compressor 30, counter
bank 46, expander 19, formatter 25, frame synchronizer 39, system 2, common 9). It was not
timed on a 2-core machine.

- `make ci`: `lint`, `elab`, `formal`, `mutants`, `coverage` and every test run, as jobs of one
  make side by side; the `test` summary waits for all of them (GNU make 4.4's `.WAIT`), so its
  closing line is the last line. With `-k`, a failure anywhere still lets every run finish and
  fails the exit status. No run is made twice: `coverage` and `mutants` read the results of
  the test runs.
- `make lint`: for each block with a top module, Verilator `--lint-only -Wall` on its file list
  (`FLIST_<block>`, compressor: `rtl/compressor/compressor.f`) with the waivers of
  `rtl/lint_waivers.vlt` (each with its reason), and slang with `-Wextra -Werror`; both on each
  localparam include file alone too (compressor: `fc_defs.vh`); then Verible's format check
  (`.verible-format`) on every `.v`, `.vh`, `.sv` and `.svh` file under `rtl/`, `tests/` and
  `formal/` (with `BLOCK`, under that block's folders). A missing tool fails the target.
- `make test`: builds each testbench in Verilator (with `--assert`, the bound checkers, the
  block's cover points and line and branch coverage) and in Icarus (the bound checkers, cover
  points and bind files are compiled in Verilator builds only), plus a Verilator build from
  random initial state (`--x-initial unique --x-assign unique`, run with
  `+verilator+rand+reset+2`) and the Verilator builds with parameter overrides that a block
  names (compressor: `narrow`, `ADDR_W` = 4). A run is `<sim>/<test>`: `icarus/`,
  `verilator/`, `verilator-xinit/` or `verilator-<variant>/`. Every run uses its test's fixed
  default seed under a 600 s time limit. A run passes only if it exits 0, prints
  `RESULT: PASS <test>` and prints no failure or error line; a build error, a crash, a
  time-out or a missing result line is a failure. Before the closing line it prints the
  `CLOCKS` and `PERF` figures of each block's figure runs (compressor: the Verilator runs of
  `engine_exhaustive` and `top_perf`). The last line is `N passed, N failed`, over every run
  of the selected blocks; the target fails if any run outside `KNOWN_FAIL` (the Makefile's one
  list of `sim:test` pairs) fails. `make test SEED=<n>` passes `+seed=<n>` to every run;
  `XSEED=<n>` sets the Verilator seed of the random-initial-state runs.
- `make perf`: runs each block's figure runs and prints their `CLOCKS` and `PERF` lines.
- `make elab`: for each block with a top module, Yosys reads the file list with `read_slang`,
  flattens the top and fails on any latch, combinational loop, undriven or multiply driven
  net, or register initial value; it prints the cell count after `opt`.
- `make formal`: every `formal/<block>/*.sby`, one job each; each harness has a prove task
  (abc pdr, unbounded) and a cover task that shows its properties are not vacuous. An
  undecided or timed-out task fails the target. The same properties run as concurrent SVA in
  the bound checkers.
- `make mutants`: each block's table of deliberate one-line RTL faults (compressor: the 30 of
  `tests/mutants/mutants.tsv`, lines drawn once with `shuf`, the command in the table's header),
  one job each: applied to a copy of `rtl/` under `build/mutants/<block>/` and run against the
  test the table names; a fault proved equivalent names its `eqy` configuration instead. The
  named tests' results on the unchanged RTL are this build's own Icarus runs of them (those of
  `make test`), and each must pass. Fails on any survivor that is not proved or waived, or a
  table that is not 30 faults, half in control logic, with at most two waived.
- `make coverage`: per block, over the coverage data that the block's `verilator/` and
  `verilator-xinit/` runs wrote (the runs of `make test`; variant runs are not counted), then
  `tests/coverage_report.sh` with the block's file list and cover-point file: line and branch
  coverage of its RTL must each reach 90%, and every cover point (compressor:
  `tests/compressor/fc_cover.sv`, one per cover point of the specification's test plan) must
  be hit. Exclusions would go in `rtl/coverage_waivers.vlt`, each with its reason; there are
  none.
- `make pnr` (release, not per landing): for each block with `flow/<block>/config.mk`
  (compressor: IHP SG13G2 at 50 MHz), empties `build/pnr/<block>`, runs the OpenROAD flow
  (`$FLOW_HOME`), then the shared sign-off check `flow/signoff.tcl` (fails on negative setup
  or hold slack at the slow or fast corner, an unrouted net, a router DRC violation, an
  unconstrained endpoint, or a missing or unparsed report), then the block's gate-level tests,
  and prints the figures. `NUM_CORES` defaults to 4.
- `make gls`: the synthesized netlist (`1_2_yosys.v`, or `GLS_NETLIST=<file>` with
  `BLOCK=<name>`) in Icarus with the kit's cell models, zero delay, flops from X; compressor:
  `top_corners`, `top_jobs`, `top_reset` and `gls_reset`.

| block | simulator | testbench | tests |
| --- | --- | --- | --- |
| compressor | Verilator, Icarus | `tb_fc_state_counter` | `counter_sequences` |
| compressor | Verilator, Icarus | `tb_fc_engine` | `engine_exhaustive`, `engine_backpressure`, `engine_reset` |
| compressor | Verilator, Icarus | `tb_fc_fetch` | `fetch_cycles` |
| compressor | Verilator, Icarus | `tb_fc_store` | `store_cycles` |
| compressor | Verilator, Icarus | `tb_gls_reset` | `gls_reset` |
| compressor | Verilator, Icarus | `tb_fast_compressor` | `top_exhaustive`, `top_corners`, `top_jobs`, `top_random`, `top_reset`, `top_perf` |
| compressor | Verilator, random initial state | `tb_fast_compressor` | `top_xinit` |
| compressor | Verilator, `ADDR_W` = 4 | `tb_fast_compressor` | `top_jobs`, `top_random`, `top_reset` |
| expander | Verilator, Icarus | `tb_fast_expander` | `fx_exhaustive`, `fx_corners`, `fx_round_trip`, `fx_stream`, `fx_reserved_stream`, `fx_reset`, `fx_perf` |
| expander | Verilator, Icarus | `tb_fx_gls_reset` | `fx_gls_reset` |
| expander | Verilator, random initial state | `tb_fast_expander` | `fx_xinit` |
| expander | Verilator, `TAG_W` = 1 (`tag1`) | `tb_fast_expander` | `fx_stream`, `fx_reset` |
| counter bank | Verilator, Icarus | `tb_fast_counter_bank` | `cb_latency`, `cb_max_rate`, `cb_narrow`, `cb_random_phase`, `cb_counter_sat`, `cb_acc_sat`, `cb_avg_len`, `cb_banks`, `cb_strobe`, `cb_timer`, `cb_enable`, `cb_overrun`, `cb_overrun_sat`, `cb_reset`, `cb_random`, `cb_perf` |
| counter bank | Verilator, Icarus | `tb_cb_gls_reset` | `cb_gls_reset` |
| counter bank | Verilator, random initial state | `tb_fast_counter_bank` | `cb_xinit` |
| counter bank | Verilator, `NUM_CH` = 1 (`ch1`) and 64 (`ch64`) | `tb_fast_counter_bank` | `cb_latency`, `cb_max_rate`, `cb_overrun`, `cb_random`, `cb_perf` |
| counter bank | Verilator, `ADDR_W` = 6 (`aw6`) | `tb_fast_counter_bank` | `cb_banks` |
| formatter | Verilator, Icarus | `tb_fast_frame_formatter` | `ff_line_codes`, `ff_input_gaps`, `ff_sync_lengths`, `ff_frame_lengths`, `ff_config_change`, `ff_config_clamp`, `ff_enable`, `ff_reset`, `ff_random` |
| formatter | Verilator, Icarus | `tb_ff_line_encoder`, `tb_ff_serializer`, `tb_ff_gls_reset` | `ff_encoder_codes`, `ff_serializer_cells`, `ff_gls_reset` |
| formatter | Verilator, random initial state | `tb_fast_frame_formatter` | `ff_xinit` |
| frame synchronizer | Verilator, Icarus | `tb_pcm_frame_sync` | `fs_acquire`, `fs_tolerance_edges`, `fs_flywheel`, `fs_slip`, `fs_false_sync`, `fs_polarity`, `fs_line_codes`, `fs_bit_errors`, `fs_subframe_id`, `fs_subframe_comp`, `fs_restart`, `fs_config`, `fs_reset`, `fs_random_data`, `fs_counters` |
| frame synchronizer | Verilator, Icarus | `tb_fs_bit_in`, `tb_fs_correlator`, `tb_fs_frame_fsm`, `tb_fs_gls_reset` | `fs_bit_in_codes`, `fs_correlator_counts`, `fs_fsm_transitions`, `fs_gls_reset` |
| frame synchronizer | Verilator, random initial state | `tb_pcm_frame_sync` | `fs_xinit` |
| system | Verilator, Icarus | `tb_sys_loopback` | `sys_loopback` (formatter into frame synchronizer) |
| common | Verilator, Icarus, random initial state | `tb_wp_stream_slice`, `tb_wp_sync_bit`, `tb_wp_ram_1r1w` | `wp_slice_stream`, `wp_sync_levels`, `wp_ram_rw` |

A test is chosen with `+test=<name>` and its seed with `+seed=<n>`; it ends with one line
`RESULT: PASS <test>` or `RESULT: FAIL <test> <reason>`. What each test does is in its block's
specification, section "Test plan".

## Layout

    rtl/common/              shared wrappers: reset and bit synchronizers, stream slice, RAM
    rtl/<block>/             a block's units, its localparam include file, its file list
                             <block>.f and its lint waivers (each with its reason)
    rtl/lint_waivers.vlt     Verilator lint waivers shared by every block
    rtl/coverage_waivers.vlt coverage exclusions, each with its reason (none)
    tests/<block>/           a block's testbenches, models, bound checkers, cover points
                             and tests.mk, its registration with the Makefile (the format is
                             described in tests/compressor/tests.mk)
    tests/common/            unit tests of the shared wrappers
    tests/system/            tests of two blocks together (formatter into synchronizer)
    tests/mutants/           the compressor's mutant table, its runner, two eqy configurations
    tests/run_test.sh        runs one simulation under a time limit and records its verdict
    tests/coverage_report.sh merges coverage data and checks it
    formal/compressor/       SymbiYosys harnesses and their .sby files
    flow/<block>/            OpenROAD flow settings and timing constraints of a block
    flow/signoff.tcl         the sign-off check of make pnr, for every block
    doc/<block>.rst          the specifications (doc/common.rst: the shared wrappers)
    Makefile, .ci/run        build targets; CI entry point

## Known issues

One list for every block, the block first on each line. Runs listed as `sim:test` would also
be in the Makefile's `KNOWN_FAIL` (they still run and are reported, and the closing line
counts them, but they do not fail `make test`); no run is listed there now. None of the
compressor's entries is a data corruption or a hang of a block whose memory and sink keep the
port rules of its specification.

- all blocks: `make pnr`'s sign-off check finds nets with no wire, not opens inside a wire;
  no LVS and no KLayout DRC deck run in it. One SPEF extraction serves both corners. The
  gate-level tests are zero-delay, so they test no timing.
- all blocks: hold slack at the fast corner is +0.12 to +0.13 ns (between synchronizer
  flops), the thinnest margin of each layout; the flow sets no extra hold margin.
- all blocks: the random-initial-state runs use one Verilator seed (`XSEED`, default 1).
- all blocks: line and branch coverage count no points on continuous assignments; toggle and
  expression coverage are not collected. The compressor's counter toggle enables and
  descriptor check are measured only by its cover points.
- all blocks: `make lint` checks each block at its default parameters; the counter bank at
  `NUM_CH` = 1 and 64 is compiled and run by the `ch1` and `ch64` variant builds of
  `make test` (Verilator `-Wall` is not applied to them).
- companion blocks: no formal harnesses and no mutant tables yet (the compressor has both);
  they come with each block's release.
- build: `make -j` counts jobs, not cores; each `sby` job runs two engines and each Verilator
  build `VL_JOBS` threads, so CI can load more cores than it was given.
- build: the Verilator test builds carry line and branch coverage (so that `make coverage`
  reads the data of the test runs); no uninstrumented Verilator build is run.
- build: on a failing CI run, make's own messages can follow the `N passed, N failed` line.
- compressor: the flow's final report flags a clock-buffer fanout of 16 against a limit of 8
  (`clkbuf_0_clk`); timing is met, the flag is not among the sign-off criteria, and the
  sign-off check does not read it (the fanout count crashes this OpenROAD build).
- compressor: the checkers' no-X properties cannot fire: Verilator is two-state, and Icarus
  builds leave the checkers out. X after reset is caught only by the testbenches' value
  checks in the Icarus runs, which start from X.
- compressor: the port checker's "one done per accepted job" is a safety check; a hang with
  `busy` high is left to each test's cycle watchdog. The checkers skip about one clock after
  each reset, so that a reset pulse shorter than a clock is not taken for a dropped request.
- compressor: the read port relies on the memory being reset with the block (a port rule of
  the specification, section "Reset"): an answer to a read granted before a reset that came
  after the next read is granted would be taken as that read's data. The memory model is
  reset with the block, so no test drives a memory that is not; hardening would need a tag
  on the port.
- compressor: the memory model answers at latency 0 only with no other read queued, so a
  master with two reads in flight is never offered latency 0 (the port checker flags two in
  flight). Latencies of 100 cycles and more come about three times each in `top_random` and
  `top_xinit`.
- compressor: the two terms added to `fc_fetch` for a latency-0 answer are not among the
  mutant table's drawn lines; faults dropping either were tried by hand and are caught by
  `fetch_cycles` and `top_corners`.
- compressor: `fc_store`'s same-edge refill is checked only by the unit test `store_cycles`:
  at the top level, with one read in flight, bytes never arrive back to back.
- compressor: `make test` runs `ADDR_W` = 10 and, for three top-level tests, 4; the formal
  harnesses use 3 (top) and 4 (units) and model the asynchronous reset as synchronous
  (Yosys `async2sync`).
- compressor: the 12->8 rule that ends a word in an off-sequence state (Q4 = 0) is reachable
  only by an upset; `make formal` proves it, no simulation reaches it.
- compressor: two mutants are equivalent at the top level (`fc_fetch`'s `fe_arrive` term when
  clearing its outstanding flag, `fc_store`'s gating of `st_done_illegal`); `make mutants`
  kills only in Icarus, so it does not exercise the bound checkers.
- compressor: `tb_fc_engine` and `tb_fc_state_counter` seed `$urandom`, so a seed gives
  different stimulus in Icarus and in Verilator; the other testbenches use their own
  generator, but a few cycle totals still differ by one or two between the simulators,
  where a test thread and a monitor wake at the same edge.
- compressor: a stream of words that stop at once (MSL 13 in 14->8) costs about 3 clocks
  per word at read latency 1 and 2 at latency 0, set by the one read in flight; worked out
  from the design, not measured.
- compressor: `fc_formal_top`'s proof takes about 11 s alone, but once took 175 s on a
  heavily loaded machine, against its 240 s limit.
- expander: the codes of illegal 14->8 words and of 12->8 words with D15 set come back as
  the legal row of the same byte, with no flag: the byte carries no trace of the illegal
  word (the compressor's illegal flag travels beside it).
- expander: `fx_round_trip` streams every code of modes 0 to 2 through the block under both
  rules and checks each of the 114,688 legal words against those recorded outputs in a
  zero-time loop; it does not stream each word (that repeats the same 1,536 beats).
- expander: the shared stream-slice checker is not bound inside the expander, because it
  holds the whole slice payload to the stream rule and `rule_mid` may change at any time;
  the expander's own checkers cover its ports.
- expander: two hand-made faults (skid-before-input priority swapped, error mask on the
  value removed) survive the tests; read as equivalent, not proved.
- counter bank: a boundary in the clock that posts a dump's last word counts as an overrun
  (one flop decides), although the snapshot bank would be free; it costs one clock of margin
  per interval.
- counter bank: a lost N-th interval drops that period's sums (no averaged words, the next
  period starts afresh); `dump_sat` is also set by a word exactly at its ceiling.
- counter bank: `NUM_CH` outside 1 to 64 is not refused at elaboration (documented only).
- counter bank: a rising edge at random phase is always counted at the third edge in
  simulation (no metastability), so the model's allowance for the fourth is never used.
- counter bank, formatter, expander: bound checkers and cover points name internal RTL
  signals; a rename in the RTL breaks the Verilator builds.
- counter bank, formatter: some Icarus runs are long (`cb_acc_sat` about 80 s,
  `ff_line_codes` about 225 s, `ff_config_clamp` about 70 s: the P = 65,536 frames and the
  saturation runs); the Verilator runs of the same tests take seconds.
- formatter: the `frames_sent` saturation phase of `ff_random` (65,536 frames) runs in the
  Verilator builds only; the Icarus run prints that it was left out.
- formatter: the configuration inputs, `cfg_enable` included, are taken as synchronous to
  `clk`; there is no synchronizer (the specification says so).
- formatter: a byte that arrives after its slot's sampling edge waits for the next data
  slot, and a setting changed during a frame's last slot applies a frame later (both by the
  one-word-ahead rule of the specification).
- formatter: in Bi-phase-L the rising edge of `bit_clk` sits on the mid-cell transition, so
  it cannot sample a Bi-phase-L line; a receiver decodes that code from the line.
- formatter: reset loses a byte already taken from the input for a slot not yet sent.
- formatter: one hand-made fault (period and line code reloaded at every word take)
  survives; read as equivalent, not proved. The sequencer checker has no "ID below the
  subframe length" property; the receiver model checks the ID sequence.
- common: the wrappers' unit tests were run against faults applied at their ports only; the
  wrappers have no mutant table, no coverage report of their own (they are covered inside
  the blocks that use them) and `wp_reset_sync` has no unit test.
- frame synchronizer: `fs_random_data` runs 500,000 bits in Verilator against the
  specification's test plan figure of 10^7 (what fits in about 20 s with coverage on);
  Icarus runs 10^5. `fs_bit_errors` (25,000 bits per rate) and `fs_counters` (no
  saturation) are shorter in Icarus than in Verilator.
- frame synchronizer: only one alternate sync candidate is kept in CHECK, so a second false
  match inside the same frame still costs one frame of lock time.
- frame synchronizer: a slip that comes with a missing sync is not recovered by the slip
  window (tested in LOCK only); FLYWHEEL and SEARCH find the stream again.
- frame synchronizer: in complemented-sync subframe mode, automatic polarity is read as
  normal (the two cases cannot be told apart); Bi-phase-L is not decoded (read as NRZ-L).
- frame synchronizer: the shift register holds zeros after reset, so a pattern within the
  search tolerance of all zeros could match them.
- frame synchronizer: the state-machine model of the top-level tests and that of
  `fs_fsm_transitions` are the same author's reading of the specification, not independent
  of each other. The bench never puts a bit-clock edge on a `clk` edge, so capture one edge
  late (metastability) is not modelled; bit errors in `sys_loopback` go into sync cells only.
- frame synchronizer: one hand-made fault (the delivery flag never dropped in SEARCH)
  survives; read as equivalent, not proved.
- frame synchronizer: some Icarus runs are long (`fs_random_data` about 60 s, `fs_acquire`
  about 54 s, `fs_bit_errors` about 45 s on a loaded machine).

## Tools

| tool | version | used by |
| --- | --- | --- |
| Verilator | 5.052 | `lint`, `test`, `perf` |
| Icarus Verilog | 13.0 | `test` |
| slang | 11.0.0 | `lint` |
| Yosys (with `read_slang`) | 0.69 | `elab` |
| Verible (`verible-verilog-format`) | build of 2026-06-09 | `lint` |
| GNU make, g++, coreutils `timeout` | make 4.4.1 (`ci` needs 4.4 or later), g++ 12.4 | all targets |
| OpenROAD flow scripts, IHP SG13G2 kit | as installed in `$FLOW_HOME`, `$PDK_ROOT` | `pnr` |

The EDA tools are expected on `PATH` at these versions; `.ci/run` checks for each and
installs only make, g++ and coreutils from the distribution when they are missing.
