# word-pack

Digital blocks, in Verilog-2005, for the data chain of the FAST particle instrument: a
bit-true rebuild of its 1993 data compressor, the companion blocks around it, the on-board
payload subsystem that joins three of them, and a bit synchronizer for the ground side. Each
block has its own RTL folder and file list, specification, tests and flow settings, and is
usable alone; the only files they share are the small wrappers in `rtl/common/` (the payload
uses three blocks through their top modules and file lists).

| block | top module | what it does | specification | state |
| --- | --- | --- | --- | --- |
| compressor | `fast_compressor` | 14-, 16- and 12-bit (BBF) count words to 8-bit quasi-log codes, over request/grant ports | `doc/compressor.rst` | release 1.0 |
| expander | `fast_expander` | ground side: code byte and mode back to a 16-bit count, step and error, valid/ready streams | `doc/expander.rst` | release 1.0 |
| counter bank | `fast_counter_bank` | `NUM_CH` 14-bit event counters, snapshot at each interval boundary, burst and averaged words to a write port | `doc/counter_bank.rst` | release 1.0 |
| formatter | `fast_frame_formatter` | telemetry minor frames (sync, ID, data or fill) serialized in seven line codes | `doc/formatter.rst` | release 1.0 |
| frame synchronizer | `pcm_frame_sync` | ground side: finds and holds minor-frame lock in a serial PCM stream, delivers each frame's words | `doc/frame_sync.rst` | release 1.0 |
| payload subsystem | `fast_payload` | counter bank, accumulation memory on an SRAM macro, compressor, packetizer, code FIFO and formatter on one clock: pulses in, telemetry line out | `doc/payload.rst` | first version, layout open |
| bit synchronizer | `pcm_bit_sync` | ground side: recovers the bit clock from the line alone, decodes seven line codes, regenerated bit clock and data | `doc/bit_sync.rst` | release 1.0.3 |
| shared wrappers | -- | reset and bit synchronizers, stream slice, 1R1W and one-port RAMs, RNRZ-L randomizer and derandomizer | `doc/common.rst` | used by the blocks |

