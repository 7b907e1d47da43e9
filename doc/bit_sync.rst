==============================================
PCM bit synchronizer block: specification
==============================================

The ground side's bit synchronizer for playback of the instrument's
telemetry. It takes the raw line level (one wire, asynchronous to ``clk``),
recovers the bit timing with a second-order digital phase-locked loop,
decides each bit by integrating over its cell, decodes the line code and
hands on NRZ-L bits: as a strobe with its bit, and as a regenerated bit clock
and data that ``pcm_frame_sync`` takes on its ``pcm_clk`` and ``pcm_data``
inputs. Seven line codes: NRZ-L, NRZ-M, NRZ-S, Bi-phase-L, Bi-phase-M,
Bi-phase-S and RNRZ-L. The block stands alone.

Sources: IRIG 106 (*Telemetry Standards*), chapter "Pulse Code Modulation
Standards": the line-code definitions, and the RNRZ-L randomizer (15 stages,
1 + x^14 + x^15), decoded here by the shared derandomizer (*Shared wrappers:
specification*, section "wp_randomizer and wp_derandomizer").

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

    line_in (asynchronous)                  restart, cfg_*
        |                                       |
   +----v-----------------------------+   +-----v----------------------------+
   | bs_line_in  wp_sync_bit,         |   | bs_config  sampled at each       |
   |  3-sample majority, transitions  |   |  lk_restart: code, clamped inc,  |
   +----+------------------+----------+   |  gains, lock settings            |
        | li_level         | li_edge      +-----+----------------------------+
        |        +---------v----------------+   | cf_* (to every unit)
        |        | bs_loop_filter  phase    |<--+
        |        |  detector (fold), P and  |<-- stat_lock (the in-lock I shift)
        |        |  I shifts, clamped f     |------------------+ lf_tr_valid,
        |        +---+----------+-----------+                  | lf_tr_inphase,
        |            | lf_pcorr | lf_freq                      | lf_tr_mid,
        |        +---v----------v-----------+                  | lf_tr_err
        |        | bs_nco  32-bit phase,    |<-- lk_flip       |
        |        |  wrap and mid events     |                  |
        |        +---+----------------------+                  |
        |            | nc_phase (to the loop filter),          |
        |            | nc_phase_band (bits 30..29 of phase     |
        |            |  + step/2), nc_wrap, nc_mid             |
   +----v------------v----------------+   +--------------------v-------------+
   | bs_integrate  integrate and dump |   | bs_lock  window of transitions,  |
   |  per cell; for Bi-phase per half |   |  in-phase count and error sum,   |
   |  cell, over its middle half      |   |  pull-in span, half-bit check,   |
   +----+-----------------------------+   |  dropout, lock state, losses,    |
        | id_valid, id_level, id_soft,    |  acquisition restart             |
        | id_head, id_mid                 +----+-----------------------------+
   +----v-----------------------------+        | lk_restart, lk_flip,
   | bs_decoder  NRZ-M/S, Bi-phase    |        v stat_lock, stat_lock_losses
   |  L/M/S, wp_derandomizer (RNRZ-L),|
   |  output registers, bit clock     |
   +----+-----------------------------+
        v
   out_strobe, out_bit, out_clk, out_data        stat_freq_offset (lf_freq)

   wp_reset_sync (rtl/common): rst_n asserts asynchronously, releases after two clk edges

======================  ==============================================================
unit                    job
======================  ==============================================================
``pcm_bit_sync``        top level: ports, instances and wiring only
``bs_config``           the sampled configuration: clamps, the code class, the integral
                        shifts (acquiring, and in lock held at its floor) extended by the
                        increment's leading zeros, the clamp limit
``bs_line_in``          line synchronizer (``wp_sync_bit``), 3-sample majority filter,
                        transition detector
``bs_loop_filter``      phase detector (the NCO phase at each transition, folded onto the
                        half bit for Bi-phase), proportional and integral terms as
                        shifts (the integral one chosen by ``stat_lock``), the frequency
                        term and its clamp; per transition, the
                        in-phase and half-bit class flags and an 8-bit error sample
                        (``lf_tr_err``) for the lock detector
``bs_nco``              32-bit phase accumulator, its step (increment plus frequency
                        term), the cell (wrap) and mid-cell events, the half-bit flip;
                        the phase band at the middle of each clock (``nc_phase_band``)
                        for the bit decision
``bs_integrate``        integrate-and-dump sums over each cell, or for Bi-phase over the
                        middle half of each half cell (``nc_phase_band`` from
                        ``bs_nco``); the cell decisions (NRZ level, Bi-phase-L bit,
                        Bi-phase first-half level)
``bs_decoder``          line-code decode, the derandomizer for RNRZ-L, the bit strobe and
                        bit, the regenerated bit clock and data
``bs_lock``             lock detector (each window's in-phase count and error sum, the
                        pull-in span after each acquisition restart), half-bit ambiguity
                        check, dropout timer, lock losses counter, acquisition restart
                        and configuration sampling
``wp_reset_sync``       reset synchronizer wrapper (shared)
``wp_sync_bit``         two-flop synchronizer wrapper (shared)
``wp_derandomizer``     IRIG 106 derandomizer, 15 stages (shared)
======================  ==============================================================

Top-level ports
===============

One clock ``clk`` (50 MHz, f_clk below). ``line_in`` is asynchronous; every
other input is synchronous to ``clk``. Every output comes straight from a flop
and has a reset value.

==========================  ====  =====  =====  ==============================================
port                        dir   width  reset  meaning
==========================  ====  =====  =====  ==============================================
``clk``                     in    1      --     the only clock
``rst_n``                   in    1      --     active-low reset, asynchronous assert
``line_in``                 in    1      --     line level, asynchronous
``restart``                 in    1      --     high: restart acquisition and sample the
                                                configuration (level, each clock)
``cfg_line_code``           in    3      --     line code: 0 NRZ-L, 1 NRZ-M, 2 NRZ-S,
                                                3 Bi-phase-L, 4 Bi-phase-M, 5 Bi-phase-S,
                                                6 RNRZ-L; 7 is reserved and read as NRZ-L
``cfg_nco_inc``             in    32     --     nominal bit rate as NCO increment:
                                                rate = f_clk x inc / 2^32
``cfg_kp_shift``            in    4      --     proportional gain Kp = 2^-kp_shift
``cfg_ki_shift``            in    4      --     integral gain, relative to the bit rate
``cfg_lock_window``         in    2      --     lock window W = 16 x 2^v transitions
``cfg_lock_count``          in    8      --     in-phase transitions a window needs for
                                                lock or a half-bit flip
``cfg_unlock_count``        in    8      --     in lock: fewer in-phase transitions than this
                                                in a window lose lock
``cfg_dropout_bits``        in    8      --     bit times without a transition that lose
                                                lock (0 means 256)
``out_strobe``              out   1      0      one-clock pulse: a bit is decided
``out_bit``                 out   1      0      the decided NRZ-L bit, loaded with each
                                                ``out_strobe``
``out_clk``                 out   1      0      regenerated bit clock: falls when
                                                ``out_data`` is loaded, rises mid-bit
``out_data``                out   1      0      regenerated data, the same bits as
                                                ``out_bit``
``stat_lock``               out   1      0      the lock detector's verdict
``stat_lock_losses``        out   16     0      losses of lock, saturating
``stat_freq_offset``        out   32     0      the loop's frequency term, signed, in NCO
                                                increment units
==========================  ====  =====  =====  ==============================================

``out_strobe`` and ``out_clk`` run at the NCO's rate whether the loop is
locked or not: the bits are meaningful while ``stat_lock`` is 1. The measured
rate is f_clk x (inc + ``stat_freq_offset``) / 2^32; the fractional offset of
the line from the programmed rate is ``stat_freq_offset`` / inc, positive for a
faster line.

