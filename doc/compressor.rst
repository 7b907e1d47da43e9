==========================================
FAST compressor block: specification
==========================================

A bit-true rebuild of the FAST particle-count data compressor. A job names a
run of 16-bit count words in an accumulation memory; the block reads each word
over a request/grant read port, reduces it to one 8-bit quasi-log code with a
single serial engine steered by a 5-bit cyclic state counter, and writes the
code byte over a second request/grant port.

Sources: *FAST Compression Maps* (D. W. Curtis, 7 April 1993), the three maps;
*Data compression* notes (FAST/SMEX, Space Sciences Laboratory), sections
"Bit patterns for MSBs", "Codes for state machine" and the operations under
it. Where the notes disagree with a map, **the map decides the byte**; the
section `Settled gaps`_ says what that means for the counter.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

         job descriptor                              done + status, busy
         (valid/ready)                                        ^
               |                                              |
   +-----------v----------------------------------------------+-----------+
   | fc_job_ctrl   descriptor slot, active job, mode latch,               |
   |               source/destination address and word counters           |
   +---+---------------+------------------+------------------+-----------+
       | jc_rd_want    ^ fe_rd_issue      | jc_mode          | jc_wr_addr   ^ st_take
       | jc_rd_addr    |                  |                  | jc_wr_last   | st_done*
       v               |                  v                  v              |
   +---------------------+  word   +---------------------+ byte  +---------------------+
   | fc_fetch            |-------->| fc_engine           |------>| fc_store            |
   | 1 outstanding read  | valid/  |  16-bit shift reg   |valid/ | 1 byte register     |
   | 1 word buffer       | ready   |  fc_state_counter   |ready  | addr/data/ill/last  |
   +---------------------+         +---------------------+       +---------------------+
      |  ^                                                             |  ^
      v  |                                                             v  |
   read port: rd_req, rd_addr / rd_gnt, rd_data, rd_valid     write port: wr_req, wr_addr,
                                                              wr_data, wr_illegal, wr_last / wr_gnt

   wp_reset_sync (rtl/common): rst_n asserts asynchronously, releases after two clk edges

======================  ==============================================================
unit                    job
======================  ==============================================================
``fast_compressor``     top level: ports, ``ADDR_W``, instances and wiring only
``fc_job_ctrl``         descriptor slot, active job, mode latch, addresses, counts,
                        descriptor check, done and status, busy
``fc_fetch``            read master: one outstanding read, one word buffer, bypass
``fc_engine``           load alignment, shift register, stop rule, byte multiplexer,
                        illegal flag, output byte register
``fc_state_counter``    5-bit cyclic state counter with presets, branches, terminal hold
``fc_store``            write master: one byte register that drives the write port
``wp_reset_sync``       reset synchronizer wrapper (shared with later blocks)
======================  ==============================================================

Top-level ports
===============

Parameter ``ADDR_W`` (default 10) sizes both address spaces. One clock ``clk``
(50 MHz). Every output comes straight from a flop and has a reset value.

=================  ====  ==========  =====  ==================================================
port               dir   width       reset  meaning
=================  ====  ==========  =====  ==================================================
``clk``            in    1           --     the only clock
``rst_n``          in    1           --     active-low reset, asynchronous assert
``job_valid``      in    1           --     a descriptor is offered
``job_ready``      out   1           0      the descriptor slot is free (low in reset)
``job_mode``       in    2           --     0 = 14->8, 1 = 16->8, 2 = 12->8 (BBF), 3 reserved
``job_src_addr``   in    ADDR_W      --     address of the first count word
``job_dst_addr``   in    ADDR_W      --     address of the first code byte
``job_count``      in    ADDR_W+1    --     number of words, 0 to 2^ADDR_W
``done_valid``     out   1           0      one-cycle pulse, once per accepted job, in order
``done_illegal``   out   1           0      with ``done_valid``: a byte of the job was illegal
``done_error``     out   1           0      with ``done_valid``: the descriptor was rejected
``busy``           out   1           0      a job is active or a descriptor waits
``rd_req``         out   1           0      read request, held until granted
``rd_addr``        out   ADDR_W      0      read address, held with ``rd_req``
``rd_gnt``         in    1           --     read grant; the read is posted at the edge
                                            where ``rd_req`` and ``rd_gnt`` are high
``rd_data``        in    16          --     read data, taken where ``rd_valid`` is high
``rd_valid``       in    1           --     one per granted read, in the grant cycle itself
                                            (latency 0) or any number of cycles after it;
                                            ignored with no read granted or outstanding
``wr_req``         out   1           0      write request, held until granted
``wr_addr``        out   ADDR_W      0      byte address
``wr_data``        out   8           0      code byte
``wr_illegal``     out   1           0      the byte came from an illegal input word
``wr_last``        out   1           0      the byte is the last of its job
``wr_gnt``         in    1           --     write grant; the write is posted at the edge
                                            where ``wr_req`` and ``wr_gnt`` are high
