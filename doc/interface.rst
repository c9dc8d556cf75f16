Gabardine-BF interface specification
====================================

Gabardine-BF forms volumes from the echoes of a matrix probe. You feed it
14-bit samples on link ports, load its tables and registers over AXI4-Lite,
give it a transmit trigger for each event, and it writes log-compressed
volumes into your memory over an AXI4 master. This document gives everything
that is seen at the ports and registers, and the arithmetic of the datapath
exactly enough to build a bit-accurate model of it.

Build parameters
----------------

The build parameters are Verilog macros, set at compile time. They are never
registers.

.. list-table::
   :header-rows: 1

   * - Macro
     - Default
     - Allowed values
     - Meaning
   * - ``GBF_ARRAY_ROWS``
     - 32
     - 1, 8, 16, 32
     - Element rows (elevation, y)
   * - ``GBF_ARRAY_COLS``
     - 32
     - 64 (with one row), 8, 16, 32
     - Element columns (azimuth, x)
   * - ``GBF_WIN_DEPTH``
     - 512
     - 256, 512, 1024
     - Window depth D in samples per channel

The channel count is ``N_CH = ROWS x COLS`` and must be a multiple of 64. A
link port carries 64 channels, so there are ``P = N_CH / 64`` ports. The
shipped builds are 32x32 (1024 channels, 16 ports) and 1x64 (64 channels, one
port). Tests also use 8x8, 8x16 and 16x16.

Element ``e`` (0 to N_CH - 1) sits in row ``j = e div COLS`` and column
``i = e mod COLS``. Its position in pitch units is ``x = (2i - (COLS - 1)) / 2``
and ``y = (2j - (ROWS - 1)) / 2``, so the array is centred on the origin and
``y = 0`` for a single row. Element ``e`` is channel ``e mod 64`` of port
``e div 64``.

Coordinates and units
---------------------

All distances are in samples, that is in units of ``c / fs`` (38.5 um at
1540 m/s and 40 MS/s). A line of sight with azimuth angle theta and elevation
angle phi has the direction ``u = (sin theta, cos theta sin phi, cos theta cos phi)``.
The focal point of nappe ``n`` on a line is ``S = r_n u``. The z axis points
into the body, and the array lies in the plane ``z = 0``.

A value written ``Qm.f`` is a two's complement (signed) or plain binary
(unsigned) integer scaled by ``2^-f``. Rounding of a signed value ``v`` by
``k`` bits is ``(v + 2^(k-1)) >> k`` with an arithmetic shift, which is round
half up. ``sat_n(v)`` clamps ``v`` to the signed n-bit range.

Ports
-----

All ports except the link ports are in the core clock domain ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 320 MHz
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asynchronous assertion
   * - ``lnk_clk``
     - in
     - 1
     - Link clock, 340 MHz nominal and at most 680 MHz, shared by all ports
   * - ``lnk_rst_n``
     - in
     - 1
     - Link reset, active low, asynchronous assertion
   * - ``lnk_valid``
     - in
     - P
     - Word valid, one bit per port (``lnk_clk``)
   * - ``lnk_ctrl``
     - in
     - P
     - Control word flag, one bit per port (``lnk_clk``)
   * - ``lnk_data``
     - in
     - 112 x P
     - Link words, port ``p`` in bits ``112p + 111`` to ``112p`` (``lnk_clk``)
   * - ``txr_valid``, ``txr_ready``
     - out, in
     - 1, 1
     - Transmit request handshake
   * - ``txr_event_id``
     - out
     - 8
     - Event ID of the requested transmit
   * - ``txr_origin``
     - out
     - 6
     - Origin index of the requested transmit
   * - ``tx_trigger``
     - in
     - 1
     - Transmit trigger, a one-clock pulse at time zero of the event
   * - ``s_axil_*``
     - slave
     - 12-bit address, 32-bit data
     - AXI4-Lite register port (AW, W, B, AR and R channels, with ``awprot``,
       ``arprot`` and ``wstrb``)
   * - ``m_axi_*``
     - master
     - 4-bit ID, 32-bit address, 128-bit data
     - AXI4 memory port (AW, W, B, AR, R, INCR bursts of 16 beats)
   * - ``m_axis_tdata``
     - out
     - 8
     - Scan-converted pixel
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1, 1
     - Stream handshake
   * - ``m_axis_tlast``, ``m_axis_tuser``, ``m_axis_tid``
     - out
     - 1, 1, 1
     - End of row, first pixel of a plane, plane (0 azimuth, 1 elevation)
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

The AXI4 master uses ``awsize = arsize = 4`` (16 bytes), ``awburst = arburst =
INCR``, ``awlen = arlen = 15`` and full write strobes. Every burst covers one
aligned 256-byte block.

Every read carries ``arid`` 0, and the memory must return the reads in order
with the beats of each burst together, as AXI requires for one ID. ``rid`` is
not decoded. Every write carries as ``awid`` the index of its in-flight table
entry (0 to 15), and B responses of different IDs can come back in any order.

Link frames
-----------

Each port carries frames. A frame is a header word (``lnk_ctrl`` set), 128
payload words and a trailer word (``lnk_ctrl`` set). A word is taken in every
``lnk_clk`` cycle with ``lnk_valid`` set. Frame ``j`` of an event carries the
sample indices ``16j`` to ``16j + 15`` of the port's 64 channels.

.. list-table:: Header word
   :header-rows: 1

   * - Bits
     - Field
     - Rule
   * - 111:108
     - type
     - 1
   * - 107:92
     - sequence
     - frame number ``j`` in the event, equal to index / 16
   * - 91:84
     - event ID
     - ID of the transmit request that caused the event
   * - 83:76
     - port
     - port number
   * - 75:60
     - first sample index
     - multiple of 16, below ``SAMPLES``
   * - 59:48
     - length
     - 128
   * - 47:0
     - reserved
     - zero

Payload word ``k`` (0 to 127) holds sample index ``first + k div 8`` of
channels ``8 (k mod 8)`` to ``8 (k mod 8) + 7``. Channel ``8 (k mod 8) + m``
is in bits ``14m + 13`` to ``14m`` as a 14-bit two's complement sample.

The trailer has type 2 in bits 111:108, zeros in bits 107:32 and the CRC in
bits 31:0. The CRC is CRC-32 (polynomial 0x04C11DB7, reflected input and
output, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF, the zlib ``crc32``)
over the header word and the 128 payload words, each word taken as 14 bytes
with bits 7:0 first.

A frame is malformed when a header field breaks its rule. It has the wrong
length when anything other than 128 payload words comes between its header
and its trailer, including a new header before the trailer. A control word of
another type is malformed. Outside a frame, it starts a frame that is
malformed, which closes at its trailer or at the next header. Inside a frame,
it takes the place of the trailer and closes the frame as malformed. Payload
words and trailers outside a frame are dropped and counted.

The payload words of each port cross to the core clock through a FIFO of 32
words, and ``LINK_FIFO_HWM`` gives its high-water mark. The FIFO fills when a
port delivers payload words faster than the core takes them for long enough,
for example in a burst on a link clock above its nominal rate, up to 680 MHz.
A payload word that arrives while the FIFO is full is dropped. A frame sent
with a good CRC that loses payload words this way has the wrong length. It is
erased with a wrong-length record and counted in ``LINK_ERASED``, like any
other frame of the wrong length. The overflow has no record or counter of its
own, and ``LINK_FIFO_HWM`` reads 32 after it. The frames that follow are
handled normally.

Frame handling
--------------

A port has an expected slot, which starts at 0 at the trigger. Payload words
are written into the window as they arrive, but only while the frame's first
sample index equals the expected slot times 16 and its event ID is the event's
own. Whether a frame is written is decided at its header and held to its
trailer. At the trailer:

.. list-table::
   :header-rows: 1

   * - Frame
     - Outcome
   * - good, written
     - the slot is verified and the expected slot advances by one
   * - CRC failure, malformed, wrong length
     - the expected slot is erased and the expected slot advances by one.
       When every slot of the event is already decided, the frame is dropped
       and counted, with no record
   * - good, index later than expected
     - every slot from the expected slot up to and including this frame's
       slot is erased, and the expected slot continues after it
   * - good, not written for any other reason (its slot was erased by its
       deadline while it arrived)
     - every slot up to and including this frame's is erased if not done
       yet, with a gap record from the first slot that it erases
   * - good, index earlier than expected, or another event ID
     - dropped and counted, no slot changes

Each frame ``j`` has a deadline of ``trigger + (j + 1) x 128 + SKEW`` core
clocks. When the deadline of the expected slot passes, that slot is erased and
the expected slot advances. Once a slot is erased, nothing more is written into
it in that event, and it is never verified. A slot is erased or verified
exactly once per event, in increasing order.

