Shared wrappers
===============

Every RAM, synchronizer, clock crossing, FIFO and saturating counter in
Gabardine-BF goes through the wrappers in ``rtl/common``. You instantiate a wrapper with the parameters and
ports below and never a macro or a synchronizer flop of your own. Each RAM
wrapper has a behavioural body, used by default, and a mapping onto the ASAP7
fakeram7 and fakeregfile macros, used when ``GBF_ASAP7_MACROS`` is defined.
Both give the same behaviour at the ports in every case that this document
defines. All resets are active low and asserted asynchronously, and address
widths are ``$clog2`` of the depth.

.. list-table:: Wrappers at a glance
   :header-rows: 1

   * - Wrapper
     - Use
     - Read latency
   * - ``gbf_ram_1r1w``
     - RAM with one read and one write port
     - 1 clock
   * - ``gbf_ram_1p``
     - RAM with one shared port
     - 1 clock
   * - ``gbf_ram_win``
     - window bank of one channel, 24-bit words
     - 2 clocks
   * - ``gbf_tbl_ram``
     - table RAM with SECDED, correction and write-back
     - 2 clocks
   * - ``gbf_secded_enc``, ``gbf_secded_dec``
     - SECDED encoder and decoder
     - combinational
   * - ``gbf_sync2``
     - two-flop synchronizer for levels and Gray codes
     - 2 clocks
   * - ``gbf_rst_sync``
     - reset synchronizer
     - release on the second clock
   * - ``gbf_rst_cross``
     - reset synchronizer for a reset of the other clock domain
     - assertion at once from ``arst_n`` or on the second clock from
       ``srst_n``, release on the second clock
   * - ``gbf_afifo``
     - asynchronous FIFO, show-ahead
     - see below
   * - ``gbf_fifo``
     - synchronous FIFO, show-ahead
     - combinational from the head
   * - ``gbf_sat_count``
     - counter that adds a step and holds at its maximum
     - 1 clock

SECDED code
-----------

The code is an extended Hamming code. For ``DATA_W`` data bits it uses the
smallest ``r`` with ``2^r >= DATA_W + r + 1`` and adds an overall parity bit,
which gives ``CHK_W = r + 1``. ``gbf_secded_chk_w(DATA_W)`` in ``gbf_secded.vh``
returns ``CHK_W``. Include the file inside your module body to size ports.

.. list-table:: Code sizes
   :header-rows: 1

   * - ``DATA_W``
     - ``r``
     - ``CHK_W``
     - Code word
   * - 16
     - 5
     - 6
     - 22 bits
   * - 18
     - 5
     - 6
     - 24 bits
   * - 137
     - 8
     - 9
     - 146 bits

Number the Hamming positions from 1 to ``DATA_W + r``. The positions that are
powers of two (1, 2, 4 and so on) belong to the check bits, and the others
hold the data bits in increasing order, so data bit 0 sits at position 3,
bit 1 at 5, bit 2 at 6, bit 3 at 7 and bit 4 at 9. ``gbf_secded_pos(j)``
returns the position of data bit ``j``. The code word is laid out as follows.

.. list-table:: Code word layout
   :header-rows: 1

   * - Bits
     - Content
   * - ``code[DATA_W-1:0]``
     - the data bits, unchanged
   * - ``code[DATA_W+i]``, ``i < r``
     - check bit ``i``, the XOR of the data bits whose position has bit ``i`` set
   * - ``code[DATA_W+r]``
     - overall parity, the XOR of all other code bits

A word without errors therefore has even parity, and you can take the data
bits straight from the low end of the word when no error is possible.

The decoder recomputes each check bit from the received data bits and XORs
it with the received check bit. These ``r`` bits form the syndrome ``s``, with
check bit ``i`` as bit ``i``. The parity error ``e`` is the XOR of all received
bits. The decoder then acts as in the table below. ``data`` passes the received
data bits unchanged in every row except the one that corrects a data bit.

.. list-table:: Decoding rules
   :header-rows: 1

   * - ``e``
     - ``s``
     - Result
     - ``sbe``
     - ``dbe``
   * - 0
     - 0
     - no error
     - 0
     - 0
   * - 1
     - 0
     - overall parity bit in error
     - 1
     - 0
   * - 1
     - a power of two
     - check bit ``log2(s)`` in error
     - 1
     - 0
   * - 1
     - position of data bit ``j``
     - data bit ``j`` inverted in ``data``
     - 1
     - 0
   * - 1
     - above ``DATA_W + r``
     - uncorrectable
     - 0
     - 1
   * - 0
     - not 0
     - double error, not corrected
     - 0
     - 1

