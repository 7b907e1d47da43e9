==========================================
Shared wrappers: specification
==========================================

The small modules in ``rtl/common/`` that every word-pack block may use. Each
block's file list names the ones it needs; no wrapper includes a block's files.
All run on the block's one clock ``clk``. Prefixes: ``rs_`` (reset
synchronizer), ``sb_`` (bit synchronizer), ``ss_`` (stream slice), ``rm_``
(RAM), ``rz_`` (randomizer), ``dz_`` (derandomizer).

=====================  ===========================================================
module                 job
=====================  ===========================================================
``wp_reset_sync``      reset synchronizer: asynchronous assert, synchronized release
``wp_sync_bit``        two-flop synchronizer for independent single bits
``wp_stream_slice``    valid/ready register slice, a two-entry skid buffer
``wp_ram_1r1w``        RAM wrapper, one synchronous write and one synchronous read port
``wp_ram_1p``          RAM wrapper, one port (read or write per clock), SRAM macro in layout
``wp_randomizer``      RNRZ-L randomizer of IRIG 106 Chapter 4 (1 + x^14 + x^15)
``wp_derandomizer``    its self-synchronizing derandomizer
=====================  ===========================================================

wp_reset_sync
=============

Ports: in ``clk``, ``rst_n``; out ``rs_rst_n``. ``rs_rst_n`` falls with
``rst_n`` at once and rises at the second rising ``clk`` edge after ``rst_n``
rises, so no flop of a block sees its reset released close to a clock edge.

wp_sync_bit
===========

Parameter ``WIDTH`` (default 1). Ports: in ``clk``, ``rst_n``,
``in_async[WIDTH-1:0]``; out ``out_sync[WIDTH-1:0]``.

Each bit passes through two flops of its own, reset to 0. The first may go
metastable; the second gives it a clock period to settle. A level that is
stable across a rising edge ``E`` is captured by the first flop at ``E`` and
shows on ``out_sync`` from ``E+1`` on::

   edge        E-1  E    E+1  E+2
   in_async    __/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾    changes between E-1 and E
   first flop  ______/‾‾‾‾‾‾‾‾‾‾‾‾    captured at E
   out_sync    ___________/‾‾‾‾‾‾‾    seen from E+1

A change that falls close to ``E`` may be captured at ``E`` or at ``E+1``, so
an asynchronous change is seen after the second or the third edge. Bits are
independent: the wrapper never carries a bus whose bits must be seen
together. ``WIDTH`` only saves one instance per bit. Two bits in one instance
have the same delay when both change well clear of an edge, which is what a
bit clock and its data need.

wp_stream_slice
===============

Parameter ``WIDTH`` (default 8). Ports: in ``clk``, ``rst_n``, ``in_valid``,
``in_data[WIDTH-1:0]``, ``out_ready``; out ``in_ready``, ``out_valid``,
``out_data[WIDTH-1:0]``.

A beat moves on the edge where valid and ready are both high. ``in_ready``,
``out_valid`` and ``out_data`` all come straight from flops, so no
combinational path runs from ``out_ready`` to ``in_ready`` (or from any input
to any output), and slices can be chained without a long ready path.

* Two entries: the output register and a skid entry. A beat taken at edge
  ``E`` goes to the output register when it is empty or its beat leaves at
  ``E``, and is on ``out_valid`` in the cycle after ``E``; otherwise it parks
  in the skid entry.
* ``in_ready`` is high exactly when the skid entry is empty (as it will be
  after the edge). With ``out_ready`` high every cycle one beat a clock passes
  without a gap; with ``out_ready`` low the slice holds two beats and then
  drops ``in_ready``.
* Beats leave in the order they came; none is lost or repeated. ``out_valid``
  and ``out_data`` hold while ``out_valid`` is high and ``out_ready`` low.
* Reset: ``out_valid`` and the skid entry empty, ``out_data`` 0, ``in_ready``
  0 in reset; ``in_ready`` rises at the first edge after release. The skid
  entry's data flops are not reset: they are never read without its flag.

::

   edge        E0   E1   E2   E3   E4   E5
   in_valid    ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾    beats A B C D ... offered
   in_ready    ‾‾‾‾‾‾‾‾‾‾‾‾\_________/‾‾‾‾    low after the skid entry fills
   out_ready   ‾‾‾‾‾‾‾\__________/‾‾‾‾‾‾‾‾    held off at E2 and E3
   out_valid   ___/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   out_data    ---<A  ><B            ><C ><D