=================  ====  ==========  =====  ==================================================

``done_illegal`` and ``done_error`` are 0 whenever ``done_valid`` is 0.
Each job's done is one cycle wide; the dones of two jobs can fall in
consecutive cycles (a job without transfer queued behind one that finishes).
``busy`` is low in the cycle of a job's done pulse unless another descriptor is
active or waiting.

Timing
------

Edges are numbered; a signal is shown as sampled at each edge. ``E0`` is the
acceptance edge.

Job acceptance, idle block (the descriptor goes straight to the active job)::

   edge        E-1  E0   E1   E2
   job_valid   _/‾‾‾‾\____________
   job_ready   ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾    slot stays free: the job became active at E0
   busy        _______/‾‾‾‾‾‾‾‾‾‾
   rd_req      ____________/‾‾‾‾‾    first request one edge after acceptance

Read with a grant delay of two cycles and a data latency of two cycles::

   edge        E1   E2   E3   E4   E5   E6
   rd_req      _/‾‾‾‾‾‾‾‾‾‾‾‾‾\___________
   rd_addr     =X=====A0=======X==========   held, unchanged, until the grant edge
   rd_gnt      ___________/‾‾‾\___________   read posted at E4
   rd_valid    _____________________/‾‾‾\_   data taken at E6
   rd_data     ---------------------< D0 >-

Read latency is counted from the grant cycle: a latency of 0 is an answer in
the grant cycle itself (a zero-wait register file, or an arbiter that returns
data with the grant). The word is taken at the grant edge and no read is left
outstanding. Grant delay 1, latency 0, then the next read::

   edge        E1   E2   E3   E4   E5
   rd_req      _/‾‾‾‾‾‾‾‾\______/‾‾‾‾
   rd_addr     =X===A0====X=======A1==
   rd_gnt      ______/‾‾‾\____________   read posted at E3
   rd_valid    ______/‾‾‾\____________   answer in the grant cycle: data taken at E3
   rd_data     ------< D0 >-----------

A read is outstanding from its grant edge until its answer; an answer counts
for the read granted in the same cycle or for the one outstanding, and at any
other time ``rd_valid`` is ignored.

Write with a grant delay, then backpressure into the engine::

   edge        En   En+1 En+2 En+3 En+4
   wr_req      _/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\________
   wr_addr     =X======B0========X=======   addr, data, illegal, last all held
   wr_gnt      _______________/‾‾\_______   write posted at En+3
   st ready    ‾‾\_____________/‾‾‾‾‾‾‾‾   store full: engine holds its byte,
                                            word buffer holds, no new read

Done of a job of N words (last write posted at Eg)::

   edge        Eg-1 Eg   Eg+1 Eg+2
   wr_last     _/‾‾‾‾\___________
   wr_gnt      _/‾‾‾‾\___________
   done_valid  ______/‾‾‾\_______    pulse in the cycle after the last write grant
   done_*      ======<ST >=======    status valid with the pulse, 0 otherwise
   busy        ‾‾‾‾‾‾\___________    (nothing queued)

Rejected or empty job accepted at E0 by an idle block: ``done_valid`` is set
at E1 and sampled high at E2; nothing is read or written.

The three maps
==============

``Dn`` is bit n of the 16-bit input word (``DF`` = D15 ... ``D0``). MSL is the
number of the most significant non-zero bit; a word of zero takes the MSL 0
row. ``C`` marks a constant bit of the characteristic. The byte is bit 7 first.

14->8 (ESA burst, WPC, TEAMS)
-----------------------------

====  ==========================================  ========
MSL   byte                                        illegal
====  ==========================================  ========
0     0 0 0 0 0 0 0 D0                            no
1     0 0 0 0 0 0 D1 D0                           no
2     0 0 0 0 0 D2 D1 D0                          no
3     0 0 0 0 1 D2 D1 D0                          no
4     0 0 0 1 0 D3 D2 D1                          no
5     0 0 0 1 1 D4 D3 D2                          no
6     0 0 1 0 D5 D4 D3 D2                         no
7     0 0 1 1 D6 D5 D4 D3                         no
8     0 1 0 0 D7 D6 D5 D4                         no
9     0 1 0 1 D8 D7 D6 D5                         no
10    0 1 1 D9 D8 D7 D6 D5                        no
11    1 0 0 D10 D9 D8 D7 D6                       no
12    1 0 1 D11 D10 D9 D8 D7                      no
13    1 1 D12 D11 D10 D9 D8 D7                    no
14    1 0 1 D13 D11 D10 D9 D8                     yes
15    1 0 0 D14 D13 D11 D10 D9                    yes
====  ==========================================  ========

16->8 (ESA average, TEAMS)
--------------------------

