==========================================
Shared wrappers: specification
==========================================

The small modules in ``rtl/common/`` that every word-pack block may use. Each
block's file list names the ones it needs; no wrapper includes a block's files.
All run on the block's one clock ``clk``. Prefixes: ``rs_`` (reset
synchronizer), ``sb_`` (bit synchronizer), ``ss_`` (stream slice), ``rm_``
(RAM).

=====================  ===========================================================
module                 job
=====================  ===========================================================
``wp_reset_sync``      reset synchronizer: asynchronous assert, synchronized release
``wp_sync_bit``        two-flop synchronizer for independent single bits
``wp_stream_slice``    valid/ready register slice, a two-entry skid buffer
``wp_ram_1r1w``        RAM wrapper, one synchronous write and one synchronous read port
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
========================  ==================================================================

A bound checker on ``wp_stream_slice`` asserts the stream rules on both sides
(valid and data held until ready on the output side), that ``in_ready`` never
rises while both entries are full, and that beats out never exceed beats in.