Each erasure and each dropped frame is counted per port, and each erasure
writes a fault record (CRC, malformed, length, gap or deadline) within 64
clocks of the trailer or deadline that revealed it. An erasure is counted when
it is decided, and a gap counts every slot that it erases. When every port
misses the deadline of frame 0, nothing of the event has arrived, and the
event fails with a ports-lost record. The deadline of frame 0 still erases
slot 0 of every port, with its count and deadline record, before the event
fails. A port, or every port, that stops later in the event has its remaining
slots erased by their deadlines, and the event completes.

The commit pointer is the smallest verified pointer over all ports, where a
port's verified pointer is 16 times the number of its slots that are verified
or erased. Indices below the commit pointer never change again in the event.

A port keeps handling the frames of an event after the event's last window
read, until the next trigger. Slot outcomes and payload words reach the window
only up to the last window read. After it, frames are verified, erased or
dropped by the rules above and counted, and deadlines keep erasing late slots,
but nothing more is written into the window. Every one of the event's
``SAMPLES / 16`` slots is therefore verified or erased and counted, also when
the deepest nappe ends before the event's last sample. The next transmit
request waits for the deadline of the last frame (see Operation), so every
slot of a completed event is decided before the next trigger. A slot that is
still undecided at a trigger stays undecided and is not counted. After the last
event of a run, read the link counters no earlier than
``8 SAMPLES + SKEW + 8`` clocks after its trigger, because its last frames can
arrive after the engine has stopped.

A frame that is open at the next trigger, or that carries the ID of an earlier
event, is dropped and counted. A frame open at a trigger stays open on its port
until its trailer, the next header or a control word of another type closes it,
and it is counted when it closes. This holds also for a malformed frame that a
lone control word opened after the last trailer of an event, so such a word
costs no frame of the next event. The link side and the core side meet in the
port FIFO, so a frame counts as open at a trigger when its first word reaches
the port at least 30 clocks before ``tx_trigger``. A frame that starts later
can be taken for a frame of the new event.

When an event fails or is aborted, its frame handling ends at once. Its
undecided slots are neither erased nor counted, no deadline record follows,
and its later frames are dropped and counted.

Weighting
---------

Every sample ``x`` (14-bit signed) of element ``e`` at sample index ``s`` is
weighted by the apodization ``a = APOD[e]`` (unsigned Q0.16) and the time gain
``g = TGC[s >> 4]`` (unsigned Q4.12)::

    t1 = (x * a + 2^11) >> 12
    w  = sat18((t1 * g + 2^11) >> 12)

so that ``a = 65535`` and ``g = 4096`` give about ``16 x``.

Window
------

The window keeps the last D weighted samples of each channel, at address
``s mod D`` of the channel's bank, with 6 SECDED check bits (doc/wrappers.rst
gives the code). Nappe ``n`` covers the indices ``lo(n)`` to
``hi(n) = lo(n) + SPAN - 1`` with::

    lo(n) = lo_0 + ((n * STEP) >> 4)

where ``lo_0`` comes from the event's origin. The oldest pending nappe is the
oldest nappe with a focal point whose window read has not happened yet. A
write of index ``s``, and the erasure of a slot that contains ``s``, is allowed
only while ``s < lo(oldest pending nappe) + D``. A write that breaks this is an
overrun. The sample is not written, the event fails and an overrun record is
written.

The erasure map has one bit per port per slot, indexed by the slot modulo
``2D / 16``. The bit is set when the slot is erased and cleared when the first
word of a frame is written into that slot. The extra index bit keeps the bit
of a new frame apart from the bit of the samples that it replaces.

Focal point order and issue
---------------------------

An event forms ``N x L`` focal points, nappe by nappe from ``n = 0`` and line
by line within a nappe. A focal point of nappe ``n`` may issue when the commit
pointer is above ``hi(n)`` or equals ``SAMPLES``, when the reference row of
nappe ``n`` is loaded, and when the memory writer's input buffer has room for
``4 L + 64`` voxels. At most one focal point issues per clock. A budgeted
cycle is a cycle in which the next focal point's nappe is committed. A busy
cycle is a budgeted cycle in which a focal point issues. Both are counted per
event (``BUSY_CYCLES``, ``BUDGET_CYCLES``).

Line ``l`` of an event (0 to L - 1) is the line at azimuth index
``az0 + l mod W`` and elevation index ``el0 + l div W`` of the event's line
group (``W`` and ``H`` from the line group table, ``L = W H``).

Transmit delay
--------------

For origin ``o`` (``ox``, ``oy``, ``oz``, start offset ``st``, all signed
Q13.4), azimuth entry ``(cos theta, sin theta)`` and elevation entry
``(cos phi, sin phi)`` (signed Q1.14)::

    ux = sin theta
    uy = (cos theta * sin phi + 2^13) >> 14
    uz = (cos theta * cos phi + 2^13) >> 14
    r  = R0 + n * DR                                   (Q12.4)
    ou = (ox * ux + oy * uy + oz * uz + 2^13) >> 14    (Q.4)
    d2 = r * r - 2 * r * ou + (ox^2 + oy^2 + oz^2)     (Q.8)
    os = isqrt(max(d2, 0))                             (Q.4, floor)
    tx = os - st                                       (Q.4)

Receive delay
-------------

The steering terms of a line are::

    kt = (PITCH * sin theta + 2^14) >> 15              (Q4.11)
    kp = (PITCH * uy + 2^14) >> 15                     (Q4.11)

For element column ``i`` and row ``j`` let ``cx = 2i - (COLS - 1)`` and
``cy = 2j - (ROWS - 1)``. Then::

    A[i] = tx - 16 lo(n) - ((cx * kt + 2^7) >> 8)      (Q.4)
    B[j] = -((cy * kp + 2^7) >> 8)                     (Q.4)
    rel  = (REF[n][q] + A[i] + B[j] + 8) >> 4          (samples)
    idx  = lo(n) + rel

where ``q = qj QCOLS + qi`` is the element's quadrant index, with
``qi = i - COLS/2`` for ``i >= COLS/2`` and ``COLS/2 - 1 - i`` otherwise
(likewise ``qj``, and ``qj = 0`` for a single row), ``QCOLS = COLS/2``.

The element is out of window when ``rel < 0``, ``rel >= SPAN`` or
``idx >= SAMPLES``. Otherwise its sample is read from address ``idx mod D``.

Aperture
--------

With ``F = FNUM`` (Q4.4) and ``F > 0``, the half aperture of nappe ``n`` is::

    G = (2^20 + F) div (2F)         (a constant ROM over F)
    w = (r * G + 2^15) >> 16        (Q.4)

and an element with quadrant position ``(qi, qj)`` is inside the aperture when
``m * PITCH^2 <= w^2 * 2^18`` with ``m = (2qi + 1)^2 + cy'^2``, where
``cy' = 2qj + 1`` for an array with more than one row and 0 for a single row.
``FNUM = 0`` turns the aperture off.

Delay-and-sum
-------------

An element is included when it is in window, inside the aperture, not masked
by ``CHMASK``, not masked by the health mask, its slot is not erased, and its
window word has no uncorrectable error. A single-bit error is corrected and the
sample is used. For the included set::

    S     = sum of w                         (28-bit signed, exact)
    W_inc = sum of APOD[e]                   (26-bit unsigned)
    W_tot = sum of APOD[e] over all elements
    N_inc = number of included elements

The beamformed value ``b`` is:

* 0 with the empty flag set when ``W_inc = 0``;
* ``S`` when ``W_inc = W_tot``;
* otherwise ``b = sat28((S * g + 2^11) >> 12)``, where the unsigned gain
  ``g`` (12 fraction bits) is ``W_tot / W_inc`` from one Newton-Raphson step
  on the reciprocal ROM::

    e    = floor(log2 W_inc)
    M    = W_inc >> (e - 15) for e >= 15, W_inc << (15 - e) otherwise
    RECIP[m] = (2^20 + m) div (2 m)            for m = 512 .. 1023
    r0   = RECIP[M >> 6]
    u    = M * r0 - 2^25                        (signed, -2^17 <= u < 2^17)
    r1   = 64 r0 + ((2^18 - r0 * u) >> 19)      (2^15 <= r1 <= 2^16)
    t    = W_tot * r1
    g    = min((t + 2^(e + 3)) >> (e + 4), 2^24 - 1)

  Every ``>>`` here is an arithmetic shift that rounds toward minus
  infinity. ``M`` is the 16-bit mantissa of ``W_inc`` (``2^15 <= M < 2^16``)
  and ``r1`` is ``2^31 / M`` within a relative error of ``2^-15``.

The gain is restored by weight rather than by element count, so an echo of
equal amplitude on every element gives the same ``b`` whatever the aperture,
the mask or the erasures.

The first double-bit error of each bank in an event is recorded, in a record
of its own or merged into another as Fault records describes, and every
corrected and uncorrectable error is counted (``WIN_SBE_COUNT``,
``WIN_DBE_COUNT``).

Envelope and log compression
----------------------------