====  ==========================================  ========
MSL   byte                                        illegal
====  ==========================================  ========
0     0 0 0 0 0 0 0 D0                            no
1     0 0 0 0 0 0 D1 D0                           no
2     0 0 0 0 0 D2 D1 D0                          no
3     0 0 0 0 1 D2 D1 D0                          no
4     0 0 0 1 0 D3 D2 D1                          no
5     0 0 0 1 1 D4 D3 D2                          no
6     0 0 1 0 D5 D4 D3 D2                         no
7     0 0 1 1 D6 D5 D4 D3                         no
8     0 1 0 0 D7 D6 D5 D4                         no
9     0 1 0 1 D8 D7 D6 D5                         no
10    0 1 1 0 D9 D8 D7 D6                         no
11    0 1 1 1 D10 D9 D8 D7                        no
12    1 0 0 D11 D10 D9 D8 D7                      no
13    1 0 1 D12 D11 D10 D9 D8                     no
14    1 1 0 D13 D12 D11 D10 D9                    no
15    1 1 1 D14 D13 D12 D11 D10                   no
====  ==========================================  ========

12->8 (BBF)
-----------

Rows MSL 0 to 2 and MSL 15 are not in the map; they are settled below and
marked *settled*.

====  ==========================================  ========
MSL   byte                                        illegal
====  ==========================================  ========
0     0 0 0 0 0 0 0 0  (*settled*)                no
1     0 0 0 0 0 0 0 0  (*settled*)                no
2     0 0 0 0 0 0 0 0  (*settled*)                no
3     0 0 0 0 0 0 0 D3                            no
4     0 0 0 0 0 0 D4 D3                           no
5     0 0 0 0 0 D5 D4 D3                          no
6     0 0 0 0 D6 D5 D4 D3                         no
7     0 0 0 D7 D6 D5 D4 D3                        no
8     0 0 1 D7 D6 D5 D4 D3                        no
9     0 1 0 D8 D7 D6 D5 D4                        no
10    0 1 1 D9 D8 D7 D6 D5                        no
11    1 0 0 D10 D9 D8 D7 D6                       no
12    1 0 1 D11 D10 D9 D8 D7                      no
13    1 1 0 D12 D11 D10 D9 D8                     no
14    1 1 1 D13 D12 D11 D10 D9                    no
15    the MSL row of bits D14..D0 (*settled*)     yes
====  ==========================================  ========

The state counter
=================

Five flops ``Q4 Q3 Q2 Q1 Q0``. ``Q4 Q3`` is the mantissa-length pair
(11 = 6 bits, 10 = 5, 01 = 4, 00 = 3); ``Q2 Q1 Q0`` is a down count built from
toggle flip-flops. The mode is latched with the preset and held for the word.

Preset (load of a word): ``11110`` in 14->8 mode, ``10111`` in 16->8 and 12->8.

Step, low three bits. Normal down count, as toggle enables::

   T0 = 1            T1 = /Q0            T2 = /Q0 & /Q1

Branch states override the enables:

======  =========  ===================  ===================================  ===========
state   code       live in              low bits, toggles                    next state
======  =========  ===================  ===================================  ===========
A       1111x      all modes            normal count                         10101
B       10011      14->8, 16->8         T0 = 0, T1 = 1, T2 = 1: 011 -> 101   01101
C       01010      all modes            T1 = 0: 010 -> 011                   00011
D       10100      16->8                T2 = 0: 100 -> 111                   01111
======  =========  ===================  ===================================  ===========

Upper pair: ``Q4 Q3`` decrements by one at A and at a live B, C or D, and holds
otherwise. B is never reached in 16->8 (D leaves 10100 for 01111), so only its
12->8 qualification matters; C is never reached in 12->8 (the count stops at
10000 first). A is reached only as the 14->8 preset.

Terminal state: ``00000`` in 14->8 and 16->8, ``10000`` in 12->8. A step in the
terminal state holds it. In 12->8 any state with Q4 = 0 also counts as terminal:
no 12->8 sequence reaches one, but from there the pair could never climb back
to ``10000`` and an upset would hang the engine. With that rule every state of
every mode reaches a terminal state within 19 steps. The *last step* is the one from ``00001`` (14->8,
16->8) or ``10001`` (12->8) into the terminal state.

State sequences
---------------

Each state, from the preset down, with the map row that stops there. Row
numbers of the notes' tables are 1-based: notes row n is MSL n-1.

14->8, preset ``11110``:

====  =======  =====  ==========================  =================
step  state    MSL    byte                        branch to next
====  =======  =====  ==========================  =================
0     11110    13     1 1 D12..D7                 A
1     10101    12     1 0 1 D11..D7
2     10100    11     1 0 0 D10..D6               (D not live)
3     10011    10     0 1 1 D9..D5                B
4     01101    9      0 1 0 1 D8..D5
5     01100    8      0 1 0 0 D7..D4
6     01011    7      0 0 1 1 D6..D3
7     01010    6      0 0 1 0 D5..D2              C
8     00011    5      0 0 0 1 1 D4..D2
9     00010    4      0 0 0 1 0 D3..D1
10    00001    3      0 0 0 0 1 D2..D0            last step
11    00000    2,1,0  0 0 0 0 0 D2..D0            terminal
====  =======  =====  ==========================  =================