A is taken at E0 and leaves at E1; B is taken at E1 and holds through the
hold-off; C is taken at E2 into the skid entry, which drops ``in_ready``; B
leaves at E4 and C moves up; D is taken again once ``in_ready`` is back.

wp_ram_1r1w
===========

Parameters ``ADDR_W`` (default 4), ``DATA_W`` (default 16), ``DEPTH``
(default ``2^ADDR_W``). Ports: in ``clk``, ``wr_en``,
``wr_addr[ADDR_W-1:0]``, ``wr_data[DATA_W-1:0]``, ``rd_en``,
``rd_addr[ADDR_W-1:0]``; out ``rd_data[DATA_W-1:0]``.

* Write: ``wr_data`` is stored at ``wr_addr`` at the edge where ``wr_en`` is
  high.
* Read: at an edge where ``rd_en`` is high, ``rd_data`` takes the word at
  ``rd_addr`` and holds it until the next such edge.
* A read and a write of the same address at one edge give the old word
  (read-first); a caller that needs the new word forwards it itself.
* Neither the contents nor ``rd_data`` are reset: a block reads a word only
  after writing it. Addresses at or above ``DEPTH`` are not defined.

It is a behavioural model built as flops at the sizes word-pack uses (the
flow maps nothing to macros); a memory macro would replace it here alone.

wp_ram_1p
=========

Parameters ``ADDR_W`` (default 10), ``DATA_W`` (default 16). Ports: in
``clk``, ``en``, ``wr``, ``addr[ADDR_W-1:0]``, ``wr_data[DATA_W-1:0]``; out
``rd_data[DATA_W-1:0]``.

* One access per clock, at the edge where ``en`` is high: a write of
  ``wr_data`` at ``addr`` when ``wr`` is high, else a read.
* Read: ``rd_data`` takes the word at ``addr`` at the read's edge, so it is
  valid in the clock after the access, and holds until the next read; a
  write leaves it unchanged.
* Neither the contents nor ``rd_data`` are reset: a block reads a word only
  after writing it.

::

   edge        E0   E1   E2   E3   E4
   en          1    1    1    0    0
   wr          1    0    1    .    .
   addr        A    A    B    .    .
   wr_data     D    .    F    .    .
   rd_data     ?    ?    D    D    D     read at E1, held through the write at E2