For each line the beamformed values ``b[n]`` are scaled to the filter input::

    x[n] = sat18((b[n] + 2^(ENV_SHIFT-1)) >> ENV_SHIFT)    (no rounding term when ENV_SHIFT = 0)

with ``x[n] = 0`` for ``n < 0`` and ``n >= N``. With the signed Q1.15 taps
``HI[k]`` and ``HQ[k]`` (``FIR_I``, ``FIR_Q``)::

    I  = sum over k = 0..7 of HI[k] * x[n + 4 - k]
    Q  = sum over k = 0..7 of HQ[k] * x[n + 4 - k]
    Is = sat20((I + 2^14) >> 15)
    Qs = sat20((Q + 2^14) >> 15)
    Pw = Is^2 + Qs^2

The log is taken from the leading one. For ``Pw = 0``, ``L2 = 0``. Otherwise
``e = floor(log2 Pw)``, ``f`` is the six bits below the leading one
(``(Pw >> (e - 6)) & 63`` for ``e >= 6`` and ``(Pw << (6 - e)) & 63``
otherwise), and ``L2 = 64 e + LOG2ROM[f]`` with
``LOG2ROM[f] = floor(64 log2(1 + (2f + 1) / 128) + 0.5)``. The voxel is::

    v = clamp((L2 * LOG_GAIN + LOG_OFFSET + 2^15) >> 16, 0, 255)

Voxel ``(n, l)`` leaves the unit when the value of nappe ``n + 4`` of line
``l`` arrives. At the end of an event four zero nappes are fed in, so every
focal point gives exactly one voxel, in the order ``[n][l]``.

Channel health
--------------

The health unit keeps statistics of the raw samples of every channel over a
window of ``2^K`` samples per event. After each completed event it checks
every channel of every port whose window was clean against the thresholds.
A channel that fails is set in the health mask, which excludes it from the
delay-and-sum exactly like ``CHMASK``, and a record is written for it.

The window covers the sample indices ``W0`` to ``W0 + 2^K - 1``, where
``W0 = HLTH_START`` with bits 3:0 taken as zero and ``K`` is
``HLTH_WINDOW`` bits 3:0 limited to the range 4 to 13 (0 to 3 act as 4, 14
and 15 act as 13). The window therefore holds whole slots, ``W0 / 16`` to
``W0 / 16 + 2^(K-4) - 1``. Only samples of verified frames count. The
samples of a frame are counted once the frame's slot is verified, so a frame
that fails its CRC, or is erased for any other reason, never reaches the
statistics.

Statistics
~~~~~~~~~~

For each channel, with ``x`` the raw 14-bit signed sample of a verified frame
in the window (before weighting) and ``t = x >> 6`` (an arithmetic shift, so
``t`` is the top 8 bits as a signed value from -128 to 127):

.. list-table::
   :header-rows: 1

   * - Statistic
     - Definition
     - Width
   * - ``S``
     - sum of ``x``
     - 27 bits, signed
   * - ``E``
     - sum of ``t * t``
     - 28 bits, unsigned
   * - ``C``
     - number of samples with ``x = 8191`` or ``x = -8192``
     - 14 bits
   * - ``Z``
     - bit ``b`` set when bit ``b`` of ``x`` is 0 in every sample (stuck at 0)
     - 14 bits
   * - ``O``
     - bit ``b`` set when bit ``b`` of ``x`` is 1 in every sample (stuck at 1)
     - 14 bits

None of the statistics can overflow within ``2^13`` samples.

Check
~~~~~

With ``M = HLTH_MEAN_MAX`` (unsigned Q14.4 samples), ``EL =
HLTH_ENERGY_MIN`` and ``EH = HLTH_ENERGY_MAX`` (unsigned Q15.4 of the mean of
``t * t``), ``SM = HLTH_SAT_MAX`` and ``SC = HLTH_STUCK_CHECK``, a channel
fails for each of the reasons below that holds. The thresholds are scaled by
``2^(K-4)`` so that no division is needed, and every comparison is on exact
integers.

.. list-table::
   :header-rows: 1

   * - Detail bit
     - Reason
     - Fails when
   * - 0
     - mean offset
     - ``|S| > M << (K - 4)``
   * - 1
     - energy too low
     - ``E < EL << (K - 4)``
   * - 2
     - energy too high
     - ``E > EH << (K - 4)``
   * - 3
     - saturation
     - ``C > SM``
   * - 4
     - stuck at 0
     - ``(Z & SC) != 0``
   * - 5
     - stuck at 1
     - ``(O & SC) != 0``

A channel exactly at a limit passes, and one past it fails. For example, with
``K = 8`` and ``M = 40`` (2.5 samples), ``|S| = 640`` passes and
``|S| = 641`` fails.

A port is clean in an event, and its 64 channels are checked, only when all
of the following hold:

* the event completed (a failed attempt is never checked);
* every slot of the window was verified before the event ended, so the
  window lies below ``SAMPLES`` and no slot in it was erased;
* fewer than 64 of the port's slots below the window were erased in the
  event.

The last rule exists because the unit holds the statistics of two frames of a
port while their verdicts wait, and a run of 64 erased slots can delay a
verdict by more than a frame. A port that is not clean is skipped, so a port
that is silent for one event never masks its channels. Note that an event
completes at the last window read of its deepest nappe, so a window slot above
``hi(N - 1)`` may not be verified before the end. Keep ``W0 + 2^K`` at or below
``16 floor((hi(N - 1) + 1) / 16)`` for every event you want checked.

Checking is on while ``HLTH_CTRL`` bit 0 is set, as sampled when the event
completes. The statistics are kept, and ``HLTH_STATUS`` reports clean ports,
whether checking is on or not.

Health mask
~~~~~~~~~~~

A channel that fails the check of event ``e`` is excluded from every focal
point of event ``e + 1`` and later. Its mask bit is set at the start of event
``e + 1``, or, when the check is still running then, during the first 96
clocks of event ``e + 1``, which is before its first focal point. The mask
never changes while the focal points of an event are formed. The check of an
event ends at most 96 clocks after the event completes.

A bit stays set until you clear it. Writing 1 to a bit of an ``HMASK`` word
clears that channel, and ``HLTH_CLEAR`` bit 0 clears the whole mask. Either
clear also drops a failure of that channel that waits for the next event. A
failure that is set in the clock of a clear stays set.

Each failing channel writes one record of type 0x50 from unit 7, with the
element number in the index field, the ID of the checked event, and the failed
reasons in the detail bits. The record is queued within 64 clocks of the
check. The unit buffers four records. A failing channel found while four
health records wait is still masked, but its record is dropped and counted in
``HLTH_LOST``.

Statistics readback
~~~~~~~~~~~~~~~~~~~

``HLTH_SUM``, ``HLTH_ENERGY``, ``HLTH_SAT`` and ``HLTH_STUCK`` show the
statistics of the channel in ``HLTH_SEL`` from the last completed event. They
are loaded after each write to ``HLTH_SEL`` and after each check, and
``HLTH_STATUS`` bit 31 is set until they are, for at most 24 clocks when no
check runs. They hold meaning only for a port that ``HLTH_STATUS`` reports
clean. They read 0 for an element at or above ``N_CH`` and until the first
check after reset. ``HLTH_STATUS``, ``HLTH_EVENT`` and the statistics change
when the check of a completed event ends.

Reset
~~~~~

``rst_n`` clears the health mask, the failures that wait for an event, the
check in progress, the record buffer and every health register, so checking
is off after reset. The statistics RAMs are not cleared. Each port's
statistics are written afresh from its first verified window frame of each
event, so nothing from before the reset is counted.

Live view
---------

The scan converter shows two orthogonal cross-sections of every volume. It
captures the final voxels of the azimuth plane and the elevation plane as the
volume is formed, and after the volume completes it converts each plane from
nappes and lines to 512 x 512 pixels by bilinear interpolation and sends both
planes on the AXI4-Stream port. It never stalls the beamformer or the memory
writer. The live view is off after reset. Set ``LV_CTRL.enable`` and write
the geometry registers below before you start the engine.

Plane selection
~~~~~~~~~~~~~~~

``PLANES`` selects the lines of each plane. The azimuth plane contains the
lines whose elevation index equals ``PLANES[5:0]``, and line ``a`` of the
plane is the line at azimuth index ``a`` (0 to ``GRID[6:0] - 1``). The
elevation plane contains the lines whose azimuth index equals
``PLANES[13:8]``, and line ``e`` of the plane is the line at elevation index
``e`` (0 to ``GRID[14:8] - 1``). The line at the crossing of the two planes
belongs to both.

For a grid with an odd number ``n`` of lines in one direction, the centre
plane is index ``(n - 1) / 2``. A grid with an even ``n`` has no line on the
axis, so you choose index ``n / 2 - 1`` or ``n / 2``. The plane shown is then
the plane of that line, not an average of the two lines beside the axis.