``gbf_secded_enc`` has the input ``data[DATA_W-1:0]`` and the output
``code[DATA_W+CHK_W-1:0]``. ``gbf_secded_dec`` has the input ``code`` and the
outputs ``data``, ``sbe`` and ``dbe``. Both are combinational, and the caller
registers their outputs.

RAMs
----

gbf_ram_1r1w
~~~~~~~~~~~~

Parameters ``WIDTH`` (24) and ``DEPTH`` (512).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``
     - in
     - clock
   * - ``wr_en``, ``wr_addr``, ``wr_data[WIDTH-1:0]``
     - in
     - write request
   * - ``rd_en``, ``rd_addr``
     - in
     - read request
   * - ``rd_data[WIDTH-1:0]``
     - out
     - read data

A write with ``wr_en`` high stores ``wr_data`` at ``wr_addr`` on the clock
edge. A read with ``rd_en`` high on edge ``k`` shows the word on ``rd_data``
from edge ``k`` until the edge of the next read. ``rd_data`` holds while ``rd_en``
is low. When a read and a write meet on one address in one clock, the
behavioural model returns the old word. The macro mapping leaves that case
undefined, and your design must not depend on it. There is no reset, and
a word that was never written reads as an undefined value.

gbf_ram_1p
~~~~~~~~~~

Parameters ``WIDTH`` (32) and ``DEPTH`` (256). The ports are ``clk``, ``en``,
``we``, ``addr``, ``wr_data[WIDTH-1:0]`` and ``rd_data[WIDTH-1:0]``. A clock
with ``en`` and ``we`` high writes. A clock with ``en`` high and ``we`` low
reads, and the word appears on ``rd_data`` after that edge. ``rd_data`` keeps
the last word read through idle clocks and through writes, in both the
behavioural model and the macro mapping.

gbf_ram_win
~~~~~~~~~~~

Parameter ``DEPTH``, which must be 256, 512 or 1024 for the macro mapping.
The words are 24 bits, 18 data bits and 6 check bits that the caller has
already encoded.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - clock and reset
   * - ``wr_en``, ``wr_addr``, ``wr_data[23:0]``
     - in
     - write request
   * - ``rd_en``, ``rd_addr``
     - in
     - read request
   * - ``rd_data[23:0]``
     - out
     - read data, two clocks after ``rd_en``

A write with ``wr_en`` high stores ``wr_data`` at ``wr_addr`` on the clock
edge, in any order of addresses. The bank stores two words per row, the word
at an even address in bits 23:0 and the word at the following odd address in
bits 47:24, and each write changes only its own half of the row through the
macro's write mask. A word is readable from the clock after its write.

A read with ``rd_en`` high on edge ``k`` shows the word on ``rd_data`` after
edge ``k + 2``, that is in the second clock after the read, and ``rd_data``
keeps it until the next read result. A read of either word of a row in the
same clock as a write to either word of that row is undefined. The window
never does it, and the checker reports it.

While ``rst_n`` is low reads give no result. A write while ``rst_n`` is low is
still stored, because the array has no reset, so hold writes off during
reset. ``rd_data`` and the stored rows are not reset.

gbf_tbl_ram
~~~~~~~~~~~

Parameters ``DATA_W`` (16) and ``DEPTH`` (512). The table RAM stores each word
with its SECDED check bits in a ``gbf_ram_1p``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - clock and reset
   * - ``ld_en``, ``ld_addr``, ``ld_data[DATA_W-1:0]``
     - in
     - host load, encoded on the way in
   * - ``rd_en``, ``rd_addr``
     - in
     - engine read
   * - ``rd_valid``
     - out
     - one-clock pulse two clocks after ``rd_en``
   * - ``rd_data[DATA_W-1:0]``
     - out
     - decoded data, corrected on a single-bit error
   * - ``rd_sbe``, ``rd_dbe``
     - out
     - single-bit error corrected, double-bit error found
   * - ``wb_done``
     - out
     - one-clock pulse after a corrected word was written back