Two builds of one module. With the macro define ``WP_RAM_1P_MACRO`` set and
``ADDR_W`` = 10, ``DATA_W`` = 16, the wrapper instantiates the IHP SG13G2
SRAM macro ``RM_IHPSG13_1P_1024x16_c2_bm_bist``: memory enable ``en``, write
enable ``wr``, read enable the complement of ``wr`` (no write-through), every
bit-mask bit 1, ``A_DLY`` 1 (the macro's recommended setting), and every BIST
input 0 with ``A_BIST_EN`` low. Otherwise (any other size, or no define, as
in lint, elaboration and RTL simulation) it is a behavioural model of the same
behaviour, built as flops by synthesis. The flow of a block that uses the
macro sets the define; its gate-level test uses the kit's Verilog model of
the macro.

wp_randomizer and wp_derandomizer
=================================

The randomized NRZ-L (RNRZ-L) code of *IRIG 106 Telemetry Standards*, Chapter
4 ("Pulse Code Modulation Standards"): the bit stream is scrambled by a
15-stage shift register with the polynomial 1 + x^14 + x^15 before it goes on
the line as NRZ-L, so that long runs of equal bits become rare and a bit
synchronizer keeps its transitions. The receiver's register is fed with the
received bits, so it needs no start state and no alignment: it
synchronizes itself.

Ports of both (no parameters): in ``clk``, ``rst_n``, ``restart``,
``bit_en``, ``bit_in``; out ``bit_out``.

=============  ===========================================================
port           meaning
=============  ===========================================================
``restart``    synchronous: at an edge where it is high the register loads
               the start state; wins over ``bit_en`` at the same edge (that
               bit is not shifted in)
``bit_en``     one clock per bit: at that edge ``bit_in`` is taken and the
               register advances by one stage
``bit_in``     the bit to randomize (randomizer) or the received bit
               (derandomizer), valid with ``bit_en``
``bit_out``    ``bit_in`` XOR stage 14 XOR stage 15: combinational from
               ``bit_in`` and the register, valid in the ``bit_en`` clock;
               the caller registers it
=============  ===========================================================

The register holds stages 1 to 15; stage 1 takes the new bit at each
``bit_en`` edge and stage k takes stage k - 1. With ``s14`` and ``s15`` the
stages as they stand in the clock of bit k::

   randomizer     y(k) = x(k) XOR s14 XOR s15,   stage 1 := y(k)   (its output)
   derandomizer   x(k) = y(k) XOR s14 XOR s15,   stage 1 := y(k)   (its input)

so s14 and s15 hold y(k-14) and y(k-15) in both, and the derandomizer
returns x(k) = y(k) XOR y(k-14) XOR y(k-15), the randomizer's input.

**Start state: every stage 1**, loaded by reset and by ``restart``. All ones
and not all zeros: the randomizer in the all-zero state with zeros coming in
would send zeros, the run the code exists to break. The derandomizer starts
from the same state, so a stream randomized from a restart is recovered from
its first bit when both restart together. From any other state (a receiver
that starts in the middle of a stream) its output is right from the 16th bit
on: by then all 15 stages hold received bits. Until then a bit may be wrong
(at most the first 15).

A bit error on the line comes out of the derandomizer three times: at that
bit and 14 and 15 bits later.

Worked example, from the start state, by hand from the equation. Input x =
32 zeros. For k = 0 to 13, s14 and s15 are both still start-state ones, so
y = 0 XOR 1 XOR 1 = 0. At k = 14, s14 = y(0) = 0 and s15 is the last start
one: y(14) = 1. From then on y(k) = y(k-14) XOR y(k-15) for zero input: 0
until k = 28 (y(14) XOR y(13) = 1) and k = 29 (y(15) XOR y(14) = 1)::

   k        0 .. 7    8 .. 15   16 .. 23  24 .. 31
   x(k)     00000000  00000000  00000000  00000000
   y(k)     00000000  00000010  00000000  00001100

The derandomizer fed with that y from its start state gives back 32 zeros.
With ones coming in from the start state the randomizer sends ones
(1 XOR 1 XOR 1 = 1, and the register stays all ones): the all-ones input is a
fixed point of the start state, and a stream whose first bits are a long run
of ones is not scrambled until a zero arrives.

Timing: ``bit_out`` is valid in the clock where ``bit_en`` is high and depends
combinationally on ``bit_in``; one XOR of three inputs. No output is from a
flop: the units sit inside a block, whose own register drives its port.
The formatter (code 6, RNRZ-L) and the frame synchronizer (code 6) use them.

Verification
============

========================  ==================================================================
test                      what it does
========================  ==================================================================
``wp_slice_stream``       random input gaps and output backpressure on fixed seeds against a
                          queue model: order, no loss, no repeat, hold while not ready, one
                          beat a clock with ``out_ready`` high, ``in_ready`` from reset
``wp_sync_levels``        levels driven clear of the edges seen at exactly ``E+1``; changes at
                          random phase seen after two or three edges; reset clears both flops
``wp_ram_rw``             random writes and reads against an array model, read-first on a
                          same-address read and write, ``rd_data`` held without ``rd_en``
``wp_ram_1p_rw``          ``wp_ram_1p`` (behavioural model) at ``ADDR_W`` 3 and 10: random reads
                          and writes against an array model, ``rd_data`` held through writes and
                          idle clocks; also from random initial state
``wp_rand_example``       the worked example of ``wp_randomizer`` (32 zeros from the start
                          state) through both units; all ones from the start state stay all ones
``wp_rand_stream``        40,000 random bits with ``bit_en`` gaps, restarts of both units (some
                          in a ``bit_en`` clock), of the derandomizer alone, resets, single line
                          errors: both outputs against a model of the register, round trip,
                          each line error seen at k, k + 14, k + 15; also from random state
``wp_derand_sync``        the derandomizer from any state: right from the 16th bit on
========================  ==================================================================

A bound checker on ``wp_stream_slice`` asserts the stream rules on both sides
(valid and data held until ready on the output side), that ``in_ready`` never
rises while both entries are full, and that beats out never exceed beats in.