A voxel of line ``l`` of an event belongs to the line at azimuth index
``az0 + l mod W`` and elevation index ``el0 + l div W`` of the event's line
group. The converter keeps the geometry of each line group from the start of
its event, so voxels that leave the memory writer after the next event has
started are placed correctly.

The voxel captured is the final byte of the volume, which is the output byte
of the last pass in every mode. A voxel presented again by a retry replaces the earlier one.
``PLANES``, ``GRID``, ``NAPPES`` and ``NAPPE_R0`` are taken from the working set
of the volume being captured, together with ``LV_CTRL`` and the ``LV_*``
geometry registers. A later commit does not change the conversion of a volume
already captured.

Line valid bits
~~~~~~~~~~~~~~~

Each plane buffer keeps a valid bit per line, and the bits follow the line
group valid bits of the volume header. The bits clear when a volume starts.
Whenever the header bit of a line group changes during the volume, the bits
of the lines of its tile that lie in the plane take the new value. The tile
is the one recorded at the start of the group's event. A group listed twice
in the event list whose later event fails every retry is cleared again, also
when none of those attempts received a trigger. The conversion uses the bits
as they stand when the header is written, and a line is drawn only when its
group is valid in the header of the volume being converted. An invalid line
reads as zero and is drawn dark rather than with stale samples.

A header bit change reaches the line valid bits five clocks after the
sequencer makes it. The header of a volume is written more than five clocks
after its last change, and the conversion therefore takes the final bits.
Note that where the tiles of two groups overlap, the group whose header bit
changed last decides the shared lines.

Geometry registers
~~~~~~~~~~~~~~~~~~

The geometry registers are shadow registers. Coordinates are in samples, as
in the rest of this document. In each plane the lateral coordinate ``X`` and
the depth ``Z`` are measured from the array centre, and a pixel lies at the
angle ``atan2(X, Z)``, so positive ``X`` lies at positive angles.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Description
   * - 0x1A0
     - ``LV_CTRL``
     - 0
     - enable, sampled when a volume starts
   * - 0x1A4
     - ``LV_NAPPE_SCALE``
     - 15:0
     - nappes per sample ``NS``, unsigned Q2.14, normally
       ``round(2^18 / NAPPE_DR)``
   * - 0x1A8
     - ``LV_AZ_X0``
     - 23:0
     - ``X`` of the centre of pixel column 0, signed Q12.12
   * - 0x1AC
     - ``LV_AZ_Z0``
     - 23:0
     - ``Z`` of the centre of pixel row 0, signed Q12.12
   * - 0x1B0
     - ``LV_AZ_PIXEL``
     - 15:0
     - pixel pitch ``PIX`` in both directions, unsigned Q4.12
   * - 0x1B4
     - ``LV_AZ_A0``
     - 18:0
     - angle of line 0 in radians, signed Q2.16
   * - 0x1B8
     - ``LV_AZ_LSCALE``
     - 15:0
     - lines per radian ``LS``, unsigned Q8.8
   * - 0x1BC to 0x1CC
     - ``LV_EL_X0``, ``LV_EL_Z0``, ``LV_EL_PIXEL``, ``LV_EL_A0``,
       ``LV_EL_LSCALE``
     - as above
     - the same fields for the elevation plane

The converter assumes that the lines of a plane are equally spaced in angle,
with line ``k`` at angle ``A0 + k / LS``. Load the ``AZ`` and ``EL`` tables to
match.

Coordinate transform
~~~~~~~~~~~~~~~~~~~~

Every step below is exact integer arithmetic on the stated formats. A shift
``>>`` is arithmetic and rounds towards minus infinity. For the pixel in row
``y`` and column ``x`` (0 to 511) of a plane with ``M`` lines and ``N`` nappes
(``NAPPES``), the converter computes:

#. The pixel centre, ``X = X0 + x PIX`` and ``Z = Z0 + y PIX``, both Q.12.
#. The CORDIC inputs ``cx = Z >> 4`` and ``cy = X >> 4`` (Q.8) and the angle
   ``ca = 0``. The pixel is zero when ``Z < 0``.
#. Sixteen CORDIC vectoring iterations, ``i`` from 0 to 15, each from the
   values of the previous one:

   * if ``cy >= 0``: ``cx' = cx + (cy >> i)``, ``cy' = cy - (cx >> i)``,
     ``ca' = ca + T[i]``;
   * otherwise: ``cx' = cx - (cy >> i)``, ``cy' = cy + (cx >> i)``,
     ``ca' = ca - T[i]``.

   ``T[i] = floor(atan(2^-i) 2^16 + 1/2)``, that is 51472, 30386, 16055, 8150,
   4091, 2047, 1024, 512, 256, 128, 64, 32, 16, 8, 4 and 2. After the last
   iteration ``cx`` is the radius times the CORDIC gain (Q.8) and ``ca`` the
   angle ``atan2(X, Z)`` in radians (Q.16).
#. The radius with the gain removed, ``r = (cx 39797 + 2^19) >> 20`` (Q.4).
   39797 is ``round(2^16 / K)`` for the gain ``K = 1.64676`` of sixteen
   iterations.
#. The nappe coordinate ``nf = ((r - NAPPE_R0) NS) >> 10`` (Q.8), with
   ``n0 = nf >> 8`` and ``wn = nf mod 256``.
#. The line coordinate ``lf = ((ca - A0) LS) >> 16`` (Q.8), with
   ``l0 = lf >> 8`` and ``wl = lf mod 256``.

The pixel is zero when it lies outside the sector or outside the nappes, that
is when ``lf < 0``, ``lf > 256 (M - 1)``, ``nf < 0`` or ``nf > 256 (N - 1)``.

Bilinear weights
~~~~~~~~~~~~~~~~

Otherwise the pixel is interpolated from the four voxels ``v00 = v(n0, l0)``,
``v01 = v(n0, l0 + 1)``, ``v10 = v(n0 + 1, l0)`` and ``v11 = v(n0 + 1, l0 +
1)``, where ``v(n, l)`` is the captured voxel when line ``l`` is valid,
``l < M`` and ``n < N``, and zero otherwise::

    near  = (256 - wl) v00 + wl v01
    far   = (256 - wl) v10 + wl v11
    pixel = ((256 - wn) near + wn far + 2^15) >> 16

The result is never above 255. A neighbour with a zero weight never changes
the pixel, so a pixel on the last nappe or the last line needs no voxel
beyond it.

Stream format
~~~~~~~~~~~~~

Each volume is sent as its azimuth plane and then its elevation plane. A
plane is 512 rows from ``y = 0`` to 511, and each row is 512 pixels from
``x = 0`` to 511.

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``m_axis_tdata``
     - pixel value
   * - ``m_axis_tlast``
     - 1 on the pixel with ``x = 511``
   * - ``m_axis_tuser``
     - 1 on the pixel with ``x = 0`` and ``y = 0``
   * - ``m_axis_tid``
     - 0 for the azimuth plane, 1 for the elevation plane

``m_axis_tdata`` and the sidebands hold while ``m_axis_tvalid`` is high and
``m_axis_tready`` is low. While ``m_axis_tready`` stays high the converter
offers one pixel per clock, apart from a pipeline fill of at most 64 clocks at
the start of a volume. In the 1x64 build only the azimuth plane is captured
and sent, and ``m_axis_tid`` is always 0.

Double buffering and drops
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each plane has two buffers. One fills with the volume being formed while the
other is converted and sent. A volume completes when the memory writer has
written its header, in the second clock after the handshake of the header's B
response. If the previous volume has been sent in full at that clock,
including a last transfer in that same clock, the buffers swap and the new
volume is sent. Otherwise the new volume is dropped, ``LV_DROPPED`` counts it,
and the next volume fills the same buffer. An aborted volume (AXI error or
table double-bit error) is neither sent nor counted, because the voxels after
the abort were never presented. A volume that starts with ``LV_CTRL.enable``
clear is neither captured nor sent.

.. list-table:: Live view status registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x0E0
     - ``LV_STATUS``
     - RO
     - bit 0 a volume is being sent, bits 31:16 volumes whose sending started
       since reset (wrapping)
   * - 0x0E4
     - ``LV_DROPPED``
     - RO
     - bits 15:0 volumes dropped because the previous volume was still being
       sent (saturating)

Core reset
~~~~~~~~~~

A core reset empties both buffers, clears the valid bits and the status
registers and abandons the volume being sent. No transfer is offered while
``rst_n`` is low. After the reset, nothing is sent until a volume captured
after the reset completes, and the first pixel sent is the first pixel of an
azimuth plane, with ``m_axis_tuser`` set.

Volumes in memory
-----------------

A volume is written into buffer ``b = volume number mod VOL_RING`` at
``VOL_BASE + b x VOL_STRIDE``. Both registers must be multiples of 256.

.. list-table::
   :header-rows: 1

   * - Offset
     - Contents
   * - 0
     - Header, 256 bytes
   * - 256
     - Output area: brick ``g`` at ``256 + g x BRICK``
   * - ``256 + 256 x BRICK``
     - Record area (compounding only): brick ``g`` at offset ``4 g x BRICK``