A read in clock ``t`` uses the RAM in clock ``t`` and the decoder in clock
``t + 1``. In clock ``t + 2`` ``rd_valid`` is high and ``rd_data``, ``rd_sbe``
and ``rd_dbe`` carry the result. These three keep their values until the next
result. On a double-bit error ``rd_data`` carries the stored data bits
unchanged.

On a single-bit error the corrected data and its address are captured at the
end of clock ``t + 1``, unless a write-back is already pending or ``ld_en`` is
high in clock ``t + 1`` with ``ld_addr`` equal to the read address. The
pending word is encoded again and written in the first clock ``c`` from
``t + 2`` on in which ``ld_en`` is low and either ``rd_en`` is low or
``rd_addr`` is the pending address, and ``wb_done`` is high in clock ``c + 1``.
A read of the pending address in clock ``c`` returns the corrected word in
clock ``c + 2`` with ``rd_sbe`` and ``rd_dbe`` low, so a copy that is read in
every clock still writes back at the next read of the word. Only one write-back is pending at a time. A second single-bit error
found meanwhile is corrected in ``rd_data`` but stays in the array, and the
next read of that word finds it again. A load to the pending address cancels
the write-back, because the loaded word is newer. Double-bit
errors are never written back.

A load and a read in the same clock do not meet in the block, because loads
are refused while the engine runs. If they do, the load is written and the
read is not performed. ``rd_valid`` still comes in clock ``t + 2``, and
``rd_data``, ``rd_sbe`` and ``rd_dbe`` keep the result of the previous read.

A reset clears a pending write-back, ``rd_valid``, ``rd_sbe``, ``rd_dbe`` and
``wb_done``. A cleared write-back leaves the error in the array, where the
next read corrects it again. ``rd_data`` and the array are not reset. A read
while ``rst_n`` is low gives no result, and a load while ``rst_n`` is low is
still written, because the array has no reset. Hold both off during reset.

Clock crossings
---------------

gbf_sync2, gbf_rst_sync and gbf_rst_cross
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gbf_sync2`` has parameters ``WIDTH`` (1) and ``RESET_VALUE`` (0) and ports
``clk``, ``rst_n``, ``d`` and ``q``. ``q`` shows the value of ``d`` sampled
two edges earlier, and both flops reset to ``RESET_VALUE``. Use it only for
levels and for Gray codes, where at most one bit changes at a time.

``gbf_rst_sync`` has ports ``clk``, ``arst_n`` and ``rst_n``. ``rst_n`` goes
low as soon as ``arst_n`` goes low and goes high on the second rising edge of
``clk`` after ``arst_n`` goes high.

``gbf_rst_cross`` has ports ``clk``, ``arst_n``, ``srst_n`` and ``rst_n``.
``rst_n`` goes low as soon as ``arst_n`` goes low, and on the second rising
edge of ``clk`` after ``srst_n`` goes low. It goes high on the second edge
after both are high. Connect the reset of your own domain to ``arst_n``, or
tie it to 1, and a reset of the other domain to ``srst_n``. Every flop that
the result clears then sees the other domain's reset on an edge of its own
clock, so its outputs never change between edges. Use it wherever a reset
of one domain clears flops whose outputs are sampled in the other domain,
or by flops of the same domain that the reset does not clear. The reset
structure check of ``make elab`` fails when a reset input of the other
domain reaches an ``arst_n`` without passing through ``srst_n``.

The assertion through ``srst_n`` needs the clock. A reset pulse on
``srst_n`` shorter than one period of ``clk`` can be missed, and while
``clk`` is stopped the other domain's reset does not reach the flops. A flop
of ``gbf_rst_cross`` with ``arst_n`` tied to 1 holds its start value until
the first edges of ``clk``.

gbf_afifo
~~~~~~~~~

Parameters ``WIDTH`` (8) and ``ADDR_W`` (4), for a depth of ``2^ADDR_W``
words.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``wr_clk``, ``wr_rst_n``
     - in
     - write clock and reset
   * - ``wr_en``, ``wr_data[WIDTH-1:0]``
     - in
     - write, taken on a ``wr_clk`` edge
   * - ``wr_full``
     - out
     - no write may be presented
   * - ``wr_level[ADDR_W:0]``
     - out
     - occupancy seen from the write side
   * - ``rd_clk``, ``rd_rst_n``
     - in
     - read clock and reset
   * - ``rd_en``
     - in
     - pop, taken on a ``rd_clk`` edge
   * - ``rd_data[WIDTH-1:0]``
     - out
     - oldest word, valid while ``rd_empty`` is low
   * - ``rd_empty``
     - out
     - no word to read
   * - ``rd_level[ADDR_W:0]``
     - out
     - occupancy seen from the read side