Illegal 14->8 words stop at step 1 (MSL 14 row, ``10101``) or step 2 (MSL 15
row, ``10100``); see `Load alignment`_.

16->8, preset ``10111``:

====  =======  =====  ==========================  =================
step  state    MSL    byte                        branch to next
====  =======  =====  ==========================  =================
0     10111    15     1 1 1 D14..D10
1     10110    14     1 1 0 D13..D9
2     10101    13     1 0 1 D12..D8
3     10100    12     1 0 0 D11..D7               D
4     01111    11     0 1 1 1 D10..D7
5     01110    10     0 1 1 0 D9..D6
6     01101    9      0 1 0 1 D8..D5
7     01100    8      0 1 0 0 D7..D4
8     01011    7      0 0 1 1 D6..D3
9     01010    6      0 0 1 0 D5..D2              C
10    00011    5      0 0 0 1 1 D4..D2
11    00010    4      0 0 0 1 0 D3..D1
12    00001    3      0 0 0 0 1 D2..D0            last step
13    00000    2,1,0  0 0 0 0 0 D2..D0            terminal
====  =======  =====  ==========================  =================

12->8, preset ``10111``:

====  =======  =====  ==========================  =================
step  state    MSL    byte                        branch to next
====  =======  =====  ==========================  =================
0     10111    14     1 1 1 D13..D9
1     10110    13     1 1 0 D12..D8
2     10101    12     1 0 1 D11..D7
3     10100    11     1 0 0 D10..D6               (D not live)
4     10011    10     0 1 1 D9..D5                (B not live)
5     10010    9      0 1 0 D8..D4
6     10001    8      0 0 1 D7..D3                last step
7     10000    7..0   0 0 0 D7..D3                terminal
====  =======  =====  ==========================  =================

Every row of all three maps appears above; the 12->8 MSL 15 row runs the same
sequence on bits D14..D0.

The engine
==========

Load alignment
--------------

The detection position is bit 15 of the shift register ``SR``. At load the
word is placed so that the preset state's row is detected there:

============================  ===========================================================
mode and word                 ``SR`` at load (bit 15 first)
============================  ===========================================================
16->8                         D15 .. D0
12->8                         D14 .. D0, 0            (D15 is not loaded)
14->8, D15 = D14 = 0          D13 .. D0, 0, 0
14->8, D15 = 1                0, 0, 1, D14, D13, D11, D10, D9, 0 x 8
14->8, D15 = 0, D14 = 1       0, 1, D13, D11, D10, D9, D8, 0 x 9
============================  ===========================================================

The last two rows are the word with D12 left out, placed so that its leading
one sits two (MSL 15) or one (MSL 14) places below the detection position. The
unchanged counter then stops in ``10100`` or ``10101`` and the one byte
multiplexer yields exactly the listed illegal rows. The illegal flag is decided
at load from the raw bits: D15 or D14 in 14->8, D15 in 12->8, never in 16->8.

Step and stop
-------------

Each clock with a word loaded:

* **stop** if ``SR[15]`` is 1 or the counter is terminal;
* otherwise **step**: the counter steps, and ``SR`` shifts left one place
  (a 0 enters at bit 0) unless this is the last step into the terminal state.

The data stays put on the last step, so the terminal state reads its mantissa
from the same bits as the state before it (see `Settled gaps`_).

Byte assembly
-------------

One multiplexer for all modes, steered by ``Q4 Q3``:

=========  ======================================  ==========================
``Q4 Q3``  byte (bit 7 first)                      note
=========  ======================================  ==========================
11         Q2 Q1 SR[14:9]                          only state 11110: Q0 is 0
10         Q2 Q1 Q0 SR[14:10]
01         0 Q2 Q1 Q0 SR[14:11]
00         0 0 Q2 Q1 Q0 SR[14:12]
=========  ======================================  ==========================

The byte and the word's illegal flag go into the engine's output register. It
holds while valid and not taken.

Clocks per word
---------------

A word costs one clock for its load plus one per step; the load of the next
word is the stop clock of the current one, so with the output taken at once the
engine leaves no idle clock between words.

=======  =============================  ======================  =====================
mode     best case                      worst case              worst-case word
=======  =============================  ======================  =====================
14->8    1 (MSL 13)                     12 (11 steps)           any word below 8
16->8    1 (MSL 15)                     14 (13 steps)           any word below 8
12->8    1 (MSL 14)                     8 (7 steps)             any word below 256
=======  =============================  ======================  =====================

Illegal 14->8 words take 2 (MSL 14) or 3 (MSL 15) clocks. ``make perf``
measures these figures for every input.