``BRICK`` is ``L x N`` rounded up to a multiple of 256. The brick index is the
event's line group. Voxel ``(n, l)`` is the byte at brick offset ``n L + l``.
Pad bytes at the end of a brick are written as zero. Output bytes of a
single-pass volume are written in full 256-byte bursts.

.. list-table:: Header (32-bit little-endian words, the rest zero)
   :header-rows: 1

   * - Word
     - Contents
   * - 0
     - magic 0x47424656
   * - 1
     - volume number
   * - 2
     - bit 0 complete (1) or aborted (0), bits 9:8 mode, bits 31:16 events
       per pass
   * - 3
     - bits 7:0 L, bits 25:16 N
   * - 8 to 15
     - valid bit of line group ``g`` at bit ``g mod 32`` of word ``8 + g div 32``.
       A group that no event of the volume uses has its bit clear

The header is written after the last B response of the volume's voxel writes,
once ``seq_vol_end`` has come and every event that was started has ended. An
event ends at its last voxel, at its abort, or at the first voxel of a later
event. A line group is valid when every event that uses it completed, possibly
after retries.

Because gbf_env delivers the last voxel of every event that is not aborted,
an event that ends at the first voxel of a later event has lost voxels. In a
compound volume its chunks (doc/compounding_protocol.rst) that are still
reading or merging are then dropped, together with its voxels still in the
merge stage, and the data of its line group is undefined. One voxels-lost
record (type 0x42) gives the event ID and, in the detail, the number of chunks
dropped. The chunks counted are the event's record chunks of 64 voxels and, in
the last pass, its output chunks of 256 voxels that were still reading or
merging. Each of them holds an entry of the in-flight table, so one event drops
at most 16. The header can still mark that line group valid, so the record is
the only sign of the loss. A single-pass volume writes the voxels that came,
drops no chunk and writes no record.

Compounding records
-------------------