The FIFO is show-ahead. ``rd_data`` holds the oldest word whenever
``rd_empty`` is low, and ``rd_en`` pops it. You must keep ``wr_en`` low while
``wr_full`` is high and ``rd_en`` low while ``rd_empty`` is high. The pointers
cross in Gray code through ``gbf_sync2``, and the storage is a flop array.

``wr_level`` counts the words written minus the reads that the write side has
seen, so it is never below the true occupancy. ``rd_level`` counts the writes
that the read side has seen minus the words read, so it is never above it.
``wr_full`` is high when ``wr_level`` equals the depth and ``rd_empty`` when
``rd_level`` is zero. In simulation a word written on a ``wr_clk`` edge clears
``rd_empty`` on the third ``rd_clk`` edge after it, and a pop frees its place
for the write side on the third ``wr_clk`` edge. In silicon a synchronizer can
take one more edge.

A reset of either side empties the whole FIFO, and each side sees the
other side's reset only on an edge of its own clock. ``rd_rst_n`` clears the
read side at once. ``wr_rst_n`` reaches the read side through a
``gbf_rst_cross`` on ``rd_clk``, so the read side enters reset on the second
or third ``rd_clk`` edge after ``wr_rst_n`` goes low. Until then it can still
read the words written before the reset, which are the oldest words and
correct. The write-side pointers enter reset from the read-side reset
through a ``gbf_rst_cross`` on ``wr_clk``, two or three ``wr_clk`` edges
after the read side. ``wr_rst_n`` closes the write port at once but leaves
the pointers to that path, so the write pointer never jumps while the read
side can see it. Words that the write side takes before it sees a read-side
reset are discarded with the rest.

.. list-table:: Ports during a reset
   :header-rows: 1

   * - Reset
     - ``wr_full``, ``wr_level``
     - ``rd_empty``, ``rd_level``
   * - ``wr_rst_n`` low
     - ``wr_full`` 1 at once, ``wr_level`` 0 from the second or third
       ``wr_clk`` edge after the read side enters reset
     - 1 and 0 from the second or third ``rd_clk`` edge
   * - ``rd_rst_n`` low
     - 1 and 0 from the second or third ``wr_clk`` edge, and undefined
       levels in the clock before it
     - 1 and 0 at once

The read side leaves reset only after it has seen the write side in reset,
on the second ``rd_clk`` edge after the later of the end of both port resets
and that sighting. The write side leaves reset on the second ``wr_clk`` edge
after the read side. The read side goes first so that no word is written
while its synchronizers still ignore the write pointer. When each reset has
been held for four clocks of both sides, the first write is taken at most
two ``rd_clk`` and three ``wr_clk`` periods after the reset ends. In silicon
each of the two synchronizers on that path can take one more edge. A word
written before a reset is never read after it.

Hold ``wr_rst_n`` low for at least two ``rd_clk`` periods. A shorter pulse
that the read side misses closes the write port briefly and leaves the
words and pointers as they were. A pulse of ``rd_rst_n`` of any length is
seen, because the read side stays in reset until the write side has
followed it.

If ``wr_clk`` is stopped while a reset of either side is asserted, the read
side enters reset and stays there, with ``rd_empty`` at 1, until ``wr_clk``
runs again and the write side has entered reset, even when both port resets
have ended. A reset with ``rd_clk`` stopped behaves the same way with the
sides exchanged, except that a ``wr_rst_n`` pulse that ends before
``rd_clk`` runs again reaches neither side's pointers. The write port is
closed during the pulse, and the words held before it stay in the FIFO, in
order, and are read once ``rd_clk`` runs.

FIFOs and counters
------------------

gbf_fifo
~~~~~~~~

Parameters ``WIDTH`` (8) and ``ADDR_W`` (4), for a depth of ``2^ADDR_W``
words.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - clock and reset
   * - ``clear``
     - in
     - empties the FIFO on the clock edge
   * - ``wr_en``, ``wr_data[WIDTH-1:0]``
     - in
     - write, taken on the clock edge
   * - ``rd_en``
     - in
     - pop, taken on the clock edge
   * - ``rd_data[WIDTH-1:0]``
     - out
     - oldest word, valid while ``level`` is not zero
   * - ``level[ADDR_W:0]``
     - out
     - number of words held