"Release 1.0" means: all the block's features, its specification, RTL, lint and elab clean,
the specification's tests in Icarus and Verilator, bound checkers and cover points, `make
coverage` at its thresholds, `make formal` and a mutation campaign of 30 drawn faults, and
`make pnr` with gate-level tests on the released RTL; its known issues hold no data corruption
and no hang. "First version" means a block whose release is not complete: the payload has its
formal proofs, mutants and cover points, and its layout is not closed yet (see its section and
the known issues).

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
  pdr; `fc_formal_top` and `fc_formal_job_ctrl` by k-induction with smtbmc, with strengthening
  invariants that tie the harness's counters to the design's state), every cover task reached.
- `make mutants BLOCK=compressor`: 30 faults, 28 killed by their tests, 2 proved
  equivalent by `eqy`, none waived.
- `make pnr BLOCK=compressor` (IHP SG13G2, 20 ns clock, input and output delays of 6 ns for
  setup and 0 ns for hold, hold repaired to a 0.1 ns margin): 875 synthesized cells; worst
  setup slack +11.216 ns (slow) and +12.756 ns (fast), worst hold slack +0.287 ns (slow) and
  +0.106 ns (fast), on paths from the input ports (`job_count` into the job slot, `rd_data`
  into the word buffer) through 89 hold buffers; 0 of 1,232 signal nets unrouted, 0 router DRC
  violations (the router's checker on the final database: 0 markers); its gate-level tests
  `top_corners`, `top_jobs`, `top_reset` and `gls_reset` pass on the synthesized netlist.

## Expander, release 1.0

The ground-side inverse of the compression maps: a code byte and its mode (the compressor's
mode codes) give back a 16-bit count, the code's step (log2 of the counts it stands for) and
an error flag for the reserved mode. Two-stage pipeline (characteristic decode into the
stage-1 skid buffer, then one shifter for all modes into the output register); no table of
codes or values. Reconstruction rule per beat: floor (the smallest count that compresses to
the code) or mid-step. Specification: `doc/expander.rst`.

Release 1.0 contains the units of `rtl/expander/expander.f` (`fx_decode`, `fx_place`, the top
level and the shared `wp_stream_slice` and `wp_reset_sync`), the specification, the tests, the
formal harnesses of `formal/expander/` and `formal/common/`, the mutant tables of
`tests/expander/mutants/` and the flow settings. None of its known issues is a data corruption
or a hang.

Parameter `TAG_W` (default 8). Ports: input stream `code_valid`, `code_ready`, `code_byte`,
`code_mode`, `code_last`, `code_tag`, with `rule_mid` sampled at each accepted beat; output
stream `count_valid`, `count_ready`, `count_value`, `count_step`, `count_error`,
`count_last`, `count_tag`. `code_ready` is a flop: no combinational path from `count_ready`.

Figures (what ran on the released RTL):

- `make test BLOCK=expander`: 19 runs, all passing: `fx_exhaustive` (every code of every
  mode, both rules, against a table model typed from the maps), `fx_corners`,
  `fx_round_trip` (every word of each mode's legal range against the compressor's reference
  model, and every code back through it), `fx_stream`, `fx_reserved_stream`, `fx_reset`,
  `fx_perf` and `fx_gls_reset` in Icarus and Verilator; `fx_xinit` from random initial
  state; `fx_stream` and `fx_reset` with `TAG_W` = 1. The port checker also holds every
  delivered beat's value and step to the decode tables (`a_value`).
- `make perf BLOCK=expander` (`fx_perf`): latency 2 clocks (target: at most 3); 1,000 codes
  back to back in 1,002 clocks (one code per clock).
- `make coverage BLOCK=expander`: 50/50 lines, 22/22 branches, 79 of 79 cover points.
- `make formal BLOCK=expander`: two harnesses, every property proved unbounded (abc pdr;
  `fx_formal_value` by k-induction with smtbmc and strengthening invariants),
  every cover task reached. `fx_formal_top` (`TAG_W` = 2) follows a beat picked at random:
  beats out equal beats in minus the beats held (no loss, no duplicate, order kept); valid
  and payload hold while stalled; `code_ready` is a function of flops; a reserved-mode beat
  gives value 0, step 0 and the error flag; every output 0 in reset. `fx_formal_value`: the
  picked beat's value and step are those of the decode tables (typed into the harness) for
  its code, mode and rule. `make formal BLOCK=common` (`wp_formal_slice`): the stream slice
  loses, duplicates and reorders no beat, and its `in_ready` comes from a flop. Each property
  is also concurrent SVA in the bound checkers, run in every Verilator build.
- `make mutants BLOCK=expander`: 30 drawn faults (15 control, 15 datapath, the `shuf` draw in
  the table's header), 29 killed by their tests, 1 proved equivalent by `eqy` (M15: the
  slice's output data reset value, never read without its valid flag), none waived. The two
  faults made by hand earlier (skid-before-input priority swapped in `wp_stream_slice`; the
  reserved-mode mask on the value removed) are proved equivalent by `eqy`
  (`tests/expander/mutants/handmade.tsv`, run by `make mutants`).
- `make pnr BLOCK=expander` (on the released RTL, unchanged since the first version; hold
  timed at every port, 0 ns minimum delays, repaired to a 0.1 ns margin): 456 synthesized
  cells; worst setup slack +11.596 ns (slow) and +12.881 ns (fast), worst hold slack +0.311 ns
  (slow) and +0.131 ns (fast), between the reset synchronizer's flops (from the input ports
  +0.132 ns at the fast corner, `code_last` into the skid buffer), 32 hold buffers; 0 of 615
  signal nets unrouted, 0 router DRC violations (checker: 0 markers); `fx_gls_reset`,
  `fx_corners` and `fx_reset` pass on the synthesized netlist.

## Counter bank, release 1.0

`NUM_CH` 14-bit saturating counters of asynchronous discriminator pulses (`ev_in`, through
`wp_sync_bit`); at each interval boundary (internal timer or `intv_strobe`) every count is
copied to a snapshot bank and the counter restarts in the same edge. A dump sequencer then
writes the snapshot as 16-bit burst words and, on the N-th interval of an averaging period,
the 16-bit saturating sums of an accumulator RAM (`wp_ram_1r1w`), into two ping-pong banks
per region, over a request/grant write port with the compressor's hold-until-grant rule. A
boundary at the edge that posts a dump's last word takes its snapshot and starts the next
dump at once, on the other bank, with the bases sampled at that boundary and its own sequence
number (`doc/counter_bank.rst`, section "Back-to-back dumps"); only a boundary while a dump
still writes after its edge overruns. Specification: `doc/counter_bank.rst`.

Release 1.0 contains the units of `rtl/counter_bank/counter_bank.f` (`cb_event_in`,
`cb_interval`, `cb_counters`, `cb_dump`, the top level and the shared `wp_reset_sync`,
`wp_sync_bit`, `wp_ram_1r1w` and `wp_stream_slice`), the specification, the tests, three formal
harnesses, the mutant table and the flow settings. Its known issues hold no data corruption and
no hang for a sink that keeps the port rules of the specification (section "Top-level ports").

Parameters `NUM_CH` (default 16, 1 to 64) and `ADDR_W` (default 10). Ports: `ev_in`,
`enable`, `intv_strobe`; configuration `intv_len` (24 bits, 0 selects the strobe),
`avg_len` (N, 1 to 16), `burst_base`, `avg_base`; write port `wr_req`, `wr_addr`,
`wr_data`, `wr_gnt`; dump status `dump_valid` with `dump_bank`, `dump_avg`,
`dump_avg_bank`, `dump_seq`, `dump_sat`, `dump_partial`; `overrun`, `overrun_count`, `busy`.

Figures (what ran on the released RTL):

- `make test BLOCK=counter_bank`: 50 runs, all passing: 17 tests and `cb_gls_reset` in
  Icarus and Verilator, `cb_xinit` from random initial state, six tests each at `NUM_CH` = 1
  and 64 (`cb_latency`, `cb_max_rate`, `cb_overrun`, `cb_random`, `cb_perf`, `cb_last_post`),
  `cb_banks` at `ADDR_W` = 6. `cb_last_post` puts a timer or strobe boundary on the edge of a
  dump's last post (by the first word's grant delay and by a last word held to that edge) and
  one clock either side, for burst and averaged dumps, with the bases changed at the boundary;
  it fails on the first version's rule.
- `make perf BLOCK=counter_bank` (`cb_perf`, `cb_max_rate`; from the boundary edge to the
  edge where `dump_valid` is sampled high, grant every cycle): burst dump 19 clocks at
  `NUM_CH` = 16 (target 20), with averages 35 (target 38); at 1: 4 (5) and 5 (8); at 64: 67
  (68) and 131 (134). Every channel at f_clk/4 at once: no event lost (48,167 events at 16
  channels, 562,013 at 64).
- `make coverage BLOCK=counter_bank`: 32/32 lines, 74/74 branches, 53 of 53 cover points.
- `make formal BLOCK=counter_bank`: three harnesses, every property proved unbounded (abc
  pdr), every cover task reached. `cb_formal_counters` (`NUM_CH` = 2): each snapshot is the
  count of a reference counter that saturates at 16,383. `cb_formal_interval` (interval
  lengths 0 to 7): run, boundary timing of timer and strobe, sequence number, first and last
  interval of a period against N. `cb_formal_dump` (`NUM_CH` = 2, `ADDR_W` = 3): a snapshot is
  taken exactly at a boundary with no dump writing after its edge, otherwise the overrun
  pulse; one `dump_valid` per dump taken, with its bank, flags and number; every write inside
  the region of the bank its dump names; request and payload held until the grant; with
  grant every cycle a dump ends within `NUM_CH` + 4 and 2 x `NUM_CH` + 6 clocks. Each property
  is also concurrent SVA in the bound checkers.
- `make mutants BLOCK=counter_bank`: 30 drawn faults (15 control, 15 datapath), 28 killed by
  their tests, 2 proved equivalent by `eqy` (M16, M28: reset values overwritten before any
  use), none waived. M29, the first version's take rule, is killed by `cb_last_post`.
- `make lint`: also at `NUM_CH` = 1 and 64, Verilator `-Wall` and slang.
- `make pnr BLOCK=counter_bank` at `NUM_CH` = 16 (hold timed at every port, 0 ns minimum
  delays, repaired to a 0.1 ns margin): 4,760 synthesized cells; worst setup slack +9.042 ns
  (slow) and +11.832 ns (fast), worst hold slack +0.301 ns (slow) and +0.128 ns (fast),
  between synchronizer flops (from the input ports +0.175 ns at the fast corner, `intv_len`
  into the interval timer), 185 hold buffers; 0 of 5,608 signal nets unrouted, 0 violations in
  the router's DRC report (its own checker, run again on the final database, reports 1 marker,
  printed and not judged); `cb_gls_reset` and `cb_latency` pass on the synthesized netlist.

## Formatter, release 1.0

Builds fixed-length telemetry minor frames (Class I structure of *Complex Format
Synchronization and Decommutation*, "Simple PCM frame formats"): a sync pattern of 2 to 4
words, a subframe ID word, then data bytes from an input stream, or the fill byte where no
byte is ready at the slot's sampling edge; optionally the complemented sync on the frame
whose ID is 0. Serialized MSB first at a bit period of 2 to 65,536 clocks in one of seven line
codes of *IRIG 106 Telemetry Standards*, Chapter 4: NRZ-L, NRZ-M, NRZ-S, Bi-phase-L,
Bi-phase-M, Bi-phase-S and RNRZ-L (the shared `wp_randomizer`, 1 + x^14 + x^15, ahead of NRZ-L,
held at its start state while the line is idle and continuous across frames); code 7 is
reserved, sent as NRZ-L and flagged. Configuration is sampled once per frame; an out-of-range
setting is clamped and flagged, never a frame of the wrong length. Specification:
`doc/formatter.rst`.

Release 1.0 contains the units of `rtl/formatter/formatter.f` (sequencer, serializer, line
encoder, the top level and the shared `wp_reset_sync` and `wp_randomizer`), the specification,
the tests, the formal harness of `formal/formatter/`, the mutant table of
`tests/formatter/mutants/` and the flow settings. None of its known issues is a data
corruption or a hang.

Ports: input stream `in_valid`, `in_ready`, `in_data`; configuration `cfg_enable`,
`cfg_sync_pattern`, `cfg_sync_len`, `cfg_frame_len`, `cfg_subframe_len`,
`cfg_sync_complement`, `cfg_fill`, `cfg_line_code` (3 bits; codes 0 to 3 as in the first
version), `cfg_bit_period` (0 = 65,536); line `line_out`, `bit_clk`, `bit_strobe`; status
`frame_start`, `frame_id`, `frame_clamped`, `fill_count`, `frames_sent`.

Figures (what ran on the released RTL):

- `make test BLOCK=formatter`: 27 runs, all passing: ten top-level tests against an
  independent receiver model that decodes all seven codes with its own derandomizer
  (`ff_line_codes`: codes 0 to 3 at bit periods 2, 3, 4 and 65,536, as in the first version;
  `ff_line_codes_new`: codes 4 to 7 at the same periods, the RNRZ-L worked example, code 7
  clamped; input always, never and randomly ready; every sync length; shortest and longest
  frames; subframe lengths 1 and 256; configuration changes, clamping, enable and reset
  mid-frame; `ff_random`, every code drawn), two unit tests (the encoder against its own
  model of all seven codes) and `ff_gls_reset`, in Icarus and Verilator; `ff_xinit` from
  random initial state.
- `make coverage BLOCK=formatter`: 59/59 lines, 50/50 branches, 71 of 71 cover points.
- `make formal BLOCK=formatter` (`ff_formal_top`): proved unbounded (k-induction with smtbmc
  and strengthening invariants): `in_ready` only
  for a decided data slot, never two clocks in a row; the ID below its frame's subframe
  length; no underrun (the serializer stops only where the sequencer has stopped, at any legal
  bit period); the line, bit clock and strobe at the idle level whenever the serializer is not
  running; every output 0 in reset. Checked to depth 80 only, not proved (the `open` task, a
  bounded check of the first shortest frame at the smallest period): every frame has exactly
  its committed number of slots, one `in_ready` per data slot, the strobe period, no stall;
  these run as SVA in `ff_frame_checker` in every Verilator test. The cover task reaches its
  points within depth 76.
- `make mutants BLOCK=formatter`: 30 drawn faults (15 control, 15 datapath), 27 killed by
  their tests, 1 proved equivalent by `eqy` (M04: the first-word flag's reset value), 2 waived
  with their reasons in the table (M17, M29: read as equivalent, not proved). The fault made by
  hand earlier (period and line code reloaded at every word take) is proved equivalent by
  `eqy` at the flattened top level (`tests/formatter/mutants/handmade.tsv`, run by `make
  mutants`).
- `make pnr BLOCK=formatter` (hold timed at every port, 0 ns minimum delays, repaired to a
  0.1 ns margin): 1,491 synthesized cells; worst setup slack +10.637 ns (slow) and +12.490 ns
  (fast), worst hold slack +0.265 ns (slow) and +0.110 ns (fast), on paths from the input
  ports (`in_data` into the word register), 112 hold buffers; 0 of 1,921 signal nets
  unrouted, 0 router DRC violations (checker: 0 markers); `ff_gls_reset`, `ff_enable` and
  `ff_reset` pass on the synthesized netlist.

## Frame synchronizer, release 1.0

The ground-side frame synchronizer for playback: it takes a serial PCM stream (`pcm_clk` and
`pcm_data`, asynchronous, through `wp_sync_bit`, up to 10 Mbps at 50 MHz), decodes NRZ-L,
NRZ-M, NRZ-S or RNRZ-L (code 6, through the shared `wp_derandomizer`; the Bi-phase codes 3 to
5 and code 7 are read as NRZ-L, since a bit clock cannot carry Bi-phase), finds the minor
frames by correlating the last 8 x S bits with the sync pattern within a bit-error tolerance
(SEARCH, CHECK, LOCK, FLYWHEEL, after *USB Input-based PCM Decommutation by Software*,
sections 4.2 and 4.3), searching only once the window holds 8 x S bits received since reset
or restart, keeps lock through bit errors, missing syncs and, with the slip window, one-bit
slips, and delivers every word of each frame in LOCK and FLYWHEEL with its index, frame
number, subframe index and frame quality. Subframe lock by consecutive ID words or by the
complemented sync. Specification: `doc/frame_sync.rst`.

Release 1.0 contains the units of `rtl/frame_sync/frame_sync.f` (bit input and line decode,
correlator, frame state machine, word output, subframe unit, the top level and the shared
`wp_reset_sync`, `wp_sync_bit` and `wp_derandomizer`), the specification, the tests, the
formal harnesses of `formal/frame_sync/`, the mutant tables of `tests/frame_sync/mutants/` and
the flow settings. None of its known issues is a data corruption or a hang.

Ports: `pcm_clk`, `pcm_data`, `restart`; configuration (sampled on entry to SEARCH)
`cfg_sync_pattern`, `cfg_sync_len`, `cfg_frame_len`, `cfg_search_tol`, `cfg_check_tol`,
`cfg_lock_tol`, `cfg_check_frames`, `cfg_flywheel_frames`, `cfg_polarity`, `cfg_line_code` (3
bits), `cfg_slip_window`, `cfg_sf_mode`, `cfg_sf_id_pos`, `cfg_subframe_len`,
`cfg_sf_check_frames`; words (no backpressure) `out_valid`, `out_word`, `out_word_index`,
`out_frame_start`, `out_frame_num`, `out_sf_index`, `out_sf_lock`, `out_sync_found`,
`out_sync_errors`, `out_inverted`; status `stat_state`, `stat_sf_lock`, `stat_frames_locked`,
`stat_lock_losses`, `stat_slips`.

Figures:

- `make test BLOCK=frame_sync`: 45 runs, all passing: 16 top-level tests against a bit-level
  model of the specification's state machine (every transition, every tolerance edge,
  flywheel, slips both ways, false syncs, polarity, every line code 0 to 7 with RNRZ-L from
  the start state, joined mid-stream and inverted, bit errors, subframe lock by ID and by
  complemented sync, restart, configuration, reset, random data, counters, and
  `fs_window_fill`), three unit tests and `fs_gls_reset`, in Icarus and Verilator; `fs_xinit`
  from random initial state; four runs of 2.5 x 10^6 random bits in the `long` build. The
  stream generator runs the bit clock at 5 clocks per bit and slower, at random phase with
  jitter, with its own randomizer.
- `fs_window_fill` (`make test`): a pattern within the search tolerance of all zeros sent as
  the first bits after a reset and after a restart, S = 1 to 4: CHECK at the 8 x S-th bit
  received and nowhere before, in all eight cases; it fails on the first version's RTL.
- `make perf BLOCK=frame_sync`: lock at bit n0 + C x F in all 17 cases of `fs_acquire` (C = 1
  to 7); t errors accepted and t + 1 refused for t = 0 to 7 in SEARCH, CHECK and LOCK; W
  missing syncs held and SEARCH at the (W+1)-th, for W = 1, 7, 11, 15; 8 one-bit slips
  recovered in LOCK; no lock on random data at zero tolerance: 10^7 bits as four runs of
  2.5 x 10^6 on four seeds (`verilator-long/fs_random_data`, `_2`, `_3`, `_4`), no CHECK
  entered.
- `make coverage BLOCK=frame_sync`: 66/67 lines, 124/124 branches, 67 of 67 cover points (the
  line not hit is `wp_derandomizer`'s restart arm, which the block ties off).
- `make formal BLOCK=frame_sync`: two harnesses, every property proved unbounded (abc pdr;
  `fs_formal_fsm` by k-induction with smtbmc and a strengthening invariant),
  every cover task reached. `fs_formal_fsm`: only the specification's state transitions,
  SEARCH at a restart, no search hit before the window holds 8 x S bits since reset or
  restart, every status counter steps by at most one and saturates. `fs_formal_delivery`:
  words only for frames in LOCK or FLYWHEEL, none at a restart edge, a frame start only for a
  delivered frame and one per frame. Not proved: word index below the frame length (see the
  known issues). Each property is also concurrent SVA in the bound checkers.
- `make mutants BLOCK=frame_sync`: 30 drawn faults (15 control, 15 datapath), 25 killed by
  their tests, 5 proved equivalent by `eqy` (M08, M09, M16, M24, M26: the sync-length clamp's
  branch for 4 and reset values overwritten at the first edge after reset before anything
  reads them), none waived; the fault made by hand earlier (the delivery flag never dropped in
  SEARCH) is proved equivalent by `eqy` at the flattened top level
  (`tests/frame_sync/mutants/handmade.tsv`).
- `make pnr BLOCK=frame_sync` (hold timed at every port, 0 ns minimum delays, repaired to a
  0.1 ns margin): 2,457 synthesized cells; worst setup slack +10.608 ns (slow) and +12.484 ns
  (fast), worst hold slack +0.304 ns (slow) and +0.129 ns (fast), between synchronizer flops
  (from the input ports +0.146 ns at the fast corner, `cfg_sync_pattern` into the correlator),
  122 hold buffers (`pcm_clk` and `pcm_data` still reach their first flops within 0.04 ns of
  each other); 0 of 2,803 signal nets unrouted, 0 router DRC violations in the router's report
  (the sign-off check's criterion; the router's own checker run again on the final database
  reports 2 markers, which the check prints and does not judge); `fs_gls_reset` and
  `fs_polarity` pass on the synthesized netlist.

## Payload subsystem, first version (layout open)

The instrument's data path on one clock: discriminator pulses in, a line-coded telemetry
stream out. `fast_payload` joins the counter bank, the compressor and the formatter, each
through its own top module and unchanged (`rtl/payload/payload.f` names their file lists),
around one accumulation memory (`wp_ram_1p`: the SRAM macro `RM_IHPSG13_1P_1024x16_c2_bm_bist`
in the layout, a behavioural model in lint, elaboration and simulation), and adds four units:
`pl_mem_arb` (one access per clock; the counter bank's writes are granted at once, the
compressor's reads in every clock without a write, read data the clock after the grant),
`pl_job_seq` (from each dump a burst job, 14->8, and on the N-th interval an averaged job,
16->8, through a queue of four; a job starts only when the code FIFO has room for its whole
packet, else it is dropped whole and counted; a dump that starts into the bank of a job not
done is a collision, flagged in that packet and counted), `pl_packetizer` (one packet per
job: a 6-byte header with marker 0xE5, kind, saturation, partial and bank flags, sequence
number, drops and overruns since the previous packet; the `NUM_CH` code bytes in channel
order; a 2-byte trailer with the illegal-word count and the collision and compressor-error
flags) and `pl_code_fifo` (`CODE_DEPTH` bytes behind `wp_ram_1r1w`; a packet becomes readable
only once committed, so fill never falls inside one). The three blocks leave reset from the
payload's synchronized reset. Specification: `doc/payload.rst`.

Parameters `NUM_CH` (default 16, 1 to 64), `ADDR_W` (default 10; the macro only at 10) and
`CODE_DEPTH` (default 512, a power of two from 2 x `PKT_LEN` to 32,768); `PKT_LEN` = `NUM_CH` +
8 bytes. A wrong `NUM_CH` or `CODE_DEPTH` fails elaboration. Every output comes from a flop.

| group | ports | role |
| --- | --- | --- |
| events | `ev_in` | discriminator pulses, asynchronous |
| counter bank | `cb_enable`, `intv_strobe`, `intv_len`, `avg_len`, `burst_base`, `avg_base` | the counter bank's configuration, passed through; the bases place the memory's regions |
| payload | `enable` | queue jobs and send packets; low: the running packet finishes, waiting jobs are dropped and counted |
| formatter | `cfg_enable`, `cfg_sync_pattern`, `cfg_sync_len`, `cfg_frame_len`, `cfg_subframe_len`, `cfg_sync_complement`, `cfg_fill`, `cfg_line_code` (3 bits), `cfg_bit_period` | the formatter's configuration, passed through; `cfg_fill` must not be 0xE5 |
| line | `line_out`, `bit_clk`, `bit_strobe` | the formatter's serial output |
| block status | `frame_start`, `frame_id`, `frame_clamped`, `fill_count`, `frames_sent`, `dump_valid`, `dump_bank`, `dump_avg`, `dump_avg_bank`, `dump_seq`, `dump_sat`, `dump_partial`, `overrun`, `overrun_count`, `cb_busy` | the formatter's and the counter bank's status, passed through |
| payload status | `packets_sent`, `packets_dropped`, `collisions`, `job_errors`, `fifo_high_water`, `busy` | 16-bit saturating counters, high-water mark in bytes, busy |

Design figures of the specification (worked out, sections "Shortest interval" and "Line rate
and drops"): no collision at any line rate for intervals of at least T_min = 28 x `NUM_CH` +
32 clocks (60, 480 and 1,824 at `NUM_CH` 1, 16, 64); no drop while the line carries at least
twice the packets' bytes per interval and `CODE_DEPTH` >= 4 x `PKT_LEN` + 8.

Figures:

- `make lint BLOCK=payload`, `make elab BLOCK=payload`: clean (1,120 cells after `opt`, the
  two RAMs as memories).
- `make test BLOCK=payload`: 40 runs, all passing: `pl_basic`, `pl_random`, `pl_drops`,
  `pl_collision`, `pl_min_interval`, `pl_enable`, `pl_reset`, `pl_avg_len`, `pl_saturation`,
  `pl_perf`, `pl_counter_ceiling` and `pl_gls_reset` in Icarus and Verilator, `pl_xinit` from
  random initial state, four or five of them at `NUM_CH` = 1 and 64, `pl_error` and
  `pl_errors_ceiling` with a memory too small for the jobs (`NUM_CH` = 12, `ADDR_W` = 3), and
  the unit bench `tb_pl_units` (`pl_units_queue`, `pl_units_reject`: the job sequencer,
  packetizer and code FIFO with a compressor stand-in, `NUM_CH` = 4) in both simulators.
  Every packet on the line is parsed from the formatter's receiver model and checked byte for
  byte: header, the codes against the compressor's reference model applied to the counter
  bank model's words, trailer, order; a job queue model written from the specification runs in
  every test and must match every start and commit and `packets_dropped`, `collisions` and
  `job_errors` at every edge, and gives each header's drop and overrun counts and each
  trailer's collision flag. Bound checkers: one grant per clock and the priority rule, the read
  data and the read wait, request held until grant, the FIFO never over- or underflows and
  offers its bytes in order, packet framing, a job queue model of the starts, drops,
  collisions and `busy`, no counter bank overrun caused by the payload.
- `make perf BLOCK=payload` (`pl_perf`, worst-case words): burst job 103 to 199 clocks,
  averaged job 135 to 231 (start to done) at `NUM_CH` = 16; `dump_valid` to the commit of the
  dump's last packet at most 436 clocks (T_min 480); FIFO high-water mark 43 bytes; at
  `NUM_CH` = 64: 263 to 775 and 391 to 903 clocks, 1,684 (T_min 1,824), 132 bytes.
- `pl_counter_ceiling` (`make test`, Verilator): intervals of `NUM_CH` + 2 clocks, idle
  channels, P = 2 and frames of 1,024 words: `packets_dropped` reaches 65,535 at about edge
  1.24 M and `collisions` at about 1.575 M, and both hold there for 400 more events, equal at
  every edge to the bench's job queue model (26 s in the CI run). `pl_errors_ceiling` (the
  `reject` build): `job_errors` reaches 65,535 at about edge 21.05 M and holds (200 s on a
  lightly loaded machine). Both failed on the bound checker before its comparison was made in
  17 bits.
- `make test BLOCK=system` (`sys_payload`): the payload's line into `pcm_frame_sync` with the
  formatter's bit clock, the packet parser on its words and `fast_expander` on the codes:
  every recovered count within its code's step of the model's count (22 packets, 352 counts).
- `make coverage BLOCK=payload`: 179/194 lines (92.3 %), 299/320 branches (93.4 %) over the
  files its Verilator runs build (the payload's units, the three blocks it instantiates and the
  shared wrappers), 12 of 12 cover points.
- `make formal BLOCK=payload`: four harnesses, each unit alone at small parameters, every prove
  task proved unbounded (abc pdr for `pl_formal_arb` and `pl_formal_pk`, k-induction with
  lemmas for `pl_formal_fifo` and `pl_formal_seq`), every cover task reached; 40 s at a load
  of about 27 on 8 cores. The properties (the specification's "Formal" table) are also
  concurrent SVA in the bound checkers.
- `make mutants BLOCK=payload`: 30 drawn faults of the payload's own units (15 control, 15
  datapath, the `shuf` draw in the table's header), 29 killed by their tests (27 by Icarus
  tests of `tb_fast_payload`, M02 and M15 by `tb_pl_units`), 1 proved equivalent by `eqy`
  (M06: the job queue's head after reset; the queue is a ring read relative to its head), none
  waived.
- `make pnr BLOCK=payload`: not passing after two attempts. The second (this RTL, hold timed at
  every port, hold repaired to a 0.1 ns margin, the macro placed exactly where most of its pins
  meet Metal2 tracks; the flow took 1 h 50 min on 4 cores of a loaded machine): 24,148
  synthesized cells on a 1,140 um die; every net routed (0 of 30,275 unrouted), 0 router DRC
  violations (detailed route converged in six passes and two antenna rounds; the router's
  checker on the final database prints 4 markers, not judged); worst setup slack +6.638 ns
  (slow) and +10.889 ns (fast); worst hold slack -0.170 ns (slow) and -0.038 ns (fast), the
  sign-off check's two failures, all on the SRAM macro's data and address pins (16 endpoints
  slow, 7 fast). The first attempt's detailed route did not converge and was stopped; a third,
  with a 0.5 ns hold-repair margin on every path, stopped at the clock tree (the repair's buffer
  limit), and a second run of it, with the extra hold margin only on the paths into the macro
(a 0.5 ns hold uncertainty on the macro's clock pins during the repairs, removed before each
stage writes its constraints), reached detailed route with every estimated macro-pin hold
slack at +0.66 ns or more and was ended there, unfinished, with the working session. `make
gls BLOCK=payload` on the synthesized netlist of the same RTL (`GLS_NETLIST`,
  with the macro's model): `pl_gls_reset` and `pl_basic` pass (`pl_basic` again with the bench's
  job queue model, 217 s).

## Bit synchronizer, release 1.0.3

The ground side's bit synchronizer: it recovers the bit timing of a raw line level (`line_in`,
asynchronous, through `wp_sync_bit` and a three-sample majority filter) with a second-order
digital loop: a 32-bit NCO, a phase detector that reads the NCO phase at each transition
(folded onto the half bit for Bi-phase), proportional and integral terms as shifts (the
integral shift normalized to the rate and, in lock, held at a floor per kp so that edge jitter
cannot swing the frequency term across its range), the frequency term clamped to +-1/64 of the
programmed rate. Each bit is decided by integrate and dump over its cell (for Bi-phase over the middle half
of each half cell, taken at the middle of each clock, each decision straddling the transition the
code always has); the Bi-phase half-bit ambiguity is resolved from the half that always carries a
transition, proven or found half a bit off only by a lead of W/4 transitions that the window's
out-of-phase transitions could not make, in a window with the in-phase count for lock, and the
half-bit flip is applied two edges after a cell event, so every `out_clk` phase next to it lasts
2 clocks; NRZ-L, NRZ-M,
NRZ-S, Bi-phase-L/M/S and RNRZ-L (shared `wp_derandomizer`) are decoded to NRZ-L bits, given as
a strobe and bit and as a regenerated bit clock and data for `pcm_frame_sync` (rising edge
mid-bit; at f_clk/8 each phase at least 3 clocks). A lock detector over a window of
transitions, which declares lock only after the loop's pull-in span (32 transitions from an
acquisition restart) and from a window whose mean phase error is within a limit (the loop on the
line's rate), from kp 4 only after two such windows in a row (a slower loop can still be sweeping
through the line's phase after the span), a dropout timer that counts the cell events half a bit from the code's transitions
(so a run of one bit time less than the dropout keeps lock while the drift over it stays within
half a bit), and a 16-bit saturating lock-loss counter; a loss of lock restarts acquisition and
samples the configuration. Specification: `doc/bit_sync.rst` (loop equations, gains and their
ranges, bandwidth and damping at the defaults).

No parameters. Ports: `line_in`, `restart`; configuration (sampled at restart, reset release
and each acquisition restart) `cfg_line_code` (3 bits, the formatter's codes; 7 read as
NRZ-L), `cfg_nco_inc` (rate = f_clk x inc / 2^32), `cfg_kp_shift`, `cfg_ki_shift`,
`cfg_lock_window`, `cfg_lock_count`, `cfg_unlock_count`, `cfg_dropout_bits`; bits
`out_strobe`, `out_bit`, `out_clk`, `out_data`; status `stat_lock`, `stat_lock_losses`,
`stat_freq_offset` (the loop's frequency term, the measured offset).

Release 1.0.3 (release 1.0.2 with the integral shift held at a floor in lock, so that the
recommended gains of kp 2 keep the jitter target; release 1.0.2 had mended its lock rule, at the
defaults and at every recommended gain, its half-bit evidence and its Bi-phase bit decision, and
release 1.0.1 the dropout count, the half-bit proof, the NCO's flip rule and the port checker's
strobe-interval bound) contains the units of
`rtl/bit_sync/bit_sync.f` (line input, configuration, loop filter, NCO, integrate and dump,
decoder, lock detector, the top level and the shared `wp_reset_sync`, `wp_sync_bit` and
`wp_derandomizer`), the specification, the tests, the formal harnesses of `formal/bit_sync/`,
the mutant tables of `tests/bit_sync/mutants/` and the flow settings. None of its known issues
is a data corruption or a hang for a line within the specification's rates, offsets and jitter;
the known issues say what probes found inside and outside the rated input, and what the tests do
not show.

Figures (targets of the specification's test plan; each test fails when its target is missed):

- `make test BLOCK=bit_sync`: 69 runs, all passing: `bs_codes`, `bs_rates`, `bs_offset`,
  `bs_acquire`, `bs_jitter`, `bs_glitch`, `bs_long_run`, `bs_dropout`, `bs_ambiguity`,
  `bs_outclk`, `bs_restart`, `bs_reset`, `bs_config`, `bs_counters`, `bs_lock_edges`,
  `bs_freq_clamp`, `bs_low_clamp`, `bs_dropout_idle`, `bs_config_edges`, `bs_dropout_margin`,
  `bs_ambiguity_stray`, `bs_flip_edges`, `bs_rate_restart`, `bs_settled_lock`,
  `bs_biphase_margin`, `bs_kp_steps`, `bs_wide_window`, `bs_gain_jitter` (and its kp-2 runs
  `bs_gain_jitter_ki5`, `_ki6`, `_ki7`), `bs_gls_reset` and the lock detector's
  unit tests `bs_lock_limits` and `bs_lock_random` in Icarus and Verilator (the Icarus runs
  shorter, each printing what it leaves out), `bs_xinit` from random initial state. A line generator in its own time base
  (real-valued bit period, asynchronous to `clk`, rate offset and steps, jitter, one-clock
  glitches, runs without transitions, dropouts, placed cells with set edge displacements, all
  seven codes, its own randomizer) gives the expected bits; a scoreboard aligns once after lock
  and checks every bit, counting errors and slips, and a timed monitor matches each strobe in
  lock to the bit due at its time.
- The in-lock integral floor, in Verilator: `bs_gain_jitter` and its kp-2 runs, every
  recommended (kp, ki), every code at its fastest rate, +-1 % (kp 2 also +0.58 % and on the
  rate), +-1/8 bit of jitter, one acquisition a group then 40,000 bits in lock at kp 2 and 5,000
  elsewhere: 4,269,898 strobes in lock matched by their time, 0 wrong, 0 repeated or skipped, 0
  losses; worst lock 1,592.1 bit times (kp 5, ki 14; lock times are printed, not failed). On the
  RTL before the floor `bs_gain_jitter_ki5` fails: 351 wrong bits and 7 losses in 7 of its 28
  groups, and whole-bit slips without a loss in NRZ-M and RNRZ-L at +1 %.
- The mended lock rule and bit decision, in Verilator (each test also fails on the RTL before
  its mend, built without the bound checkers; the counts are in the commit messages): `bs_settled_lock`, 31,000 acquisitions from a restart (Bi-phase-M and -S at
  f_clk/16, RNRZ-L at f_clk/8, the line 1 % fast and slow, +-1/8 bit of jitter, a Bi-phase start
  phase that drives the frequency term away from the line's offset, every second acquisition
  with every edge 1/8 bit early or late from the lock on): 1,476,168 strobes in lock matched by
  their time, 0 wrong, 0 repeated or skipped, lock within 239.6 bit times at worst (limit
  256). `bs_biphase_margin`, 18,000 placements of three transitions moved 1/8 bit the
  wrong way around one Bi-phase decision at 16 clocks a bit and +-1 %: 163,820 strobes, 0 wrong,
  0 losses. `bs_kp_steps`, 4,950 acquisitions the same way at kp 2, 4 and 5 (ki 2 kp + 2), five
  codes at their fastest rates, +-1 % and on the rate: 235,761 strobes in lock, 0 wrong, 0
  repeated or skipped, every acquisition locked within 1,024 bit times (the rule before its kp-4 mend: 1,014 wrong bits at
  kp 5). `bs_wide_window`, 4,000 acquisitions at W = 64 and 128, each checked for 128 bits in
  lock: 510,484 strobes, 0 wrong. `bs_lock_limits` and `bs_lock_random` hold the lock detector alone to a
  clock-for-clock model of "Lock detection", with windows at each bound of the rule.
- Release 1.0.1's mends, in Verilator: `bs_dropout_margin`, 72 runs of exactly 64 bit times per
  code at a dropout of 65 (NRZ-L and RNRZ-L, +1 %, the opening transition 1/16 to 1/8 bit
  early): 0 losses, 0 bit errors, and each of 8 runs of 65 a loss; Bi-phase at a dropout of 2
  with 1/8 bit of jitter, 20,000 bit times per code and rate: 0 losses. `bs_ambiguity_stray`,
  2,250 acquisitions onto ambiguous Bi-phase patterns after a stray line change (no jitter, and
  1/8 bit of jitter at W = 16 and 32): 0 locks, 0 flips, 0 wrong bits in lock. `bs_flip_edges`,
  2,000 Bi-phase acquisitions with flip requests at each edge from two before to two after a
  wrap and a mid event: shortest `out_clk` high and low 2 clocks, setup and hold 2 clocks (the
  frame synchronizer's limits 2, 2, 1, 2). `bs_restart`, 800 restarts 0 to 3 edges after a flip
  request into NRZ-L at f_clk/8: no flip after the restart, shortest phase 2 clocks.
- `make perf BLOCK=bit_sync` (Verilator): every code from 1 kbps to its fastest rate (f_clk/8
  for the NRZ codes and RNRZ-L, f_clk/16 for Bi-phase) at +1 %, 0 errors, 0 slips; lock within
  166.9 bit times at worst over 100 acquisitions per code and rate with random offsets within
  +-1 % (limit 256; NRZ-S at f_clk/8); 10^5 bits per code with +-1/8 bit jitter at the fastest
  rate and at 50 clocks per bit (+-1 %), 0 errors, 0 slips; 2 x 10^4 bits per case with
  one-clock glitches (NRZ codes at 16 and 50 clocks per bit, Bi-phase at 32), 0 errors; 64-bit
  runs without a transition at +-1 % on a line without jitter, no bit lost; a step from -1 % to
  +1 % in lock, no loss, the frequency term within 0.04 % of the offset; the line stopped and
  restarted: lock lost once and found again within 131.4 bit times; `out_clk` phases, setup and
  hold at least 3 clocks at f_clk/8; and the two tests above.
- `make test BLOCK=system`: `sys_bitsync`, the formatter's line alone through the bit
  synchronizer into the frame synchronizer, all seven codes, the bit synchronizer programmed
  at the formatter's rate and 1 % above and below: every sync, ID and data or fill slot of
  every delivered frame checked (21 rounds, 4,769 data bytes); `sys_chain`, events through
  the payload, its line alone through the bit synchronizer and the frame synchronizer, the
  packet parser and the expander: every recovered count within its code's step (7 rounds,
  896 counts).
- `make coverage BLOCK=bit_sync`: 43/43 lines (100 %), 92/94 branches (97.9 %) of its own RTL,
  54 of 54 cover points (the specification's "Cover points"); not reached: the integrate sums'
  two saturation branches (known issues).
- `make formal BLOCK=bit_sync`: six harnesses cut at unit boundaries (line input,
  configuration, lock detector, loop filter, NCO, outputs), every prove task proved unbounded
  (abc pdr; the NCO, the lock detector and the loop filter's frequency-term group by
  k-induction), every cover task reached; the lock detector's cover points that need lock are
  reached on the harness's lock path (task `cover_lock`, depth 72: reset released, `restart`
  low, a transition in every clock but a judgement's until the first lock); `bs_formal_lock` 51
  s in the CI run. The properties are also concurrent SVA in the bound checkers.
- `make mutants BLOCK=bit_sync`: 30 drawn faults (15 control, 15 datapath, the `shuf` draw in
  the table's header, carried to the mended RTL's lines), 26 killed by their tests (24 in
  Icarus; M05 in Verilator by the port checker's `a_flip`, M15 by the loop checker's
  `a_cfg_biphase`), 3 proved equivalent by `eqy` (M10, M18, M29), 1 waived (M14; see the known
  issues); and 30 hand-made faults of the lock rule, the error sample, the counted band, the
  bit decisions and the integral shift in lock (`tests/bit_sync/mutants/handmade.tsv`), all 30
  killed: the 12 of the lock rule by the unit test `bs_lock_limits` (Icarus), 8 by other tests'
  own checks, 10 by the loop checker in Verilator (known issues).
- `make pnr BLOCK=bit_sync` on the released RTL (IHP SG13G2, 20 ns clock, input and output
  delays of 6 ns for setup and 0 ns for hold, hold repaired to a 0.1 ns margin, 420 um die; 61
  minutes on 4 cores beside other simulations): 5,596 synthesized cells; worst setup slack
  +9.993 ns (slow) and +12.273 ns (fast), worst hold slack +0.303 ns (slow) and +0.128 ns
  (fast), 140 hold buffers; 0 of 5,623 signal nets unrouted, 0 violations in the router's DRC
  report (its own checker on the final database prints 0 markers, not judged); `bs_gls_reset`
  and `bs_reset` pass on the synthesized netlist (`make gls BLOCK=bit_sync`, run by `make pnr`).

## Shared wrappers

`rtl/common/`: `wp_reset_sync` (asynchronous assert, release two edges after `rst_n`
rises), `wp_sync_bit` (two-flop synchronizer per independent bit), `wp_stream_slice`
(valid/ready slice, a two-entry skid buffer with every output from a flop), `wp_ram_1r1w`
(one synchronous write and one synchronous read port, read-first, flops at these sizes),
`wp_ram_1p` (one port, one access a clock, read data the clock after; the SRAM macro
`RM_IHPSG13_1P_1024x16_c2_bm_bist` in a layout that sets `WP_RAM_1P_MACRO`, with its BIST and
mask pins inactive, a behavioural model otherwise) and `wp_randomizer` / `wp_derandomizer`
(RNRZ-L of *IRIG 106 Telemetry Standards*, Chapter 4: 15 stages, 1 + x^14 + x^15, start
state all ones on reset and restart). They are signed off with the blocks that use them.
Specification: `doc/common.rst`. `make test BLOCK=common`: `wp_slice_stream`,
`wp_sync_levels`, `wp_ram_rw`, `wp_ram_1p_rw`, `wp_rand_example`, `wp_rand_stream` and
`wp_derand_sync` in Icarus and Verilator, five of them also from random initial state, 19
runs, all passing (the randomizer tests against their own model of the polynomial, the RAM
tests against their own memory model); the bound slice checker runs in the slice's own test.
`make formal BLOCK=common`: `wp_formal_slice`, proved unbounded.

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

`.ci/run` (empty `HOME`, no `TERM`) on a fresh clone of commit 1668b9c, on the 8-core machine
with nothing else running: 37.9 minutes wall; lint, elab, formal (26 harnesses, every prove task
proved unbounded, and the formatter's `open` task bounded to depth 80, as listed), mutants (seven
tables and the hand-made faults, each passing) and coverage (every block) pass; `307 passed, 0
failed` (compressor 30, counter bank 50, expander 19, formatter 27, frame synchronizer 45,
payload 40, bit synchronizer 69, system 8, common 19). The longest runs:
`verilator:bs_settled_lock` 420 s, `verilator:bs_rates` 406 s, `verilator:bs_counters` 312 s
(the run limit is 600 s); the longest formal jobs `ff_formal_top` 91 s and `bs_formal_lock` 63 s.
The commits after it change this README and, in one, the loop filter's formal harness (the
increment's leading zeros computed once; `make formal BLOCK=bit_sync` passed on it). It was not
timed on a 2-core machine.

- `make ci`: `lint`, `elab`, `formal`, `mutants`, `coverage` and every test run, as jobs of one
  make side by side; the `test` summary waits for all of them (GNU make 4.4's `.WAIT`), so its
  closing line is the last line. With `-k`, a failure anywhere still lets every run finish and
  fails the exit status. No run is made twice: `coverage` and `mutants` read the results of
  the test runs.
- `make lint`: for each block with a top module, Verilator `--lint-only -Wall` on its file list
  (`FLIST_<block>`, compressor: `rtl/compressor/compressor.f`) with the waivers of
  `rtl/lint_waivers.vlt` (each with its reason), and slang with `-Wextra -Werror`; both on each
  localparam include file alone too (compressor: `fc_defs.vh`); both again at each parameter
  set of `LINT_PARAMS_<block>` (counter bank: `NUM_CH` = 1 and 64; Verilator refuses a
  parameter the top does not have); then Verible's format check
  (`.verible-format`) on every `.v`, `.vh`, `.sv` and `.svh` file under `rtl/`, `tests/` and
  `formal/` (with `BLOCK`, under that block's folders); and every row of every mutant table,
  drawn and hand-made, checked to have its old text on its line (`run_mutants.sh --check`), so
  an RTL edit that moves a faulted statement fails here rather than in `make mutants`. A
  missing tool fails the target.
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
  (unbounded: abc pdr, or k-induction with smtbmc) and a cover task that shows its properties
  are not vacuous. An undecided or timed-out task fails the target. sby runs abc pdr with
  ABC's anytime schedule, which slices each property's time on the wall clock, so whether and
  how fast pdr converges depends on the machine's load; the harnesses whose pdr proofs were
  slow or undecided under load prove by k-induction instead (no time slices), helped by
  invariants (`a_inv_*`, `l_*`) that are proved with the properties and tie the harness's
  bookkeeping to the design's state. The same properties run as concurrent SVA in
  the bound checkers.
- `make mutants`: each block's table of deliberate one-line RTL faults (`MUTANTS_<block>`:
  compressor `tests/mutants/mutants.tsv`, the other blocks `tests/<block>/mutants/mutants.tsv`;
  30 faults each, lines drawn once with `shuf`, the command
  in each table's header), one job each: applied to a copy of `rtl/` under
  `build/mutants/<block>/` and run against the test the table names; a fault proved equivalent
  names its `eqy` configuration (in the table's folder) instead, and each `eqy` run stops at
  `EQY_TIMEOUT` seconds (900), a stopped proof counting as a survivor. The named tests' results
  on the unchanged RTL are this build's own Icarus runs of them (those of `make test`), and each
  must pass. Fails on any survivor that is not proved or waived, or a table that is not 30
  faults, half in control logic, with at most two waived. A block's faults made by hand
  (`MUTANTS_HANDMADE_<block>`, same columns; expander, formatter, frame synchronizer) run the
  same way outside the 30, and each must be killed or proved.
- `make coverage`: per block, over the coverage data that the block's `verilator/` and
  `verilator-xinit/` runs wrote (the runs of `make test`; variant runs are not counted), then
  `tests/coverage_report.sh` with the block's file list and cover-point file: line and branch
  coverage of its RTL must each reach 90%, and every cover point (compressor:
  `tests/compressor/fc_cover.sv`, one per cover point of the specification's test plan) must
  be hit; a block with no cover-point file would be held to lines and branches only, and the
  report would print "cover properties: NOT CHECKED" (every block has one). The payload's RTL
  counts the three blocks it instantiates too. Exclusions would go in
  `rtl/coverage_waivers.vlt`, each with its reason; there are none.
- `make pnr` (release, not per landing): for each block with `flow/<block>/config.mk`
  (compressor: IHP SG13G2 at 50 MHz), empties `build/pnr/<block>`, runs the OpenROAD flow
  (`$FLOW_HOME`), then the shared sign-off check `flow/signoff.tcl` (fails on negative setup
  or hold slack at the slow or fast corner, an unrouted net, a router DRC violation, an
  unconstrained endpoint, or a missing or unparsed report), then the block's gate-level tests,
  and prints the figures. `NUM_CORES` defaults to 4.
- `make gls`: the synthesized netlist (`1_2_yosys.v`, or `GLS_NETLIST=<file>` with
  `BLOCK=<name>`) in Icarus with the kit's cell models, zero delay, flops from X; each test
  built from its testbench's packages and files, without the checkers, with `WP_GLS` defined.
  Tests (`GLS_TESTS_<block>`): compressor `top_corners`, `top_jobs`, `top_reset`, `gls_reset`;
  expander `fx_gls_reset`, `fx_corners`, `fx_reset`; counter bank `cb_gls_reset`,
  `cb_latency`; formatter `ff_gls_reset`, `ff_enable`, `ff_reset`; frame synchronizer
  `fs_gls_reset`, `fs_polarity`; bit synchronizer `bs_gls_reset`, `bs_reset`; payload
  `pl_gls_reset`, `pl_basic`. A block with a hard macro adds the kit's model of it
  (`GLS_MODELS_<block>`, with `GLS_DEFINES_<block>`): for the payload,
  `RM_IHPSG13_1P_1024x16_c2_bm_bist.v` and the core model it instantiates,
  `RM_IHPSG13_1P_core_behavioral_bm_bist.v`, from the kit's `sg13g2_sram/verilog`, with
  `-DFUNCTIONAL`. A build fails, naming them, on any cell type of the netlist that no module
  of the kit's standard-cell models, of `GLS_MODELS_<block>` or of the netlist itself defines
  (so a macro with no model fails). At gate level `pl_basic` sees the memory port at the
  macro's pins and the other nets by the names the netlist keeps. A block without
  `GLS_TESTS_<block>` fails `make gls`, and so `make pnr`.
- File lists: a line `-f <list>` names another block's list (the payload's), whose words come
  in its place in the test builds and in `make coverage`; Verilator, slang and Yosys read such
  lines themselves.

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
| counter bank | Verilator, Icarus | `tb_fast_counter_bank` | `cb_latency`, `cb_max_rate`, `cb_narrow`, `cb_random_phase`, `cb_counter_sat`, `cb_acc_sat`, `cb_avg_len`, `cb_banks`, `cb_strobe`, `cb_timer`, `cb_enable`, `cb_overrun`, `cb_overrun_sat`, `cb_reset`, `cb_random`, `cb_perf`, `cb_last_post` |
| counter bank | Verilator, Icarus | `tb_cb_gls_reset` | `cb_gls_reset` |
| counter bank | Verilator, random initial state | `tb_fast_counter_bank` | `cb_xinit` |
| counter bank | Verilator, `NUM_CH` = 1 (`ch1`) and 64 (`ch64`) | `tb_fast_counter_bank` | `cb_latency`, `cb_max_rate`, `cb_overrun`, `cb_random`, `cb_perf`, `cb_last_post` |
| counter bank | Verilator, `ADDR_W` = 6 (`aw6`) | `tb_fast_counter_bank` | `cb_banks` |
| formatter | Verilator, Icarus | `tb_fast_frame_formatter` | `ff_line_codes`, `ff_line_codes_new`, `ff_input_gaps`, `ff_sync_lengths`, `ff_frame_lengths`, `ff_config_change`, `ff_config_clamp`, `ff_enable`, `ff_reset`, `ff_random` |
| formatter | Verilator, Icarus | `tb_ff_line_encoder`, `tb_ff_serializer`, `tb_ff_gls_reset` | `ff_encoder_codes`, `ff_serializer_cells`, `ff_gls_reset` |
| formatter | Verilator, random initial state | `tb_fast_frame_formatter` | `ff_xinit` |
| frame synchronizer | Verilator, Icarus | `tb_pcm_frame_sync` | `fs_acquire`, `fs_tolerance_edges`, `fs_flywheel`, `fs_slip`, `fs_false_sync`, `fs_polarity`, `fs_line_codes`, `fs_bit_errors`, `fs_subframe_id`, `fs_subframe_comp`, `fs_restart`, `fs_config`, `fs_reset`, `fs_random_data`, `fs_counters`, `fs_window_fill` |
| frame synchronizer | Verilator, Icarus | `tb_fs_bit_in`, `tb_fs_correlator`, `tb_fs_frame_fsm`, `tb_fs_gls_reset` | `fs_bit_in_codes`, `fs_correlator_counts`, `fs_fsm_transitions`, `fs_gls_reset` |
| frame synchronizer | Verilator, random initial state | `tb_pcm_frame_sync` | `fs_xinit` |
| frame synchronizer | Verilator, 2.5 x 10^6 random bits (`long`) | `tb_pcm_frame_sync` | `fs_random_data`, `fs_random_data_2`, `fs_random_data_3`, `fs_random_data_4` |
| payload | Verilator, Icarus | `tb_pl_units` | `pl_units_queue`, `pl_units_reject` |
| payload | Verilator, Icarus | `tb_fast_payload`, `tb_pl_gls_reset` | `pl_basic`, `pl_random`, `pl_drops`, `pl_collision`, `pl_min_interval`, `pl_enable`, `pl_reset`, `pl_avg_len`, `pl_saturation`, `pl_perf`, `pl_counter_ceiling`, `pl_gls_reset` |
| payload | Verilator, random initial state | `tb_fast_payload` | `pl_xinit` |
| payload | Verilator, `NUM_CH` = 1 (`ch1`) and 64 (`ch64`) | `tb_fast_payload` | `pl_basic`, `pl_random`, `pl_collision`, `pl_min_interval` (and `pl_perf` at 64) |
| payload | Verilator, `NUM_CH` = 12 in 8 words (`reject`) | `tb_fast_payload` | `pl_error`, `pl_errors_ceiling` |
| bit synchronizer | Verilator, Icarus | `tb_pcm_bit_sync`, `tb_bs_gls_reset` | `bs_codes`, `bs_rates`, `bs_offset`, `bs_acquire`, `bs_jitter`, `bs_glitch`, `bs_long_run`, `bs_dropout`, `bs_ambiguity`, `bs_outclk`, `bs_restart`, `bs_reset`, `bs_config`, `bs_counters`, `bs_lock_edges`, `bs_freq_clamp`, `bs_low_clamp`, `bs_dropout_idle`, `bs_config_edges`, `bs_dropout_margin`, `bs_ambiguity_stray`, `bs_flip_edges`, `bs_rate_restart`, `bs_gls_reset` |
| bit synchronizer | Verilator, random initial state | `tb_pcm_bit_sync` | `bs_xinit` |
| system | Verilator, Icarus | `tb_sys_loopback`, `tb_sys_payload`, `tb_sys_bitsync`, `tb_sys_chain` | `sys_loopback` (formatter into frame synchronizer), `sys_payload` (payload into frame synchronizer and expander), `sys_bitsync` (formatter line alone through the bit synchronizer into the frame synchronizer), `sys_chain` (events to counts through payload, bit synchronizer, frame synchronizer and expander) |
| common | Verilator, Icarus, random initial state | `tb_wp_stream_slice`, `tb_wp_sync_bit`, `tb_wp_ram_1r1w`, `tb_wp_ram_1p`, `tb_wp_randomizer` | `wp_slice_stream`, `wp_sync_levels`, `wp_ram_rw`, `wp_ram_1p_rw`, `wp_rand_example`, `wp_rand_stream`, `wp_derand_sync` |

A test is chosen with `+test=<name>` and its seed with `+seed=<n>`; it ends with one line
`RESULT: PASS <test>` or `RESULT: FAIL <test> <reason>`. What each test does is in its block's
specification, section "Test plan".

## Layout

    rtl/common/              shared wrappers: reset and bit synchronizers, stream slice, RAMs,
                             RNRZ-L randomizer and derandomizer
    rtl/<block>/             a block's units, its localparam include file, its file list
                             <block>.f and its lint waivers (each with its reason)
    rtl/lint_waivers.vlt     Verilator lint waivers shared by every block
    rtl/coverage_waivers.vlt coverage exclusions, each with its reason (none)
    tests/<block>/           a block's testbenches, models, bound checkers, cover points
                             and tests.mk, its registration with the Makefile (the format is
                             described in tests/compressor/tests.mk)
    tests/<block>/mutants/   a block's mutant tables and eqy configurations (the compressor's
                             are in tests/mutants/)
    tests/common/            unit tests of the shared wrappers
    tests/system/            tests of several blocks together
    tests/mutants/           the mutant runner, the compressor's table and eqy configurations
    tests/run_test.sh        runs one simulation under a time limit and records its verdict
    tests/coverage_report.sh merges coverage data and checks it
    formal/<block>/          SymbiYosys harnesses and their .sby files (formal/common: the
                             stream slice)
    flow/<block>/            OpenROAD flow settings and timing constraints of a block (payload:
                             also its macro placement and power grid)
    flow/signoff.tcl         the sign-off check of make pnr, for every block
    doc/<block>.rst          the specifications (doc/common.rst: the shared wrappers)
    Makefile, .ci/run        build targets; CI entry point

## Known issues

One list for every block, the block first on each line. Runs listed as `sim:test` would also
be in the Makefile's `KNOWN_FAIL` (they still run and are reported, and the closing line
counts them, but they do not fail `make test`); no run is listed there now. None of the
entries is a data corruption or a hang of a released block whose memory and sink keep the
port rules of its specification.

- all blocks: `make pnr`'s sign-off check finds nets with no wire, not opens inside a wire;
  no LVS and no KLayout DRC deck run in it. One SPEF extraction serves both corners. The
  gate-level tests are zero-delay, so they test no timing.
- all blocks: hold at the ports is timed with 0 ns minimum input and output delays, as no
  peer's least clock-to-output or hold time is specified, against an ideal clock at the
  peers; the flow repairs hold to a 0.1 ns margin (`HOLD_SLACK_MARGIN`), so the thinnest hold
  slack of each layout is +0.106 to +0.131 ns at the fast corner (`make pnr`). Without that
  margin the same constraints gave +0.008 ns (formatter) to +0.128 ns (counter bank). The
  peers' real figures and the clock skew between a peer and the block are the integrator's:
  the ports are timed again with them at the top level.
- all blocks: the random-initial-state runs use one Verilator seed (`XSEED`, default 1).
- all blocks: line and branch coverage count no points on continuous assignments; toggle and
  expression coverage are not collected. The compressor's counter toggle enables and
  descriptor check are measured only by its cover points.
- all blocks: `make lint` checks each block at its default parameters and at the sets of
  `LINT_PARAMS_<block>` (counter bank: `NUM_CH` = 1 and 64); the other variant builds
  (compressor `ADDR_W` = 4, counter bank `ADDR_W` = 6, payload `NUM_CH` = 1, 12 and 64) are
  compiled and run by `make test` only (Verilator `-Wall` is not applied to them).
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
- expander: the codes of illegal 14->8 words and of 12->8 words with D15 set come back as
  the legal row of the same byte, with no flag: the byte carries no trace of the illegal
  word (the compressor's illegal flag travels beside it).
- expander: `fx_round_trip` streams every code of modes 0 to 2 through the block under both
  rules and checks each of the 114,688 legal words against those recorded outputs in a
  zero-time loop; it does not stream each word (that repeats the same 1,536 beats).
- expander: the shared stream-slice checker is not bound inside the expander, because it
  holds the whole slice payload to the stream rule and `rule_mid` may change at any time;
  the expander's own checkers cover its ports.
- counter bank: a lost N-th interval drops that period's sums (no averaged words, the next
  period starts afresh); `dump_sat` is also set by a word exactly at its ceiling.
- counter bank: `NUM_CH` outside 1 to 64 is not refused at elaboration (documented only).
- counter bank: a rising edge at random phase is always counted at the third edge in
  simulation (no metastability), so the model's allowance for the fourth is never used.
- every block but the compressor: bound checkers, cover points, formal harnesses and `eqy`
  configurations name internal RTL signals; a rename in the RTL breaks the Verilator builds or
  a proof until they follow.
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
- common: the wrappers' unit tests were run against faults applied at their ports only; the
  wrappers have no mutant table, no coverage report of their own (they are covered inside
  the blocks that use them) and `wp_reset_sync` has no unit test.
- frame synchronizer: only one alternate sync candidate is kept in CHECK, so a second false
  match inside the same frame still costs one frame of lock time.
- frame synchronizer: a slip that comes with a missing sync is not recovered by the slip
  window (tested in LOCK only); FLYWHEEL and SEARCH find the stream again.
- frame synchronizer: in complemented-sync subframe mode, automatic polarity is read as
  normal (the two cases cannot be told apart); the Bi-phase codes 3 to 5 and code 7 are read
  as NRZ-L (a bit clock cannot carry Bi-phase: `pcm_bit_sync` decodes them from the line).
- frame synchronizer: the state-machine model of the top-level tests and that of
  `fs_fsm_transitions` are the same author's reading of the specification, not independent
  of each other. The bench never puts a bit-clock edge on a `clk` edge, so capture one edge
  late (metastability) is not modelled; bit errors in `sys_loopback` go into sync cells only.
- frame synchronizer: some Icarus runs are long (`fs_random_data` about 60 s, `fs_acquire`
  about 54 s, `fs_bit_errors` about 45 s on a loaded machine).
- all blocks: each simulation run has a 600 s wall-clock limit; the longest runs come near it
  on a loaded machine (`icarus:ff_line_codes` took 549 s at a load of about 19 on 8 cores, 225
  s when the machine was quieter; `verilator-long/fs_random_data*` 218 to 414 s).
- build: each `eqy` proof of `make mutants` has a 900 s wall-clock limit (`EQY_TIMEOUT`); a
  proof stopped there counts as a survivor. The proofs take 10 to 300 s here (the formatter's
  M04 up to about 20 minutes on a heavily loaded machine); a slower machine needs a higher limit.
- counter bank: the formal harnesses are of three units with small parameters (`cb_interval`
  at lengths 0 to 7: with the 24-bit length the proof was undecided after 300 s; `cb_counters`
  and `cb_dump` at `NUM_CH` = 2, `ADDR_W` = 3) and take the asynchronous reset as synchronous;
  `cb_formal_dump` takes the snapshot as a free input, so it proves addresses, handshakes,
  timing and status, not word values (the scoreboard checks those).
- counter bank: counter saturation is held by the proof but not shown by a cover trace (16,383
  steps); the dump-time SVA applies only to dumps granted in every cycle since their boundary.
- counter bank: the shortest timer interval that never overruns with grant every cycle is W + 2
  clocks (W words in the dump); worked out from the timing, no test measures it.
- every block: `make mutants` kills in Icarus only, so it does not exercise the bound checkers,
  except the bit synchronizer's M05 and M15 and its hand-made H11, H19 to H23, H25, H27, H28 and
  H30 (Verilator); the `eqy` proofs run the units or the block at
  the parameters of each configuration (counter bank `NUM_CH` = 2, `ADDR_W` = 3).
- all blocks: the prove tasks left on abc pdr (sby runs it with ABC's anytime schedule, whose
  time slices follow the wall clock) converge at a speed that depends on the machine's load;
  each of the released blocks' was run with 10 CPU-bound processes on its two cores and passed
  well within its limit (the slowest, `fs_formal_delivery`, 178 s of 480); the payload's and the
  bit synchronizer's were not run under that load (their harnesses took 1 to 73 s in the CI runs
  above, the bit synchronizer's NCO and lock detector now proved by k-induction). The
  cover tasks are not sliced but are CPU-bound: under that load the formatter's took 591 s of
  its 600 s limit and `fs_formal_fsm`'s 389 s of 480; in the CI runs above the whole formatter
  harness took 82 to 96 s (230 s in a run with the cover on bitwuzla, since reverted) and
  `fs_formal_fsm` 43 to 59 s.
- formatter: the frame and cells proofs of `ff_formal_top` do not catch a serializer that takes
  a new word at every cell end (a planted fault on a copy); the slots per frame are checked
  only to depth 80 (the bounded task) and in simulation by `ff_frame_checker`.
- expander: a planted fault giving the slice's skid buffer priority over the incoming beat
  passes `fx_formal_value`; read as equivalent (the skid is never full while `code_ready` is
  high), not proved.
- expander: the formal harnesses run at `TAG_W` = 2 and 1 and take the asynchronous reset as
  synchronous; `fx_formal_value` and the checker's `a_value` share one typed-in table by one
  author (the testbenches' table model is a separate one).
- formatter: four properties are checked formally only to depth 80 from reset with S = 2, L = 4
  and P = 2 assumed (the first shortest frame), not proved: every frame has exactly its
  committed slots, one `in_ready` per data slot, the strobe period, no stall. abc pdr decided
  none of them within 400 s, nor the slot counts with P = 2 to 4 and frames of up to 7 words;
  they run as SVA in `ff_frame_checker` in every Verilator test.
- formatter: two drawn mutants are waived, the most the rule allows (M17: the last frame's fill
  count's reset value, written before it is read; M29: the last-slot flag, read only with a
  pending decision); both read as equivalent, not proved.
- formatter: the formal harness reads the commit strobe, the decided slot's kind and the run
  flags by hierarchical name and takes the asynchronous reset as synchronous.
- formatter: in RNRZ-L the first 14 cells after idle go out unscrambled, and a run of ones from
  the start state stays ones (all ones is the start state); inherent in the code and its start
  state, stated in the specification.
- formatter: in Icarus, `ff_line_codes_new` leaves out P = 65,536 for Bi-phase-M, Bi-phase-S and
  RNRZ-L (the Verilator run has them); `ff_config_change` changes the line code among codes 0
  to 3 only.
- frame synchronizer: "word index below the frame length" and the index part of "one frame
  start per delivered frame" are not proved formally: abc pdr was undecided after 600 s,
  k-induction to depth 24 stopped at traces from unreachable states, and a bounded check from
  reset reached depth 30, short of the first delivered frame (about 34 steps); the output
  checker holds them in simulation.
- frame synchronizer: the cover task of `fs_formal_fsm` does not reach FLYWHEEL back to LOCK or
  FLYWHEEL exhausted (56 events or more from reset); the simulation cover points do. The
  harnesses cut the design at the correlator's outputs and take the asynchronous reset as
  synchronous.
- frame synchronizer: the test plan's 10^7 random bits run as four runs of 2.5 x 10^6 on four
  seeds, not one stream: one run of 10^7 went past the 600 s limit on a loaded machine.
- frame synchronizer: in RNRZ-L one line error gives three decoded errors (bits n, n+14, n+15),
  and a stream joined mid-way may give up to 15 wrong bits before the derandomizer has
  synchronized itself; inherent in the code. No test injects a line bit error in code 6.
- counter bank, frame synchronizer, bit synchronizer: in their layouts the router's own
  checker, run again on the final database, reports 1, 2 and 2 markers that `make pnr`'s
  sign-off check prints but does not judge (its criterion is the router's report, 0
  violations); they were not inspected.
- frame synchronizer: `wp_derandomizer`'s restart arm is the one line of the block's RTL that
  coverage does not reach: the block ties that input low.
- frame synchronizer: the hand-made fault (delivery flag never dropped in SEARCH) is proved by
  `eqy` at the flattened top level from an all-zero start of both copies with reset free at
  every step, not from an unknown start; the `eqy` configurations name RTL nets, so a rename
  makes the proof fail (not pass) until the configuration follows.
- payload: `make pnr BLOCK=payload` does not pass after two attempts: the second routes every
  net with no router DRC violation and setup slack +6.638 / +10.889 ns, but its worst hold slack
  is -0.170 ns (slow) and -0.038 ns (fast), on the SRAM macro's data and address pins (the
  worst: the counter bank's write slice output straight into `A_DIN[0]`, against the macro's
  0.544 ns hold time). Hold is repaired to +0.1 ns on global-route estimates, which put the
  clock of the flops driving the macro 0.2 to 0.4 ns later than the routed layout does, and the
  stock flow repairs nothing after detailed route (the routed clock reaches the flops that drive
  the macro up to 0.36 ns earlier than estimated, the macro's clock pin 0.17 ns earlier). A
  third attempt with a 0.5 ns hold-repair margin on every path stopped at the clock tree: 5,807
  endpoints below the margin and the repair's buffer limit reached (RSZ-0060) after 5,949 hold
  buffers. A run with that margin on the macro's input paths only (a 0.5 ns hold uncertainty
  on the macro's clock pins during the two repairs, through the flow's stage hooks, not
  committed) had every estimated macro-pin hold slack at +0.66 ns or more after global route,
  but its detailed route was ended unfinished; whether the routed layout holds is not known.
  The first attempt's detailed route was stopped before it converged; its violation count was
  usual for this router at its first passes, not a sign of a blocked pin.
- payload: `cfg_fill` = 0xE5 (the packet marker) is not refused; a receiver then cannot tell
  fill from a packet start (the specification states the rule; the formatter's configuration is
  passed through unchanged).
- payload: `4 x NUM_CH <= 2^ADDR_W` is not checked at elaboration: a smaller memory is a defined
  configuration in which the compressor rejects every job and the packets are padded and
  flagged (tested by the `reject` build).
- payload: the code FIFO's 4,096 bits are flops (about 4,100 of the 24,210 synthesized cells),
  as arrays of this size are in this project; the kit's two-port 512 x 8 macro would replace
  them behind `wp_ram_1r1w` alone.
- payload: T_min (28 x `NUM_CH` + 32 clocks) and the no-drop line rate are sufficient bounds
  worked out from the job times, not exact thresholds; between the "no drop" and "drops
  certain" rates, drops depend on the phase of the frames against the dumps.
- payload: collisions are found from the counter bank's write count and bank bits, not from
  addresses: a change of `burst_base` or `avg_base` onto a pending job's words is not flagged.
- payload: the header's drop and overrun counts are 8 bits and saturate at 255 between packets
  (the status ports count in full); the packet has no checksum, so a line bit error in a code
  byte is not detected by the packet.
- payload: the compressor's reads are granted in every clock without a write, so during a dump
  a read waits up to 2 x `NUM_CH` clocks (the counter bank never waits); with `enable` low,
  waiting jobs are dropped and counted, not kept.
- payload: `tb_fast_payload`'s job queue model, written from the specification and run in every
  test, must match every job start and packet commit and `packets_dropped`, `collisions` and
  `job_errors` at every edge, and gives each packet's job, header drop and overrun counts and
  trailer collision flag. Its inputs are the stimulus, the counter bank's dump status, writes
  and overrun pulse, the compressor's done and the bytes the formatter's receiver model takes,
  so a fault in those reaches it as an input (they have their own checks). The edge of a
  rejected job's commit was not timed by the specification when the model was written; the
  model's first reading was one edge early against the design, and the specification now
  times that packet ("Start and drop"), which the model follows. A header's drop count at 255
  is reached only in `pl_drops`, its overrun count at 255 in no test. A planted fault making the
  running job collide at its done edge passed `pl_collision`, `pl_random` and
  `pl_counter_ceiling` in Icarus (the bound checker's model and `pl_formal_seq` catch it).
- payload: `tb_fast_payload` checks `busy` only at reset and as its drain condition (the drawn
  mutant M15, the running job left out of `busy`, passes all its Icarus tests); `pl_units_queue`
  and the bound checker check it at every edge. No Icarus test of `tb_fast_payload` has a
  rejected job: the pad byte (mutant M02) is checked in Icarus only by `pl_units_reject`.
- payload: the formal harnesses run each unit alone at small parameters (`pl_mem_arb` `ADDR_W`
  = 3; `pl_code_fifo` `NUM_CH` = 1, `CODE_DEPTH` = 32; `pl_packetizer` `NUM_CH` = 2; `pl_job_seq`
  `NUM_CH` = 2, `ADDR_W` = 3, `CODE_DEPTH` = 32) and take the asynchronous reset as
  synchronous. The compressor's port and done rules, the counter bank's dump rules and the
  arbiter's write runs of at most 2 x `NUM_CH` clocks are assumed there, not proved.
  `pl_formal_fifo` assumes a packet's first byte comes only at a level of `CODE_DEPTH` -
  `PKT_LEN` or less, which follows from `pl_formal_seq`'s start rule by reasoning, not in one
  proof (`a_level_bounded` checks it in every Verilator test).
- payload: `pl_formal_fifo` and `pl_formal_seq` prove by k-induction with lemmas (`l_*`) on the
  units' internal state (abc pdr: undecided after 240 s on the FIFO, 117 s on the sequencer);
  the lemmas are not SVA and name RTL internals. The header, descriptor and byte-order proofs
  follow one job or byte picked by the solver; counter saturation at 65,535 is held by the
  proofs but reached by no cover trace; the commit-within-`PKT_LEN`-edges bound is the
  harness's own, not a specification figure. The SVA added with the harnesses have passed
  every payload test but were not shown to fire on a planted fault in simulation.
- payload: the ceiling phase of `pl_counter_ceiling` (about 1.6 M clocks) and
  `pl_errors_ceiling` (about 21 M clocks, about 3.5 minutes of one run) run in Verilator only;
  the Icarus run of `pl_counter_ceiling` runs 100,000 clocks of the same traffic, no counter at
  its ceiling, and says so.
- payload: at gate level (`make gls`) `pl_basic` leaves out three checks that the RTL runs
  make: the compressor's `done_error` (synthesis ties it low, so the netlist has no such net)
  and the code FIFO's level bound and `fifo_high_water` against the bench's count (the
  packetizer's write strobe has no named net there). The gate-level bench names the macro's
  instance path and the nets that synthesis keeps (`js_start`, `pk_commit`, `fc_done_valid`,
  `cf_out_valid`, `cf_out_data[i]`, `ff_in_ready`, `rs_rst_n`): a flow that renames them makes
  the build fail, never pass. The gate-level `pl_basic` took 118 to 392 s against the 600 s
  run limit, the longer figure on a machine loaded to about 13 on 8 cores.
- payload: `pl_avg_len` (N 9 to 16) and `pl_saturation`'s sums at 65,535 run in Verilator
  only; `sys_payload` runs NRZ-L, NRZ-M and NRZ-S at `NUM_CH` = 16, with no bit errors.
- bit synchronizer: the 64-bit-run target is tested on a line without jitter only; with +-1/8
  bit of jitter the frequency term wanders (about 0.16 % rms at the defaults, estimated) and
  at 8 clocks per bit a run starting 3 sigma out exceeds the specification's half-bit drift
  budget; `cfg_ki_shift` >= 10 is the setting for long runs on a jittery line.
- bit synchronizer: Bi-phase data that gives boundary and mid-cell transitions equally
  (Bi-phase-L all ones or zeros, -M all ones, -S all zeros) cannot show which half is the
  boundary: the block neither locks nor flips on it (that takes a lead of W/4 beyond 2 (W -
  in-phase count) + 1, which its out-of-phase transitions and one stray cannot make) and once
  locked keeps its half. Strays that land in phase are not in that bound: W/4 - 1 of them in one
  window would make the lead; no test drives more than one.
- bit synchronizer: `out_strobe`, `out_bit` and `out_clk` run whether locked or not, and only
  `stat_lock` says when the bits are good; a half-bit flip during acquisition gives one
  garbage bit. The 2-clock `out_clk` phases next to a flip are tested at kp 3 only
  (`bs_flip_edges`); the specification's reasoning covers kp >= 2 at the Bi-phase rates, and a
  probe at kp 1, 2, 3 and 5 at 16 to 32 clocks a bit (64,800 acquisitions, 43,200 more at kp 1)
  met no phase under 2 clocks.
- bit synchronizer: the integral gain is normalized to the rate only to a factor of two, so
  the damping at the defaults ranges over 0.5 to 0.71 (NRZ) and 0.87 to 1.22 (Bi-phase);
  worked out, not measured.
- bit synchronizer: a two-sample glitch passes the majority filter as data, and a clock phase
  can then be 2 clocks (within the frame synchronizer's limits by reasoning); no test drives
  two-sample glitches, and the glitch tests run without jitter or offset.
- bit synchronizer: the Icarus runs are shorter than the Verilator runs (no 1 kbps;
  `bs_jitter` 3,000 bits a case at the fastest rate and 500 at 50 clocks per bit, against the
  test plan's 10^4 for Icarus; four acquisitions a case): Icarus runs this bench at about
  10,000 clocks a second on a loaded machine.
- bit synchronizer: the scoreboard checks bits only while `stat_lock` is high and skips the 16
  bits after each lock; the Bi-phase codes' 64-cell runs are tested at 0 % offset only
  (`bs_ambiguity`); the strobe-rate and lock-window checkers are loose by design.
- bit synchronizer: `sys_bitsync` injects no bit errors and uses the ID-word subframe mode
  only; `sys_chain` uses one channel count and frame length per round, and Icarus runs 3 of
  its 7 rounds.
- bit synchronizer: lines far outside the rated input (found by probes of the release 1.0 RTL,
  not run again on the mended lock detector and NCO, not in the test plan):
  a line toggling every 2 to 3 clocks at the lowest rate, kp read as 1, held the NCO phase
  near 0 for 6.5 million clocks with no cell end and no `out_strobe` while `stat_lock` stayed
  1; random NRZ-L at 4 clocks per bit into a block programmed for 160 gave 751 strobes in
  400,000 clocks (2,500 expected), 300 clocks of lock and one loss. The port checker's
  `a_strobe_rate` failed on both (with its earlier bound; not run again with the bound derived
  from the loop). The release's claims are for lines within the specification's rates,
  offsets and jitter (the items above say what probes found there); the integrate sums' hold at +-(2^20 - 1) (`bs_integrate.v` lines
  67 and 69, the two branches coverage does not reach) is reached only by such lines.
- bit synchronizer: the formal harnesses are cut at unit boundaries, and their assumptions are
  other harnesses' properties or follow from them by reasoning, not one proof. No harness
  closes the loop, so "no correction moves the phase back across 0 (2^31 for Bi-phase)" is not
  proved; the decode table, the bit decisions, the derandomizer and the `out_clk` phase widths
  are not proved formally (the scoreboard and `bs_outclk` check them in simulation). The
  harnesses take the asynchronous reset as synchronous, read `bs_lock`'s and
  `bs_loop_filter`'s registers by hierarchical name in lemmas (not repeated as SVA), check the
  reset values only formally, and prove the frequency-term group by k-induction (abc pdr
  undecided in 100 s); loss-counter saturation is held by the proof, shown by `bs_counters`.
- bit synchronizer: the loop checker's frequency update lost at a sampling edge (a transition
  captured five or six edges before it) is reached in simulation by `bs_rate_restart` alone, and
  no run reaches an update made after the clear with a shift that the sampling edge changes (the
  filter harness proves both). Its decision properties skip cells whose samples span a change
  of code family, and it reads the integrator's decision nets by hierarchical name rather than
  through the bind file's ports.
- bit synchronizer: the majority filter gives transitions in consecutive clocks on a line that
  toggles at five captures in a row (outside the rated input); "NCO and bit timing" takes
  transitions two clocks apart, and `bs_formal_line_in` proves the spacing with that exception.
- bit synchronizer: a flip held because its second edge after an event would itself wrap or
  first reach 2^31 (the rated input never gives a half cell that short), and a dropout while
  acquiring overriding a lock judged at the same edge, are reached by no simulation test; only
  `bs_formal_nco` and `bs_formal_lock` check them. The dropout's end-to-end timing (D - 1 bit
  times never a dropout for the NRZ codes, a still Bi-phase line found D - 1/2 to D + 1/2 bit
  times after its last transition) is not proved formally; the lock harness cuts the NCO and
  the line away. `bs_dropout_margin` shows it at D = 65 (NRZ-L, RNRZ-L) and 2 (Bi-phase).
- bit synchronizer: at a dropout of 128 or more on a line with 1/8 bit of jitter, the loop's
  frequency wander (about 0.16 % rms at the defaults, "Loop filter") can drift the NCO by half a
  bit over a run of D - 1 bit times, so the run holds D cells and is a dropout, and a run of D
  can keep lock: a probe met 4 of 960 runs of 127 losing lock and 3 of 960 runs of 128 keeping
  it at D = 128, 60 and 75 of 960 at D = 256 (none without jitter, none at D = 2, 17 and 65).
  The specification's "D - 1 never" is stated for runs over which the NCO turns R cells, as
  "Runs without transitions" budgets the drift; `bs_dropout_margin` runs D = 65 without jitter.
- bit synchronizer: the scoreboard re-aligns silently at every lock and accepts a lag of 0 to 5
  bits; `bs_codes`, `bs_ambiguity_stray`, `bs_settled_lock`, `bs_biphase_margin`, `bs_kp_steps`
  and `bs_wide_window` also match each strobe in lock to the bit due at its time (the timed
  monitor), so a decode half a bit off or a bit a cell late is counted as wrong bits in those
  only; for the NRZ codes and RNRZ-L its window is 1/2 bit, so it finds a late or early bit only
  by wrong values on random data. `bs_dropout` and `bs_config_edges` re-align the scoreboard
  after each still line, so a slip across one is not seen. `bs_ambiguity_stray`, `bs_restart` and `bs_flip_edges` read the top level's `lk_flip`
  (no flip, and the flip requests' timing); the cover points `cp_flip_after_wrap` and
  `cp_flip_after_mid` read the NCO's flip net. `bs_restart` sees a flip after a restart by the
  2-clock phase it makes. `bs_settled_lock` moves the generator's record of bit starts to keep
  its timed checks on the nominal grid while it displaces every edge (it writes the generator's
  internal array).
- bit synchronizer: the lock rule makes lock later: no lock within the pull-in span (32
  transitions, about 64 bit times of NRZ data and 21 of Bi-phase at W = 32), a window refused
  while its mean error is beyond the limit, and from kp 4 a second qualifying window in a row.
  At the defaults (kp 3, where the rule is release 1.0.1's mended one) `bs_acquire` measures a
  worst of 166.9 bit times and `bs_settled_lock` 239.6 (limit 256); a model of the loop refuses
  about 27 % of a settled Bi-phase loop's windows at W = 16 and 3.5 % at W = 32 (computed). From
  kp 4 `bs_kp_steps` measures means of 225 to 244 bit times (NRZ codes, kp 4) up to 391 to 472
  (kp 5) and a worst of 876.9 with the line 1 % off; at kp 5 with ki 14 (the top of its range) a
  probe found most acquisitions not locked within 1,024 bit times; at W = 128 `bs_wide_window`
  measures up to 346.4. The 256-bit target is stated at the defaults only.
- bit synchronizer: the lock rule's parts are shown needed unevenly. The pull-in span is what
  `bs_settled_lock` needs (release 1.0.1's RTL fails it); the second window and the kp-3 limit
  up to kp 5 are what `bs_kp_steps` needs (the rule before them, whose limit doubled per kp step
  from kp 4, gave 1,014 wrong bits in 86 of 1,500 acquisitions at kp 5). The mean limit itself is
  shown needed by no test at the defaults: `bs_settled_lock` and `bs_wide_window` (W = 64 and 128,
  where the span ends inside the first window) pass without it, and a probe at kp 4, ki 12, W =
  64 under the earlier rule met 6 of 10,000 acquisitions with wrong bits without it (1 with it).
  The Bi-phase limit was halved (1/64 bit) after one half-bit slip in about 400,000 acquisitions
  with every edge from the lock on 1/8 bit early; the counts do not separate the two limits, so
  the halving rests on the fold-margin argument of "Lock detection". From kp 6, above the
  recommended gains, the limit is 8 times wider so that the loop locks at all (`bs_rate_restart`
  at kp 7 fails without it), and the jitter target is not claimed there; kp 6 and 8 to 15 are
  run by no simulation (the lock harness proves them, its covers reach kp 3 to 6).
- bit synchronizer: at a dropout of 2, a Bi-phase loop acquiring half a bit off has its counted
  events on the line's transitions, so a transition jittered either side of its event drops out
  every few bits, each restarting acquisition and clearing the frequency term; it flips only from
  a window that completes between two such restarts. `bs_dropout_margin`'s dropout-2
  acquisitions lock on its fixed seed (Bi-phase-M at 247.4 bit times, limit 256), but a probe
  over seeds 1 to 400 found locks later than 256 in every Bi-phase code at both rates: 35 to 70
  seeds of 400 per case, a worst of 1,546.2 bit times (Bi-phase-L, 32 clocks a bit, -1 %), each
  late one after 8 or more such restarts; the same stimulus at dropout 128 locked within 183.3.
  The test fails at seed 5 (Verilator). The 256-bit target is stated at the defaults (dropout
  128).
- bit synchronizer: the Bi-phase decision's margin (specification, "Bit decision") is shown
  exhaustively only in a model with the NCO at the line's rate and no loop correction inside a
  counted window; the figure for random jitter (0 wrong in 2.7 x 10^9 decisions) is a model's,
  and `bs_jitter` runs 10^5 bits a case. The NRZ decision keeps a least margin of 2 samples at
  f_clk/8 (one more wrong sample would tie).
- bit synchronizer: `bs_settled_lock` shows no failure of release 1.0.1 in its RNRZ-L groups (0 of
  20,000; no stimulus lever was found for them), and its Icarus share (a twentieth) is too short
  to show the released rule's failure reliably (1 of 1,550 at the fixed seed).
- bit synchronizer: of the first twenty hand-made faults, the twelve of the lock rule fail the lock
  detector's unit test (`bs_lock_limits`, its own model), but at the top level five of them (the
  mean limit dropped, its lower side dropped, the Bi-phase limit at the NRZ figure, either
  half-bit bound dropped) pass the Icarus runs tried on them (`bs_settled_lock`,
  `bs_ambiguity_stray`) and fail only the port checker, which restates the rule, and one (H14,
  the previous window's verdict kept across a restart) passes `bs_kp_steps` with the checkers on:
  no top-level test restarts between two qualifying windows at kp 4 or 5. The band at the clock's
  own phase (H11), the NRZ tie deciding 1 (H19) and the lost frequency update made (H20) are
  killed only by the loop checker. No top-level test puts a window's error sum at exactly its limit (the unit test and the
  lock harness do). The mutation campaign's 120 s limit is shorter than `bs_settled_lock`'s runs,
  so no row names it.
- bit synchronizer: of the ten hand-made faults of the in-lock integral shift (H21 to H30), three
  (the floor from ki, the floor not halved, the shift without L) fail `bs_offset`'s own checks in
  Icarus; the other seven are killed in `make mutants` by the loop checker's `a_cfg_ki_lock` or
  `a_ki_shift_taken`, which restate "Loop filter". With those assertions off, the floor dropped,
  the selection inverted and max taken as min fail `bs_gain_jitter_ki5`'s own checks (351 wrong
  bits, 7 losses), but only at the end of a full run (62 to 72 s on a quiet machine, past the
  120 s limit under load), and its Icarus run passes on all three; the floor alone and the cap at
  31 dropped fail `bs_config_edges`. The in-lock shift used while acquiring too (H23) and the
  floor rounded down, 7 at kp 2 (H25), pass every test tried and are killed only by the checker.
- bit synchronizer: the longest runs sit closer to the 600 s run limit than before: in the last
  CI run `verilator:bs_settled_lock` took 420 s and `verilator:bs_rates` 406 s (269 s and 298 s in
  the one before, which had 8 fewer runs and no cover points of the in-lock shift, about 5 to 7 %
  of a Verilator run); beside other work on the machine `bs_settled_lock` took up to 565 s and
  `bs_rates` timed out once.
- bit synchronizer: the integral shift in lock is seen at work only where ki is below its floor,
  which no test at the defaults is; `bs_kp_steps`, `bs_rate_restart` and the `bs_gain_jitter`
  runs are. The first update after `stat_lock` falls with the floor above ki
  (`cp_ki_acquiring_after_lock`) is reached only through `restart` in lock, never through a loss
  or a dropout, and the cap at 31 only with ki above the floor (`bs_config_edges`). The loop
  checker's `a_ki_shift_taken` reads the loop filter's selected shift (`lf_ki_sel_c`) by
  hierarchical name through the bind file; without it, a select a clock late would show only at
  a restart or dropout with a transition in that clock.
- bit synchronizer: `tb_bs_lock`'s Verilator build is the project's longest: 913 s in the CI
  run of b99a8e2 (33 MB of C++: Verilator inlines each task call of its directed cases) and 427
  s in that of 603b6f2, whose two-window cases are built from one planned loop (its older sections
  still inline every call), against about 40 s for `tb_pcm_bit_sync`; its runs take seconds.
- bit synchronizer: `bs_dropout_idle` checks only that its loss comes no earlier than D - 2 bit
  times after the line's last transition (no upper bound; it measures 127.8 to 127.9 at D =
  128); `bs_dropout` and `bs_config_edges` check the specification's bounds.
- bit synchronizer: outside the rated input, a burst of line transitions closer than the
  correction delay can carry the NCO's sum below 0 ("NCO and bit timing"): a probe found it at
  kp 1 with three or more changes two clocks apart (and at kp 2 with changes in consecutive
  clocks), giving an inserted cell, an extra strobe and `out_clk` phases of one clock; the same
  bursts can leave a Bi-phase phase below 2^31 after its mid event, where a flip would make no
  event (reached by a formal cover probe, not by simulation). No checker asserts the sum's sign.
- bit synchronizer: the Icarus runs of the long tests (`bs_settled_lock`, `bs_jitter`,
  `bs_counters`, `bs_acquire`, `bs_rates`, `bs_dropout_margin`, `bs_rate_restart`, `bs_glitch`)
  reach the 600 s wall-clock limit before their cycle watchdogs at Icarus's speed here (about
  20,000 clocks a second), so a hang there fails `make test` as a time-out and is no kill in
  `make mutants`.
- bit synchronizer: `a_strobe_rate` is loose by construction: it allows the frequency term's
  full clamp, so a loop without its frequency term passes it (the loop checker's `a_phase` and
  `bs_offset` catch that; `bs_codes`, `bs_rates`, `bs_acquire` and `bs_freq_clamp` alone do not),
  and at f_clk/8 a step 2^28 too large gives cells of 5.33 clocks against a least of 4. It
  leaves unchecked the cells after a sampling edge two edges before their wrap, and its halved
  least for Bi-phase assumes a flip is applied before the next lock (a flip waits about half a
  cell, a window at least 16 transitions). The third case the bound was derived for (a cell of
  45 clocks against a most of 44, Bi-phase-M at 99,992,007, kp 5, the line 0.8 % slow) was not
  reproduced by `bs_rate_restart` or a probe of about 160,000 cells.
- bit synchronizer: one drawn mutant is waived: M14 (the first-half sum's reset value) changes
  only bits before lock after a restart from an NRZ code into a Bi-phase code, which the
  specification leaves undefined. M15 (the sampled line code's reset value) and M05 (a flip at
  a lead of exactly -W/4 missed, which only delays lock) pass every Icarus test and are killed
  only in Verilator, by a bound checker. The `eqy` proofs start both copies
  with every flop at 0 and reset free; M29 is proved over the loop filter and lock detector
  joined (`tests/bit_sync/mutants/ bs_filter_lock_pair.v`), not the flattened top.
- bit synchronizer: `bs_lock_edges` waits up to 512 bit times for lock (the bench's bound at
  lock and unlock counts of W, where the specification's 256 is stated for the defaults; the
  worst measured 122.4); `bs_low_clamp` checks only the first `out_clk` rise (the 2^19-clock
  strobe interval is checked in Verilator only, by `bs_config`); `bs_freq_clamp` checks neither
  bits nor lock beyond the capture range, which the specification promises neither.
- bit synchronizer: at an effective integral shift of 31 (ki 15 below an increment of 2^15, ki
  14 below 2^14) the frequency term can only decrease, since `~x >>> s` is -(x >>> s) - 1
  exactly; a line faster than programmed is then held by the proportional term alone, with a
  standing phase error. Outside the recommended ki range; worked out from "Loop filter", and
  only the slow-line case runs (`bs_config_edges`, Verilator only, 131,076 clocks a bit).
  `bs_config_edges` checks kp 0 as equal to kp 1 clock for clock (not by measuring the gain)
  and dropout 0 as 256 cells to within 250 to 262 bit times.
- payload: `pl_seq_checker`'s and `pl_formal_seq`'s queue model (`a_start_rule`,
  `a_queue_count`, `a_run_flag`) restates the RTL's own expressions term for term rather than
  the specification's words, so the properties built on it show the RTL equal to a copy of
  itself; the independent check of the same behaviour is `tb_fast_payload`'s job queue model.
  (The bit synchronizer's NCO model in `bs_loop_checker` and `bs_formal_nco` is written from
  the specification's equation and event definitions, with the same state the specification
  names: phase, step, the pending flip, the mid event seen.)
- bit synchronizer: the mutant table's lines come from a second `shuf`: the first, whose random
  source repeated a 9-byte pattern, was set aside after its first 38 lines held none of the 132
  candidates of three units, before any fault was written (the table's header records both).
- common: `wp_ram_1p` builds the macro only at 1024 x 16; asked for it at another size (the
  define set), elaboration fails.

## Tools

| tool | version | used by |
| --- | --- | --- |
| Verilator | 5.052 | `lint`, `test`, `perf` |
| Icarus Verilog | 13.0 | `test` |
| slang | 11.0.0 | `lint` |
| Yosys (with `read_slang`) | 0.69 | `elab` |
| Verible (`verible-verilog-format`) | build of 2026-06-09 | `lint` |
| SymbiYosys (`sby`) with Yosys's abc, Yices and Bitwuzla | SBY v0.68 | `formal`, `mutants` |
| eqy | as installed with SymbiYosys | `mutants` |
| GNU make, g++, coreutils `timeout` | make 4.4.1 (`ci` needs 4.4 or later), g++ 12.4 | all targets |
| OpenROAD flow scripts, IHP SG13G2 kit | as installed in `$FLOW_HOME`, `$PDK_ROOT` | `pnr` |

The EDA tools are expected on `PATH` at these versions; `.ci/run` checks for each and
installs only make, g++ and coreutils from the distribution when they are missing.