A record is the 32-bit word ``{2'b00, acc_sum[12:0], acc_ext[7:0], last[7:0], tag}``
for each voxel. The identity of ``acc_ext`` is 0 for the average excluding
the brightest and for the maximum, and 255 for the minimum. With ``C`` passes
(``MODE.passes``), pass ``k`` (0 to C - 1) and the voxel ``v``:

* ``C = 1``: the output byte is ``v``.
* ``k = 0``: the record ``{0, identity, v, 0}`` is written without a read.
* ``0 < k < C - 1``: the record is read. If ``tag = k mod 2`` the pass is a
  retry, so only ``last`` is replaced. Otherwise ``acc_sum += last``,
  ``acc_ext = op(acc_ext, last)``, ``last = v`` and ``tag = k mod 2``.
* ``k = C - 1``: the record is read, ``S = acc_sum + last + v`` and
  ``M = op(op(acc_ext, last), v)``, and the output byte is written. Records are
  not written.

The output byte is ``min(((S - M) * RC[C - 1] + 2^15) >> 16, 255)`` with
``RC[k] = (2^17 + k) div (2k)`` for the average excluding the brightest, and
``M`` for the maximum and the minimum. doc/compounding_protocol.rst gives the
order of reads and writes.

In SIRI and zone modes every pass writes the output bytes, no records are
kept, and the last pass stands.

Registers
---------

The register port is AXI4-Lite with 32-bit data. Every register is 32 bits
wide and word aligned, and byte strobes other than ``4'b1111`` are written as
given. Reads and writes of unmapped addresses, and writes to read-only
registers, get SLVERR with no effect.

.. list-table:: Control and status registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x47424601
   * - 0x004
     - ``BUILD``
     - RO
     - bits 7:0 columns, 15:8 rows, 31:16 window depth D
   * - 0x008
     - ``CTRL``
     - WO
     - bit 0 START (write 1 to start volumes), bit 1 STOP (write 1 to stop at
       the end of the current volume), reads as 0
   * - 0x00C
     - ``STATUS``
     - RO
     - bit 0 running, 1 stopping, 2 config error at the last start, 3 stopped
       on a table fault, 4 commit pending, bits 31:16 completed volumes
   * - 0x010
     - ``COMMIT``
     - RW
     - write 1 to bit 0 to mark the shadow set complete; reads as the pending
       flag
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - bit 0 volume done, 1 fault record queued, 2 engine stopped, 3 fault
       queue overflow, 4 table double-bit error
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - same bits
   * - 0x020
     - ``FAULT_STATUS``
     - RO
     - bits 5:0 records queued (0 to 32), bits 31:16 records lost to overflow
   * - 0x024
     - ``FAULT_WORD0``
     - RO
     - head record word 0 (0 when empty)
   * - 0x028
     - ``FAULT_WORD1``
     - RO
     - head record word 1 (0 when empty)
   * - 0x02C
     - ``FAULT_POP``
     - WO
     - bit 0 pops the head record, bit 1 clears the lost count
   * - 0x030
     - ``TBL_SEL``
     - RW
     - bits 3:0 table; a write sets the address to 0, restarts the CRC and
       clears the table's valid flag
   * - 0x034
     - ``TBL_ADDR``
     - RW
     - word address of the next load
   * - 0x038
     - ``TBL_DATA``
     - WO
     - loads one word and increments the address
   * - 0x03C
     - ``TBL_CRC``
     - WO
     - expected CRC-32 of the words loaded since the last ``TBL_SEL``; a match
       sets the table's valid flag, a mismatch writes a table CRC record
   * - 0x040
     - ``TBL_VALID``
     - RO
     - bit ``t`` set when table ``t`` holds a load with a good CRC
   * - 0x044
     - ``TBL_SBE_COUNT``
     - RO
     - bits 31:0 corrected table words (saturating)
   * - 0x048
     - ``WIN_SBE_COUNT``
     - RO
     - bits 31:0 corrected window words read for included elements
       (saturating)
   * - 0x04C
     - ``WIN_DBE_COUNT``
     - RO
     - bits 31:0 uncorrectable window words read for elements otherwise
       included (saturating)
   * - 0x050
     - ``LINK_SEL``
     - RW
     - port whose counters the next five registers show
   * - 0x054 to 0x064
     - ``LINK_GOOD``, ``LINK_ERASED``, ``LINK_DROPPED``, ``LINK_LATE``,
       ``LINK_FIFO_HWM``
     - RO
     - verified slots, erased slots, dropped frames and deadline-erased slots
       since reset, each in bits 15:0 and wrapping, and the port FIFO's
       high-water mark
   * - 0x068
     - ``BUSY_CYCLES``
     - RO
     - busy cycles of the last event
   * - 0x06C
     - ``BUDGET_CYCLES``
     - RO
     - budgeted cycles of the last event
   * - 0x070
     - ``EVT_STATUS``
     - RO
     - bits 7:0 current event ID, bits 15:8 event index, bits 20:16 pass
   * - 0x074
     - ``VOL_STATUS``
     - RO
     - bits 15:0 last volume number, bit 16 last volume complete
   * - 0x078
     - ``EMPTY_COUNT``
     - RO
     - bits 31:0 focal points emitted empty since reset (saturating)
   * - 0x080
     - ``HLTH_CTRL``
     - RW
     - bit 0 checking on
   * - 0x084
     - ``HLTH_CLEAR``
     - WO
     - bit 0 clears the whole health mask, bit 1 clears ``HLTH_LOST``
   * - 0x088
     - ``HLTH_STATUS``
     - RO
     - bits 15:0 port ``p`` clean in the last completed event, bits 26:16
       channels that failed its check, bit 31 statistics loading
   * - 0x08C
     - ``HLTH_LOST``
     - RO
     - bits 15:0 health records dropped because four were waiting (saturating)
   * - 0x090
     - ``HLTH_SEL``
     - RW
     - bits 9:0 element whose statistics the next four registers show
   * - 0x094
     - ``HLTH_SUM``
     - RO
     - ``S``, sign-extended to 32 bits
   * - 0x098
     - ``HLTH_ENERGY``
     - RO
     - bits 27:0 ``E``
   * - 0x09C
     - ``HLTH_SAT``
     - RO
     - bits 13:0 ``C``
   * - 0x0A0
     - ``HLTH_STUCK``
     - RO
     - bits 13:0 ``Z``, bits 29:16 ``O``
   * - 0x0A4
     - ``HLTH_EVENT``
     - RO
     - bits 7:0 event ID of the last completed event
   * - 0x0C0
     - ``REC_LOST_LNK``
     - RO
     - bits 31:0 link records not written because the port's previous
       record still waited, since reset (saturating)
   * - 0x0C4
     - ``REC_MERGED_DAS``
     - RO
     - bits 31:0 banks whose first window double-bit error of an event got
       no record of its own, since reset (saturating)
   * - 0x0C8
     - ``REC_LOST_SEQ``
     - RO
     - bits 31:0 unexpected trigger records not written because the
       previous one still waited, since reset (saturating)
   * - 0x0CC
     - ``REC_LOST_REG``
     - RO
     - bits 31:0 table CRC mismatch records not written because the
       previous one still waited, since reset (saturating)
   * - 0x0D0
     - ``REC_LOST_TOTAL``
     - RO
     - bits 31:0 sum of ``REC_LOST_LNK``, ``REC_LOST_SEQ``,
       ``REC_LOST_REG``, the records lost to a full queue and the health
       records dropped in the health unit, all counted since reset and kept
       when ``HLTH_LOST`` or ``FAULT_STATUS`` bits 31:16 are cleared
       (saturating)
   * - 0x280 to 0x2FC
     - ``HMASK``
     - W1C
     - health mask, bit ``c`` of word ``k`` set when channel ``32k + c`` is
       excluded; writing 1 clears it

Every register resets to 0 except ``ID`` and ``BUILD``. Address bits 1:0 are
ignored. In a storage register a byte with its strobe clear keeps its value.
In an action register (``CTRL``, ``COMMIT``, ``IRQ_STATUS``, ``FAULT_POP``,
``TBL_DATA``, ``TBL_CRC``, ``HLTH_CLEAR``, ``HMASK``) a byte with its strobe
clear is taken as zero. A read of a write-only register returns 0 with OKAY.
Every offset that no table lists is unmapped, and so are the ``CHMASK`` and
``HMASK`` words at and above ``N_CH / 32``. Bits outside the listed fields
read as 0, and writes to them are ignored. An interrupt that is set in the
clock of its W1C clear stays set, and ``irq`` follows ``IRQ_STATUS`` one clock
later.
A read returns its data three clocks after the address is taken.

Tables may be loaded only while the engine is stopped. A write to
``TBL_SEL``, ``TBL_ADDR``, ``TBL_DATA`` or ``TBL_CRC`` while it runs gets
SLVERR and changes nothing. Loading a word past the end of a table gets SLVERR, and so does a
``TBL_SEL`` of 8 or more. A ``TBL_DATA`` write clears the table's valid flag
until a matching ``TBL_CRC``. A ``TBL_CRC`` mismatch is answered with OKAY and
writes a record.

Shadow registers
~~~~~~~~~~~~~~~~

The registers below are written into a shadow set. The engine works from a
working set. ``START`` copies the shadow set into the working set when the
engine is stopped. While the engine runs, the shadow set is copied at a volume
boundary only when ``COMMIT`` is pending. Either copy clears ``COMMIT``. While
``COMMIT`` is pending, a write to a shadow register gets SLVERR and changes
nothing. Write your whole change, then set ``COMMIT``. A write to ``COMMIT``
in the clock of a volume boundary takes effect after it, so the copy waits for
the next boundary.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Description
   * - 0x100
     - ``MODE``
     - 1:0 mode, 3:2 operator, 5:4 zone grid, 12:8 passes C
     - mode 0 SIRI, 1 zone, 2 compound; operator 0 average excluding the
       brightest, 1 maximum, 2 minimum; zone grid 0 2x2, 1 4x4, 2 8x8; C from
       1 to 25
   * - 0x104
     - ``EVENTS``
     - 8:0
     - events per pass, 1 to 256
   * - 0x108
     - ``LINES``
     - 7:0
     - lines per event L, 1 to 128
   * - 0x10C
     - ``NAPPES``
     - 9:0
     - nappes per event N, 1 to 512
   * - 0x110
     - ``SAMPLES``
     - 13:0
     - samples per event, a multiple of 16 up to 8192
   * - 0x114
     - ``STEP``
     - 12:0
     - nappe step, Q9.4 samples
   * - 0x118
     - ``SPAN``
     - 10:0
     - nappe span in samples, 1 to D
   * - 0x11C
     - ``NAPPE_R0``
     - 15:0
     - radius of nappe 0, Q12.4
   * - 0x120
     - ``NAPPE_DR``
     - 11:0
     - radius step per nappe, Q8.4
   * - 0x124
     - ``PITCH``
     - 15:0
     - element pitch, Q4.12 samples
   * - 0x128
     - ``FNUM``
     - 7:0
     - f-number, Q4.4, 0 for no aperture
   * - 0x12C
     - ``SKEW``
     - 7:0
     - skew limit in core clocks
   * - 0x130
     - ``ENV_SHIFT``
     - 3:0
     - filter input shift, 0 to 10
   * - 0x134
     - ``LOG_GAIN``
     - 15:0
     - log gain, Q0.16 per L2 unit
   * - 0x138
     - ``LOG_OFFSET``
     - 31:0
     - log offset, signed, Q.16
   * - 0x13C
     - ``VOL_BASE``
     - 31:0
     - base address of buffer 0
   * - 0x140
     - ``VOL_STRIDE``
     - 31:0
     - distance between buffers
   * - 0x144
     - ``VOL_RING``
     - 2:0
     - buffers in the ring, 2 to 4
   * - 0x148
     - ``TRIG_TIMEOUT``
     - 23:0
     - clocks from an accepted transmit request to its trigger
   * - 0x14C
     - ``EVT_TIMEOUT``
     - 31:0
     - clocks from the trigger to the event's last window read
   * - 0x150
     - ``GRID``
     - 6:0, 14:8
     - line grid, azimuth and elevation lines (1 to 64)
   * - 0x154
     - ``PLANES``
     - 5:0, 13:8
     - elevation index of the azimuth plane, azimuth index of the elevation
       plane
   * - 0x158
     - ``HLTH_WINDOW``
     - 3:0
     - health window length exponent ``K``, 4 to 13
   * - 0x15C
     - ``HLTH_START``
     - 12:4
     - first sample index of the health window, a multiple of 16
   * - 0x160
     - ``HLTH_MEAN_MAX``
     - 17:0
     - largest mean offset, Q14.4 samples
   * - 0x164
     - ``HLTH_ENERGY_MIN``
     - 18:0
     - smallest mean energy of the top 8 bits, Q15.4
   * - 0x168
     - ``HLTH_ENERGY_MAX``
     - 18:0
     - largest mean energy of the top 8 bits, Q15.4
   * - 0x16C
     - ``HLTH_SAT_MAX``
     - 13:0
     - largest number of saturated samples in the window
   * - 0x170
     - ``HLTH_STUCK_CHECK``
     - 13:0
     - sample bits checked for stuck values
   * - 0x180 to 0x18C
     - ``FIR_I``
     - 15:0, 31:16
     - I taps, tap ``2k`` in bits 15:0 and tap ``2k + 1`` in bits 31:16 of
       word ``k``, signed Q1.15
   * - 0x190 to 0x19C
     - ``FIR_Q``
     - 15:0, 31:16
     - Q taps, same layout
   * - 0x200 to 0x27C
     - ``CHMASK``
     - 31:0
     - bit ``c`` of word ``k`` excludes channel ``32k + c``

Tables
------

A table is loaded as 32-bit words through ``TBL_SEL``, ``TBL_ADDR``,
``TBL_DATA`` and ``TBL_CRC``. The CRC is the same CRC-32 as the link frames,
over the loaded words as 4 bytes each, least significant byte first. Unused
bits of a word are ignored. Every table is stored with SECDED check bits.

.. list-table::
   :header-rows: 1

   * - ID
     - Table
     - Words
     - Word layout
   * - 0
     - ``APOD``
     - N_CH
     - bits 15:0 apodization of element ``e`` (word ``e``), unsigned Q0.16
   * - 1
     - ``TGC``
     - 512
     - bits 15:0 gain of samples ``16t`` to ``16t + 15`` (word ``t``),
       unsigned Q4.12
   * - 2
     - ``REF``
     - 512 x QUAD
     - bits 15:0 ``REF[n][q]`` at word ``n QUAD + q``, unsigned Q12.4
   * - 3
     - ``ORIGIN``
     - 64 x 4
     - word ``4o``: ``ox``; ``4o + 1``: ``oy``; ``4o + 2``: ``oz``, each
       signed Q13.4 in bits 17:0; ``4o + 3``: ``st`` in bits 17:0 and ``lo_0``
       in bits 30:18
   * - 4
     - ``AZ``
     - 64
     - bits 15:0 sin theta, bits 31:16 cos theta, signed Q1.14
   * - 5
     - ``EL``
     - 64
     - bits 15:0 sin phi, bits 31:16 cos phi, signed Q1.14
   * - 6
     - ``GROUP``
     - 256
     - line group: bits 5:0 az0, 13:8 el0, 22:16 width W, 30:24 height H
   * - 7
     - ``EVENT``
     - 256
     - event entry: bits 7:0 line group, bits 13:8 origin

``QUAD`` is ``(COLS/2) x (ROWS/2)``, or ``COLS/2`` for a single row.

An uncorrectable table error aborts the volume, stops the engine, writes one
table record per table until the next ``START``, and raises the table
interrupt. Reload the table and start again.
Single-bit table errors are corrected, written back and counted.
``TBL_SBE_COUNT`` counts every corrected word, also when several copies of a
table or several lanes of one copy correct a word in the same clock. A
corrected word is written back at the latest in the next clock in which its
copy is idle or reads that same word, and that read returns the corrected
word. A lane of an apodization copy reads each of its eight words once in
every eight payload words of a frame, so while its port streams a frame, a
corrected apodization word is written back at the latest in the eighth clock
after the read that found the error.

Operation
---------

``START`` copies the shadow set and checks the configuration. A failing check
writes one config record, whose detail has a bit per failed check, sets the
config error status bit and leaves the engine stopped. The checks are:

* issue: ``2 max(L + 4, QUAD / 16 + 4, QUAD / 16 + 7 - L) <= STEP``, so the
  clocks that a nappe needs fit in ``8 x step`` clocks. A nappe takes
  ``max(L, row fetch) + 4`` clocks, and a group of one or two lines issues its
  nappe before the next row is fetched, so its nappe takes
  ``QUAD / 16 + 7 - L`` clocks;
* window: ``SPAN + ceil(STEP / 16) + 32 + ceil(SKEW / 8) + 8 <= D``;
* zones: each line group used lies in one zone and the groups tile the grid;
* tables: every table has its valid flag;
* range: every field in the table below holds a valid value, ``L = W H`` for
  every group used, ``R0 + (N - 1) DR < 2^16``, and
  ``2 min(SPAN, SAMPLES) >= L`` (the first nappe of an event cannot commit
  before the four flush nappes of the previous event have left the envelope
  unit).

.. list-table:: Fields with invalid values
   :header-rows: 1

   * - Register
     - Field
     - Valid values
   * - ``MODE``
     - mode, operator, zone grid, passes C
     - 0 to 2, 0 to 2, 0 to 2, 1 to 25
   * - ``EVENTS``
     - events per pass
     - 1 to 256
   * - ``LINES``
     - L
     - 1 to 128
   * - ``NAPPES``
     - N
     - 1 to 512
   * - ``SAMPLES``
     - samples per event
     - a multiple of 16 from 16 to 8192
   * - ``SPAN``
     - span
     - 1 to D
   * - ``ENV_SHIFT``
     - filter input shift
     - 0 to 10
   * - ``VOL_BASE``, ``VOL_STRIDE``
     - addresses
     - multiples of 256
   * - ``VOL_RING``
     - buffers
     - 2 to 4
   * - ``TRIG_TIMEOUT``, ``EVT_TIMEOUT``
     - timeouts
     - 1 or more
   * - ``GRID``
     - azimuth and elevation lines
     - 1 to 64 each
   * - ``PLANES``
     - elevation index of the azimuth plane, azimuth index of the elevation
       plane
     - below the elevation and azimuth line counts of ``GRID``

Every other field is valid at every value.

The group sizes and the zones check come from the event and line group
tables, which the checks read for the first ``EVENTS`` events. The tables are
read only when both have their valid flag, every field in the table above
holds a valid value and ``2 min(SPAN, SAMPLES) >= L``. Otherwise no table
entry is read, and neither the group sizes nor the zones are checked, so the
zones bit stays clear. A ``START`` with ``EVENTS`` of 0 or above 256
therefore writes a config record with the range bit and never stops on a
table double-bit error, even when fewer event entries were loaded. A
double-bit error in an entry that the checks do read stops the engine as a
table fault, with no config record.

``STATUS.running`` is set while the checks run (see Check time below).

Volumes are numbered from 0 after ``rst_n``, and the number goes on across
``STOP`` and ``START``. A volume runs ``C`` passes over the event list. For
every event attempt the engine issues a transmit request with a new event ID
(incremented by one per attempt, from 0 after reset) and waits for
``tx_trigger``. In SIRI mode every event uses origin 0, in zone mode the
event's own origin, and pass ``k`` of a compound volume uses origin ``k``.

The next transmit request is made only after the window reads of every focal
point issued before the current event ended, also when the event fails or is
aborted, so no event starts while a window read of an earlier event is
pending. The request also comes no earlier than ``8 SAMPLES + SKEW`` clocks
after the previous trigger, so that the echoes of an aborted event have
ended. A trigger is taken when it comes no more than ``TRIG_TIMEOUT`` clocks
after the clock in which the request was accepted.

An event attempt fails on a lost trigger (none within ``TRIG_TIMEOUT`` of the
accepted request), a window overrun, the event watchdog (``EVT_TIMEOUT``), or
the loss of every port at frame 0. A failed event is retried at most twice,
each time with a new event ID. After the third failure the line group is marked
invalid and the volume goes on. A trigger while no event is armed is recorded
and ignored.

An event that is running when an AXI error or a table double-bit error
comes is aborted and not retried. When the event entry fetched for the next
event has a double-bit error, the volume ends there and the line group that
the entry names is not read, so the volume gives one table record, for the
event table. ``STATUS`` bits 31:16 count every volume
whose header was written, aborted volumes included.

An SLVERR or DECERR on the AXI4 master writes a record at once. The memory
writer stops issuing, drains every outstanding response and drops voxels until
the volume ends. The volume ends at the current event, its header is written
with the aborted status, and the next volume starts normally.

An error on a read of a compounding pass is handled exactly as one on a write.
Only the first error of a volume writes a record, whichever burst it came on.
A write whose AW was presented before the error is completed with all 16 W
beats. Every other chunk is dropped and never written, also one that was
complete and waiting for its AW. The buffer of an aborted volume therefore
holds a mix of old data and the bursts that completed before the error, so you
should use the header's status to decide whether to read it.

In a single-pass volume the error is taken in the clock in which ``bvalid``
carries an SLVERR or DECERR for an outstanding write. In that clock the memory
writer can still issue one more AW, which is presented from the next clock.
That burst is completed like every write whose AW was presented before the
error:

* ``awvalid`` stays high with ``awid`` and ``awaddr`` unchanged until
  ``awready``;
* all 16 W beats follow with the chunk's data (zero in beats that hold no
  voxel) and ``wlast`` on the 16th beat;