Settled gaps
============

Rule: every output byte matches the maps; where the notes disagree with a map,
the map decides and the counter is made to produce the map's row.

=====================================  ======================================  ==============================================
gap                                    settled                                 reason
=====================================  ======================================  ==============================================
Branch C is "01010 and not M16"        C is live in every mode.                16->8 MSL 6 is 0010xxxx (state 01010) and
                                                                               MSL 5 is 00011xxx (state 00011): only C gives
                                                                               that step. Without C, 01010 counts to 01001,
                                                                               a 0001xxxx byte no map lists. The 16-bit
                                                                               column of the notes is "all same from here
                                                                               down" as 14-bit, which uses C.
Branch B in 12->8                      B is not live in 12->8.                 12->8 MSL 11 to 8 keep five mantissa bits
                                                                               (100, 011, 010, 001): the pair stays 10 and
                                                                               the low bits count 100, 011, 010, 001. B
                                                                               would give 01101 (0101xxxx) at MSL 9.
Where 12->8 stops                      Terminal state 10000 in 12->8.          MSL 7 to 3 read 000 D7..D3, the bits below
                                                                               the detection of D8: state 10000 with the
                                                                               data held on the last step.
Branch D in 12->8 and 14->8            D is live in 16->8 only, as written.    12->8 and 14->8 MSL 10 are 011xxxxx
                                                                               (10011): 10100 must count down normally.
Last step into the terminal state      The counter steps, the data does not    14->8 and 16->8 MSL 2 read 00000 D2 D1 D0,
                                       shift; the mantissa is the usual bits   the same bits as MSL 3 (00001 D2 D1 D0); a
                                       below the detection position.           shift would read D1 D0 and a zero. Likewise
                                                                               12->8 MSL 7 reads D7..D3 as MSL 8 does.
12->8 MSL 0 to 2                       Byte 0, not illegal.                    D3 is the least significant bit of the
                                                                               12->8 byte (MSL 3 row is 0000000 D3); a word
                                                                               below 8 is a valid count below that
                                                                               resolution. The terminal rule gives 0.
12->8 MSL 15                           D15 is not loaded; the byte is the      The 12->8 map ends at MSL 14, so D15 lies
                                       row of D14..D0; illegal is raised.      outside the 12-bit field, as D14 and D15 do
                                                                               in 14->8 mode; the flag tells the ground
                                                                               system that the byte is not the count.
14->8 illegal rows                     Exactly as listed: MSL 14 is            The requirement asks for the map's listed
                                       101 D13 D11 D10 D9 D8, MSL 15 is        byte. The listing leaves out D12 in both
                                       100 D14 D13 D11 D10 D9; flag raised.    rows; that is reproduced, not corrected,
                                                                               because archived bytes were made that way.
                                                                               Produced by the load alignment above.
1-based rows of the notes              Notes row n is MSL n-1.                 The notes' 14-bit row 14 (1111xxxxxx) is
                                                                               the map's MSL 13 (11 D12..D7); row 4
                                                                               (00001xxx, "linear from here down") is
                                                                               MSL 3. The maps number bits from 0.
Codes of the notes' state table        The 10-bit code is the pair Q4 Q3       "01 101xxxx" is pair 01 and byte 0101xxxx;
                                       and then the byte, gaps are 0.          "1111xxxxxx" is pair 11 and byte 11xxxxxx.