``stat_lock`` rises only at the end of a window (`Lock detection`_) whose
transitions show the loop in phase (the in-phase count), on the line's rate
(its mean error within its code family's limit), past its pull-in (no window
that ends within the first 32 transitions after an acquisition restart) and,
for Bi-phase, on the right half (the half proven); from kp 4 the window before
it must show the same (the loop no longer sweeping). A bit given under lock can
also rest on decisions made before the lock: the level one cell earlier for
NRZ-M, NRZ-S, Bi-phase-M and -S (``l(n-1)``, or ``a(n)`` for bit n, given at
the end of cell n+1; `Decoding`_), the 15 levels before for RNRZ-L (the
derandomizer's stages). At W = 32 and more those decisions fall within the
window that gave lock for every code; at W = 16 too, except for RNRZ-L, whose
15 can reach back before it. (With the rated jitter, W transitions span at
least W - 1 gaps of 3/4 bit for the NRZ codes and 1/4 bit for Bi-phase, less a
clock each.) Bits given before the lock are not promised.

Configuration
=============

Every ``cfg_*`` field is taken into the block's own registers in each clock
of the *sampling edges*: every edge where ``restart`` is high, the first edge
after the reset release, and the edge of every acquisition restart (`Lock
detection`_: a loss of lock, or a dropout while acquiring). Between them a
change on a ``cfg_*`` port does nothing.

=====================  ==========================================  ==========================
field                  legal                                       out of range
=====================  ==========================================  ==========================
``cfg_line_code``      0 NRZ-L, 1 NRZ-M, 2 NRZ-S, 3 Bi-phase-L,    7 (reserved) is decoded
                       4 Bi-phase-M, 5 Bi-phase-S, 6 RNRZ-L         as NRZ-L
``cfg_nco_inc``        2^13 to 2^29 (NRZ codes, RNRZ-L),           below: 2^13; above: the
                       2^13 to 2^28 (Bi-phase): 95.4 bps to        code's maximum
                       f_clk/8 or f_clk/16 at 50 MHz
``cfg_kp_shift``       1 to 15 (recommended 2 to 5); from 4 lock   0 is read as 1
                       needs two qualifying windows, from 6 the
                       mean limit is 8 times wider
                       (`Lock detection`_)
``cfg_ki_shift``       0 to 15 (recommended 2 kp + 1 to 2 kp + 4;  effective shift capped at
                       in lock at least ceil((kp + 13) / 2),       31
                       `Loop filter`_)
``cfg_lock_window``    0 to 3: W = 16, 32, 64, 128                 (none)
``cfg_lock_count``     0 to W (0: the in-phase count never         above W: never locks
                       refuses; lock still needs the mean error    and never flips
                       within the limit, a window past the
                       pull-in span and, for Bi-phase, the half
                       proven; from kp 4 two such windows)
``cfg_unlock_count``   0 to W; 0: never lost by the in-phase       above W: lost at every
                       count (Bi-phase half a bit off, a lead of   window end
                       at most -W/4 and at most -(2 (W - in-phase
                       count) + 2), still loses lock)
``cfg_dropout_bits``   1 to 255, 0 = 256; must exceed the longest  (none)
                       run without a transition to be carried (1:
                       every cell without one is a dropout)
=====================  ==========================================  ==========================

Defaults, used by the test plan unless a test says otherwise: ``cfg_kp_shift``
= 3, ``cfg_ki_shift`` = 8, ``cfg_lock_window`` = 1 (W = 32),
``cfg_lock_count`` = 26, ``cfg_unlock_count`` = 16, ``cfg_dropout_bits`` =
128. The code's line codes are those of the formatter and the frame
synchronizer (*FAST frame formatter block: specification*, section "Line
codes").

A clamp keeps every rate inside what the integrator's sums and the
regenerated clock are sized for; the rates at 50 MHz: 1 kbps is inc =
85,899, 6.25 Mbps (f_clk/8) is 2^29 = 536,870,912, f_clk/16 is 2^28.

Line input
==========

``line_in`` passes one ``wp_sync_bit``. A 3-sample majority over the
synchronized level and its two previous values removes any pulse that lasts
one sample, then a flop holds the filtered level ``li_level``; ``li_edge`` is
high in each clock whose ``li_level`` differs from the clock before. The
filter passes every run of two samples or more unchanged, one clock late, so
at the rated rates (runs of six samples and more, jitter included) it only
adds delay. Counting edges from ``E``, the edge at which the synchronizer's
first flop captures a line change::

   edge        E-1  E    E+1  E+2  E+3  E+4
   line_in     __/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   sync out    ___________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾    E+1
   majority    ________________/‾‾‾‾‾‾‾‾‾‾‾‾    two of three from E+2
   li_level    _____________________/‾‾‾‾‾‾‾    E+3
   li_edge     _____________________/‾‾‾‾\__    the clock after E+3

A one-clock glitch on an otherwise steady line never reaches ``li_level``: it
costs no transition in the phase detector and no sample in the decision. A
glitch that lasts two samples passes as data.

NCO and bit timing
==================

A 32-bit phase ``phase`` counts one bit cell per turn: 0 is the cell
boundary, 2^31 the middle. Each clock

::

   phase(k+1) = (phase(k) + step(k) + p(k) + flip(k) x 2^31) mod 2^32
   step(k+1)  = inc(k) + f(k)                       (2^13 after reset)

with ``step`` the NCO's step register, ``inc`` the clamped increment, ``f``
the frequency term, ``p`` the proportional correction (nonzero in one clock
per transition) and ``flip`` the half-bit flip of `Bi-phase half-bit
ambiguity`_.

* A *wrap* is an edge at which the sum carries out of 32 bits: the cell ends.
  The sample of the clock before the edge is the cell's last.
* A *mid* event is the first edge of a cell at which ``phase`` holds bit 31 set.
  A cell has exactly one mid event and one wrap. A correction that takes
  ``phase`` back below 2^31 after its mid event makes no second one.
* The *phase band* ``nc_phase_band`` is bits 30 and 29 of ``phase`` plus half
  that clock's step, ``(phase(k) + (step(k) >> 1)) mod 2^31``: the quarter of
  the half cell that the NCO is in at the middle of clock k, for the bit
  decision (`Bit decision`_). The proportional correction is left out.
* On the rated line no correction moves ``phase`` back across 0, and for
  Bi-phase none back across 2^31: the proportional term is ``-Kp`` times the
  phase error that it corrects, the distance from the boundary it is measured
  against (`Phase detector`_), and is applied two clocks after its
  transition, so before the next transition of a rated line measures the
  phase (at least 3 clocks later: half a cell less twice 1/8 bit of jitter
  and a clock of rounding, Bi-phase at 16 clocks a bit); with Kp <= 1/2 the
  corrected phase stays on the same side. ``inc + f`` is always positive
  (``|f| <= inc/64``).
  A burst of transitions closer than that (noise, outside the rated input) is
  corrected from errors measured before the corrections still in flight: at
  two clocks apart each error is one correction stale, x(n+1) = x(n) - Kp
  x(n-1), which keeps its sign through any burst only for Kp <= 1/4 (kp >=
  2); at one clock apart (the majority filter's five-capture exception,
  `Line input`_) two stale, which needs Kp <= 4/27 (kp >= 3). At kp 1, three
  transitions two clocks apart more than 16 steps into a cell carry the sum
  below 0: the NCO then makes a mid event and an early wrap, inserting a cell
  with ``out_clk`` phases of one clock.
* *Flip rule.* A flip is applied at the second edge after a wrap or a mid
  event (``V+2`` for the event at ``V``), when ``V+1`` was no event and
  ``V+2`` is no edge where the sum without the flip would wrap or first reach
  2^31 in the cell (there it would also carry ``phase`` past 2^32 and end the
  cell with no mid event); a flip not applied there waits for the next event.
  An acquisition restart drops a flip not yet applied (the new configuration
  need not be Bi-phase, nor its rate one whose half cell leaves the room).
  Applied from the first half, the flip makes its own edge the mid event; from
  the second half, a wrap. So no edge is both a wrap and a mid event, every
  cell has one of each, and the event the flip makes comes two edges after the
  event before it. The event after it is the one the cell would have had
  without the flip, at least two edges later at the Bi-phase rates: with inc
  <= 2^28 a half cell is at least 7.8 steps, the phase at ``V+2`` is at most
  three steps and one proportional step into its half, and with kp >= 2 and
  transitions at least 1/4 bit apart (the rated jitter) no more than one
  further step of at most 1/16 bit can come by ``V+3``. Every ``out_clk``
  phase next to a flip therefore lasts at least 2 clocks (`Outputs and
  timing`_).

Phase detector
==============

In each clock where ``li_edge`` is high the loop reads ``phase`` of that clock
as a signed error ``e``, in units of 2^-32 bit:

================  =================================================  ==================
code              error ``e``                                        range
================  =================================================  ==================
NRZ codes,        ``phase`` as a signed 32-bit number: the distance  -1/2 to +1/2 bit
RNRZ-L            to the nearest cell boundary
Bi-phase codes    ``phase`` bits 30 to 0 as a signed 31-bit number:  -1/4 to +1/4 bit
                  the distance to the nearest boundary *or*
                  mid-cell, folded onto the half bit
================  =================================================  ==================

``e > 0``: the transition came after the NCO's boundary, the NCO is early. In
lock, the transitions of the filtered line sit on ``phase`` = 0 (and 2^31 for
Bi-phase): the first sample of a cell is the one that shows the transition
(the ``li_edge`` clock), to within the rounding to whole clocks.

Each transition is also classed for the lock detector, and gives it an error
sample: ``e`` truncated (toward minus infinity) to its top 8 bits, signed, so
that the detector's half range is 128 units for both families.

================  ==========================  ===================  =========================
code              in phase                    half class           error sample
================  ==========================  ===================  =========================
NRZ codes,        -1/4 <= e < 1/4 bit (the    (none)               ``phase`` bits 31 to 24:
RNRZ-L            middle half of the range)                        2^-8 bit units, -1/2 to
                                                                   +1/2 bit
Bi-phase codes    -1/8 <= e < 1/8 bit         *boundary*:          ``phase`` bits 30 to 23:
                                              ``phase`` within     2^-9 bit units, -1/4 to
                                              1/4 bit of 0;        +1/4 bit (folded)
                                              else *mid*
================  ==========================  ===================  =========================

The classes and the sample are read in the ``li_edge`` clock, with the
configuration in force in that clock, and reach ``bs_lock`` together one
clock later (``lf_tr_inphase``, ``lf_tr_mid``, ``lf_tr_err``). Truncation puts
each sample up to one unit below ``e``.

Loop filter
===========

Per transition, with ``e`` the error above::

   p     = -(e >>> kp)                          proportional: a one-time phase step
   f    := clamp(f - (e >>> (k + L)), inc/64)   integral: the frequency term
   k     = ki                                   acquiring (stat_lock 0)
   k     = max(ki, ceil((kp + 13) / 2))         in lock (stat_lock 1)
   L     = number of leading zeros of inc       (2^L < 2^32/inc <= 2^(L+1))

``>>>`` is an arithmetic shift; ``-(x >>> s)`` is taken as ``~x >>> s`` (one
unit of 2^-32 bit of bias, well below anything the loop resolves). No
multiply, no divide: two barrel shifts and two adds, plus the clamp compare.
Pipeline: ``e`` is read in the ``li_edge`` clock and registered; both shifts
take the next clock; ``p`` is added to ``phase`` in the clock after that (two
clocks after the transition's), ``f`` is updated at the same edge and reaches
the NCO's step one clock later. The integral shift is the in-lock one when
``stat_lock`` is 1 in the clock in which the shifts are taken: for a
transition captured at ``E`` (`Line input`_), the clock after ``E+4``. So, with ``E`` the
capture edge of the W-th transition of the window that gives lock
(``stat_lock`` rises at its ``E+6``, `Lock detection`_), that transition and
one captured at ``E+1`` (only in the majority filter's five-capture exception,
`Line input`_) take the acquiring shift, and one captured at ``E+2`` or later
the in-lock shift. ``stat_lock`` falls at the edge that finds a loss, and the
acquisition restart an edge later clears ``f``, so no in-lock update outlives
the lock. ``clamp(x, m)`` limits ``x`` to ``-m .. +m``,
m = ``inc >> 6``: the capture range is +-1/64 = +-1.5625 % of the programmed
rate (the targets need +-1 %).
At a sampling edge the frequency update of a transition already in the
pipeline may be lost or made after the clear; its phase step is applied. With
``X`` the sampling edge and ``E`` the transition's capture edge (`Line
input`_): for E = X-6 and X-5 the update is lost; for E = X-4 it is made at
X+2, after the clear, with the acquiring integral shift of the configuration
before ``X`` (both shifts follow each sample by one clock, and ``stat_lock`` is
0 from ``X``).
The integral shift gets ``L`` added so that the integral gain is the same
fraction of the bit rate at every rate: ``f`` is added in every clock, i.e.
N = 2^32/inc times per bit, so per bit its effect is

::

   Ki = N x 2^-(k+L)    with   2^-k < Ki <= 2^(1-k)

(``k`` = ``ki`` while acquiring; the loop equations below are written with
``ki`` for it.)

The proportional gain Kp = 2^-kp needs no such scaling: its step is a phase.

Loop equations. With D transitions per bit on average (random NRZ data: 1/2;
random Bi-phase: 3/2, one always plus one half of the time), the frequency
offset ``d`` of the line in bits per bit and ``phi`` the phase error in bits,
the loop averaged over many transitions is

::

   d(phi)/dt = d - F - D Kp phi          (t in bit times, F = f x N / 2^32)
   dF/dt     = D Ki phi

   s^2 + D Kp s + D Ki = 0:   wn = sqrt(D Ki)  rad/bit,   zeta = (Kp/2) sqrt(D/Ki)

   noise bandwidth BL = (wn/2) (zeta + 1/(4 zeta))  per bit rate

At the defaults (Kp = 2^-3, ki = 8, so 2^-8 < Ki <= 2^-7):

==================  =====  ==============  ==============  ===============  ===============
case                D      wn (rad/bit)    zeta            BL / bit rate    1/(zeta wn)
==================  =====  ==============  ==============  ===============  ===============
NRZ, random data    1/2    0.044 to 0.063  0.71 to 0.50    2.3 % to 3.1 %   32 bits
Bi-phase, random    3/2    0.077 to 0.108  1.22 to 0.87    5.5 % to 6.2 %   11 bits
==================  =====  ==============  ==============  ===============  ===============

The recommended ranges keep zeta between about 0.5 and 1.4 for the NRZ codes:
zeta = sqrt(D) x 2^(ki/2 - kp - 1) over the factor-two spread of Ki, so ki
from 2 kp + 1 to 2 kp + 4. Lower gains (kp 4, ki 10) halve the bandwidth and
the jitter that reaches the clock and double the acquisition time.

Capture. A frequency step ``d`` gives a peak phase error of at most ``0.55 d
/ wn`` at these dampings (0.46 at zeta = 0.71, 0.55 at 0.5): at the clamp
(1.56 %) that is 0.16 bit for the NRZ codes, inside the detector's +-1/2 bit,
so the loop pulls in without a cycle slip; for Bi-phase (+-1/4 bit) it is
under 0.1 bit.

Runs without transitions. Between transitions the NCO runs on ``inc + f``. A
run of 64 bits at a line offset ``d`` drifts by 64 (d - F) bits. The bit at
the end of the run is decided right while the drift plus the phase error at
the run's start plus the edge jitter stay below 1/2 bit less one sample: at
8 clocks per bit and 1/8 bit of jitter that leaves about 0.25 bit for drift,
so the frequency term must hold the offset to within 0.25/64 = 0.4 % of the
rate. The design figure is a residual of at most 0.25 % (0.16 bit over 64
bits) on a line without jitter: the integral settles with time constant
1/(zeta wn) (32 bits for NRZ), so after 256 bits of lock with random data the
residual is a few hundredths of a percent. Edge jitter makes the frequency
term wander around the offset (each transition moves it by Ki x e): with
+-1/8 bit of uniform jitter (0.072 bit rms) the estimate is sigma_F^2 = Ki^2
x 0.072^2 x D / (2 zeta wn), about 0.16 % rms at the defaults for both code
families (an upper estimate: the linear loop's steady state is 1/sqrt(2) of
it, D Ki^2 x 0.072^2 / (4 zeta wn), 0.11 % at the defaults; the budget below
keeps the larger figure). A 64-bit run that starts 2 sigma out drifts 0.2 bit, which the
1/2-bit budget still holds beside the jitter of the run's last edge, but not
at 3 sigma on a line at 8 clocks per bit; the run target is therefore tested
without jitter, and lower gains (ki 10) are the setting for runs on a jittery
line.

Integral shift in lock. With zeta wn = D Kp / 2 the estimate above is

::

   sigma_F = Ki x 0.072 / sqrt(Kp)        (linear loop: Ki x 0.072 / sqrt(2 Kp))

the same for both code families: it grows with Ki and, at a given Ki, as the
proportional gain falls. At kp 2 the bottom of the recommended ki range gives
far more than the defaults: Ki = 2^-4 (ki 5 at f_clk/16) gives 0.9 % rms by
the estimate (0.64 % for the linear loop), so jitter alone carries the
frequency term across most of its +-1.56 % clamp within a few windows, and a
term 2 % off the line's rate holds a standing phase error of 2 % / (D Kp) =
0.053 bit for random Bi-phase at kp 2. Beside the rated jitter (1/8 bit) and
a clock of rounding (1/16 bit at 16 clocks a bit), that leaves less than
1/100 bit to the fold of the Bi-phase detector at 1/4 bit, which the phase's
own jitter-driven wander crosses; past the fold a transition pulls the wrong
way and moves ``f`` by Ki x 1/4 bit (at ki 5 as much as the clamp), and the
NCO slips half a bit. For the NRZ codes the same wander drifts a run without
transitions by 2 % a bit.

So in lock the integral shift is held at ``ceil((kp + 13) / 2)`` or above:
with Ki <= 2^(1-k) that keeps Ki / sqrt(Kp), and with it sigma_F, at or
below the defaults' 2^-7 / sqrt(2^-3) (0.16 % rms), on which the jitter and
run budgets of this section are worked out. Acquisition keeps the
programmed ki, whose pull-in and lock times are those of the recommended
range. The floor changes the shift only where ki is below it; of the
recommended settings, those of kp 2 (ki 5 to 7 run as 8 in lock) and kp 3 /
ki 7 (as 8):

==========  ==============  ==========================  ===============
kp          floor in lock   recommended ki              changed in lock
==========  ==============  ==========================  ===============
1           7               (kp outside 2 to 5)         ki < 7
2           8               5 to 8                      5, 6, 7
3           8               7 to 10                     7
4           9               9 to 12                     none
5           9               11 to 14                    none
6 to 15     10 to 14        (kp outside 2 to 5)         ki < floor
==========  ==============  ==========================  ===============

``max(ki, floor) + L`` is formed in ``bs_config`` from the sampled ``kp`` and
``ki``, capped at 31 like the acquiring shift, and follows each sample by one
clock; the loop filter selects between the two by ``stat_lock``. At kp 14 and
15 below inc 2^14 (L = 18) the cap leaves the in-lock shift at 31, one below
floor + L, and Ki / sqrt(Kp) up to 1.4 (kp 14) and 2 (kp 15) times the
bound: outside the recommended range.

Bit decision
============

``bs_integrate`` adds +1 for each counted clock whose ``li_level`` is high and
-1 for each counted low one into a 21-bit signed sum (it holds a cell at the
slowest clamped rate, 2^32 / (2^13 x 63/64) < 2^20 samples, and saturates
beyond), and dumps it when the cell ends: its last sample is that of the clock
before the wrap edge ``W``, and the decisions are registered at ``W+1``:

* NRZ codes and RNRZ-L: every sample counts; one sum ``s`` per cell; the
  cell's level is 1 when ``s > 0`` (a tie is 0).
* Bi-phase codes: a sample counts only when the two bits of ``nc_phase_band``
  differ (`NCO and bit timing`_), that is with the NCO phase at the middle of
  the sample's clock 1/8 to 3/8 or 5/8 to 7/8 of the cell: the middle half of
  each half cell. Every other sample adds 0, the event clock's included (it
  starts the new half's sum). The sum restarts at the mid event too, giving
  ``s1(n)`` (first half of cell n) and ``s2(n)`` (second half). Each decision
  straddles a transition that is always there and weighs the counted samples
  of two half cells:

  - Bi-phase-L, across the mid-cell: ``v(n) = s1(n) > s2(n)`` (1: high then
    low).
  - Bi-phase-M and -S, across the leading boundary, which always carries a
    transition: the first-half level ``a(n) = s1(n) > s2(n-1)`` (the second
    half of cell n-1 is the complement of the first half of cell n).

  Ties decide 0.

Why the middle of the clock: the phase detector reads each transition in the
first clock that shows it (`Phase detector`_), so in lock the NCO's boundary
lags the line's undisplaced transitions by about half a clock. The band taken
at the middle of each clock sits on the line's cells: with the boundary half a
clock late, the counted windows begin and end 1/8 bit from the transitions'
undisplaced places, and an edge within the rated +-1/8 bit reaches a counted
sample only through the NCO's offset from there.

The margins below take the sample of clock k as the filtered line's level at
k (on the line's own time plus the fixed delay of `Line input`_; a sample
shows a transition from the first clock at or after it), the NCO as running
at the line's rate with its boundary ``o`` clocks after the undisplaced
transitions, -1/2 <= ``o`` <= 3/2 (for Bi-phase also with each of a
decision's two windows at its own such offset), and every edge anywhere
within +-1/8 bit of its place. They hold for every phase of the line against
the clock, every such offset and every placement of the edges. A decision's
*sample margin* is its right-level samples less its wrong ones: for Bi-phase
``s1 - s2`` of its two windows taken in the right direction, for the NRZ
codes ``s`` so taken.

==================  ============  ===================================  ===========
decision            clocks a bit  counted samples                      least
                                                                       margin
==================  ============  ===================================  ===========
Bi-phase, two       15.84 (+1 %)  3 or 4 per window, at most 1 wrong   3
windows of a        16            4 per window, at most 1 wrong        4
quarter bit each    16.16 (-1 %)  4 or 5 per window, at most 1 wrong   4
NRZ codes and       7.92 (+1 %)   7 or 8 per cell, at most 3 wrong     2
RNRZ-L, the cell    8             8, at most 3 wrong                   2
\                   8.08 (-1 %)   8 or 9, at most 3 wrong              2
==================  ============  ===================================  ===========

So at the fastest rates, the line within +-1 %, every decision is right, with
a sample margin of at least 2, while the NCO's boundary stays within one clock
either way of where the loop centres it. A straddling Bi-phase decision keeps
a margin of at least 3: one more wrong sample anywhere, which moves the margin
by 2, still leaves it right. An NRZ cell of 7 samples has at most 2 wrong,
one of 8 or 9 at most 3. At 16 clocks a bit the range is exact: a boundary
just outside it can tie a Bi-phase decision. The margins promise nothing
beyond the range, and the loop's phase wander under jitter leaves it at times:
a model of the loop at the defaults (Bi-phase-L, -M and -S at 15.84, 16 and
16.16 clocks a bit, random data, +-1/8 bit of uniform jitter, started in lock)
had its boundary outside the range at about 0.4 % of its wraps and made 0
wrong decisions in 2.7 x 10^9; computed, not measured by a test.

Bi-phase half-bit ambiguity
---------------------------

The folded detector locks with its boundary on the true boundary or on the
mid-cell. The half that always carries a transition tells them apart: mid-cell
for Bi-phase-L, the boundary for Bi-phase-M and -S. Over each lock window
``bs_lock`` counts the boundary and the mid transitions, every transition of
the window in one class or the other. The *lead* of a window is the count of
the class that should always carry one less the count of the other; ``o`` is
the window's out-of-phase count, W less its in-phase count; the *half-bit
margin* is W/4 (4, 8, 16, 32 for W = 16 to 128).

* *Half proven*: a lead of at least W/4 and at least 2 ``o`` + 2. Lock needs
  the half proven (`Lock detection`_).
* *Half a bit off*: a lead of at most -W/4 and at most -(2 ``o`` + 2). In
  ACQUIRE, in a window with the in-phase count for lock, ``flip`` adds 2^31 to
  ``phase`` once (a forward jump by the flip rule of `NCO and bit timing`_;
  the cell it cuts gives one garbage bit); the mean error and the pull-in span
  play no part in it. In LOCKED it is a loss of lock.
* In between, the half is unproven: no flip, no lock, and in lock no loss.

Why the in-phase count for a flip: while the loop pulls in, transitions near
the quarter-bit border are classed either way. Why the bound: only an
out-of-phase transition can be classed against its own half; each moves the
lead by 2 and a stray transition by 1, so on data that gives both halves
alike, its strays out of phase, the lead stays within +-(2 ``o`` + 1). A lead
beyond that comes from the data.

Random data puts about 2W/3 of a window's transitions in the class that
always carries one, a lead of about W/3; at W = 32 the bound asks for more
than the margin only with 4 or more transitions out of phase. Data that gives
both classes alike (Bi-phase-L all ones or all zeros, Bi-phase-M all ones,
Bi-phase-S all zeros: patterns that are ambiguous by nature) gives a lead of
at most 1 but for misclassed and stray transitions; the bound holds off any
number of them out of phase, and strays in phase would take W/4 - 1 in one
window to reach the margin. Such data neither flips nor gives lock; once
locked, it keeps lock.

Decoding
========

``l(n)`` is the level of cell n, ``l(n-1)`` that of the cell before (0 after
reset); ``v(n)`` and ``a(n)`` as in `Bit decision`_. Cell n's second half is
the complement of ``a(n+1)``, so it has a mid-cell transition exactly when
``a(n)`` equals ``a(n+1)``: Bi-phase-M and -S decide bit n at the end of cell
n+1, one cell later than the other codes.

==========  ======  ================================  =====================================
code        cfg     bit n                             IRIG 106 convention
==========  ======  ================================  =====================================
NRZ-L       0, 7    ``l(n)``                          1 high, 0 low
NRZ-M       1       ``l(n) XOR l(n-1)``               a 1 is a change at the cell start
NRZ-S       2       ``NOT (l(n) XOR l(n-1))``         a 0 is a change at the cell start
Bi-phase-L  3       ``v(n)``                          1 high then low, 0 low then high
Bi-phase-M  4       ``NOT (a(n) XOR a(n+1))``         change at every cell start; a 1 has
                                                      a second at mid-cell
Bi-phase-S  5       ``a(n) XOR a(n+1)``               change at every cell start; a 0 has
                                                      a second at mid-cell
RNRZ-L      6       derandomizer of ``l(n)``          NRZ-L of randomized data
==========  ======  ================================  =====================================

The differential codes do not depend on the line's polarity. RNRZ-L:
``wp_derandomizer`` takes ``l(n)`` with one ``bit_en`` per cell and gives
``l(n) XOR stage14 XOR stage15``; it restarts with every acquisition restart
and, being self-synchronizing, gives correct bits from the 16th cell after a
restart or a decision error on. The level history ``l(n-1)`` is kept across
restarts, whatever the code; after a restart that changes the code between
the NRZ codes and Bi-phase, the first bits, up to three, are undefined (from
Bi-phase to RNRZ-L the derandomizer takes the first, undefined, level into
its stages, so its bits are correct from the 17th cell).

Lock detection
==============

::

            reset, restart, dropout (configuration sampled)
                 |     +-----+
                 v     v     | window end: no lock; Bi-phase half a bit
          +-------------+    | off with the in-phase count for lock:
          |  ACQUIRE    |----+ half-bit flip
          | stat_lock 0 |<----------------------------------+
          +------+------+                                   |
                 | window end: the window qualifies         | window end: in-phase <
                 | (in-phase >= lock count, -L < error sum  | unlock count, or half a
                 | < L, for Bi-phase the half proven), past | bit off; or dropout:
                 | the pull-in span; from kp 4 the window   | stat_lock_losses + 1,
                 | before it qualified too                  | configuration sampled
                 v                                          |
          +-------------+                                   |
          |   LOCKED    |-----------------------------------+
          | stat_lock 1 |
          +-------------+     restart: ACQUIRE at once (no loss counted)

* A *window* is W transitions (``li_edge`` clocks), counted from each
  acquisition restart and from the previous window's end. Over it
  ``bs_lock`` keeps the *in-phase count*, the boundary and mid counts
  (`Bi-phase half-bit ambiguity`_) and the *error sum*, the sum of the error
  samples (`Phase detector`_), 16 bits signed; all are cleared and captured
  together.
* *Mean limit*, per code family: L = 16 W for the NRZ codes and RNRZ-L and
  L = 8 W for Bi-phase, 8 times that (128 W and 64 W) from kp 6 (kp the
  sampled ``cfg_kp_shift``, 0 read as 1). A window's mean is *within the
  limit* when -L < error sum < L: a mean error within 1/16 bit for the NRZ
  codes and RNRZ-L and 1/64 bit for Bi-phase, at every kp of the recommended
  range. From kp 6 the NRZ limit takes in every sum but the least and refuses
  only a window whose every sample is -128; the Bi-phase one (a mean error of
  1/8 bit) still binds.

  ==================  =======  =======
  L                   kp <= 5  kp >= 6
  ==================  =======  =======
  NRZ codes, RNRZ-L   16 W     128 W
  Bi-phase            8 W      64 W
  ==================  =======  =======

* *Pull-in span*: the first 32 transitions after an acquisition restart,
  counted exactly as the window counts them. A window whose W-th transition
  is among them (at most 32 transitions counted since the restart when it is
  judged) is a *pull-in window*: at W = 16 the first two windows, at W = 32
  the first, from W = 64 none. 32 transitions are twice the loop's settling
  time constant at kp 3: 1/(zeta wn) = 2/(D Kp) bit times (`Loop filter`_), or
  2/Kp transitions for either code family.
* A window *qualifies* when its in-phase count is at least
  ``cfg_lock_count``, its mean is within the limit and, for Bi-phase, the
  half is proven.
* *Lock*: in ACQUIRE a window gives lock when it qualifies and is no pull-in
  window, and, from kp 4, the window judged before it since the same
  acquisition restart qualified too (that one may be a pull-in window; the
  first window after a restart has none before it). A flip needs only the
  in-phase count and the half a bit off (`Bi-phase half-bit ambiguity`_): a
  pull-in window may flip. In LOCKED the error sum, the pull-in span and the
  window before play no part.
* A window ends at its W-th transition and is judged in the clock after:
  with ``E`` the capture edge of the W-th transition (`Line input`_),
  ``stat_lock`` and ``stat_lock_losses`` change at ``E+6`` and a half-bit flip
  is requested at ``E+6`` and applied by the flip rule from ``E+7``; a
  transition whose ``E+5`` is a sampling edge is not counted in the new
  window, and one whose ``E+4`` is a sampling edge is counted in it, classed
  with the configuration before that edge.
* *Dropout*: D = ``cfg_dropout_bits`` counted events (0: 256) with no
  transition between them. The counted event is the one that lies half a bit
  from the code's transitions in lock: the mid event for the NRZ codes and
  RNRZ-L (transitions on cell boundaries) and for Bi-phase-M and -S (every
  boundary carries one, a mid-cell only some), the wrap for Bi-phase-L (every
  mid-cell carries one).

  - NRZ codes: a run of R bit times between two transitions over which the
    NCO turns R cells (the phase error of each of the two, the drift over the
    run included, within -1/2 < e < 1/2 bit less one clock) holds exactly R
    mid events: D bit times without a transition are a dropout, D - 1 never
    are.
  - Bi-phase: in lock a run between transitions is at most one bit and counts
    at most one event, so with D >= 2 data never drops out in lock; a still
    line is found D - 1/2 to D + 1/2 bit times after its last transition.
  - D = 1 is a dropout at every cell without a transition: no line keeps lock.

  A transition captured at ``E`` (`Line input`_) clears the count at ``E+5``; a
  counted event at ``V`` is counted at ``V+1``, and where ``E+5`` = ``V+1`` the
  transition wins and that event is not counted. The dropout is found at
  ``V+1`` of the D-th event. In LOCKED it is a loss of lock (``stat_lock``
  falls and ``stat_lock_losses`` counts at ``V+1``, acquisition restarts at
  ``V+2``); in ACQUIRE it restarts acquisition at ``V+2`` (the configuration
  is sampled, so a setting made while the line is idle takes effect), no loss
  counted, and a window judged at ``V+1`` gives no lock.
* An *acquisition restart* (``restart`` high, reset release, a loss, a dropout
  in ACQUIRE) clears the frequency term, the window counts, the error sum, the
  pull-in span's count and the dropout timer, restarts the derandomizer and
  samples the configuration. ``phase`` runs on: the loop keeps its timing.
  ``restart`` acts at its own edge; a loss or a dropout restarts acquisition
  at the edge after the one that finds it (a loss drops ``stat_lock`` and is
  counted at its own edge).
* ``stat_lock_losses`` counts losses of lock (LOCKED to ACQUIRE other than by
  ``restart``), saturating at 65,535; only reset clears it.
* In LOCKED the loop filter takes the in-lock integral shift (`Loop filter`_).

Why the mean limit and the pull-in span: a loop whose frequency term lags
the line by a rate error d - F (`Loop filter`_) holds a standing phase error
(d - F) / (D Kp) bit, or is still in its pull-in transient. With the line 1 %
off and F still 0 that error is 0.16 bit for random NRZ data and 0.053 bit for
random Bi-phase at kp 3: most transitions are still in phase, and a lucky
window has the in-phase count and, for Bi-phase, the half proven. Declared
locked, such a loop goes on pulling: for Bi-phase, transitions beyond the
fold's 1/4 bit are read against the other half, and the loop can slip half a
bit or decide bits wrong under ``stat_lock``. The mean limit bounds the
standing error a lock admits, and so refuses such a window until d - F is
within D Kp / 16 of the rate for the NRZ codes and D Kp / 64 for Bi-phase
(at kp 3 0.39 % and 0.29 % with random data, D = 1/2 and 3/2; half that at
kp 4, a quarter at kp 5; below kp 3 more, as the loop holds the line
tighter). The pull-in span keeps the windows in which the frequency term has
had less than two time constants from giving lock at all.

Why two windows from kp 4: the span is two of the loop's time constants,
2/Kp transitions, only up to kp 3 (one at kp 4, half at kp 5). A slower loop
can still be sweeping through the line's phase after it, the proportional
term unable to hold the line while the frequency term is far from its rate.
Over one window such a sweep can ramp the errors through zero: most
transitions in phase, the mean near zero, the window qualifies. The window
after it carries the ramp on, off centre, and fails the count or the limit;
two in a row admit only a ramp slow enough that the loop is holding the
line. Up to kp 3 the span alone covers the transient, and the first lock
comes one window sooner.

Why Bi-phase has half the NRZ limit: its fold lies 1/4 bit from the loop's
centre, where the NRZ codes' detector wraps only at 1/2 bit. The rated jitter
(1/8 bit) and a clock of rounding at 16 clocks a bit (1/16 bit) leave 1/16 bit
for the standing error of an admitted frequency residual and the pull that
follows it, where the NRZ codes have 1/4 bit (1/2 less 1/8 of jitter and a
clock of 1/8 bit at 8 clocks a bit). The limits admit a standing error of
1/16 bit (NRZ) and 1/64 bit (Bi-phase) at every kp up to 5. From kp 6, above
the recommended gains, the frequency term's jitter-driven wander alone gives
standing errors beyond that (the wander grows with Ki, the standing error it
causes with 1/Kp), so the limit is 8 times wider there, twice each family's
margin: such a loop locks, and the jitter target is not claimed for it.

=================  ==========  =============  ==================  ===================
code family        L, kp <= 5  mean error     residual admitted   left for standing
                               within         at kp 3 (random     error and pull
                                              data)
=================  ==========  =============  ==================  ===================
NRZ codes,         16 W        1/16 bit       D/128 = 0.39 %      1/4 bit
RNRZ-L
Bi-phase           8 W         1/64 bit       D/512 = 0.29 %      1/16 bit
=================  ==========  =============  ==================  ===================

What the limit costs a settled loop: jitter and the rounding to whole clocks
scatter a window's mean error, at W = 32 by a standard deviation of 0.014 bit
(NRZ codes at 8 clocks a bit) or 0.013 bit (Bi-phase at 16) if the errors
were independent, against limits of 1/16 and 1/64 (0.016) bit at kp 3; with
independent errors the Bi-phase limit would refuse 41 % of settled windows at
W = 16 and 24 % at W = 32. The loop's own corrections make the errors
negatively correlated. A model of the loop at the defaults (kp 3, ki 8, lock
count 13 at W = 16 and 26 at W = 32; NRZ-L at 7.92 and 8.08, Bi-phase-L at
15.84 and 16.16 clocks a bit; random data, +-1/8 bit of uniform jitter,
1.25 x 10^6 windows at W = 16 and 6.25 x 10^5 at W = 32 per run and rate)
refused these shares of its windows (each rate, and for Bi-phase a second
seed, within 0.3 points of them):

=====  ============================  ==================  ===========================
W      NRZ-L, by the mean limit      Bi-phase-L, by the  Bi-phase-L, by the mean
                                     mean limit          limit or the in-phase count
=====  ============================  ==================  ===========================
16     0.025 %                       27 %                30 %
32     none of 1.25 x 10^6 (both     3.5 %               5.3 %
       rates)
=====  ============================  ==================  ===========================

These are computed, not measured by a test; the model does not judge the
Bi-phase half. About 95 % of a settled Bi-phase loop's windows at W = 32, and
70 % at W = 16, pass both the mean limit and the in-phase count. The scatter
does not depend on kp, so the same limit serves every kp up to 5; a tighter
one would refuse settled windows for the scatter alone.

Why these defaults: with random data and the loop settled, every transition
is in phase (NRZ at 8 clocks per bit: 1/8 bit of jitter plus 1/16 of rounding
stays under 1/4; Bi-phase at 16: about 90 % under 1/8 bit), while a loop that
is not locked sees about half of them in phase: 26 of 32 happens by chance in
a window with probability about 3 x 10^-4, and a locked NRZ loop never falls
below 16. A window of 32 transitions is about 64 bits of NRZ data or 21 of
Bi-phase. Lock comes at the end of the first window past the pull-in span
that meets the lock rule; while the frequency term pulls in, the mean limit
holds it back. The target is lock within 256 bit times of the first bit of
random data (`Test plan`_).

From kp 4 lock comes later: ``bs_kp_steps`` (``make test``, Verilator; ki
2 kp + 2, 1/8 bit of jitter) measures with the line 1 % off means of 225 to
244 bit times (NRZ codes) and 146 to 159 (Bi-phase) at kp 4, 391 to 472 at
kp 5, and a worst of 876.9; on the programmed rate 139 to 285. At kp 5 with
ki 14, the top of its range, a probe found most acquisitions not locked
within 1,024 bit times. The 256-bit target is stated at the defaults.

Measured by ``make perf BLOCK=bit_sync`` (``bs_acquire``, 100 acquisitions
per code and rate from random phases, the line at random offsets within
+-1 %, no jitter): the NRZ codes and RNRZ-L a mean of 125.5 to 128.9 and a
worst of 144.2 to 166.9 bit times, Bi-phase a mean of 53.4 to 56.7 and a worst
of 84.5 to 124.2, at the fastest rate and at 50 clocks per bit. With 1/8 bit
of jitter and a start that drives the frequency term away from the line's
offset, ``bs_settled_lock`` measures a worst of 239.6 over 31,000
acquisitions.

Outputs and timing
==================

``W`` is a wrap edge, ``M`` the mid event edge of the next cell, ``W'`` the
next wrap. The bit decided at the wrap ``W`` (the cell that ends there; for
Bi-phase-M and -S the cell before it) is on the outputs from ``W+2``::

   edge         W    W+1  W+2        M+2              W'+2
   out_strobe   ___________/‾‾‾‾\____________________/‾‾‾‾\___
   out_bit      ===========<  bit n                  >< n+1
   out_data     ===========<  bit n                  >< n+1
   out_clk      ‾‾‾‾‾‾‾‾‾‾‾\________________/‾‾‾‾‾‾‾‾\_______

* ``out_strobe`` is high for one clock per cell; ``out_bit`` and ``out_data``
  change only with it and hold until the next.
* ``out_clk`` falls at each ``out_strobe`` (as ``out_data`` is loaded, whether
  or not its value changes) and rises two edges after
  the mid event: the rising edge sits in the middle of each output bit, to the
  rounding of the NCO, and the data are stable for a half bit on each side.
* A half-bit flip (Bi-phase, while acquiring) cuts one cell. Its event comes
  two edges after the event before it and at least two before the next (the
  flip rule of `NCO and bit timing`_), so the ``out_clk`` phase it ends or
  starts lasts at least 2 clocks, and ``out_data`` is stable at least 2 clocks
  before and after the rise next to it.
* From the line: the cell of a bit that ends with a transition at the
  synchronizer's capture edge ``E`` (`Line input`_) wraps at about E+3 in lock,
  so ``out_strobe`` for it is high at about E+5 (plus the loop's phase error,
  at most a few clocks); for Bi-phase-M and -S one bit time later. For a
  test, each output bit arrives one bit time (two for Bi-phase-M and -S) plus
  about 5 clocks after the start of its cell on the line, and no later than
  that plus 2 clocks and the loop's phase error.

What the regenerated clock guarantees at f_clk/8 (inc = 2^29, ``f`` up to
+1.56 %, kp >= 3, so one proportional step is at most 1/16 bit): from a wrap
the phase needs at least three clocks to reach 2^31 and from there three more
to wrap, when at most one transition falls in the half cell (all legal input:
at 8 clocks per bit with 1/8 bit of jitter transitions are at least 6 clocks
apart). ``out_clk`` is then high for at least 3 clocks and low for at least
3 clocks (60 ns), and ``out_data`` is stable from 3 clocks before each rising
edge to 3 clocks after it, against the frame synchronizer's limits of 2 T
high, 2 T low, 1 T setup and 2 T hold (*PCM frame synchronizer block:
specification*, section "Timing limits of the input"). With two transitions in
one half cell (a two-sample glitch) a phase can be 2 clocks, still within the
limits. The frame synchronizer then takes its bits from ``out_clk`` and
``out_data`` as NRZ-L (its ``cfg_line_code`` 0), whatever the line code here.

Reset and restart
=================

Every flop resets: the outputs, ``phase``, ``f``, the sums and every count to
0, the configuration registers to NRZ-L, increment 2^13 and kp 1, the state to
ACQUIRE; the configuration is sampled at the first edge after the release.
``restart`` high holds the block in a fresh acquisition: at each edge the
configuration is sampled and the frequency term and the window are cleared;
``stat_lock`` drops and ``stat_lock_losses`` does not count it.

Test plan
=========

Tests run on fixed seeds, in Verilator (with the bound checkers and
``--assert``) and in Icarus (checkers left out) unless the table says
otherwise; a cycle watchdog ends every test with a failure. The testbench's
line generator (not the formatter RTL) codes random or set data in any of the
seven codes, in its own time base asynchronous to ``clk``, with a real-valued
bit period, rate offset and steps, uniform random edge jitter, one-clock
glitches, runs without transitions and dropouts; the expected bits are the
generator's own data. The scoreboard aligns the output stream with the
generated bits once, at the first ``stat_lock``, and then checks every bit:
an error, a missing or an extra bit (a slip) fails. Some tests also run the
bench's timed monitor, which matches each strobe in lock by its time to the
generated bit due then (a strobe with none due within 1/4 bit counts as a
wrong bit: half the distance to a Bi-phase decode half a bit off; within 1/2
bit for the NRZ codes and RNRZ-L, which have no half-bit decode and whose
strobes in lock lie up to about 1/4 bit from their due time at 8 clocks a
bit). The Icarus runs are shorter and each prints what it leaves out.

Targets, each measured by ``make test`` (the perf runs also by ``make perf``),
each failing its test when missed:

==========================================================  ====================================
target                                                      test
==========================================================  ====================================
NRZ-L, NRZ-M, NRZ-S, RNRZ-L from 1 kbps to f_clk/8          ``bs_rates``
(6.25 Mbps); Bi-phase-L/M/S from 1 kbps to f_clk/16
capture and tracking with the line at -1 % and +1 % of the  ``bs_offset``
programmed rate, every code
lock within 256 bit times of the first bit of random data   ``bs_acquire`` (perf)
no bit error and no slip with random edge jitter up to      ``bs_jitter``,
+-1/8 bit                                                   ``bs_biphase_margin``,
                                                            ``bs_settled_lock``,
                                                            ``bs_gain_jitter`` and
                                                            its kp-2 runs
no bit error and no slip with isolated one-clock glitches   ``bs_glitch``
(NRZ codes at 16 or more clocks per bit)
once locked, 64 bits without a transition at +-1 % offset:  ``bs_long_run``
no bit lost, no slip; tested on a line without jitter
(with +-1/8 bit of jitter the drift budget of "Loop
filter" is thin at 8 clocks per bit: ki >= 10 there)
lock lost and found again after the line stops and          ``bs_dropout``
restarts
50 MHz on IHP SG13G2                                        ``make pnr``
==========================================================  ====================================

======================  ==========================================================================
test                    what it does
======================  ==========================================================================
``bs_codes``            all seven codes at 8, 16 (Bi-phase), 20 and 37.5 clocks per bit, random
                        data at the programmed rate, 2,000 bits a case (Icarus 400): lock, every
                        bit after it, and every strobe in lock matched by its time to the bit
                        due then (the timed monitor); code 7 as NRZ-L
``bs_rates``            every code at 1 kbps (Verilator; Icarus from 100 kbps), 100
                        kbps, 1 Mbps and its maximum rate (f_clk/8 or f_clk/16), at +1 % offset
``bs_offset``           -1 %, +1 %, and the rate stepped from -1 % to +1 % while locked: no loss,
                        no bit error; without jitter, ``stat_freq_offset`` / inc within 0.25 % of
                        the offset after 512 bits of lock
``bs_acquire``          100 acquisitions from random phase, random offset within +-1 %, each
                        code at its fastest rate and at 1 Mbps: lock within 256 bit times
                        (perf line: worst and mean lock time in bits)
``bs_jitter``           +-1/8 bit uniform edge jitter, every code at its fastest rate and at
                        50 clocks per bit, 10^5 bits (Verilator; Icarus 3,000 at the fastest rate
                        and 500 at 50 clocks per bit)
``bs_glitch``           one-clock glitches in random cells (NRZ codes and RNRZ-L at 16 and 50
                        clocks per bit; Bi-phase at 32), 20,000 bits a case (Icarus 800): no
                        error, no slip, no loss of lock
``bs_long_run``         runs of 64 cells without a transition (NRZ-L ones and zeros, NRZ-M zeros,
                        NRZ-S ones) at -1 % and +1 % offset, no jitter, after 256 bits of lock, at
                        8 and 50 clocks per bit
``bs_dropout``          line held for longer than the dropout: ``stat_lock`` falls, the loss is
                        counted, lock again within 256 bit times of the line's restart, in every
                        code, the loss within the dropout's bounds of the line's last
                        transition; a still line short of the dropout (a run of 100 cells,
                        dropout 128, its still time measured on the line) keeps lock
``bs_ambiguity``        Bi-phase-L/M/S started at every quarter bit of initial phase: lock on
                        the right half, every bit after lock; Bi-phase-L from an all-ones
                        prefix (and -M from all ones, -S from all zeros) into random data: no
                        lock during the prefix, lock within 256 bit times of the random data
``bs_outclk``           at f_clk/8 and +1 %: every ``out_clk`` phase at least 3 clocks,
                        ``out_data`` stable 3 clocks either side of each rise, one rise per
                        ``out_strobe``, the ``out_clk`` bits equal to ``out_bit``
``bs_config``           every field changed while locked (no effect until a sampling edge), at
                        restart and at a loss of lock; clamps of the increment and code 7;
                        lock and unlock counts at their edges; window sizes, lock at each only
                        at a window end past the pull-in span
``bs_restart``          restart in lock and while acquiring: lock drops at once, no loss counted,
                        acquisition from the new configuration; restart next to a flip request:
                        Bi-phase-L acquisitions at 16 to 32 clocks per bit (line within +-1 %)
                        until the top level's ``lk_flip`` asks for a flip, then ``restart`` at
                        the edge at which the NCO takes the request or 1, 2 or 3 edges later,
                        into NRZ-L at inc 2^29 (800 cases; Icarus 120): from the restart's edge
                        every ``out_clk`` phase at least 2 clocks and none of 2 clocks closed at
                        an event (no flip applied), then an NRZ-L line at 8 clocks per bit
                        (+-1 %) locks within 256 bit times, every bit
``bs_reset``            asynchronous reset while locked and mid-cell: outputs 0, counters 0,
                        acquisition again
``bs_counters``         ``stat_lock_losses`` counted per loss and saturating (Verilator only)
``bs_lock_edges``       lock count and unlock count both at W on a clean NRZ-L line (W = 16 at 8,
                        W = 32 at 20 clocks per bit): lock within 512 bit times (the bench's
                        bound at these settings), every bit after it, no loss; ``out_bit`` and
                        ``out_data`` change only with ``out_strobe``
``bs_freq_clamp``       line at -2 % and +2 %, beyond the capture range (NRZ-L at 20, Bi-phase-L
                        at 32 clocks per bit): ``stat_freq_offset`` reaches -inc/64 or +inc/64
                        and never passes it, at every clock; ``out_bit`` and ``out_data`` change
                        only with ``out_strobe``
``bs_low_clamp``        increment 2^12, below the minimum, still line: the first ``out_clk`` rise
                        2^18 to 2^18 + 8 clocks after the reset release (read as 2^13)
``bs_dropout_idle``     after lock, the line still for more than twice the dropout (NRZ-L at 20
                        clocks per bit, Bi-phase-L at 16): the loss counted once, no lock and no
                        further loss at the dropout while acquiring; a code and rate set on the
                        ports after the loss (Bi-phase-M at 16, RNRZ-L at 11, 20 % or more off
                        the old rate) lock within 256 bit times of the line's restart, every
                        bit after lock
``bs_config_edges``     kp 0 read as 1: from reset on one line (NRZ-L, 10 clocks per bit, +0.4 %,
                        1/8 bit of jitter) kp 0 and kp 1 give the same outputs clock for clock,
                        kp 2 others; dropout 0 read as 256: a still line of 240 cells keeps
                        lock, one of 272 loses it 255.5 to 256.5 bit times after the line's
                        last transition (Bi-phase-L's bound, and a clock to read it); ki 15
                        at inc 32,767 (ki + L capped at 31; Verilator only): lock, every bit,
                        the frequency term within 0.25 % of a line 0.5 % slow, at most one unit
                        per step
``bs_dropout_margin``   NRZ-L and RNRZ-L, inc 2^28 (16 clocks per bit), the line at +1 %, no
                        jitter, dropout 65: after lock and 300 bits of random data, runs of
                        exactly 64 bit times between two transitions, the opening transition
                        1/16 to 1/8 bit early and the closing one on time, 72 runs per code with
                        100 to 140 random bits between them: no loss, every bit; then 8 runs of
                        65 bit times per code: each a loss of lock, ``stat_lock`` falling 64 to
                        65 bit times after the opening transition, lock again within 256 bit
                        times, every bit after it; then Bi-phase-L, -M and -S at 16 (+1 %) and
                        32 (-1 %) clocks per bit, dropout 2, random data with +-1/8 bit of
                        jitter, 20,000 bit times after lock per code and rate (Icarus 5,000): no
                        loss, every bit
``bs_ambiguity_stray``  Bi-phase-L, -M and -S at 16, 32 and 64 clocks per bit, the line within
                        +-0.5 %: ``restart`` high for one clock, one line change within the
                        first bit time after it, 0.3 to 1.3 bit times later the code's
                        ambiguous pattern at a random phase for 300 bits, then random data; three
                        sets: no jitter at the defaults, +-1/8 bit of jitter at W = 16 (lock
                        count 13, unlock count 8) and at the defaults, 300, 300 and 150
                        acquisitions per code (Icarus 30, 30, 15): no lock and no flip (the top
                        level's ``lk_flip``) during the pattern, lock within 256 bit times of the
                        random data, no wrong ``out_bit`` while ``stat_lock`` is 1 (each strobe
                        in lock matched by its time to the bit due then)
``bs_flip_edges``       Bi-phase-L, -M and -S at the defaults, 48 to 300 clocks per bit, the
                        line within +-1 %, no jitter, acquisitions from random line phases (one
                        in four from reset), in Verilator 2,000 of them, until a flip request
                        (the top level's ``lk_flip``) has fallen at each edge from two before to
                        two after a wrap and a mid event (wraps and mid events located by
                        ``out_strobe`` and the ``out_clk`` rise; the event a flip makes left out
                        of the classes): every ``out_clk`` phase at least 2 clocks, ``out_data``
                        stable at least 1 clock before and 2 after each rise, in every clock,
                        locked or not; each acquisition with a request next to an event locks
                        within 256 bit times, every bit after it
``bs_rate_restart``     the bound checkers on (Verilator): the line idle at inc 2^25, then inc
                        480,000,000 with ``restart`` high for the clock whose edge is the wrap
                        or one, two or three after it; inc 2^29 to 14,124,597 at kp 7, ki 15
                        (2 kp + 1), at the same edges; Bi-phase-M at inc 99,992,007, kp 5, the
                        line 0.8 % slow, 24 restarts in lock and a few cells after the line
                        restarts: no assertion fires, lock at the new setting within 256 bit
                        times, every bit after it (Icarus: the same stimulus, without the
                        checkers)
``bs_biphase_margin``   Bi-phase-L, -M and -S at inc 2^28 (16 clocks per bit), defaults, the line
                        at +1 % and at -1 %, no jitter: after lock and 256 bits, every 6 to 12
                        bits one placed pattern whose three transitions around one decision are
                        each moved 1/8 bit (less 1 ps, the bench's time unit) the wrong way:
                        Bi-phase-L three equal bits (ones and zeros in turn), the boundary before
                        the middle one late, its mid-cell transition and the boundary after it
                        early; Bi-phase-M two ones and -S two zeros, the first cell's mid-cell
                        transition late, the boundary between them and the second cell's mid-cell
                        transition early; then a mirror set, each displacement the other way;
                        1,500 placements per code, offset and set (Icarus 250): every strobe in
                        lock, from the lock rise, matched by its time to the bit due then, and
                        every bit checked by the scoreboard; no wrong bit, no loss of lock
``bs_settled_lock``     Bi-phase-M and -S at 16 clocks per bit and RNRZ-L at 8, the defaults, the
                        line exactly 1 % fast and 1 % slow, random data, +-1/8 bit of uniform
                        jitter: acquisitions from a one-clock ``restart``, the line's first cell
                        1/8 to 1 bit time after it (Bi-phase: its boundary read 1/16 to 1/4 bit
                        from the NCO's boundary, on the side that drives the frequency term away
                        from the line's offset; RNRZ-L: a random phase); in every second
                        acquisition every edge from the lock on 1/8 bit early (fast line) or late
                        (slow line), without further jitter; 10,000, 10,000 and 4,000
                        acquisitions at +1 %, 3,000, 3,000 and 1,000 at -1 % (Icarus 500, 500,
                        200, 150, 150 and 50): lock within 256 bit times of the first cell, and
                        every strobe while ``stat_lock`` is 1, from the first on, matched by its
                        time to the bit due then (a window of 1/4 bit for Bi-phase, 1/2 bit for
                        RNRZ-L): no wrong bit, none repeated or skipped
``bs_kp_steps``         kp 2, 4 and 5 with ki 2 kp + 2 (6, 10, 12), the other settings the
                        defaults: NRZ-L and RNRZ-L at 8 clocks per bit, Bi-phase-L, -M and -S at
                        16, the line exactly 1 % fast and 1 % slow, random data, +-1/8 bit of
                        jitter, ``bs_settled_lock``'s acquisitions, 150 per code, offset and kp
                        (Icarus 12): every strobe in lock matched by its time to the bit due then
                        (1/4 bit for Bi-phase, 1/2 bit for the NRZ codes): no wrong bit, none
                        repeated or skipped, lock within 1,024 bit times; lock times printed
                        (the 256-bit target is stated at the defaults)
``bs_wide_window``      W = 64 and 128 (lock and unlock counts at the defaults' ratio to W, 26/32
                        and 16/32), kp 3: Bi-phase-L, -M, -S at 16 clocks per bit, NRZ-L and
                        RNRZ-L at 8, +-1 %, +-1/8 bit of jitter, 200 acquisitions per code,
                        window and offset (Icarus 10), each checked for 128 bits in lock by the
                        timed monitor: no wrong bit, none repeated or skipped, lock within 8 W
                        bit times
``bs_gain_jitter``      every recommended (kp, ki), 16 pairs, in four runs: ``bs_gain_jitter_ki5``,
                        ``_ki6`` and ``_ki7`` (kp 2 with that ki) and ``bs_gain_jitter`` (the
                        other 13); the other settings the defaults; every code at its fastest
                        rate, the line at +-1 % (at kp 2 also +0.58 % and on the rate), random
                        data, +-1/8 bit of jitter; one acquisition a group, then 40,000 bits in
                        lock at kp 2, 5,000 elsewhere (Icarus 4,000 at ki 5, 500 at ki 6 and 7,
                        100 at the other pairs with the line 1 % fast only): every strobe in lock
                        matched by its time; no wrong bit, none repeated or skipped, no loss of
                        lock, lock within 16,384 bit times (lock times printed)
``bs_lock_limits``      ``bs_lock`` alone against a model of this section, clock for clock:
                        windows at the lock rule's exact bounds (error sums at L - 1, L, L + 1
                        and their negatives per family and kp arm, the pull-in span's edge, the
                        lock and unlock counts, the half-bit margin and out-of-phase bound, from
                        kp 4 the window before: qualifying or not, a pull-in window, none after
                        a restart, and each kind of restart between two qualifying windows), the
                        dropout at D - 1 and D events, restarts and dropouts at a judging clock
``bs_lock_random``      ``bs_lock`` alone against the same model, random legal stimulus biased to
                        the bounds; fails if one of its boundary classes (sums near the limit,
                        counts and leads at their bounds, the window before from kp 4) is never
                        reached
``bs_xinit``            Verilator, random initial state: lock and every bit after it
``bs_gls_reset``        every output known after reset from X (Icarus), also on the netlist
======================  ==========================================================================

The bound checkers (Verilator builds) assert: ``bs_loop_checker``: the
filtered level and its transitions, the sampled configuration with its clamps
and both integral shifts (ki + L, and in lock max(ki, ceil((kp + 13) / 2)) +
L, each capped at 31 and following the sample by one clock), the phase equation with its flip rule (a flip only at the second edge after
an event, its event two edges after the one before it, none at or after a
restart until requested again), the NCO's step register, one mid event and
one wrap per cell, the detector's classes and error samples, the proportional
step, the frequency term's update and clamp (with the in-lock shift when
``stat_lock`` is 1 in the clock in which the shifts are taken; the loop
filter's selection checked in every clock, and ``stat_lock`` 0 in the clock
after a sampling edge), the decision band (bits 30..29 of
(phase[30:0] + step[31:1]) mod 2^31, computed by the checker and compared with
``nc_phase_band``) and the samples the integrator's sum takes by it, lock only
after a full window and more than 32 transitions after the restart;
``bs_port_checker``: the strobe two edges after each wrap and one per
``out_clk`` rise, ``out_bit`` and ``out_data`` loaded only with it, ``out_clk``
low from each strobe to two edges after the mid event, the strobe interval
(below), the sampling edges, the lock state and the flip against the
checker's own windows (in-phase, boundary and mid counts, the lead against W/4
and 2 o + 2, the error sum against the code family's mean limit, the
transitions counted since the restart) and dropout count; every lock from a
judged window past the pull-in span, inside the mean limit and, for Bi-phase,
with the half proven; every flip from a window half a bit off;
``stat_lock_losses`` once per loss and saturating.

The strobe interval is a cell's length L in clocks, checked for every cell
whose steps all come from one sampled increment, that is every cell that
starts at a wrap at least three edges after the last sampling edge (the step
register takes a new increment into the NCO from the second edge after its
sampling edge, and the wrap residual of a cell is one step; a transition read
in the clock that ends at a sampling edge is measured with the old code's
error range and corrects ``phase`` two edges later, so after a sampling edge
two edges before its wrap a Bi-phase cell can start with an NRZ correction of
2^31 >> kp). With s_min and
s_max the least and most step (inc -+ (inc >> 6), the clamp), P the largest
proportional step (2^31 >> kp for the NRZ codes, 2^30 >> kp for Bi-phase, plus
one unit of the ``~e`` bias) and K the most corrections in one cell (two for
the NRZ codes and three for Bi-phase, from transitions jittered by 1/8 bit,
plus two from a two-sample glitch), one more at the wrap that starts the cell
for the least::

   floor((2^32 - (K+1) P) / s_max) - 1  <=  L  <=  floor((2^32 + K P) / s_min) + 1

and for a Bi-phase cell with an unlocked clock (a flip may cut it) the least
is floor((2^31 - (K+1) P) / s_max) - 1. A least below 1 is no bound.

Cover points
------------

``tests/bit_sync/bs_cover.sv``, bound to ``pcm_bit_sync`` in the Verilator
builds; ``make coverage`` counts a point when any of the block's Verilator runs
hits it.

==================================  ====================================================
cover point                         what it shows
==================================  ====================================================
``cp_lock_nrzl``                    lock in NRZ-L (code 0)
``cp_lock_nrzm``                    lock in NRZ-M
``cp_lock_nrzs``                    lock in NRZ-S
``cp_lock_biphase_l``               lock in Bi-phase-L
``cp_lock_biphase_m``               lock in Bi-phase-M
``cp_lock_biphase_s``               lock in Bi-phase-S
``cp_lock_rnrzl``                   lock in RNRZ-L
``cp_lock_code7``                   lock with code 7 sampled, read as NRZ-L
``cp_lock_fastest_every_code``      every code locked at its fastest rate (``inc`` 2^29,
                                    Bi-phase 2^28)
``cp_lock_every_window``            lock at each window size, W = 16 to 128
``cp_loss_dropout``                 loss of lock by dropout: D counted events without a
                                    transition (wraps for Bi-phase-L, mid events for
                                    every other code)
``cp_loss_unlock_count``            loss of lock by a window below the unlock count
``cp_dropout_acquiring``            a dropout while acquiring restarts acquisition, no
                                    loss counted
``cp_dropout_run_short_of_d``       a run of exactly D - 1 bit times without a
                                    transition ends in lock, lock held through it
``cp_dropout_run_of_d``             a run of exactly D bit times that began in lock
                                    loses it by dropout
``cp_restart_locked``               ``restart`` in lock
``cp_restart_acquiring``            ``restart`` while acquiring, the line running
``cp_freq_clamp_positive``          frequency term at +inc/64
``cp_freq_clamp_negative``          frequency term at -inc/64
``cp_biphase_flip_then_lock``       half-bit flip, then lock on the right half
``cp_biphase_half_unproven``        while acquiring, a Bi-phase window with a lead
                                    strictly between -W/4 and W/4, the in-phase count
                                    for lock, its error sum within the mean limit and
                                    past the pull-in span (from kp 4, the window before
                                    qualified): no lock, no flip
``cp_biphase_proven_at_margin``     while acquiring, a lead of exactly W/4 (2o + 2 no
                                    more), the in-phase count, the error sum within
                                    the mean limit, past the pull-in span: lock
``cp_biphase_proven_at_bound``      the same with a lead of exactly 2o + 2, above W/4:
                                    lock
``cp_biphase_proof_below_bound``    while acquiring, a lead of W/4 or more but below
                                    2o + 2, all else for lock (from kp 4, the window
                                    before qualified): the half unproven, no lock
``cp_biphase_off_at_margin``        while acquiring, a lead of exactly -W/4 (2o + 2 no
                                    more than W/4) with the in-phase count for lock: a
                                    flip
``cp_biphase_off_below_bound``      while acquiring, a lead of -W/4 or less but above
                                    -(2o + 2), with the in-phase count for lock: not
                                    half a bit off, no flip
``cp_biphase_unproven_keeps_lock``  in lock, a window with the half unproven and the
                                    unlock count met: no loss
``cp_biphase_off_unsettled``        while acquiring, a lead of at most -W/4 without the
                                    in-phase count for lock: no flip
``cp_lock_refused_mean``            while acquiring, past the pull-in span, a window
                                    with the in-phase count (Bi-phase: the half
                                    proven) and its error sum outside the mean limit
                                    (from kp 4, the window before qualified): no lock
``cp_flip_mean_outside``            while acquiring, a Bi-phase window half a bit off
                                    with the in-phase count and its error sum outside
                                    the mean limit: a flip (the flip reads no sum)
``cp_lock_refused_pull_in``         a pull-in window with the in-phase count, the error
                                    sum within the mean limit and for Bi-phase the
                                    half proven (from kp 4, the window before
                                    qualified): no lock
``cp_flip_in_pull_in``              a pull-in window of a Bi-phase acquisition half a
                                    bit off with the in-phase count for lock: a flip
``cp_lock_mean_near_limit``         lock from a window whose error sum is 3/4 of the
                                    mean limit or more in magnitude
``cp_lock_mean_kp_scaled``          lock at kp 6 or more from a window whose error sum
                                    lies beyond the limit up to kp 5 (16 W for the NRZ
                                    codes, 8 W for Bi-phase)
``cp_lock_two_windows``             at kp 4 or 5, lock from a window past the pull-in
                                    span whose predecessor since the restart qualified
``cp_lock_refused_first_of_two``    at kp 4 or 5, while acquiring, a qualifying window
                                    past the pull-in span after a judged window that
                                    did not qualify: no lock
``cp_lock_after_pull_in_pair``      at kp 4 or 5, lock from the first window past the
                                    pull-in span, its predecessor a pull-in window that
                                    qualified
``cp_flip_after_wrap``              a flip applied two edges after a wrap: it makes the
                                    mid event
``cp_flip_after_mid``               a flip applied two edges after a mid event: it makes
                                    a wrap
``cp_biphase_band_excluded``        in lock, a Bi-phase decision whose half cells hold
                                    a sample outside the counted band at the level
                                    opposite to the one decided for that half
``cp_biphase_band_decides``         in lock, a Bi-phase decision whose counted sums
                                    have opposite signs while sums over every sample
                                    of the same half cells tie or decide the other way
``cp_flip_dropped_by_restart``      a flip requested and not yet applied when an
                                    acquisition restart comes: none applied at the
                                    restart's edge
``cp_glitch_filtered``              a one-sample glitch in lock, removed by the majority
                                    filter
``cp_long_run_in_lock``             a run of 64 bit times without a transition ends in
                                    lock, lock held through it
``cp_losses_at_ceiling``            a loss of lock with ``stat_lock_losses`` at 65,535
``cp_reset_locked``                 reset while locked
``cp_cfg_change_waits_in_lock``     a port changed in lock, held over a cell end, taken
                                    at the next sampling edge
``cp_inc_clamps``                   increment below 2^13, above 2^29 (NRZ) and above
                                    2^28 (Bi-phase) at a sampling edge
``cp_count_edges``                  lock count 0 gives lock (the error sum within the
                                    mean limit, past the pull-in span); unlock count
                                    above W loses it; lock count above W refuses a
                                    window all in phase with its error sum within the
                                    limit, past the pull-in span; unlock count 0 keeps
                                    lock through a window below the lock count
``cp_ki_floor_in_lock``             in lock, an integral update with the floor above
                                    ki: ``f`` moved by the in-lock shift, to another
                                    value than the acquiring shift gives
``cp_ki_at_floor_in_lock``          in lock, an integral update with ki at or above
                                    the floor (the two shifts equal)
``cp_ki_floor_from_lock_rise``      with the floor above ki, the W-th transition of
                                    the window that gave lock updates ``f`` by the
                                    acquiring shift, and the next update, the first
                                    after the lock, by the in-lock shift
``cp_ki_acquiring_after_lock``      with the floor above ki, the first update after
                                    ``stat_lock`` falls (a restart in lock, a loss by
                                    the unlock count or a dropout): ``f`` moved by the
                                    acquiring shift
``cp_ki_lock_shift_cap``            in lock, an integral update with max(ki, floor) +
                                    L above 31: the shift taken at its cap of 31
==================================  ====================================================

Formal
------

``make formal BLOCK=bit_sync`` runs six SymbiYosys harnesses from reset, with
reset free afterwards (the asynchronous reset taken as synchronous). Each is
cut at unit boundaries with free inputs; each assumption is another harness's
proved property, or follows from one. Every property (the harnesses' lemmas
on internal counters and the in-reset checks aside) also runs as concurrent
SVA in ``bs_loop_checker`` or ``bs_port_checker`` in every Verilator test. The
widths are the design's own.

.. list-table::
   :header-rows: 1

   * - harness
     - units
     - properties proved (unbounded)
     - cover points
     - assumptions and cuts
   * - ``bs_formal_line_in``
     - ``bs_line_in``, ``wp_sync_bit``
     - ``li_level`` is the majority of the captures at E+1, E, E-1 (shown from E+3); ``li_edge``
       marks each change; transitions two clocks apart unless the line toggled at five
       captures in a row
     - rise, fall, one-sample pulse held off, edges two apart, edges back to back
     - line free at every edge
   * - ``bs_formal_config``
     - ``bs_config``
     - each field taken only at a sampling edge, with its clamp (code 7 read as 0, inc to
       2^13 .. 2^29 or 2^28, kp 0 read as 1, dropout 0 read as 256); clamp limit inc/64;
       integral shift ki + L capped at 31, one clock after the sample; the in-lock shift
       max(ki, ceil((kp + 13) / 2)) + L capped at 31, one clock after the sample; in the clock
       after a sample both shifts those of the configuration before it
     - both clamps of inc, code 7, ki capped, dropout 256, a port change held off, the
       in-lock shift raised to the floor above ki, ki above the floor (the two shifts equal),
       the in-lock shift capped at 31 with the acquiring one below
     - sampling edge free
   * - ``bs_formal_lock``
     - ``bs_lock``
     - sampling edges (restart, first edge after reset, edge after a loss or a dropout while
       acquiring); lock state against the harness's windows (W transitions, judged the clock
       after), lock and unlock counts at their edges; the error sum (16 bits, cleared and
       captured with the counts) within -L .. L, L = 16 W (NRZ codes, RNRZ-L) or 8 W
       (Bi-phase) up to kp 5 and 8 times that from kp 6, for lock only (the limit typed into
       the harness from the table, not taken from the design's constants); from kp 4 lock only
       when the window judged before it since the restart qualified; at the exact bounds: no
       lock at a sum of exactly L or -L, none from the window judged with exactly 32
       transitions counted, and from kp 6 no NRZ sum reaching L - 1; the Bi-phase lead with the out-of-phase bound (half proven at lead >= W/4 and >= 2 (W -
       in-phase count) + 2, half a bit off at lead <= -W/4 and <= -(2 (W - in-phase count) +
       2), unproven otherwise) in lock, flip and loss; the pull-in span (no lock from a window
       whose W-th transition is among the first 32 after the restart; a flip may come from
       one); the dropout in counted events (wraps for Bi-phase-L, mid events for every other
       code; a transition in the event's clock wins; it overrides a lock judged at the same
       edge); one flip per acquiring window half a bit off with the in-phase count for lock;
       restart drops lock at once and counts no loss; ``stat_lock_losses`` +1 per loss,
       saturating, never down
     - lock, lock in Bi-phase, lock at the lock count, flip, loss by window, loss by dropout,
       dropout while acquiring, a dropout at the edge of a window that would lock, restart in
       lock, half unproven (no lock, no flip), lock at a lead of exactly W/4, a lead beyond
       W/4 but short of the out-of-phase bound (no lock; the opposite lead: no flip, and in
       lock no loss), lock and flip at exactly the bound, a window refused as a pull-in
       window (W = 16: second window; W = 32: first), lock at the first window after the
       span (W = 16: third; W = 32: second) and at W = 64 from the first, a flip from a
       pull-in window, the mean limit at both ends in each family and at kp 3, 4, 5 and 6 (no
       lock at L or -L, lock at L - 1 and -L + 1; at kp 6 the NRZ limit refusing only a window
       of samples all -128 and the Bi-phase one a window summing to -64 W, and a lock at the
       highest NRZ sum, 127 W); from kp 4 lock at kp 4 from the third window at W = 16 after a
       qualifying pull-in window and at kp 5 from the second at W = 32, a qualifying window
       after one that did not qualify (no lock) and the window after it (lock), a qualifying
       first window at W = 64 (no lock); in lock a lead of exactly -W/4 short of the
       out-of-phase bound (lock kept) and at it (lock lost); a flip at exactly the margin,
       dropout at the D-th event, a transition winning over the D-th
       event, a window half a bit off without the in-phase count (no flip), a Bi-phase-L
       dropout counted in wraps
     - configuration held between sampling edges, code not 7, dropout 1 to 256; transitions,
       error samples, wraps and mid events free; prove by k-induction on lemmas that tie the
       harness's counts, sums, transitions since the restart and previous window's verdict to
       the detector's registers;
       the cover points that need lock or a window past the span (task ``cover_lock``) are
       reached with reset released, ``restart`` low and a transition in every clock but a
       judgement's until the first lock
   * - ``bs_formal_filter``
     - ``bs_config``, ``bs_loop_filter``
     - error and in-phase and mid classes of each transition, and its 8-bit error sample
       (``e >>> 24`` for the NRZ codes, ``e >>> 23`` for Bi-phase, with the ``li_edge``
       clock's code); ``p = -(e >>> kp)`` two clocks after the transition, zero otherwise;
       ``f`` cleared at a sampling edge, updated to clamp(f - (e >>> (k + L)), inc/64) at
       the step's edge, k = ki when ``lk_locked`` (``stat_lock``) was 0 in the clock in which
       the shifts were taken and max(ki, ceil((kp + 13) / 2)) when it was 1, held otherwise;
       ``|f| <= inc/64`` always; at a sampling edge ``X`` the updates of E = X-6 and X-5 lost
       (f held over X+1), that of E = X-4 made at X+2 with the shifts of the configuration
       before X (the acquiring one, ``stat_lock`` being 0 from X: ``bs_formal_lock``); both
       integral shifts following the configuration by one clock (the harness's own ki + L and
       max(ki, ceil((kp + 13) / 2)) + L, capped at 31)
     - f at both clamps, a Bi-phase step, an in-phase mid transition, an error sample of each
       sign in each code family, a transition read at a sampling edge that changes the family,
       an update lost at a sampling edge, an update made after the clear, an update with each
       integral shift where the other would give another term, ``lk_locked`` rising and
       falling between two transitions in flight one clock apart
     - transitions, phase and ``lk_locked`` free; the first edge after reset is a sampling
       edge; the frequency group by k-induction
   * - ``bs_formal_nco``
     - ``bs_nco``
     - the phase equation with the step register and the flip rule (a flip only at the second
       edge after a wrap or mid event, the edge between no event, the edge itself none the
       step alone would make; from the first half the mid event, from the second a wrap, two
       edges after the event before it; an acquisition restart drops a flip not yet applied:
       none at a sampling edge, none after it until requested again); wrap and mid events;
       never both on one edge; one mid event per cell; ``nc_phase_band`` = bits 30..29 of
       phase + step/2, the phase at the middle of the clock
     - wrap after mid, flip two edges after a wrap (making the mid event), flip two edges
       after a mid event (making a wrap), flip held at an edge that would wrap and at one that
       would first reach 2^31, a request held across a half cell, step back below 2^31 after
       the mid event, a pending flip dropped by a restart at its V+2; the band counted and not
       counted, and the half step moving it into and out of the counted quarters
     - inc 2^13 .. 2^29, ``|f| <= inc/64``, ``|p| <= 2^30``; flip requests and ``lk_restart``
       free, a request while another waits taken as the same flip; prove by k-induction
   * - ``bs_formal_outputs``
     - ``bs_integrate``, ``bs_decoder``, ``wp_derandomizer``
     - ``out_strobe`` two edges after each wrap; ``out_bit`` only with it; ``out_data`` =
       ``out_bit``; ``out_clk`` low at each strobe, high two edges after the mid event, rising
       only then, falling only at a strobe; one strobe per rise; Bi-phase: a clock whose
       ``nc_phase_band`` bits are equal adds nothing to the integrator's sum (a restart takes
       0 from it), every other clock adds +-1, saturating (a lemma on the sum register);
       the decisions from the harness's own sums (NRZ codes and RNRZ-L: level = s > 0;
       Bi-phase-L: v(n) = s1(n) > s2(n); Bi-phase-M and -S: a(n) = s1(n) > s2(n-1); a tie
       decides 0), for cells whose samples were all taken in one code family since a wrap;
       outputs 0 in reset
     - rise after one strobe, bit 1, Bi-phase bit 0, restart while ``out_clk`` is high, a
       Bi-phase sample outside the band not added, a half started from 0, a tie of each
       decision (decided 0)
     - cell events and ``nc_phase_band`` as ``bs_formal_nco`` proves them (the band a free
       input here); code not 7 and held between restarts