* no other AW follows it in the volume, except the header's;
* the record is the one of the first error, with the address and event ID of
  the burst that returned it, queued whatever the later burst returns;
* the drain waits for the B response of that burst, and the header, with the
  aborted status, is written only after it;
* an SLVERR or DECERR in that B response, or in the B response of any other
  write that is drained, writes no second record.

A compounding pass issues no AW in the clock of an error.

Check time
~~~~~~~~~~

Every rule is evaluated in full on every ``START``, so the detail of a config
record has the bit of each rule that fails, whatever the other rules give. In
zone mode the zones check always tiles the whole grid once the tables are
read, also when a group is already known to straddle a zone or to leave the
grid. The time of the checks therefore depends only on the configuration and
the tables, never on which rules fail.

Clocks are counted from the clock in which the B response of the ``START``
write becomes valid (clock 0). ``STATUS.running`` is set from clock 1 and is
clear from clock ``T`` of the table below. A ``STATUS`` read samples the bit
in the clock after its address is taken. When a rule fails, the config record
is written to the sequencer's record queue in clock ``T``, and
``STATUS`` bit 2 (config error) is set in the same clock.

.. list-table:: Check time
   :header-rows: 1

   * - Configuration
     - ``T``
   * - Tables not read
     - 9
   * - Tables read, SIRI or compound mode
     - ``E + 11``
   * - Tables read, zone mode
     - ``E + 268 + 3G + sum(H)``

Here ``E`` is ``EVENTS``, ``G`` is the number of distinct line groups in the
first ``E`` event entries, and ``H`` is the height field of each of these
groups, counted once per group. A group with a width or height of 0 counts
like any other. The times hold while the sequencer's record queue has room.
That queue holds two records and is emptied into the fault queue, so a
config record waits only while records of other units keep the fault queue
busy, and ``T`` grows by the clocks that it waits.

A double-bit error in a table entry that the checks read ends the checks early.
The engine stops as a table fault, with no config record, no later than clock
``T``. The line group named by an event entry with a double-bit error is not
read, so that group never gives a table record of its own.

Detail bits
~~~~~~~~~~~

The detail of the config record is the OR of the bits below, one for each rule
that fails. The engine starts the volume when the detail is 0.

.. list-table:: Config record detail
   :header-rows: 1

   * - Bit
     - Rule
     - Set when
   * - 0
     - issue
     - the issue inequality above fails
   * - 1
     - window
     - the window inequality above fails
   * - 2
     - zones
     - zone mode, the tables are read, and the used groups do not tile the
       grid with each group in one zone
   * - 3
     - tables
     - ``TBL_VALID`` is not 0xFF
   * - 4
     - range
     - a field of the fields table is invalid, ``2 min(SPAN, SAMPLES) < L``,
       ``R0 + (N - 1) DR >= 2^16``, or the tables are read and a used group
       has ``W H`` other than ``L``