Unreachable states (11111 and any      Not produced; the checker asserts the   They have no map row. The toggle equations
state off its mode's sequence)         counter stays in its mode's sequence.   still define a next state for them and,
                                                                               with 12->8's Q4 = 0 rule, each reaches a
                                                                               terminal state, so an upset cannot hang
                                                                               the engine; the next load presets it.
Word of zero                           MSL 0 row in every mode: byte 0.        MSL is undefined for zero; the count runs to
                                                                               the terminal state and all mantissa bits
                                                                               are 0.
The 15-bit mode of the notes           Not a mode; code 3 is reserved and      The maps, which decide, have no 15->8 map,
                                       rejected.                               and the requirement names 14, 16 and 12 bits.
=====================================  ======================================  ==============================================

Steps table against the maps
----------------------------

Each row of the notes' steps table, as octave, number of steps and step size,
checked against the map row that covers it:

===========  ==========  ============  ==============  ==========  ============  ==============
octave       14: steps   14: map row   agrees          16: steps   16: map row   agrees
===========  ==========  ============  ==============  ==========  ============  ==============
0 - 15       16 linear   MSL 0-3       yes             16 linear   MSL 0-3       yes
16 - 31      8 x 2       MSL 4 (3 b)   yes             8 x 2       MSL 4         yes
32 -         8 x 4       MSL 5 (3 b)   yes             8 x 4       MSL 5         yes
64 -         16 x 4      MSL 6 (4 b)   yes             16 x 4      MSL 6         yes
128 -        16 x 8      MSL 7         yes             16 x 8      MSL 7         yes
256 -        16 x 16     MSL 8         yes             16 x 16     MSL 8         yes
512 -        16 x 32     MSL 9         yes             16 x 32     MSL 9         yes
1024 -       32 x 32     MSL 10 (5 b)  yes             16 x 64     MSL 10 (4 b)  yes
2048 -       32 x 64     MSL 11        yes             16 x 128    MSL 11 (4 b)  yes
4096 -       32 x 128    MSL 12        yes             32 x 128    MSL 12 (5 b)  yes
8K -         64 x 128    MSL 13 (6 b)  yes             32 x 256    MSL 13        yes
16K -        --          MSL 14 illeg  not in table    32 x 512    MSL 14        yes
32K -        --          MSL 15 illeg  not in table    32 x 1024   MSL 15        yes
===========  ==========  ============  ==============  ==========  ============  ==============

Every row of the 14- and 16-bit columns agrees with its map; each column
totals 256 codes. Where the table and the maps part: the table has a 15-bit
column that no map backs (settled: reserved), it has no 12-bit column (the
12->8 map alone defines that mode), and it has no row for the illegal 14-bit
octaves (the map's listed rows decide).

Job model
=========

* One descriptor slot in front of one active job. When no job is active and
  the slot is empty, an accepted descriptor becomes active at its acceptance
  edge; otherwise it waits in the slot and ``job_ready`` falls.
* A job becomes active at the edge where the previous job finishes (its last
  write grant, or its done for a job with no transfer). The mode is latched
  then and held until the job's done, so a mode change takes effect between
  jobs. A descriptor accepted at the edge where the active job finishes
  becomes active at that edge; a job without transfer finishes at the edge
  after its activation.
* Source and destination addresses advance by one per word and wrap modulo
  2^ADDR_W.
* Checks at activation:

  ==============================  ================================================
  descriptor                      result
  ==============================  ================================================
  mode 3 (reserved), any count    done with ``done_error``, nothing read or written
  count above 2^ADDR_W            done with ``done_error``, nothing read or written
  count 0                         done, no error, nothing read or written
  otherwise                       ``count`` words read, ``count`` bytes written
  ==============================  ================================================

* ``done_valid`` pulses once per accepted job, in acceptance order. It is
  sampled high at the edge after the last write grant, or, for a job with no
  transfer, at the second edge after its activation. ``done_illegal`` is high if any byte of the job was
  written with ``wr_illegal``.

Flow control and ordering
=========================

* One job in the datapath at a time, words in address order, one read
  outstanding, bytes written in the same order to incrementing addresses.
* Every stage hands over by valid/ready; a transfer happens at an edge where
  both are high.
* ``fc_fetch`` raises a request only when no read is requested or outstanding
  and its word buffer is empty, so returned data always has a place, whether it
  comes in the grant cycle or later. Returned data goes
  straight to the engine when the engine can load it in that cycle (bypass),
  otherwise into the buffer. While the engine shifts word n, the fetch reads
  word n+1.
* ``fc_store`` takes a byte when its register is empty or being granted in the
  same cycle. Backpressure: no write grant holds the store register, which
  holds the engine's output register, which holds the engine (it neither stops
  nor loads), which holds the word buffer, which stops new reads.
* Nothing waits on an upstream stage, so no cycle of waits exists; progress
  needs only that the memory answers each granted read and that the sink
  eventually grants.

Reset
=====

``rst_n`` low clears every control flop and every output flop at once,
asynchronously. ``wp_reset_sync`` releases the internal reset two ``clk``
edges after ``rst_n`` rises. Data flops (shift register, word buffer word,
engine byte) are not reset; they are never read without their valid flag.

==========================  ==============================================================
reset arrives               effect
==========================  ==============================================================
block idle                  ``job_ready`` low in reset, high again after release
descriptor waiting          descriptor dropped, no done
read requested or           request drops; a later ``rd_valid`` finds nothing outstanding
outstanding                 and is ignored. The memory is reset with the block: an answer
                            to a read granted before the reset must not come after the
                            next read is granted, or it is taken as that read's data
engine loading / shifting   the word is discarded; no byte is written for it
byte in engine or store     ``wr_req`` drops; the byte is never written
job active                  job dropped, no done, ``busy`` low
==========================  ==============================================================

After release the block is idle with ``job_ready`` high; no state of the
dropped jobs survives. Tests start from random flop contents (Verilator) and
from X (Icarus).

Bad input and errors
====================

==================================  ==========================================================
case                                behaviour
==================================  ==========================================================
14->8, D14 or D15 set               the listed MSL 14 or 15 byte; ``wr_illegal``, ``done_illegal``
12->8, D15 set                      the byte of D14..D0; ``wr_illegal``, ``done_illegal``
12->8, word below 8                 byte 0, legal
mode 3, count above 2^ADDR_W        rejected: ``done_error``, no transfer
count 0                             done, no transfer, no error
reset during a word                 that word writes nothing; jobs dropped; idle after release
grant held off for any time         request, address and data hold; nothing lost
``rd_valid`` with no read granted   ignored; the port checker reports it
or outstanding
``job_valid`` fields changing       not defined; the port checker reports it
while not ready
==================================  ==========================================================

Targets
=======

=============================================  ===============================================
target (as the requirements state it)          how it is measured
=============================================  ===============================================
Exhaustive bit-true match on all inputs of     every 16-bit word in each mode through the
every mode                                     engine (``make test``: ``engine_exhaustive``)
                                               and through the top level (``top_exhaustive``),
                                               against the table reference model
At most 20 clocks per word with immediate      grant high every cycle, read data one cycle
grant                                          after the grant, jobs of worst-case words in
                                               each mode: done within 20 x N clocks of the
                                               acceptance edge, first byte posted within 20;
                                               ``make perf`` (also run by ``make test``:
                                               ``top_perf``) prints the figures per mode,
                                               and again with read latency 0
The block runs on IHP SG13G2 at a single       ``make pnr`` (release flow, not per-landing):
50 MHz clock                                   20 ns clock, 6 ns (30%) input and output delay
                                               for setup, 0 ns for hold, on every port but
                                               ``clk``; fails on negative setup or hold slack
                                               at the slow or fast corner, an unrouted net or
                                               a router DRC violation
=============================================  ===============================================

Design budget, to aim at (not a target): per word, load plus the mode's
longest step sequence, 14 clocks in 16->8; first byte posted at the 19th edge
after acceptance; done sampled at the 20th.

Conventions
===========

* Signal prefixes by driving unit: ``jc_`` job control, ``fe_`` fetch,
  ``en_`` engine, ``sc_`` state counter, ``st_`` store, ``rs_`` reset sync.
  Top-level ports keep their port names (``job_``, ``done_``, ``rd_``,
  ``wr_``). A net keeps one name across the hierarchy.
* Stage suffixes: ``_q`` flop output, ``_d`` its next value, ``_n`` active low.
* File header: one to five comment lines, file name and purpose first.
* Reset: one asynchronous active-low reset, ``always @(posedge clk or negedge
  rst_n)``; control and output flops reset, data flops not.
* Constants come from ``fc_defs.vh``, included inside each module body.
* Checkers are SystemVerilog modules in ``tests/compressor/`` attached with
  ``bind`` from a bind file; only Verilator builds compile them.

Unit interfaces
===============

``fc_state_counter``: ``clk``, ``rst_n``; in ``en_cnt_load``, ``en_cnt_mode[1:0]``
(mode at load), ``en_cnt_step``; out ``sc_state[4:0]``, ``sc_terminal``,
``sc_last_step`` (the state is not terminal and its next state is; it does
not depend on ``en_cnt_step``). Load wins over step.
Reset state ``00000`` with mode 14->8.

``fc_engine``: ``clk``, ``rst_n``; in ``fe_word_valid``, ``fe_word[15:0]``,
``jc_mode[1:0]``; out ``en_word_ready``; out ``en_byte_valid``, ``en_byte[7:0]``,
``en_illegal``; in ``st_byte_ready``.

``fc_fetch #(ADDR_W)``: ``clk``, ``rst_n``; in ``jc_rd_want``, ``jc_rd_addr``;
out ``fe_rd_issue`` (the request rises at this edge; job control advances its
address and count); read port; out ``fe_word_valid``, ``fe_word``; in
``en_word_ready``.

``fc_store #(ADDR_W)``: ``clk``, ``rst_n``; in ``en_byte_valid``, ``en_byte``,
``en_illegal``, ``jc_wr_addr``, ``jc_wr_last``; out ``st_byte_ready``,
``st_take`` (a byte is taken at this edge); write port; out ``st_done`` (a
write is posted at this edge), ``st_done_last``, ``st_done_illegal``.

``fc_job_ctrl #(ADDR_W)``: ``clk``, ``rst_n``; job and done ports and ``busy``;
out ``jc_rd_want``, ``jc_rd_addr``, ``jc_mode``, ``jc_wr_addr``, ``jc_wr_last``;
in ``fe_rd_issue``, ``st_take``, ``st_done``, ``st_done_last``,
``st_done_illegal``.

``wp_reset_sync``: in ``clk``, ``rst_n``; out ``rs_rst_n``.

Test plan
=========

Tests run on fixed seeds, in Verilator (with the bound checkers and
``--assert``) and in Icarus (checkers left out), unless the table says
otherwise. A cycle watchdog ends every test with a failure.

=======================  ======================================================================
test                     what it does
=======================  ======================================================================
``counter_sequences``    counter alone: each mode's sequence from its preset, step by step;
                         every notes' state-code row reached; terminal holds; load beats step
``engine_exhaustive``    engine alone: all 65,536 words in each mode against the reference
                         model, byte and flag; clocks per word for every input, maximum per
                         mode printed and checked against `Clocks per word`_
``engine_backpressure``  engine alone: random stretches of ``st_byte_ready`` low; byte held
                         stable while valid and not taken; nothing lost or repeated
``engine_reset``         engine alone: reset in load, in mid-shift, at the last step and with
                         a byte waiting; no byte for the discarded word, next word correct
``store_cycles``         store alone, cycle by cycle: take only into an empty or granted register
                         (back-to-back bytes on consecutive grants), payload held to its grant,
                         ``st_done*`` exactly with a posted write, reset mid-hold
``fetch_cycles``         fetch alone, cycle by cycle: request only with nothing requested or
                         outstanding and the buffer empty, held to its grant, bypass in the
                         arrival cycle, buffer under backpressure, an answer in the grant cycle
                         (latency 0) taken, a stray ``rd_valid`` ignored
``gls_reset``            every input known from time 0, reset held, released: every output 0 in
                         reset and known after it (Icarus from X; also on the netlist)
``top_exhaustive``       all words of each mode through the top level, random grant delays
``top_corners``          each octave boundary 2^k-1, 2^k, 2^k+1 in each mode; zero, all-ones;
                         each illegal 14->8 row; 12->8 MSL 0-2 and 15; then the whole list again
                         at read latency 0 (every read answered in its grant cycle), once under
                         random grant delays and once with grant every cycle
``top_jobs``             mode change between jobs, queued back-to-back jobs, rejected and
                         empty jobs between normal ones, address wrap, count 2^ADDR_W
``top_random``           random jobs under random grant delay and read latency (0 to a few
                         cycles, now and then hundreds), hold-offs of hundreds of cycles, stray
                         ``rd_valid``; held request and payload checked unchanged until grant
``top_reset``            asynchronous reset at random points of a word; that word writes
                         nothing, no done for dropped jobs, later jobs correct
``top_xinit``            ``top_random`` from random flop contents (Verilator only)
``top_perf``             grant every cycle, data one cycle after grant, worst-case words per
                         mode; first byte within 20 clocks, done within 20 x N; prints figures;
                         then the same with data in the grant cycle (read latency 0), same limits
=======================  ======================================================================

``top_jobs``, ``top_random`` and ``top_reset`` also run in Verilator with ``ADDR_W`` = 4,
where wrap and full-length jobs are frequent. ``make pnr`` runs ``top_corners``,
``top_jobs``, ``top_reset`` and ``gls_reset`` on the synthesized netlist in Icarus
(zero delay, flops from X).

Cover points
------------

====================================================  =====================================
cover point                                           test that hits it
====================================================  =====================================
each octave boundary, per mode                        ``top_corners``, ``engine_exhaustive``
zero and all-ones, per mode                           ``top_corners``
each illegal row (14->8 MSL 14, 15; 12->8 MSL 15)     ``top_corners``, ``engine_exhaustive``
every counter state of every mode                     ``counter_sequences``
mode change between jobs                              ``top_jobs``
reset in each engine phase (load, shift, last step,   ``engine_reset``, ``top_reset``
byte waiting)
read grant delay of 0, 1 and many cycles              ``top_random``
read latency of 0, 1 and many cycles                  ``top_random``, ``top_corners`` (0)
write grant delay of 0, 1 and many cycles             ``top_random``
backpressure on the read port and the write port      ``top_random``, ``engine_backpressure``
rejected job (mode 3, count above 2^ADDR_W)           ``top_jobs``
empty job (count 0)                                   ``top_jobs``
address wrap, source and destination                  ``top_jobs``
stray ``rd_valid``                                    ``top_random``
====================================================  =====================================

Checkers
--------

================================  ============================================================
checker (bound)                   properties
================================  ============================================================
``fc_counter_checker``            counter only in its mode's sequence states; preset after
                                  load; each step to the next state of the sequence; steps
                                  per word at most the mode's maximum; terminal holds;
                                  ``sc_terminal`` and ``sc_last_step`` agree with the state
``fc_engine_checker``             output byte and flag stable while valid and not taken; no
                                  output without a loaded word; at most one word in the
                                  engine and one byte waiting; clocks per word within the
                                  mode's worst case; no load while shifting
``fc_fetch_checker``,             the fetch, store and job control properties that
``fc_store_checker``,             ``make formal`` proves, as concurrent SVA on each unit's
``fc_job_ctrl_checker``           ports, and as assertions what the proofs assume of the
                                  neighbouring units
``fc_port_checker``               job fields stable while valid and not ready (reported);
                                  read request and address stable until grant; at most one
                                  read outstanding; ``rd_valid`` only with a read granted or
                                  outstanding
                                  (reported, not assumed); write request and payload stable
                                  until grant; one done per accepted job; status low without
                                  done; no write without a word read in the job
================================  ============================================================