The FIFO is show-ahead, and a word written on one edge can be read from the
next. A write and a pop in the same clock leave ``level`` unchanged. The
wrapper does not refuse a write when full or a pop when empty, so the writer
must keep its own count of the room, as the live view does with its reserved
entries, and the reader must pop only while ``level`` is not zero. The storage
is a flop array without reset. A reset or a clock with ``clear`` high empties
the FIFO, and a write or a pop in that clock is dropped. The live view output
FIFO, the verified-slot queue of each link port, the queue of computed focal
points in gbf_txd, the write and W order queues of the compounding engine and
the sequencer's queue of engine records use it. The memory writer's input
FIFO of ``GBF_CMP_FIFO_DEPTH`` entries is too large for flops, so it keeps its
own pointers around a ``gbf_ram_1r1w``, which maps onto macros.

gbf_sat_count
~~~~~~~~~~~~~

Parameters ``WIDTH`` (32) and ``STEP_W`` (1), with ``STEP_W`` below
``WIDTH``. The ports are ``clk``, ``rst_n``, ``clear``, ``step[STEP_W-1:0]``
and ``count[WIDTH-1:0]``. Every clock adds ``step`` to ``count``, and a sum
above ``2^WIDTH - 1`` leaves ``count`` at ``2^WIDTH - 1``. A clock with
``clear`` high loads ``step`` instead, so an event in the clock of a clear is
still counted. Tie ``clear`` low for a counter that only a reset clears. The
loss counters of the link, health, register and sequencer units, the
statistics and merged-record count of the delay-and-sum unit and the
dropped-volume count of the live view use it.

Macro mapping
-------------

With ``GBF_ASAP7_MACROS`` defined, a RAM of at most 4,096 bits stays in flops
and a larger one maps onto macros. ``gbf_ram_1p`` uses the fakeram7 shapes
64x21, 64x25, 64x28, 64x256, 128x64, 256x32, 256x34, 256x256 and 2048x39
(depth x width). ``gbf_ram_1r1w`` uses the fakeregfile shapes 32x46, 64x64 and
128x64. The wrapper picks the shape whose tiling takes the least area, counted
as the number of macros times the LEF outline grown by the 2 um placement
halo on each side, and the fewer macros on a tie. It tiles the shape across
the width, with the unused bits written as zero, and down the depth, with the
upper address bits selecting the macro row. ``gbf_ram_win`` always uses
``DEPTH / 256`` fakeregfile_128x64 macros, with row ``r`` of the bank in macro
``r / 128`` and bits 63:48 never written.

The macro outputs are defined only in the clock after an enabled read. The
one-clock wrappers therefore keep the last word read in a register and show
it in every other clock, and the two-clock wrappers register the macro output
only after a read. The fakeregfile macros also have a per-bit write mask
(``wmask_in``). ``gbf_ram_1r1w`` ties it high and writes whole rows, and
``gbf_ram_win`` sets it over the half row of the word it writes.

The simulation models in ``rtl/common/macros`` have the pin names of the LEF
files. Synthesis sees the macros as black boxes. The Liberty files do not give
the polarity of the enables and the mask, so the models take them as active
high. Wherever the output is undefined (after a write or an idle clock on a
fakeram7, after an idle clock or a read of the row being written on a
fakeregfile) the models drive random data. A wrapper that uses a stale output
then fails its tests.

Checkers
--------

Each file in ``dv/checkers`` holds a checker and the ``bind`` that attaches it
to every instance of its wrapper. You attach a checker by adding its file to
your file list.