The issue, window, tables and radius rules are evaluated from the registers
alone, also when the tables are not read. The group sizes and the zones are
evaluated only when the tables are read, so with an invalid field the zones
bit is clear. The used groups tile the grid when every cell of the ``GRID``
lines lies in exactly one used group and no used group reaches past the grid
(``a + W`` above the azimuth lines or ``e + H`` above the elevation lines for
a group of origin ``a``, ``e``). A group of azimuth origin ``a`` and width
``W`` lies in one zone when ``floor(a Z / A)`` equals
``floor((a + W - 1) Z / A)`` for ``A`` azimuth lines and ``Z`` zones per
side, and the same holds in elevation. A group with a width or height of 0
covers no cell and lies in every zone.

Fault records
-------------

The fault queue holds 32 records of two words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:24
     - type
   * - 0
     - 23:20
     - unit (1 link, 2 window, 3 delay-and-sum, 4 sequencer, 5 memory
       writer, 6 registers, 7 health)
   * - 0
     - 19:8
     - index: port, channel, table or line group
   * - 0
     - 7:0
     - event ID
   * - 1
     - 31:16
     - volume number
   * - 1
     - 15:0
     - detail: slot, check bits, or as the type says

.. list-table:: Types
   :header-rows: 1

   * - Type
     - Name
     - Index
     - Detail
   * - 0x01
     - CRC failure
     - port
     - slot
   * - 0x02
     - malformed frame
     - port
     - slot
   * - 0x03
     - wrong length
     - port
     - slot
   * - 0x04
     - sequence gap
     - port
     - first erased slot
   * - 0x05
     - missed deadline
     - port
     - slot
   * - 0x06
     - every port lost, unit 1 (link)
     - 0
     - slot
   * - 0x10
     - window overrun
     - port
     - slot
   * - 0x11
     - window double-bit error
     - channel
     - bits 8:0 nappe, bits 15:9 banks merged into the record
   * - 0x20
     - table double-bit error
     - table
     - word address bits 15:0
   * - 0x21
     - table CRC mismatch
     - table
     - 0
   * - 0x22
     - configuration error
     - 0
     - failed checks (bit 0 issue, 1 window, 2 zones, 3 tables, 4 range)
   * - 0x30
     - lost trigger
     - 0
     - event index
   * - 0x31
     - unexpected trigger
     - 0
     - 0
   * - 0x32
     - event watchdog
     - line group
     - event index
   * - 0x33
     - line group invalid after retries
     - line group
     - event index
   * - 0x40
     - AXI SLVERR
     - 0
     - address bits 23:8
   * - 0x41
     - AXI DECERR
     - 0
     - address bits 23:8
   * - 0x42
     - voxels lost
     - 0
     - chunks dropped
   * - 0x50
     - channel health
     - element
     - failed reasons (bit 0 mean, 1 energy low, 2 energy high, 3 saturation,
       4 stuck at 0, 5 stuck at 1)

Every record is written into the queue within 64 core clocks of the clock in
which its fault is detected, or is counted as lost. A record that reaches a
full queue is dropped and counted in ``FAULT_STATUS`` bits 31:16, unless a pop
happens in the same clock, in which case the pop goes first and the record is
kept. Every such record is counted once, the count saturates at 65535, and
``FAULT_POP`` bit 1 clears it. Each one also raises ``IRQ_STATUS`` bit 3 and
adds one to ``REC_LOST_TOTAL``.

A unit offers one record at a time. When a unit finds a new fault while its
previous record still waits to be queued, the new record is handled as
follows, so that no record waits behind more than a few others:

.. list-table::
   :header-rows: 1

   * - Unit
     - New record while the previous one waits
   * - link, each port
     - not written, counted in ``REC_LOST_LNK``
   * - delay-and-sum
     - merged, as described below
   * - sequencer, unexpected trigger
     - not written, counted in ``REC_LOST_SEQ``
   * - sequencer, other records
     - queued behind it, two at most. The engine holds its state while two
       wait, so none is lost
   * - registers, table CRC mismatch
     - not written, counted in ``REC_LOST_REG``
   * - registers, table double-bit error
     - queued, one per table
   * - window
     - cannot happen, one record per event
   * - memory writer
     - The AXI error record, one per volume, is offered first. A voxels-lost
       record waits behind the offered record, and every later one is merged
       into it. The merged record keeps the event ID of the first and adds up
       the chunks dropped, saturating at 65535

The delay-and-sum unit writes a record for the first uncorrectable word of
each bank in an event. Its index is the lowest such bank of the focal point.
While that record waits, the banks whose first error comes in later focal
points are merged into the next record. The next record carries the lowest
bank and the nappe of the first of these focal points, and in detail bits
15:9 the number of the other banks of the first focal point and of the banks
merged after it, saturating at 127. The unit offers the next record in the
clock after the waiting one is taken. Every bank that is not the index of its
own record is counted in ``REC_MERGED_DAS``, so that the records and
``REC_MERGED_DAS`` together account for every bank. All uncorrectable words are
counted in ``WIN_DBE_COUNT`` as before.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Host table write while the engine reads the table
     - Cannot meet. Table writes while running get SLVERR.
   * - Shadow register write in the clock of the working-set copy
     - Cannot meet. The copy happens only with ``COMMIT`` pending, and shadow
       writes are refused while it is pending.
   * - ``COMMIT`` written in the clock of a volume boundary
     - The boundary sees the old value, and the copy waits for the next
       boundary.
   * - Trigger while an event is armed
     - Starts the event.
   * - Trigger while an event is running or nothing is armed
     - Unexpected trigger record, ignored.
   * - Window address read and written in one clock
     - Only happens for an element that is out of window or not yet
       committed. Its data is discarded.
   * - AXI read of a 256-byte block with a write to it outstanding
     - The read is held while any chunk of that block is open, from the
       moment the chunk is opened until its write's B response
       (doc/compounding_protocol.rst).
   * - Fault record pushed while the queue is full and popped
     - The pop goes first and the record is queued.
   * - Records of several units in one clock
     - One record is queued per clock. Table double-bit records go first,
       the link unit is served in every other clock while others wait, and
       the other units take turns. Each record is still queued within 64
       clocks of its detection.
   * - A unit finds a fault while its previous record waits
     - As the table in Fault records says: merged, queued behind it, or
       counted as lost.
   * - Read of a table word whose corrected value waits for write-back
     - The write-back is done in that clock, and the read returns the
       corrected word with no error flag.
   * - Single-bit errors in several copies or lanes of a table in one clock
     - Each corrected word is counted in ``TBL_SBE_COUNT``.
   * - ``START`` while running, ``STOP`` while stopped
     - Ignored.
   * - Two AXI4-Lite requests in one clock (a read and a write)
     - The write is served first.
   * - Health mask bit cleared by the host in the clock that a failure sets it
     - The bit stays set.
   * - ``HLTH_SEL`` written while a check runs
     - The statistics are loaded once the check ends, and ``HLTH_STATUS``
       bit 31 stays set until then.

Resets
------

``rst_n`` resets everything in the core domain: the engine stops, every
register returns to its reset value, the fault queue empties, the table valid
flags clear (table contents are kept but must be reloaded) and the link FIFOs
empty. While ``rst_n`` is low, no AXI4-Lite request is accepted, no AXI4 or
AXI4-Stream transfer is offered, no transmit request is made and the link
side drops every word. A word taken then opens no frame and is not counted,
and a frame in progress when the core reset ends is dropped until its next
header. Reset the memory interconnect together with the core, because
outstanding AXI4 transactions are abandoned.

``lnk_rst_n`` resets the link side of every port and empties the link FIFOs.
Registers and the engine are not affected. While the link side is in reset the
core sees no frames, so the ports miss their deadlines, their slots are erased
and the event completes with erasures, or fails when no port delivered frame 0.
A frame in progress when the link reset ends is dropped until its next header.

Both resets are asserted asynchronously and released synchronously inside the
block. Each reset reaches the other clock domain through a synchronizer on that
domain's clock, so hold ``lnk_rst_n`` low for at least two ``clk`` cycles and
``rst_n`` low for at least four ``lnk_clk`` cycles. While ``lnk_clk`` is
stopped after either reset, the core sees no frames until ``lnk_clk`` runs
again. The link side of each port and the high-water mark take the core reset
on ``lnk_clk`` edges, so while ``lnk_clk`` is stopped through a core reset,
the link side keeps its frame state and ``LINK_FIFO_HWM`` still shows the mark
from before it. The first access after a reset ends is served normally,
including a link word in the first ``lnk_clk`` cycle after ``lnk_rst_n``
rises.

A frame whose trailer was lost (cut by a link reset) is closed with the wrong
length when the next frame starts. Payload words outside a frame count once
per run in ``LINK_DROPPED``. A frame with no payload words crosses as one
entry with its header and verdict, and erases the expected slot. When a
verdict and a deadline fall in the same clock, the verdict goes first.