.. list-table::
   :header-rows: 1

   * - File
     - Properties
   * - ``gbf_ram_1r1w_checker.sv``, ``gbf_ram_1p_checker.sv``
     - addresses below ``DEPTH``
   * - ``gbf_ram_win_checker.sv``
     - no read of the row being written, cover of an even word read before
       its odd partner is written
   * - ``gbf_tbl_ram_checker.sv``
     - ``rd_valid`` exactly two clocks after ``rd_en``, ``rd_sbe`` and
       ``rd_dbe`` never together, write-back only in an idle clock or a read of
       its word, and taken
       in the first one, cancel on a load to the pending address
   * - ``gbf_secded_dec_checker.sv``
     - ``sbe`` and ``dbe`` never together, ``data`` unchanged when neither is
       set
   * - ``gbf_rst_sync_checker.sv``
     - output low from the clock after the input goes low, release only after
       two clocks with the input high
   * - ``gbf_rst_cross_checker.sv``
     - output low at once when ``arst_n`` falls and on the next edge, low two
       edges after ``srst_n`` is sampled low, high two edges after it is
       sampled high while ``arst_n`` stays high
   * - ``gbf_afifo_checker.sv``
     - no write while full, no read while empty, each Gray pointer changes by
       at most one bit per clock of its own domain, levels at most the depth,
       ``wr_full`` and ``rd_empty`` high from the clock after the own reset
       goes low and within three clocks of their own after the other reset
       goes low, write side released only while the read side is out of
       reset
   * - ``gbf_fifo_checker.sv``
     - no write while full, no read while empty, ``level`` at most the depth,
       changed by the writes minus the reads of the clock before, and zero
       after a clear

The Gray pointer property is checked on the pointer that leaves each side,
in its own clock. A synchronized pointer can move by several steps in one
clock of the slower side, which is correct, and is not checked there.

Tests
-----

Each wrapper has a testbench in ``dv/unit/<name>`` with a file list
``files.f``. Every testbench checks against a model written in the testbench,
takes ``+seed`` and ``+test``, and ends with ``PASS <test>`` or
``FAIL <test>: <reason>``. The RAM tests also run with
``+define+GBF_ASAP7_MACROS`` to cover the macro mapping and the models.

.. list-table::
   :header-rows: 1

   * - Test
     - Top
     - What it checks
   * - ``ram_1r1w``, ``ram_1r1w_macro``
     - ``tb_ram_1r1w``
     - random traffic with same-address collisions on 64x128 (one macro),
       24x512 (tiled), 100x300 (uneven depth) and 16x64 (flops)
   * - ``ram_1p``, ``ram_1p_macro``
     - ``tb_ram_1p``
     - random traffic around moving hot spots on 32x256 (one macro), 22x1024
       (tiled), 40x600 (uneven depth) and 16x64 (flops)
   * - ``ram_win``, ``ram_win_macro``
     - ``tb_ram_win``
     - in-order writes with gaps, skipped partners and skipped slots, writes
       in random order, reads of an even word before its odd partner, a reset
       with a write during it and an access in the first clock after it, at
       depths 256, 512 and 1024
   * - ``secded``
     - ``tb_secded``
     - encoding, every single-bit error and every double-bit error for 16 and
       18 data bits, every single-bit error and 9,600 double-bit errors for
       137 data bits
   * - ``tbl_ram``
     - ``tb_tbl_ram``
     - correction and write-back in an idle clock, write-back held off by a
       port busy with other words, write-back at the next read of the word,
       cancel on load, one pending write-back, double-bit report, load and
       read in one clock, reset with a write-back pending, and
       random traffic with injected errors, for 16 x 512 and 18 x 100
   * - ``sync2``
     - ``tb_sync2``
     - two-clock delay and reset values for 1, 5 and 40 bits
   * - ``rst_sync``
     - ``tb_rst_sync``
     - immediate assertion, release on the second edge, short pulses and
       assertion during a release
   * - ``rst_cross``
     - ``tb_rst_cross``
     - both resets changed between edges and on edges against a model of
       the two flops, with ``arst_n`` used and tied to 1, and ``srst_n``
       pulses of one clock or less
   * - ``afifo``
     - ``tb_afifo``
     - order and completeness at 340/320, 340/100 and 100/340 MHz with random
       backpressure, a reset of each side alone in mid-traffic at a time
       unrelated to either clock, a reset of each side with ``wr_clk``
       stopped, an access in the first clock after each reset, the level
       bounds, and flags, levels and the head word that change only on an
       edge of their own clock or at once on their own reset, for 8 x 16 and
       16 x 4 words
   * - ``fifo``
     - ``tb_fifo``
     - order, level and head against a queue model for 12 x 8 words, with
       fill, drain and mixed traffic, clears, resets between clock edges and
       clocks at full depth
   * - ``sat_count``
     - ``tb_sat_count``
     - counts against a model for 8 bits with steps up to 7 and a clear, and
       12 bits with a step of one, held at the top, with a reset between
       clock edges

Errors are injected in ``tbl_ram`` by writing the behavioural array through
its hierarchical path, so that test runs without the macro mapping only.
