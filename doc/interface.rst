Vetch-TGA port engine interface
===============================

The engine sits between a host on a 32-bit AXI4-Lite port and the two 256-bit
MII directions of a 100GBASE-R PCS. It generates frames for up to 256 transmit
streams, launches each at a programmed time on the 0.64 ns column grid, and
analyzes received frames of up to 1,024 streams for sequence, latency and delay
variation. Everything runs on one clock, ``i_clk``, at 390.625 MHz (2.56 ns).

This page specifies what is seen at the ports and registers. A testbench and a
reference model can be built from it alone.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 390.625 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Whole-block reset, synchronous, active low
   * - ``i_axil_awvalid``, ``o_axil_awready``, ``i_axil_awaddr``, ``i_axil_awprot``
     - in, out, in, in
     - 1, 1, 20, 3
     - Write address channel. ``awprot`` is ignored.
   * - ``i_axil_wvalid``, ``o_axil_wready``, ``i_axil_wdata``, ``i_axil_wstrb``
     - in, out, in, in
     - 1, 1, 32, 4
     - Write data channel
   * - ``o_axil_bvalid``, ``i_axil_bready``, ``o_axil_bresp``
     - out, in, out
     - 1, 1, 2
     - Write response, OKAY (0) or SLVERR (2)
   * - ``i_axil_arvalid``, ``o_axil_arready``, ``i_axil_araddr``, ``i_axil_arprot``
     - in, out, in, in
     - 1, 1, 20, 3
     - Read address channel. ``arprot`` is ignored.
   * - ``o_axil_rvalid``, ``i_axil_rready``, ``o_axil_rdata``, ``o_axil_rresp``
     - out, in, out, out
     - 1, 1, 32, 2
     - Read data channel, OKAY or SLVERR
   * - ``i_pps``
     - in
     - 1
     - Pulse per second, asynchronous, rising edge significant
   * - ``o_tx_mii_data``, ``o_tx_mii_ctrl``
     - out
     - 256, 32
     - Transmit MII, registered, one word every cycle
   * - ``i_rx_mii_data``, ``i_rx_mii_ctrl``
     - in
     - 256, 32
     - Receive MII, one word every cycle, no flow control

MII words and frames
--------------------

Byte ``i`` of a word is ``data[8i+7:8i]`` and its control flag is ``ctrl[i]``.
Byte 0 is first on the wire. Column ``k`` (0 to 3) holds bytes ``8k`` to
``8k+7``. Control characters are idle (0x07), start (0xFB), terminate (0xFD)
and error (0xFE).

A frame on the wire is a start character in byte 0 of a column, six preamble
bytes 0x55 and the SFD 0xD5 (eight bytes in all), then the frame of ``L`` bytes
(``L`` counts the FCS), then a terminate character. Every other byte is idle.
One word can carry the end of one frame, the gap and the start of the next.

The FCS is the Ethernet CRC-32 (the value returned by zlib's ``crc32()`` over
the first ``L-4`` bytes), sent least significant byte first.

Time
----

Cycle numbering
~~~~~~~~~~~~~~~

Cycle 0 is the clock period that begins with the last rising edge at which
``i_rst_n`` is sampled low, so registers hold their reset values during it.
Cycle ``n`` begins ``n`` rising edges later. "The word at the transmit port in
cycle ``n``" is the value of ``o_tx_mii_*`` during cycle ``n``. "The word at the
receive port in cycle ``n``" is the value of ``i_rx_mii_*`` sampled at the end
of cycle ``n``.

Schedule time
~~~~~~~~~~~~~

Schedule time counts bytes on the transmit wire. It is 48 bits wide, wraps,
and equals ``32n`` for the word at the transmit port in cycle ``n``, so byte
``i`` of that word sits at schedule time ``32n + i``. Only the whole-block
reset clears it. Time-of-day set, step, slew and increment changes never affect
it. Comparisons of schedule times are modular (the sign of the 48-bit
difference).

Time of day
~~~~~~~~~~~

The time of day (ToD) is 32-bit seconds, 32-bit nanoseconds (0 to
999,999,999) and a 32-bit binary fraction of a nanosecond. Every cycle it
advances by the increment ``INC = TOD_INC_NS + TOD_INC_FRAC / 2^32`` ns, with
the nanoseconds carrying into the seconds at 10^9. The reset value of the
increment is 2 ns + 0x8F5C28F4, which is 1.76 fraction units (0.16 ppb) short
of 2.56 ns. Its fraction is rounded down to a multiple of 4, so that the four
columns of a word are equally long (see below). The seconds wrap modulo 2^32.

``TOD_INC_NS`` accepts only 2, so the increment lies between 2 ns and 3 ns,
and ``TOD_SLEW_FRAC`` accepts only values from -2^28 to 2^28, so a slew moves
it by at most 0.0625 ns either way and the increment never falls below
1.9375 ns. A smaller increment is refused because a gated frame freed by the
wait limit of SET and STEP could then start before its time-of-day key.

``T(n)`` is the ToD of the word at the transmit port in cycle ``n``. After
reset ``T(0) = 0`` and ``T(n+1) = T(n) + INC(n)``, changed only by the host
commands below. The host view (``TOD_*`` registers), the transmit stamps and the
receive stamps all use the same ``T``.

Column ``k`` of the word of cycle ``n`` is ``k * Q`` later than the word,
where ``Q = floor(INC(n) * 2^32 / 4)`` fraction units, a quarter of the
increment of that cycle with any slew included.

.. list-table:: ToD commands (``TOD_CMD``)
   :header-rows: 1

   * - Command
     - Effect
   * - SET
     - ``T`` becomes ``TOD_SET_SEC``, ``TOD_SET_NS``, fraction 0
   * - STEP
     - ``T`` advances by ``TOD_STEP_SEC`` seconds (signed) plus ``TOD_STEP_NS``
       nanoseconds (0 to 999,999,999), once
   * - SLEW
     - For the next ``TOD_SLEW_CYCLES`` cycles, the fraction increment is
       ``TOD_INC_FRAC`` plus ``TOD_SLEW_FRAC`` (signed, carrying into the
       nanoseconds), so the total correction is exactly
       ``TOD_SLEW_CYCLES * TOD_SLEW_FRAC`` fraction units. A new SLEW restarts
       the count.

A command takes effect in one cycle, no later than 16 cycles after its write
response, at the same cycle for the host view and both stamps. A change of
``TOD_INC_*`` takes effect in the same way. SLEW takes ``TOD_SLEW_FRAC`` and
``TOD_SLEW_CYCLES`` as they are when the command is written. When SET and
STEP are written together, SET acts and STEP is dropped. ``TOD_SET_NS`` and
``TOD_STEP_NS`` must be below 10^9, and a slew must not make the increment
negative. Other values give an undefined time.

SET and STEP also wait while the scheduler holds frames gated on the time of
day (see time-of-day commands with absolute-time frames running). A waiting
command keeps the ``TOD_SET_*`` or ``TOD_STEP_*`` values of its write, so
later writes to those registers do not change it. It takes effect in one
cycle ``m``, no later than 15 cycles after the scheduler allows it (17 when
a STEP written just then is added to it, see below), and the 16-cycle bound
above holds whenever nothing is gated. The bound with gated
frames is given in that section. While the transmit path is held in reset
nothing is gated, so a waiting command takes effect no later than 16 cycles
after the write response of the CTRL write that sets ``TX_RESET``.

A SET or STEP written before an earlier one has taken effect acts after it,
so the result is that of both in write order: a SET then a STEP gives the SET
time plus the step, and two STEPs add. A command that still waits absorbs the
later one, and the pair takes effect in one cycle. ``STATUS.TOD_WAIT`` reads
1 from the write response of a SET or STEP until the cycle before the last
one written has taken effect, and 0 from then on. SLEW and ``TOD_INC_*``
changes never wait, also while a SET or STEP waits.

PPS capture
~~~~~~~~~~~

If ``i_pps`` is low at one rising clock edge and high at the next, and the
second of these edges starts cycle ``n``, then ``PPS_SEC``, ``PPS_NS`` and
``PPS_FRAC`` take ``T(n)``. The synchronizer latency is compensated.
Both samples must come after the whole-block reset ends, so a pulse that is
already high during reset is not captured. ``TOD_STATUS.PPS_SEEN`` sets at the
first capture.

Second tick
~~~~~~~~~~~

A second tick occurs in every cycle whose ToD seconds differ from those of the
previous cycle. It latches the last-second port counters.

Transmit
--------

Streams and launch keys
~~~~~~~~~~~~~~~~~~~~~~~

Each of the 256 streams is idle or running. A stream runs from a start command
until it is stopped or its repeat count is reached. Each running stream
produces frames ``j = 0, 1, 2, ...`` with sequence number ``first_seq + j``
(32 bits, wrapping), a length ``len_j`` and a launch key ``key_j`` in schedule
time.

A start command on a stream whose ``ENABLE`` bit is set in the active bank
(re)starts it: pending frames are removed, ``j`` restarts at 0 and the first
key is the host's ``START_KEY``, or the command's schedule time ``32r`` plus
``START_LEAD_BYTES`` (28,672), whichever is later, where ``r`` is the cycle of
the command's write response. A ``START_KEY`` of 0 (its reset value) asks for
no key of its own, so the second term is taken. A
nonzero ``START_KEY`` must lie less than 2^47 bytes from the command's
schedule time, and a host that uses it rewrites it for later starts (or
writes 0). A start with ``START_AT``
set, or in mode 3, takes its first key from the start time instead (see
timed start and stop below). A start of a stream without ``ENABLE`` is
ignored. A ``STREAM_CMD``
write may wait once the scheduler holds six commands that it has not yet
acted on, and always waits at eight. A stop command makes
the stream idle and removes its frames that are not yet released. Released
frames are always sent.

A stop, or a start of a running stream, removes the stream's frames that are
not released by cycle ``r + 1``, where ``r`` is the cycle of its write
response, however many commands are queued ahead of it, because no frame is
released while a start or stop waits in the scheduler. With no earlier command
queued, the command acts in cycle ``r + 2``, and a stopped stream is idle from
then on. Each command queued ahead of it makes it act later, by:

- one cycle for a stop, a start of one stream, or a start of every stream
  that acts on all of them at once,
- one cycle for each group of 16 streams (0 to 15, 16 to 31, and so on) in
  which it starts a stream, at least one and at most 16, for a start of every
  stream that takes the groups in turn, which it does when a running stream
  lacks ``ENABLE``, when a stream's row is not yet read after a commit, or
  when commands written before a commit are still queued,
- for a start written after a commit, also the wait for the rows of the
  streams it starts (all 16 rows of a group for a start of every stream),
  which are read no later than 346 cycles after the commit's write response,
  so a start of every stream ends no later than 362 cycles after it,
- one cycle for a STREAM_COMMIT that acts between them.

A STREAM_COMMIT followed by eight starts of every stream that each start
streams in all 16 groups therefore holds the release for at most 474 cycles
after the commit's write response, the longest hold of the release by
commands.

Keys follow the mode:

.. list-table::
   :header-rows: 1

   * - Mode
     - Next key
   * - 0, fixed gap
     - ``key_{j+1} = key_j + 8 + len_j + GAP``
   * - 1, rate
     - ``key_{j+1} = key_j + PERIOD + c_j``, where the remainder accumulator
       ``acc`` (0 at start) becomes ``acc + PERIOD_REM``, and if that is at
       least ``PERIOD_DEN`` it is reduced by ``PERIOD_DEN`` and ``c_j = 1``,
       otherwise ``c_j = 0``. ``PERIOD_DEN = 0`` means no fraction.
   * - 2, burst
     - ``key_{j+1} = key_j + 8 + len_j + G_j``, where ``G_j`` is
       ``BURST_GAP`` if frame ``j`` ends a burst and ``GAP`` otherwise
   * - 3, absolute time
     - ``tkey_{k+1} = tkey_k + ABS_PERIOD`` in time of day, see below

A rate of ``F`` frames per second is programmed as ``PERIOD = floor(12.5e9 /
F)``, ``PERIOD_REM = 12.5e9 mod F`` and ``PERIOD_DEN = F``, since the wire
carries 12.5e9 bytes per second.

Lengths follow the length mode: fixed (``len_j = LEN_A``), stepped
(``len_0 = LEN_A``, then ``len_j + LEN_STEP``, back to ``LEN_A`` once it would
exceed ``LEN_B``), random or weighted (below). Stepping works on the
programmed values, and each frame's length is then limited to 64 to 9,216.
The stepped value ``s_j`` is kept in every length mode, so that a commit
that changes the mode continues from it: ``s_0 = LEN_A``, and ``s_{j+1} =
s_j + LEN_STEP`` if ``LEN_MODE`` is 1 and that lies from ``LEN_A`` to
``LEN_B``, and ``LEN_A`` otherwise, with the fields of the configuration that frame ``j+1``
is generated with. Fixed and stepped frames take ``len_j = s_j``. For
example a random stream with ``LEN_A`` 64, committed into stepped lengths
with ``LEN_A`` 64 and ``LEN_STEP`` 37, continues with 101, 138, 175.
``PERIOD_REM`` must be below ``PERIOD_DEN``, and ``PERIOD`` below 2^47 bytes
(bit 15 of ``PERIOD_HI`` clear), because keys are compared modulo 2^48.

The time base of a stream is fixed by its start command. A commit that moves
a running stream from a schedule-time mode (0 to 2) into mode 3 makes it run
as fixed gap, and a running absolute-time stream stays on absolute keys with
the new ``ABS_PERIOD`` whatever the new mode. The new mode takes full effect at
the next start.

A key is never earlier than the schedule time at which its frame is generated.
This clamp only acts on a stream that has fallen behind (the port was
overbooked), so that it does not burst to catch up. The first frame of a
running stream after a commit counts as generated in the cycle in which the
commit acts, whenever the sweep reads its row.

With ``REPEAT`` nonzero, the stream becomes idle once ``REPEAT`` frames have
been released (``REPEAT`` bursts in mode 2). ``STREAM_RUNNING`` shows the stream as running from the start
command until it becomes idle.

Burst mode
~~~~~~~~~~

A burst stream sends bursts of ``N = BURST_LEN`` frames (0 acts as 1). Inside a
burst the frames are spaced as in fixed-gap mode. The inter-burst gap
``BURST_GAP`` is measured like ``GAP``, from the terminate of the last frame
of one burst to the start of the first frame of the next, so a burst and its
gap occupy ``sum(8 + len_j + GAP) - GAP + BURST_GAP`` bytes of schedule time.
All keys are in schedule time, so bursts keep their spacing under any step,
slew or increment of the time of day.

The stream keeps its position ``p`` in the burst (0 at the start) and its
burst count ``b`` (0 at the start). Frame ``j`` ends its burst when
``p_j + 1 >= N``, and then ``p_{j+1} = 0`` and ``b_{j+1} = b_j + 1``.
Otherwise ``p_{j+1} = p_j + 1``. ``REPEAT`` counts whole bursts: with
``REPEAT`` nonzero the stream becomes idle when a frame that ends burst
``REPEAT - 1`` has been released, after ``REPEAT * N`` frames when ``N`` is not
changed on the way. ``p`` and ``b`` are committed state, so after a commit the
burst continues at its position, and a smaller new ``N`` ends the burst at
the next frame. Whether the last released frame ended its burst was decided
when it was generated: after a commit its successor is keyed ``BURST_GAP``
after it when the committed ``p`` is 0, and ``GAP`` after it otherwise. In the other modes ``p`` and ``b`` stay 0, so a running stream
committed into burst mode takes ``BURST_GAP`` after its last released frame and
then starts a new burst.

Random and weighted lengths
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every stream has a 32-bit length generator ``g``. A start command sets ``g``
to ``LEN_SEED`` (1 if ``LEN_SEED`` is 0). Every generated frame, whatever its
length mode, first advances ``g`` by 16 steps of the recurrence with the
feedback taps of ``x^32 + x^22 + x^2 + x + 1``:

``f = g[31] ^ g[21] ^ g[1] ^ g[0]``, then ``g = {g[30:0], f}``

and then draws ``u = g[15:0]``, the 16 bits just shifted in. Frame ``j``
therefore draws from ``g`` after ``16 (j + 1)`` steps from the seed. The
generator is committed state: a frame that is removed and generated again
draws the same ``u``, and a commit neither reseeds nor skips it. A stream
with no frame released yet takes ``FIRST_SEQ`` and ``LEN_SEED`` from the new
configuration.

In random mode (``LEN_MODE`` 2) the length is uniform over ``LEN_A`` to
``LEN_B``:

``len_j = LEN_A + ((u * (LEN_B - LEN_A + 1)) >> 16)``

and it acts as fixed ``LEN_A`` when ``LEN_B < LEN_A``.

In weighted mode (``LEN_MODE`` 3) the length is drawn from the mix table, eight
lengths ``MIX_LEN_i`` with weights ``MIX_WEIGHT_i``. With ``W`` the sum of the
weights, ``r = (u * W) >> 16`` and the frame takes ``MIX_LEN_i`` for the
lowest ``i`` with ``r < MIX_WEIGHT_0 + ... + MIX_WEIGHT_i``. With ``W = 0`` the
length is ``LEN_A``. The mix table is shared by every stream. It is shadowed
with the stream table: host writes go to the shadow, reads return it, and
STREAM_COMMIT makes it active together with the stream table. Its reset value,
in both copies, is the thesis's frame-size set 64, 128, 256, 512, 888, 1024,
1280 and 1518 with weight 1 each, so each length is taken when the top three
bits of ``u`` equal its index.

In both modes the length is then limited to 64 to 9,216.

Absolute-time mode
~~~~~~~~~~~~~~~~~~

An absolute-time stream (mode 3) keys its frames in time of day. Key ``k`` is

``tkey_k = START + k * ABS_PERIOD``

where ``START`` is (``START_SEC``, ``START_NS``, ``START_FRAC``) and
``ABS_PERIOD`` is (``ABS_PERIOD_SEC``, ``ABS_PERIOD_NS``, ``ABS_PERIOD_FRAC``),
in seconds, nanoseconds and 2^-32 ns. Both nanosecond fields must be below
10^9 and ``ABS_PERIOD`` must not be 0. Keys are kept exactly, as the sum is
exact in these units, so there is no drift over any number of periods. A frame
starts at the first legal column whose time ``T(n) + kQ`` is at or after its
key, by the port rule below, so it is never early, and on a free port it is
less than one column (0.64 ns) late.

Each released frame takes the next sequence number, as in the other modes, and
``REPEAT`` counts released frames. Key indices ``k`` that are skipped (below)
take no sequence number and are not counted by ``REPEAT``. Frame ``j`` (the
descriptor's frame number) is the ``j``-th released frame since the start.

Absolute-time frames and schedule-time frames share one launch order, and
the launch of an absolute-time frame is gated on the time of day itself. A
frame is placed in the order only once its key is at most 4,096 ns ahead, so a
key further ahead (a period of hours, say) waits and holds nothing else. Its
key in the launch order is

``key = max(C - 8, R)``

where ``C`` is the column of ``tkey_k`` predicted as for start times (see
timed start and stop below) and ``R`` is the key of the last frame released
before the placement. ``C`` is never later than the real column while the
increment stays within 100 ppm of 2.56 ns. The order of an absolute-time
frame and another frame whose launch times are less than 16 bytes (two
columns) apart is therefore free. While the next
key of a stream is being worked out, frames keyed after a lower bound of that
key wait. The bound is the stream's last released key, or the load bound
below while the stream is being loaded. The second term therefore acts only
when the port is overbooked, after a SET or STEP and at a reload, when a frame
keyed within the lookahead goes right behind the frames already released. Such a frame takes the key of the last of them and goes after them
even when its stream number is lower. In every other case frames start in the
order of their launch times.

The next key of a stream is placed after its previous frame is generated, in
about 20 cycles, so one stream keeps up with periods down to about 100 ns.
A stream with a shorter period falls behind and its frames start late, never
early.

Skipped frames. An absolute-time stream is loaded at a start, at the reload
after a commit and at the reload after a SET or STEP. At each load its first
candidate key is compared with the time of day in a cycle ``c``. At a start
the candidate is ``START``, and it starts a skip if it is earlier than
``T(c)`` plus 2,400 ns. At a reload the candidate is the last key plus
``ABS_PERIOD``, and it starts a skip if it is earlier than ``T(c)`` plus
1,000 ns. A skip skips every key index ``k`` with ``tkey_k`` earlier than
``T(c)`` plus 2,400 ns. The limits are taken when the search for the first
index that is not skipped begins, not when the start, commit or time-of-day
command acted. A key that passed while the stream waited for a search unit
is therefore skipped and counted like any other passed key, and no
absolute-time frame is sent late because the search was busy. The margins
cover the search and the placement, so on a port that is not overbooked every
frame after a load launches at its key.

Load bound. A loaded stream that is not yet resolved holds back only the
frames keyed at or after a bound taken from the skip rule, not every frame
keyed after its last released key. Its first candidate is compared in a cycle
``c`` after the stream's search is issued, and its next key is then at or
after ``T(c)`` plus 1,000 ns, or plus 2,400 ns at a start and once a skip is
found. While the increment stays within 100 ppm of 2.56 ns, the column of
such a key lies at least 12,498 bytes (29,996 bytes) after the schedule time
of cycle ``c``. The bound is the schedule time plus 12,288 bytes (29,696
bytes), with the schedule time taken as follows:

- Until the search is issued, the schedule time of the cycle before, so the
  bound rises with the time of day.
- From the issue until the key is placed, the schedule time sampled at the
  start of an epoch of 32 cycles that began at or before the issue. The last
  16 epochs are kept, and an epoch is replaced only when no stream holds it,
  so a stream that takes long to resolve keeps an older and lower bound.

Once loaded, a stream works out each next key after its previous frame is
generated, and until then the bound follows from its last released key:

- When that frame was placed at its own column (not behind frames already
  released) and ``ABS_PERIOD`` is at least 512 ns, the next key lies at
  least 6,391 bytes after the released key, and the bound is the released
  key plus 6,144 bytes.
- A placed key lies at most the lookahead after its column, so with an
  ``ABS_PERIOD`` of 4,096 ns or more the next key lies more than 26,500
  bytes after the released key, and the bound is the released key plus
  24,576 bytes.

The key work of a stream that holds the head of the launch order goes ahead
of loads, like the loads themselves.

Every bound is a lower bound of the key the stream is placed at, so the
launch order is kept. A frame of another stream then waits for a reload only
while a frame keyed before it is not yet resolved.

Each skipped index adds 1 to the stream's skip count (``ABS_SKIP_COUNT``, 32
bits). The count saturates at 2^32 - 1 and stays there until it is cleared by
a start command or by a reset of the transmit path. ``ABS_SKIP_COUNT`` shows
the count of the stream selected by ``ABS_SKIP_SELECT``. A read returns the
count as of no more than 8 cycles before the read's response, and is answered
no earlier than 7 cycles after the write response of the last
``ABS_SKIP_SELECT`` write. A skip is committed state: the last skipped index
counts as the last key of the stream, as a released one does.

The first index that is not skipped is found without stepping through the
skipped ones. We use 16 search units side by side, and one unit takes at most
``2b + 3`` cycles for a stream whose count has ``b`` bits.
A stream is resolved once its count is updated and its next key is placed in
the launch order or found to be more than 4,096 ns ahead. Every stream loaded
by one event is resolved within

``B = 512 + 17 * (2b + 24)`` cycles

of the event, where ``b`` is the number of bits of the largest count that the
event adds. The event is the cycle in which a start command or a commit acts,
or the cycle ``m`` of a SET or STEP. Counts have at most 93 bits, because
keys and the time of day are compared within 2^31 s, so ``B`` is never more
than 4,096 cycles (10.5 us). For example, 256 streams at 1 us after a STEP of
+1 s (``b`` = 20) are resolved within 1,600 cycles. Loads and searches go
ahead of the ordinary key work of running streams, except the work of a
stream that holds the head of the launch order (one operation for each such
stream), so the bound holds for any ``ABS_PERIOD`` and any number of running
streams. Since ``c`` lies within
``B`` cycles of the event ``e``, the first frame of a stream after the event
is keyed before ``T(e + B)`` plus 2,400 ns plus ``ABS_PERIOD``, or is the
frame that follows its last key.

A commit keeps a running absolute-time stream on absolute keys. Its next key
is its last key (released or skipped) plus the new ``ABS_PERIOD``. The table
sweep reads the stream's row no later than 344 cycles after the commit's
write response, and the skip rule
above applies at that load, so a commit that shortens the period sends no
burst of passed keys. A stream with no key released or skipped yet takes
``START`` from the new configuration. ``START_AT`` has no effect in mode 3,
since ``START`` is the first key.

Indices keyed at or after ``STOP`` are skipped and counted like the others
when they lie before the skip limit. A stream whose ``START`` is at or after
``STOP`` counts none and sends nothing. A SET or STEP that applies while a
stream is still being resolved regenerates it from ``START`` (or from its
last key), and the skip rule applies again at its new load.

Time-of-day commands with absolute-time frames running
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Absolute-time frames and frame 0 of a timed start are gated frames: their
launch waits for the time of day. A SET or STEP written while gated frames
are pending is applied as follows:

1. The release of gated frames stops. Absolute-time frames not yet released
   are removed. A placed frame 0 that is not yet released is removed too, and
   its stream is parked again, so it stays running and keeps its ``START``.
   No frame 0 is placed while the command waits. Schedule-time frames keep
   being released and sent, apart from the cycles of these removals (see
   order and launch).
2. The command waits until every gated frame already released has started,
   each at its key on the old time base. ``STATUS.TOD_WAIT`` is set from the
   command until it takes effect.
3. The command applies in one cycle ``m``. ``T(m)`` is the new time.
4. Pending absolute-time frames are generated again from the committed state
   of their streams. The next frame keeps its sequence number, length and key
   index, and the skip rule of absolute-time mode applies at the stream's
   reload, which skips every index keyed before ``T(m)``. The table
   sweep reads every row again within 344 cycles, and all of the streams are
   resolved within the bound ``B`` given there. Parked streams,
   including those parked again in step 1, are placed on the new time base
   by the sweep as after a start command (see timed start and stop).

The wait in step 2 is limited to 2,560 cycles. If gated frames released
before the command have still not started by then, they lose their time-of-day
gate and start by the port rule at their schedule-time key, and the command
goes ahead. A SET or STEP therefore takes effect no later than 2,600 cycles
after its write response, on any port load and at any increment. The limit
is reached only when the port is overbooked or the time of day runs far from
its nominal rate, because a released gated frame is at most the lookahead
ahead of the schedule time.

A frame freed this way still never starts before its time-of-day key. A
released gated frame is keyed at most about 4,100 ns after the command. The
rule holds while the increment stays at or above 1.61 ns (4,100 ns over 2,560
cycles). ``TOD_INC_NS`` accepts only 2 and ``TOD_SLEW_FRAC`` only -2^28 to
2^28, so the slewed increment is never below 1.9375 ns and the 2,560 cycles
cover at least 4,960 ns.

A backward step therefore never sends a frame twice and holds no
schedule-time frame, because nothing released waits on the old time. After
a backward step the next absolute-time frame is held until the time of day
reaches its key again. After a forward step the indices whose time has passed
are skipped and counted. Because the wait covers only frames already released,
it ends soon after the time of day reaches the keys that were in the release
window at the command, so few keys pass during it.

A frame 0 parked again in step 1 starts at the first legal column at or after
``START`` by the port rule when ``START`` lies at least 4,096 ns after
``T(m)``. A ``START`` closer than that, or already passed, places frame 0
behind the frames released by then, so it never starts before ``START`` and,
on a port that is not overbooked, no later than ``T(m)`` plus 4,096 ns. The
same holds for a parked stream that was not yet placed when the command was
written. SLEW and increment changes apply as before and regenerate nothing:
absolute-time keys stay where they are, and frames follow the slewed time of
day.

Timed start and stop
~~~~~~~~~~~~~~~~~~~~

Every stream has a start time ``START`` and a stop time ``STOP``
(``STOP_SEC``, ``STOP_NS``, fraction 0) in time of day, enabled by
``TIME_CTRL.START_AT`` and ``TIME_CTRL.STOP_AT``. The immediate commands work
as before.

Start and stop times are placed on the schedule-time grid by a sweep that
reads the rows of the active bank in turn, one row every other cycle, so each
row every 512 cycles. A visit takes effect ten cycles after its read. A
commit, and a SET or STEP that takes effect, drop the visits not yet in effect
and start a pass that reads every row at full rate from the first row whose
visit has not taken effect, the last no later than 344 cycles after the event.
Every row is therefore visited at least once every 530 cycles, and no later
than 354 cycles after a commit or a SET or STEP takes effect, as long as no
further SET, STEP or commit comes in between. A SET or STEP holds the visits
off while it waits.
For a time ``X`` that the sweep finds at most 4,096 ns ahead, the column of
``X`` is the first column whose time, predicted from the time of day and
``TOD_INC`` at the visit, is at or after ``X``. Column ``k`` of the word ``m``
words after the visited one is predicted at ``T + m * INC + k * Q``, the same
grid as the time of day itself, so the column is exact while the increment is
not changed and no SET, STEP or SLEW acts between the visit and the launch.
A slew that speeds the time of day up and is running at the visit is taken
into ``INC``, and a slowing one is left out, so the predicted column is never
later than the real one. Frame 0 of a timed start and absolute-time frames
are gated on the time of day, which makes their launch exact. The column is found from a first estimate at 0.64 ns per
column and one column step either way, so it is exact only while the
increment used stays within 100 ppm of 2.56 ns. A time already passed has the
column of the visited word.

Timed start. A start command on a stream with ``START_AT`` set makes it running
at once (``STREAM_RUNNING`` shows it) and parks it. The first sweep visit with
``START`` at most 4,096 ns ahead places frame 0 and ends the parking:

``key_0`` = the latest of the column of ``START``, the key an immediate start
would have given (``START_KEY`` or the command's schedule time plus
``START_LEAD_BYTES``) and the schedule time of the visit plus 24,640 bytes.

The last term keeps frame 0 behind every frame already released. It does not
act when the command reaches the scheduler at least 4,096 ns before ``START``
and the stream's row is visited at least once every 822 cycles (2,104 ns),
which SET or STEP commands in quick succession can break. Then frame 0
starts at the first legal column at or after ``START`` by the port rule, and
streams with one ``START`` start in stream order. A stream
parked again by a SET or STEP has no immediate-start term. Frame 0 is
also gated on the time of day, like an absolute-time frame, so it never
starts before ``START``, whatever the slew or increment. Later frames follow
its key, not its launch. ``START`` fixes the first key only. Later keys follow ``key_0`` in
schedule time by the mode's rule (``key_1 = key_0 + 8 + len_0 + GAP`` for
fixed gap). A commit before frame 0 is released keeps a placed frame 0 with
its key and with the ``START`` it was placed for. A new ``START`` or
``START_AT`` acts at the next start command. A stream that is still parked is
placed by a visit with the new configuration.

Timed stop. With ``STOP_AT`` set, a visit that finds ``STOP`` at most 4,096 ns
ahead (or passed) of a running stream takes the column of ``STOP`` as the
stream's stop key. No frame keyed at or after the stop key is released. When
such a frame reaches the head of the launch order, the stream becomes idle and
its pending frames are removed, as by a stop command. A frame released before
then is always sent, even if the port delays its launch past ``STOP``. The stop
key is taken at the first visit after a start or a commit, so frames keyed less
than 4,096 ns after the start command may still be sent when ``STOP`` has
already passed. Clearing ``STOP_AT`` by a commit removes the stop key at the
next visit. A SET or STEP drops every stop key, which is taken again on the
new time base at the next visit, so until that visit (no later than 354
cycles after the command takes effect, see the sweep above) the old key
applies.

An absolute-time stream compares ``STOP`` with its keys in time of day and
takes no stop key in schedule time. No frame with ``tkey_k`` at or after
``STOP`` is generated, from the first frame on, and the stream becomes idle
once its frames keyed before ``STOP`` have been released.

Commit in the cycle of a launch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame that launches has been released, so a STREAM_COMMIT that acts in the
cycle of its launch (or of its release) leaves it with the old configuration
whole: length, sequence, template, signature and gap. The stream's frames
not yet released are generated again with the new configuration from its
committed state, so its next frame follows its last released frame (the
launching one, if nothing of the stream is queued behind it) at the new
spacing, and takes its length from the new length mode with the committed
generator state.

Order and launch
~~~~~~~~~~~~~~~~

Frames of all streams are sent in increasing key order, ties going to the lower
stream number. The one exception is a frame that a commit keys before frames
already released, which follows them (see Stream table). A frame is released
to the frame builder once its key is at most 24,576 bytes (the lookahead,
1,966 ns) past the schedule time, and not before every frame keyed ahead of it
has been released. At most one frame is released per cycle. On a free port,
where the frame builder takes each frame as it is released, and apart from the
holds listed next, a frame whose key enters the lookahead in cycle ``e`` (the
first cycle ``n`` with the key at most ``32n + 24,576``) is released no later
than the latest of:

- cycle ``e``,
- one cycle after the release of the frame ahead of it in the launch order,
  or three cycles once its key is below the schedule time,
- four cycles after the release of the previous frame of its own stream,
  because a stream holds at most two frames that are generated and not yet
  released.

The release is held further in these cases:

- No frame is released in the cycle in which a STREAM_COMMIT acts. After it
  the release waits until every running stream is generated again with the
  new configuration, which ends no later than 384 cycles after the commit's
  write response. A SET or STEP that takes effect in that time starts the
  wait again.
- No frame is released while a start or stop command waits in the
  scheduler. Streams and launch keys gives how long each command waits,
  at most 474 cycles after a commit's write response with a full command
  queue behind the commit.
- A frame keyed at or after the bound of an absolute-time stream whose next
  key is being worked out or loaded waits for that key (see absolute-time
  mode). A stream that is loaded is resolved within ``B`` cycles of its start,
  commit or SET or STEP.
- A timed stop that takes effect holds the release for up to three cycles,
  one more when the head's stop key was not read ahead.
- While a SET or STEP waits, a placed frame 0 of a timed start holds the
  frames behind it until it is removed. The removals go one stream per cycle
  from the lowest, starting in the cycle after the command's wait begins, and
  no frame is released in a cycle with a removal.

Each frame is placed on the wire by the port rule below and is never launched
before its key. The holds above end early enough that on a free port every
frame, up to 9,216 bytes long, still starts at the first legal column at or
after its key, unless SET or STEP commands keep starting the wait after a
commit again.

The port keeps ``E``, the schedule time of the previous frame's terminate
character (``E = C + 8 + L`` for a frame started at ``C``), and the deficit
idle count ``D`` (0 at reset). ``IPG`` is ``PORT_IPG``, with values below 8
acting as 8. For the next frame:

1. ``P = E + IPG`` and ``r = P mod 8``. For the first frame after a reset of the
   transmit path there is no ``P`` and the frame may start at any column.
2. If ``r = 0``, the candidate is ``P``. If ``D + r <= 7``, the candidate is
   ``P - r`` and ``D`` becomes ``D + r``. Otherwise the candidate is
   ``P + 8 - r`` and ``D`` becomes ``max(0, D - (8 - r))``.
3. The frame starts at ``C``, the first multiple of 8 that is at least both the
   candidate and the key. A frame gated on the time of day (an absolute-time
   frame, or frame 0 of a timed start) also waits for the first column whose
   time ``T(n) + kQ`` is at or after its time-of-day key. The comparison is
   exact in seconds, nanoseconds and fraction, and the seconds compare by the
   sign of their difference over half their range (2^31 s), so the gate works
   across their wrap. If ``C`` is later than the candidate, ``D`` becomes 0.

``D`` therefore stays between 0 and 7 (the 100G reconciliation sublayer's
bound; a bound of 3 would force 16-byte gaps on 64-byte frames), and the
long-run gap equals ``IPG`` exactly when frames are back to back. For example a
fixed-gap stream of 64-byte frames with ``GAP = 12`` has keys 0, 84, 168, 252,
... and starts at 0, 88, 168, 256, 336, 424, ...

When the port is free, a frame starts at its key rounded up to a column, so the
launch error is below 8 bytes (0.64 ns) and never negative. A gated frame on a
free port starts at the first column at or after both keys. When its
time-of-day key decides, its error is below the time from the column before
to its column, which is ``Q``, or ``INC - 3Q`` for column 0 (at most three
fraction units more than ``Q``). At the reset increment ``INC = 4Q`` exactly,
with ``Q`` = 2,748,779,069 fraction units, so the error is at most
2,748,779,068 fraction units (0.6399999997 ns), under 0.64 ns. At other
increments a column can be longer than 0.64 ns (a slow port clock), and the
error bound is then that of the column. A gated frame that waits holds every
frame behind it.

The schedule-time key of a gated frame is the scheduler's prediction of its
column (see timed start and stop). Where the increment lies outside the
prediction's envelope, a gated frame is still never early. A key predicted
late delays its start by the error of the prediction, and a key predicted
early holds the frames behind it at the port until the time-of-day key
passes. A frame that is
not yet complete in the transmit FIFO when it could start (the port is
overbooked) starts at the first column at which it is complete, and ``D``
becomes 0. A write to ``PORT_IPG`` applies to every frame that starts more
than 32 cycles after its response.

Frame contents
~~~~~~~~~~~~~~

Frame bytes 0 to ``L-5`` are built as follows, in this order:

1. Template bytes ``0`` to ``TPL_LEN-1`` are template memory bytes
   ``64*TPL_BASE`` onwards (cut at ``L-4``). Template addresses wrap at
   128 KiB.
2. Payload bytes from ``TPL_LEN`` to ``L-5``: with PAYLOAD 0, frame byte ``i``
   is ``i mod 256``. With PAYLOAD 1 they are a PRBS31 sequence, restarted for
   every frame: the state ``s[30:0]`` starts at ``PRBS_SEED`` (all ones if
   zero), each step emits ``b = s[30] ^ s[27]`` and shifts ``s = {s[29:0],
   b}``, and payload byte ``m`` (``m = 0`` at frame byte ``TPL_LEN``) carries
   bits ``b_{8m}`` to ``b_{8m+7}``, the first in bit 0.
3. Header modifiers 0, 1, 2 and 3 write their fields in that order, so where
   two fields overlap the higher-numbered modifier decides each shared bit.
4. With ``IP_EN`` set, the L3 correction writes the length fields, then the
   IPv4 header checksum.
5. The signature overwrites 20 bytes at position ``pos`` when ``SIG_EN`` is
   set. Its stamp and CRC are filled in at launch.
6. With the transport correction, the UDP or TCP checksum field is written at
   launch, after the stamp and CRC.

Steps 3 and 4 never write a byte at or past ``L-4``. Bytes ``L-4`` to ``L-1``
are the FCS, complemented bit by bit when ``FCS_ERR`` is set.

Header modifiers
~~~~~~~~~~~~~~~~

Every stream has four modifiers, each of which rewrites one field of 1 to 32
bits in frame bytes 0 to 63. Modifier ``m`` is set by ``MODm_CTRL`` (``MODE``,
``LAST``, ``WIDTH``), ``MODm_START``, ``MODm_END``, ``MODm_STEP`` and
``MODm_MASK`` in the stream table. The field has ``w = WIDTH + 1`` bits and is
big-endian, ending at bit 0 of byte ``LAST``: bit ``i`` of the field value is
bit ``i mod 8`` of frame byte ``LAST - floor(i/8)``. Bits that would fall
before byte 0 are dropped.

.. list-table:: Field examples (untagged IPv4 and UDP)
   :header-rows: 1

   * - Field
     - ``LAST``
     - ``WIDTH``
   * - Last byte of the destination MAC address
     - 5
     - 7
   * - IPv4 destination address
     - 33
     - 31
   * - UDP source port
     - 35
     - 15
   * - VLAN ID of a tagged frame
     - 15
     - 11

The value depends on ``k``, the frame number of the stream: 0 for the first
frame after a start command and one more for each following frame. A commit
does not change ``k``. A frame removed by a commit or a stop before its release
is generated again with the same ``k``, so it carries the same value, and no
value is skipped or repeated. A restart begins again at ``k = 0``.

Only the first frame after a start takes ``r_0``. The descriptor's 32-bit
frame number wraps after 2^32 frames (28.9 s of 64-byte frames at line rate),
and the frames after the wrap continue the sequence below as ``k > 0``.

Each modifier keeps a 32-bit state ``r``. Every frame uses the configuration
it was generated with (the bank of its own frame, as for every stream field),
and a commit leaves ``r`` as it is. With ``M = 2^w - 1``, and ``s = START & M``,
``e = END & M``, ``d = STEP & M`` and ``v = r_{k-1} & M`` taken as unsigned
integers:

.. list-table::
   :header-rows: 1

   * - ``MODE``
     - ``r_0``
     - ``r_k`` for ``k > 0``
     - Field of frame ``k``
   * - 0, off
     - ``s``
     - ``r_{k-1}``
     - Not written
   * - 1, increment
     - ``s``
     - ``s`` if ``v + d > e``, otherwise ``v + d``
     - ``r_k``
   * - 2, decrement
     - ``s``
     - ``s`` if ``v < e + d``, otherwise ``v - d``
     - ``r_k``
   * - 3, random
     - ``START``, or 0xFFFFFFFF if ``START`` is 0
     - 32 generator steps from ``r_{k-1}`` (from 0xFFFFFFFF if ``r_{k-1}``
       is 0)
     - Bit ``i`` is bit ``i`` of ``r_k`` where bit ``i`` of ``MASK`` is set,
       and keeps its value where it is clear

The comparisons are made on integers, without wrapping. An increment from
``START`` 10 to ``END`` 13 in steps of 1 gives 10, 11, 12, 13, 10, and in
steps of 2 it gives 10, 12, 10. A decrement from ``START`` 13 to ``END`` 10
gives 13, 12, 11, 10, 13. With ``START`` 0 and ``END`` ``M``, an increment by
1 wraps from ``M`` to 0 as a plain ``w``-bit counter. A ``START`` above
``END`` (increment) or below it (decrement) holds the field at ``START``.

One generator step on ``r[31:0]`` computes ``b = r[31] ^ r[21] ^ r[1] ^
r[0]`` and shifts ``r = {r[30:0], b}`` (the maximal-length polynomial x^32 +
x^22 + x^2 + x + 1). Only field bits below ``w`` are written, and a random
field never changes a bit whose ``MASK`` bit is clear.

L3 correction
~~~~~~~~~~~~~

With ``IP_EN`` set, the network header starts at byte ``o = IP_OFFSET`` with
bit 0 taken as 0 (14 for an untagged frame, 18 with one VLAN tag, 22 with
two). ``IP_V6`` selects an IPv4 header (0) or an IPv6 header (1). The
correction acts only when ``o <= 44``. It reads the following fields from the
frame as built by steps 1 and 2, before the modifiers, so a modifier that
rewrites them changes neither the lengths nor the protocol used below:

* IPv4: ``IHL`` (the low nibble of byte ``o``, taken as 5 when smaller) and
  the protocol ``p`` (byte ``o + 9``). With ``h = 4 * IHL``, the transport
  header starts at ``u = o + h``.
* IPv6: the next header ``p`` (byte ``o + 6``). The transport header must
  follow the fixed header directly, so ``u = o + 40``. Extension headers are
  not supported.

It then writes these big-endian fields, for every length mode:

.. list-table::
   :header-rows: 1

   * - Field
     - Bytes
     - Written
     - Value
   * - IPv4 total length
     - ``o + 2``, ``o + 3``
     - IPv4
     - ``L - 4 - o``
   * - IPv6 payload length
     - ``o + 4``, ``o + 5``
     - IPv6
     - ``L - 44 - o``, modulo 2^16
   * - UDP length
     - ``u + 4``, ``u + 5``
     - ``p = 17``
     - ``L - 4 - u``
   * - IPv4 header checksum
     - ``o + 10``, ``o + 11``
     - IPv4
     - Corrected as below. It replaces whatever a modifier wrote there.

The UDP length is written wherever it lies, also past byte 63 (bytes 66 and 67
of a two-tag IPv6 frame, byte 109 at most). Every field that the correction
reads or writes lies in bytes 0 to 127. An IPv6 payload length is negative
only when the fixed header does not fit before ``L - 4``.

The IPv4 header checksum is corrected from the template's value ``HC`` by
one's-complement arithmetic. Let ``B_i`` and ``A_i`` be the big-endian 16-bit
word at bytes ``o + 2i`` and ``o + 2i + 1`` before step 3 and after the length
fields of step 4. The header words are those with ``0 <= i < h/2``, ``i != 5``
and ``o + 2i + 1 <= min(63, L - 5)``, and a header word is changed when ``A_i
!= B_i``. With ``~x`` the 16-bit complement, the integer

``t = ~HC + sum over changed header words of (~B_i + A_i)``

gives the one's-complement sum ``S = 0`` when ``t = 0``, and otherwise the
value from 0x0001 to 0xFFFF that equals ``t`` modulo 0xFFFF. The checksum
written is ``~S``. This is equation 3 of *Computation of the Internet
Checksum via Incremental Update* (RFC 1624), section 3, applied to every
changed word, and these results follow from it:

* A header with no changed word keeps ``HC`` exactly, even 0xFFFF.
* When the corrected header sums to zero in one's complement, the checksum
  written is 0x0000. It is 0xFFFF only when ``HC`` is 0xFFFF and every changed
  word went from 0xFFFF to 0x0000.
* A template with a valid header checksum gives a valid one after the
  correction.

The IPv6 fields and the UDP length lie outside the IPv4 header and do not
enter ``t``. The signature is written after the correction, so a signature
that overlaps the IPv4 header leaves the bytes it covers as it writes them and
the header checksum no longer matches.

Signature
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0-3
     - Transmit seconds, big-endian
   * - 4-7
     - Transmit nanoseconds, big-endian
   * - 8-9
     - Stream number, big-endian
   * - 10-13
     - Sequence number, big-endian
   * - 14-15
     - Constant 0x56 0x54
   * - 16-19
     - CRC-32 (zlib value) of bytes 0 to 15, least significant byte first

``pos`` is ``SIG_OFFSET`` when ``SIG_FROM_END`` is clear, and ``L - 24 -
SIG_OFFSET`` when it is set. The signature is written only if ``pos >= 0`` and
``pos + 20 <= L - 4``. A frame with ``SIG_EN`` set whose signature does not fit
is sent without it and counted in ``TX_SIG_NOFIT``.

The transmit time is ``T`` of the column that carries the frame's start
character, rounded to the nearest nanosecond (a fraction of 0x80000000 or more
rounds up, carrying into the seconds at 10^9).

Transport checksums
~~~~~~~~~~~~~~~~~~~

With ``L4_EN`` set and the L3 correction acting, a frame whose protocol ``p``
is 17 (UDP) or 6 (TCP) leaves the port with its transport checksum written at
launch, so that it is valid for the frame as sent. Any other ``p`` gets no
transport correction. The checksum field is bytes ``c`` and ``c + 1``, with
``c = u + 6`` for UDP and ``c = u + 16`` for TCP.

The checksum is that of UDP and TCP over IPv4 (RFC 768, RFC 793) and over
IPv6 (RFC 8200, section 8.1). It is formed from big-endian 16-bit words:

* the source and destination addresses, bytes ``o + 12`` to ``o + 19`` (IPv4)
  or ``o + 8`` to ``o + 39`` (IPv6),
* one word holding ``p``, and one holding the transport length ``L - 4 - u``,
* the segment, bytes ``u`` to ``L - 5`` as they leave the port, with bytes
  ``c`` and ``c + 1`` taken as zero. Its words start at ``u``, and a last odd
  byte is the high byte of a word whose low byte is zero.

The segment includes every signature byte at or after ``u``, the stamp and
the CRC with their values at launch. A byte enters the sum at its own
position, so a signature that starts an odd number of bytes after ``u`` adds
its bytes swapped within the words. With ``S`` the one's-complement sum of
all these words, defined as for the IPv4 header checksum, the field is
written with ``~S``. ``S`` is never 0, because the word holding ``p`` is not.
For UDP a result of 0x0000 is sent as 0xFFFF, since a zero UDP checksum means
that none was computed. TCP sends 0x0000 as it is.

The protocol ``p`` in the sum is the one that selected UDP or TCP, read before
the modifiers, so the checksum is valid only if no modifier rewrites the
protocol byte. The addresses, the length fields and the rest of the segment
are taken as built, modifiers included.

Uncorrected frames. A frame that the rules above would correct is sent with
its checksum field as steps 1 to 5 left it, and is counted in
``TX_CSUM_SKIP``, when

* ``c + 1 > L - 5``, so the field is not inside the segment, or
* its signature is written and covers a byte of the checksum field, of the
  addresses, the protocol byte (``o + 9`` for IPv4, ``o + 6`` for IPv6), the
  IPv4 total length or IPv6 payload length, or, for UDP, the UDP length.

The signature is always sent intact, so the analyzer still counts such a frame.
The counter counts a frame in the cycle in which it starts at the transmit
port, as ``TX_FRAMES`` does.

With ``L4_EN`` clear, with the L3 correction not acting, or with another
protocol, the checksum field is sent as steps 1 to 5 left it and nothing is
counted. An IPv4 UDP template without the correction should then carry a zero
checksum. UDP over IPv6 must carry a checksum, so its streams need ``L4_EN``.

The fields ``IP_EN``, ``IP_V6``, ``IP_OFFSET`` and ``L4_EN`` are read with the
frame's other builder fields from the bank that it was generated with, so a
commit never changes the correction of a released frame, even when the frame
launches after the commit.

An end signature (``SIG_FROM_END`` set, ``SIG_OFFSET`` 0) covers bytes
``L - 24`` to ``L - 5``. It leaves the checksum correct when ``L >= c + 26``,
and every shorter frame with it is counted in ``TX_CSUM_SKIP``. The shortest
frames for the twelve stacks follow, for IPv4 headers of 20 bytes (``IHL``
5). TCP's figure does not depend on its data offset.

.. list-table::
   :header-rows: 1

   * - L3
     - VLAN tags
     - ``o``
     - ``u``
     - UDP ``c``
     - UDP shortest ``L``
     - TCP ``c``
     - TCP shortest ``L``
   * - IPv4
     - 0
     - 14
     - 34
     - 40
     - 66
     - 50
     - 76
   * - IPv4
     - 1
     - 18
     - 38
     - 44
     - 70
     - 54
     - 80
   * - IPv4
     - 2
     - 22
     - 42
     - 48
     - 74
     - 58
     - 84
   * - IPv6
     - 0
     - 14
     - 54
     - 60
     - 86
     - 70
     - 96
   * - IPv6
     - 1
     - 18
     - 58
     - 64
     - 90
     - 74
     - 100
   * - IPv6
     - 2
     - 22
     - 62
     - 68
     - 94
     - 78
     - 104

Receive
-------

Delineation
~~~~~~~~~~~

The decoder hunts for a start character in byte 0 of a column. Outside a frame,
every other byte is ignored. After a start, the next seven bytes are preamble
and SFD and their values are not checked. A control character among them ends
the frame there with a code error and ``L = 0``, and the decoder hunts for the
next start. Frame bytes follow until a control character:

* A terminate ends the frame normally.
* A start in byte 0 of a column ends the open frame with a code error and
  starts a new frame.
* Any other control character ends the frame with a code error. The decoder
  then hunts for the next start.
* A frame that reaches 16,383 bytes is ended there with a code error.

``L`` is the number of frame bytes received. Each delineated frame gives one
record with these flags:

.. list-table::
   :header-rows: 1

   * - Flag
     - Condition
   * - code error
     - Ended as above by anything but a terminate
   * - FCS error
     - No code error, and ``L < 4`` or the CRC over the ``L`` bytes does not
       give the residue (the FCS is wrong)
   * - runt
     - ``L < 64``
   * - oversize
     - ``L > AN_MAX_LEN``
   * - signature good
     - No code error, no FCS error, not a runt, ``L >= 24 + AN_SIG_OFFSET``,
       and the 20 bytes ending ``AN_SIG_OFFSET`` bytes before the FCS hold
       the constant 0x5654 and a correct signature CRC

The gap of a frame is the number of bytes from the previous frame's terminate
character (included) to its own start character (excluded), saturating at
65,535. After a frame that ended otherwise, the gap counts from the byte that
ended it (the control character, the cutting start, or the byte after the
16,383rd). The first frame after a reset has gap 65,535.

A frame is judged against the ``AN_MAX_LEN`` and ``AN_SIG_OFFSET`` in force 4
cycles after the word holding its end was at the receive port.

The receive stamp is ``T(n) + k * Q`` truncated to 8 fraction bits, where the
start character is in column ``k`` of the word at the receive port in cycle
``n``.

Only frames of 64 bytes or more reach the sequence and latency analyzers. Of
those, frames with a good signature and a stream number below 1,024 are
tracked. A good signature with a larger stream number is counted in
``RX_UNTRACKED``.

Sequence analysis
~~~~~~~~~~~~~~~~~

Each tracked stream keeps the expected sequence ``X``, a 64-bit window ``W``
(bit ``i`` set when sequence ``X-1-i`` has been received), a count ``A`` of
window positions filled since the last counter clear (0 to 64), and 48-bit
wrapping counters. For a frame with sequence ``s``, ``d = s - X`` taken as a
signed 32-bit number:

.. list-table::
   :header-rows: 1

   * - Case
     - Class
     - Update
   * - ``d = 0``
     - in order
     - ``X = s + 1``, ``W = (W << 1) | 1``, ``A = min(64, A + 1)``
   * - ``d > 0``
     - in order
     - ``LOST += d``, ``X = s + 1``, ``W = (W << (d+1)) | 1`` (bits shifted past
       63 are dropped), ``A = min(64, A + d + 1)``
   * - ``d < 0``, ``i = -d-1 < 64``, ``W[i]`` set
     - duplicate
     - none
   * - ``d < 0``, ``i < A``, ``W[i]`` clear
     - reordered
     - ``W[i] = 1``, ``LOST -= 1``
   * - ``d < 0``, ``A <= i < 64``, ``W[i]`` clear
     - late
     - ``W[i] = 1``
   * - ``d < 0``, ``i >= 64``
     - late
     - none

Each class has its counter (``IN_ORDER``, ``REORDERED``, ``DUPLICATE``,
``LATE``). A missing frame that was counted lost before a counter clear is thus
counted late when it arrives after the clear, and ``LOST`` never goes below
zero. Every transmitted frame of a stream is counted exactly once as in order,
reordered or lost, as long as it arrives within 64 sequence numbers of the
newest.

An RX_STATE_CLEAR (and a reset of the receive path) puts every stream in its
initial state: ``X = AN_FIRST_SEQ``, ``W`` all ones, ``A = 64``, counters zero.
``X`` takes the AN_FIRST_SEQ in force when the stream's first record after the
clear is accepted. Until then, a read of ``X`` returns the AN_FIRST_SEQ in
force at the time of the read. An RX_COUNT_CLEAR zeroes the counters and sets ``A = 0``,
keeping ``X`` and ``W``. Both act on all streams in one cycle. A record
accepted in the same cycle as a clear is counted before it, and a record
accepted in a later cycle sees the cleared state. When both clears come in one
write, the counter clear acts after the state clear.

Latency and delay variation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each tracked frame the latency is the receive stamp minus the transmit
time, in nanoseconds with 8 fraction bits. With ``ds`` the difference of the
seconds taken modulo 2^32 and ``dn`` that of the nanoseconds, a negative
``dn`` borrows: ``dn += 10^9``, ``ds -= 1``. The latency is ``ds * 10^9 + dn``
plus the receive fraction. It is valid if ``0 <= latency < 2^32`` ns and the
transmit nanoseconds are below 10^9. Invalid latencies are counted in
``RANGE_ERR`` (16 bits, saturating) and change nothing else.

Per stream the analyzer keeps, over valid latencies, ``COUNT`` (48 bits),
``LAT_MIN`` and ``LAT_MAX`` (40 bits, 32.8 fixed point), ``LAT_SUM`` (64 bits,
56.8, wrapping) and ``LAT_LAST``. For every valid latency after the first one
since the last state clear, the delay variation ``v = |latency - LAT_LAST|``
updates ``PDV_MIN``, ``PDV_MAX`` and ``PDV_SUM`` (same formats). With no
sample, a minimum reads all ones in its 40 bits (0xFFFFFFFF, then 0x000000FF)
and a maximum and sum read zero.

Every valid latency also adds one to exactly one of the stream's 16
histogram bins. The bins are bounded by 15 edges ``E0`` to ``E14``, shared by
all streams and set in the analyzer configuration (``AN_LAT_EDGE``). Edges are
whole nanoseconds. A latency ``L`` goes to bin ``b``, the number of edges with
``Ei <= floor(L)``. With edges in non-decreasing order, bin 0 holds the
latencies below ``E0``, bin ``b`` (1 to 14) those from ``E(b-1)`` up to but
not including ``Eb``, and bin 15 those of ``E14`` and above. A latency equal
to an edge therefore falls in the bin above that edge. Edges out of order
are legal and follow the same count. Bins are 40 bits and wrap. A record with
an invalid latency is counted in ``RANGE_ERR`` only and goes to no bin.

A record is binned with the edges in force in the cycle in which the
analyzers accept it, like the rest of the analyzer configuration. A SNAPSHOT
and an AN_COMMIT in one write therefore cut at one point: the records of the
snapshot are binned with the old edges and every later record with the new
ones. The edges are reset to 0, so until they are set every valid latency
goes to bin 15.

RX_STATE_CLEAR clears everything. RX_COUNT_CLEAR clears everything except
``LAT_LAST`` and whether there is one. Both zero the histogram bins.

Port counters
-------------

Port counters are 64 bits and wrap. The host reads them from a snapshot taken
by the SNAPSHOT command, which copies every counter and histogram bin as of one
cycle. PORT_CLEAR zeroes the live counters and bins, the last-second values and
the running second.
A receive record is counted in RX_FRAMES, in the port histograms and by the
analyzers in one cycle, the cycle in which the analyzers accept it, so
SNAPSHOT, PORT_CLEAR, the analyzer clears and AN_COMMIT meet every record at
one point. Events in the cycle of a SNAPSHOT are counted after it, and events
in the cycle of a PORT_CLEAR are counted after the clear. A SNAPSHOT and a PORT_CLEAR in
one write snapshot the values before the clear. Events in the cycle of a second
tick count toward the new second. Only the whole-block reset and PORT_CLEAR
clear the counters. A read of a counter or histogram bin is answered after 7
cycles.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 0
     - TX_FRAMES
     - Frames started at the transmit port
   * - 1
     - TX_BYTES
     - Their ``L``
   * - 2
     - TX_FCS_ERR
     - Frames sent with a complemented FCS
   * - 3
     - TX_SIG_NOFIT
     - Frames whose signature did not fit, counted when the frame is built
   * - 4
     - RX_FRAMES
     - Delineated frames, every record
   * - 5
     - RX_BYTES
     - Their ``L``
   * - 6
     - RX_FCS_ERR
     - Records with the FCS error flag
   * - 7
     - RX_RUNT
     - Records with the runt flag
   * - 8
     - RX_OVERSIZE
     - Records with the oversize flag
   * - 9
     - RX_CODE_ERR
     - Records with the code error flag
   * - 10
     - RX_SIG_ERR
     - Records of 64 bytes or more, without code or FCS error, without a good
       signature
   * - 11
     - RX_UNTRACKED
     - Records with a good signature and a stream number of 1,024 or more
   * - 12
     - TX_FRAMES_LAST_SEC
     - TX_FRAMES counted between the last two second ticks
   * - 13
     - TX_BYTES_LAST_SEC
     - Likewise for TX_BYTES
   * - 14
     - RX_FRAMES_LAST_SEC
     - Likewise for RX_FRAMES
   * - 15
     - RX_BYTES_LAST_SEC
     - Likewise for RX_BYTES
   * - 64
     - TX_CSUM_SKIP
     - Frames started at the transmit port without the transport correction
       that their stream asked for (see Transport checksums)

Port histograms
~~~~~~~~~~~~~~~

The port keeps a frame-size histogram for each direction and a gap histogram
for the receive side. Their bins are 64-bit counters of the same kind, read
from the same snapshot at index ``i`` (``0x400 + 8i``). Every frame counted in
TX_FRAMES adds one to exactly one transmit size bin, and every record counted
in RX_FRAMES adds one to exactly one receive size bin and one gap bin, so
each histogram sums to its frame counter.

A receive record with the runt flag goes to the runt bin and one with the
oversize flag to the oversize bin (runt first if both are set). Every other
record and every transmit frame goes to the bin of its length ``L``. A
transmit frame is a runt below 64 bytes and oversize above 9,216 bytes, which
the generator never sends.

.. list-table::
   :header-rows: 1

   * - Bin
     - Transmit index
     - Receive index
     - Length ``L`` in bytes
   * - 0
     - 16
     - 32
     - 64
   * - 1
     - 17
     - 33
     - 65-127
   * - 2
     - 18
     - 34
     - 128-255
   * - 3
     - 19
     - 35
     - 256-511
   * - 4
     - 20
     - 36
     - 512-1023
   * - 5
     - 21
     - 37
     - 1024-1518
   * - 6
     - 22
     - 38
     - 1519 to the maximum (``AN_MAX_LEN`` on receive, 9,216 on transmit)
   * - 7
     - 23
     - 39
     - runt
   * - 8
     - 24
     - 40
     - oversize

The gap bins take the gap of each record as defined for the decoder (bytes
from the previous terminate to the start, saturating at 65,535). A stream at
line rate with a 12-byte gap shows gaps of 12 plus or minus the deficit idle
count (5 to 19 bytes), which bin 1 holds. Bin 0 holds gaps below that
minimum, and the last bin holds the saturated value of long idle periods and
of the first frame after a reset.

.. list-table::
   :header-rows: 1

   * - Bin
     - Index
     - Gap in bytes
   * - 0
     - 48
     - 0-4
   * - 1
     - 49
     - 5-19
   * - 2
     - 50
     - 20-63
   * - 3
     - 51
     - 64-255
   * - 4
     - 52
     - 256-1023
   * - 5
     - 53
     - 1024-4095
   * - 6
     - 54
     - 4096-16383
   * - 7
     - 55
     - 16384-65534
   * - 8
     - 56
     - 65535

Index 64 is TX_CSUM_SKIP (see Port counters). Other indices up to 127
(0x480-0x7FC) are reserved and answer SLVERR.

Per-stream snapshot
~~~~~~~~~~~~~~~~~~~

SNAPSHOT also captures the sequence results, the latency and delay-variation
results and the latency histograms of all 1,024 streams, as of the same cycle
as the port counters. A snapshot holds exactly the records counted in the
RX_FRAMES of that snapshot, whatever stage of the analyzers they were in when
the command came. The per-stream results and histograms are only read from the
snapshot, so a read never tears and every word of a stream belongs to one
snapshot.

The snapshot is taken by copy-on-write. Each stream has a copied flag in
flip-flops, and every SNAPSHOT clears all of them. The first update of a
stream after the snapshot first saves the stream's whole row (results and all
16 bins) into a second RAM and sets the flag. A read of a stream that is not
yet copied is answered from the live row. The per-stream valid flags of the
clears are copied with each snapshot, and snapshot reads and saves use that
copy. An RX_STATE_CLEAR or RX_COUNT_CLEAR therefore never changes what the
snapshot reads, whether or not the stream has received traffic since.

* A SNAPSHOT together with RX_STATE_CLEAR or RX_COUNT_CLEAR in one write
  snapshots the state before the clears, and the snapshot and the clears cut
  at one point. A record accepted in the cycle of that write is therefore
  counted after the clears, unlike a record in the cycle of a clear alone,
  so every record is counted exactly once.
* Before the first SNAPSHOT after the whole-block reset or a receive path
  reset, every stream reads its initial state, as after RX_STATE_CLEAR.
* A second SNAPSHOT replaces the first for every stream, including streams
  without traffic between the two.
* ``X`` of a stream without a record since its last state clear before the
  snapshot reads the AN_FIRST_SEQ in force at the read, as in the live rule.
* Reads wait 7 cycles after a SNAPSHOT reaches the analyzers, until every
  record taken into the snapshot has been saved.

Capture
-------

The capture unit writes received frames into a ring of 65,536 bytes. Each
frame becomes a record of a 16-byte header followed by the frame's first
bytes. The host arms the capture, a trigger marks one record, and the ring
stops a programmed number of records later. The host then reads the records
through the capture window.

Records
~~~~~~~

A record starts at a ring offset that is a multiple of 8. It holds the
header, then the first ``S = min(L, SLICE)`` bytes of the frame, then zero
bytes up to the next multiple of 8, so it occupies ``16 + 8 * ceil(S / 8)``
bytes. The next record starts right after it. Offsets wrap from 65,535 to 0,
and a record may wrap. Frame byte ``i`` is at record offset ``16 + i``, and
ring byte ``o`` is bits ``8(o mod 4)+7`` to ``8(o mod 4)`` of the window word
at ``0x80000 + 4 * floor(o / 4)``. The header is four such 32-bit words.

.. list-table::
   :header-rows: 1

   * - Offset
     - Bits
     - Field
   * - 0
     - 31:0
     - RX_SEC, receive stamp seconds
   * - 4
     - 31:0
     - RX_NS, receive stamp nanoseconds
   * - 8
     - 13:0
     - LEN, the frame length ``L``
   * - 8
     - 14
     - LOST, the sequence verdict is in order with ``d > 0``
   * - 8
     - 15
     - LAT_RANGE, the frame is tracked and its latency is invalid
   * - 8
     - 29:16
     - STORED, ``S``
   * - 8
     - 30
     - TRIGGER, this record is the trigger record
   * - 8
     - 31
     - 0
   * - 12
     - 15:0
     - STREAM, the signature's stream number, 0 without a good signature
   * - 12
     - 23:16
     - RX_FRAC, the 8 fraction bits of the receive stamp
   * - 12
     - 24
     - FCS_ERR
   * - 12
     - 25
     - RUNT
   * - 12
     - 26
     - OVERSIZE
   * - 12
     - 27
     - CODE_ERR
   * - 12
     - 28
     - SIG_OK, the signature is good
   * - 12
     - 31:29
     - SEQ, the sequence class: 0 in order, 1 reordered, 2 duplicate, 3 late,
       4 untracked (good signature, stream 1,024 or more), 7 none

The stamp, ``L`` and the five flags of word 12 are those of the frame's record
under Delineation. SEQ is 7 for every frame that is not tracked or untracked.
The bytes are the frame bytes as delivered at the receive port after the SFD,
with the FCS when it lies within ``S``.

Frames that are not written
~~~~~~~~~~~~~~~~~~~~~~~~~~~

While the capture runs, every delineated frame gives a record, however many
frames end in one receive word. The records of a word follow each other in the
order in which their frames end. A frame is skipped only when the capture
already holds 28 records as it starts. It is counted in CAP_SKIP_BUSY, takes
no room in the ring, gets no record number and never triggers.

A record is held from the start of its frame until its header is in the ring.
Frames that start in one word take their places in column order. Headers go
into the ring one at a time and in record order, at least 12 cycles after
their frame ended at the receive port, so a frame that starts fewer than 12
cycles after another frame ended still finds that record held. Each header
goes in no later than 24 cycles after its frame ended or one cycle after the
header before it. Frame bytes and ring reads come first, so a header can also
wait until the frame being received has ended, and one cycle for each ring
read. These rules give the following bounds:

* Frames of 64 bytes or more are never skipped, at any gap and any slice.
* A frame that starts after 64 cycles in which no frame ended or was being
  received is kept, and so are the 27 frames after it, whatever their lengths
  and spacing.
* At the decoder's highest rate, a start in byte 0 of every column so that
  each start cuts the frame before it, a burst keeps its first 28 frames. The
  frames after them that start fewer than 12 cycles after the burst's first
  frame ended are all skipped.
* Runts that keep ending at more than one a cycle on average are skipped once
  the 28 places are taken, and about one a cycle is then kept.

CAP_SKIP_WORD is kept at its address for software and always reads 0.

Arming, triggers and stop
~~~~~~~~~~~~~~~~~~~~~~~~~

The capture is idle after reset. ARM sets the ring to empty, takes every capture
configuration register as it is at that moment, and starts the capture. Later
writes to the configuration act at the next ARM. An ARM while the capture runs
restarts it. The records written since the ARM are numbered ``r = 0, 1, 2,
...``. Record ``r`` starts at ``P_r``, with ``P_0 = 0`` and ``P_{r+1} = P_r +``
the size of record ``r``, modulo 65,536.

A record completes when its sequence and latency verdicts are in. Records
complete in record order, and each is judged for a trigger when it completes.
The first record ``T`` with ``T >= PRE`` that meets one of these conditions
while the capture is armed and not yet triggered is the trigger record:

* it has a class selected in CAP_TRIG_MASK,
* MATCH is selected and the frame matches the field pattern,
* a host TRIGGER is pending.

Records before record ``PRE`` never trigger and are written like any other,
and a host TRIGGER written before then waits for record ``PRE``. Record ``T``
has its TRIGGER bit set. The capture then writes ``POST`` more records and
stops, so with ``POST = 0`` it stops at record ``T``.

.. list-table:: Trigger classes
   :header-rows: 1

   * - Bit
     - Class
     - Condition
   * - 0
     - FCS
     - FCS_ERR
   * - 1
     - runt
     - RUNT
   * - 2
     - oversize
     - OVERSIZE
   * - 3
     - code error
     - CODE_ERR
   * - 4
     - lost
     - LOST
   * - 5
     - duplicate
     - SEQ = 2
   * - 6
     - reordered
     - SEQ = 1
   * - 7
     - late
     - SEQ = 3
   * - 8
     - latency out of range
     - LAT_RANGE
   * - 9
     - field match
     - The frame matches the pattern

With ``m_i`` and ``d_i`` the bytes ``i = 0`` to 15 of CAP_MATCH_MASK and
CAP_MATCH_DATA and ``k`` the CAP_MATCH_OFFSET, a frame matches when for every
``i`` with ``m_i != 0``, ``k + i < L`` and ``(b[k+i] & m_i) = (d_i & m_i)``,
where ``b`` are the frame bytes as received (the slice does not apply). An
all-zero mask matches every frame.

STOP stops the capture at once. Records that completed before it are kept,
and no record is written after it.

When the capture stops after a trigger, the ring holds the records from ``T -
PRE`` to the last record that completed, which is ``T + POST`` unless a STOP
came first. CAP_FIRST_POS is ``P_{T-PRE}``, CAP_TRIG_POS is ``P_T`` and
CAP_WRITE_POS is the end of that last record. When it stops on STOP without a
trigger, the ring holds the last ``min(PRE, N)`` records of the ``N`` written,
from CAP_FIRST_POS to CAP_WRITE_POS. In both cases the records are whole
only if ``PRE + POST + 2`` records fit in 61,440 bytes, that is ``(PRE + POST
+ 2) * (16 + 8 * ceil(SLICE / 8))`` is at most 61,440 for the longest frames
received. The host must keep to this. Otherwise the oldest of
them may be overwritten. The other 4 KiB holds the records in flight.

Status and host reads
~~~~~~~~~~~~~~~~~~~~~

CAP_STATUS shows ARMED from ARM until the capture stops, TRIGGERED from the
completion of record ``T`` until the next ARM, STOPPED from the stop until the
next ARM, and WRAPPED once the records written since the ARM add up to 65,536
bytes or more, so a record that ends exactly at the ring's end sets it. CAP_WRITE_POS is the end of the last record that completed,
CAP_RECORDS the number of records written since the ARM and CAP_TRIG_INDEX is
``T``. CAP_TRIG_POS and CAP_TRIG_INDEX are valid while TRIGGERED is set, and
CAP_FIRST_POS while TRIGGERED or STOPPED is set. STOPPED is shown, and ARMED
cleared, only once every header of the kept records is in the ring.

A read of the ring returns its contents at the time of the read. While the
capture runs, the frame bytes of a record are written as they arrive and the
header when the record completes, and newer records overwrite older ones. A
read of a record before it completes can therefore return an old header, and a
record may change between two reads. Reads never change the ring. Once
STOPPED is set the ring does not change until the next ARM. A ring read is
answered after 8 to 10 cycles, and a capture register access after 6 cycles.

Command timing
~~~~~~~~~~~~~~

Every CAP_CMD bit acts in one cycle between the acceptance of the write and
its response. A record completes after its frame has ended at the receive
port and no more than 64 cycles later.

* ARM: frames whose start character reaches the receive port after the
  response are captured. Frames whose start came before the acceptance are
  not.
* STOP and TRIGGER: a frame that ended at the receive port 64 cycles or more
  before the acceptance has completed before the command acts, and a frame
  that ends after the response completes after it.
* TRIGGER while the capture is not armed, or already triggered, is ignored.
  STOP while it is not running does nothing. STOP or TRIGGER written together
  with ARM are ignored.

Registers
---------

Access rules
~~~~~~~~~~~~

Addresses are byte addresses. Every access is one aligned 32-bit word with all
four write strobes set. A misaligned address, a partial strobe, an unmapped
address, a write to a read-only location, a write of any value but 2 to
``TOD_INC_NS`` or a write to ``TOD_SLEW_FRAC`` outside -2^28 to 2^28 gets
SLVERR and changes nothing. A read with SLVERR returns 0. A read of a
write-only location returns 0 with OKAY. Bits outside a register's fields
read 0 and are ignored when written. An error reported by the unit behind a
window is returned as SLVERR. A STREAM_CMD with OP 0 or 3 is answered OKAY and
does nothing.

The port handles one write and one read at a time. ``o_axil_awready`` is low
from the acceptance of a write's address and ``o_axil_wready`` from the
acceptance of its data, each until the write's response is accepted, and
``o_axil_arready`` likewise for a read. Address and data of a write may come in
either order or together. All accesses are performed in the order of
acceptance. A read accepted in the same cycle as the last half of a write is
performed after the write.

Response times count the cycles from the acceptance of an access (for a
write, of the later of its address and data) to the first cycle of its
response. An access accepted before the access ahead of it is answered counts
from the cycle before that answer. A register access is answered after 4
cycles, and waits longer only where stated for ``STREAM_CMD``,
``STREAM_COMMIT`` and ``ABS_SKIP_COUNT``. The stream table and the memory
windows wait for the unit behind them and take the times given with them. An
access answered with SLVERR takes no longer than the same access answered with
OKAY.

While the transmit path is held in reset, the template window and
``STREAM_CMD`` (reads too) answer SLVERR. While the receive path is held in
reset, the result and histogram windows, the capture registers and the
capture ring answer SLVERR.

Map
~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Region
   * - 0x00000-0x00FFF
     - Control and status registers
   * - 0x01000-0x01FFF
     - Analyzer configuration (shadowed)
   * - 0x08000-0x0FFFF
     - Stream table, 256 streams of 128 bytes (shadowed)
   * - 0x10000-0x17FFF
     - Stream table extension, 256 streams of 128 bytes (shadowed)
   * - 0x20000-0x3FFFF
     - Template memory, 128 KiB
   * - 0x40000-0x5FFFF
     - Per-stream results, 1,024 streams of 128 bytes
   * - 0x60000-0x7FFFF
     - Per-stream latency histograms, 1,024 streams of 128 bytes
   * - 0x80000-0x8FFFF
     - Capture ring, 64 KiB, read-only
   * - others
     - Unmapped

Offsets of the control and analyzer configuration regions that their tables
do not list are unmapped.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x56544741
     -
   * - 0x004
     - VERSION
     - RO
     - 0x00010001
     - [31:16] major and [15:0] minor release number (1.1)
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] TX_RESET holds the transmit path in reset, [1] RX_RESET the
       receive path
   * - 0x00C
     - CMD
     - WO
     -
     - Write 1 to act: [0] STREAM_COMMIT, [1] AN_COMMIT, [2] SNAPSHOT,
       [3] PORT_CLEAR, [4] RX_STATE_CLEAR, [5] RX_COUNT_CLEAR
   * - 0x010
     - STATUS
     - RO
     - 0
     - [0] COMMIT_BUSY, [1] TX_IN_RESET, [2] RX_IN_RESET, [3] ACTIVE_BANK,
       [4] TOD_WAIT (a SET or STEP has not yet taken effect)
   * - 0x014
     - STREAM_CMD
     - WO
     -
     - [7:0] STREAM, [9:8] OP (1 start, 2 stop), [16] ALL (every stream)
   * - 0x018
     - START_KEY_LO
     - RW
     - 0
     - Schedule time of the first frame, bits 31:0
   * - 0x01C
     - START_KEY_HI
     - RW
     - 0
     - [15:0] bits 47:32
   * - 0x020
     - STIME_LO
     - RO
     -
     - Schedule time bits 31:0. Reading it latches STIME_HI.
   * - 0x024
     - STIME_HI
     - RO
     -
     - [15:0] schedule time bits 47:32, as latched
   * - 0x028
     - PORT_IPG
     - RW
     - 12
     - [7:0] port gap in bytes
   * - 0x040
     - TOD_SEC
     - RO
     -
     - Seconds. Reading it latches TOD_NS and TOD_FRAC of the same cycle.
   * - 0x044
     - TOD_NS
     - RO
     -
     - As latched
   * - 0x048
     - TOD_FRAC
     - RO
     -
     - As latched
   * - 0x04C
     - TOD_INC_NS
     - RW
     - 2
     - Only 2 is accepted
   * - 0x050
     - TOD_INC_FRAC
     - RW
     - 0x8F5C28F4
     -
   * - 0x054
     - TOD_SET_SEC
     - RW
     - 0
     -
   * - 0x058
     - TOD_SET_NS
     - RW
     - 0
     -
   * - 0x05C
     - TOD_STEP_SEC
     - RW
     - 0
     - Signed
   * - 0x060
     - TOD_STEP_NS
     - RW
     - 0
     - 0 to 999,999,999
   * - 0x064
     - TOD_SLEW_FRAC
     - RW
     - 0
     - Signed, -2^28 to 2^28 accepted
   * - 0x068
     - TOD_SLEW_CYCLES
     - RW
     - 0
     -
   * - 0x06C
     - TOD_CMD
     - WO
     -
     - Write 1 to act: [0] SET, [1] STEP, [2] SLEW
   * - 0x070
     - TOD_STATUS
     - RO
     - 0
     - [0] SLEW_ACTIVE, [1] PPS_SEEN
   * - 0x074
     - PPS_SEC
     - RO
     - 0
     -
   * - 0x078
     - PPS_NS
     - RO
     - 0
     -
   * - 0x07C
     - PPS_FRAC
     - RO
     - 0
     -
   * - 0x080-0x09C
     - STREAM_RUNNING
     - RO
     - 0
     - Bit ``b`` of word ``w`` is stream ``32w + b``
   * - 0x100-0x11C
     - MIX_LEN_0 to MIX_LEN_7
     - RW
     - 64, 128, 256, 512, 888, 1024, 1280, 1518
     - [13:0] length of mix entry ``i`` at ``0x100 + 4i`` (shadowed)
   * - 0x120-0x13C
     - MIX_WEIGHT_0 to MIX_WEIGHT_7
     - RW
     - 1
     - [7:0] weight of mix entry ``i`` at ``0x120 + 4i`` (shadowed)
   * - 0x140
     - ABS_SKIP_SELECT
     - RW
     - 0
     - [7:0] stream whose skip count ABS_SKIP_COUNT shows
   * - 0x144
     - ABS_SKIP_COUNT
     - RO
     - 0
     - Skipped absolute-time key indices of the selected stream, saturating
       at 2^32 - 1
   * - 0x200-0x2FF
     - Capture registers
     -
     -
     - See below
   * - 0x400-0x47C
     - Port counters
     - RO
     - 0
     - Counter ``i`` of the last snapshot at ``0x400 + 8i`` (bits 31:0) and
       ``0x404 + 8i`` (bits 63:32)
   * - 0x480-0x7FC
     - Port histograms
     - RO
     - 0
     - Bins as counters 16 to 127 (see Port histograms), and TX_CSUM_SKIP as
       counter 64 at 0x600

Analyzer configuration
~~~~~~~~~~~~~~~~~~~~~~

Writes go to a shadow copy and reads return it. AN_COMMIT copies the whole
shadow into the active copy in one cycle. Records accepted by the analyzers
from the next cycle on use the new values.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x1000
     - AN_FIRST_SEQ
     - 0
     - Expected sequence after a state clear
   * - 0x1004
     - AN_MAX_LEN
     - 9216
     - [13:0] longest frame that is not oversize
   * - 0x1008
     - AN_SIG_OFFSET
     - 0
     - [5:0] bytes between the signature's end and the FCS (0 to 63)
   * - 0x1040 + 4i
     - AN_LAT_EDGE ``i`` (0 to 14)
     - 0
     - Latency histogram edge ``Ei`` in nanoseconds
   * - 0x107C
     - reserved
     - 0
     - Reads 0, writes are ignored

Stream table
~~~~~~~~~~~~

Stream ``s`` occupies 0x08000 + 128s (words 0 to 31) and 0x10000 + 128s
(extension words 0 to 31). Writes go to the shadow bank and reads
return it. A host access to the table is answered after 5 cycles while
``COMMIT_BUSY`` is clear. STREAM_COMMIT makes the shadow bank active for every
stream in the cycle of its write response, and no frame is released in that
cycle. Frames released to the builder before it keep their old configuration
whole. Frames not yet released are generated again with the new one: sequence
numbers, lengths and repeat counts continue from the last released frame, the
next key is the last released key plus the spacing of the new configuration,
and the rate remainder restarts at 0. A stream with no frame released yet
keeps its first key. The first frame after the commit is keyed no earlier than
the schedule time of the commit (see Streams and launch keys). When the new
spacing keys the next frame before frames released before the commit, that
frame is sent after every one of them, once the release after the commit
takes it (see Order and launch), and the keys that follow it are unchanged.
``ENABLE`` is looked at only by start commands, so a commit never starts or
stops a stream. Stream commands and
STREAM_COMMIT act in the order in which their writes complete: a start
written before a commit looks at ``ENABLE``, ``MODE`` and ``START_AT`` of the
bank that was active before the commit, even when it leaves the scheduler's
command queue after it, and the commit then applies to the started stream.

After a commit, ``STATUS.COMMIT_BUSY`` is set until no released frame holds
the old configuration and the new active bank has been copied into the new
shadow. While it is set, accesses to the stream table and a further
STREAM_COMMIT wait. The wait is bounded by the time for released frames to
leave the builder plus 1,024 cycles.

``COMMIT_BUSY`` is also set after a reset of the transmit path, until the
scheduler has read every row of the active bank. The read ends no later than
400 cycles after the write response of the CTRL write that clears
``TX_RESET``, and starts again when a SET or STEP takes effect before it
ends. A start written in that time waits for the read of its own row, and a
STREAM_COMMIT written behind it waits for the whole read, so the start still
looks at the bank that was active before the commit. After the whole-block
reset ``COMMIT_BUSY`` stays clear, because the active bank holds no defined
row until the first commit.

Every word of the table stores all 32 bits as written, whatever fields it
defines. The contents are undefined after the whole-block reset until
written, and they survive the path resets.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Fields
   * - 0
     - GEN_CTRL
     - [1:0] MODE, [5:4] LEN_MODE, [8] ENABLE
   * - 1
     - LEN_A
     - [13:0]
   * - 2
     - LEN_B
     - [13:0]
   * - 3
     - LEN_STEP
     - [13:0]
   * - 4
     - GAP
     - [23:0] bytes from the terminate to the next start
   * - 5
     - PERIOD_LO
     - Rate period in bytes, bits 31:0
   * - 6
     - PERIOD_HI
     - [15:0] bits 47:32
   * - 7
     - PERIOD_REM
     -
   * - 8
     - PERIOD_DEN
     -
   * - 9
     - REPEAT
     - 0 runs until stopped
   * - 10
     - FIRST_SEQ
     -
   * - 11
     - BURST_LEN
     - [15:0] frames per burst, 0 acts as 1
   * - 12
     - BURST_GAP
     - Bytes from the terminate of a burst's last frame to the next start
   * - 13
     - LEN_SEED
     - Length generator seed, 0 acts as 1
   * - 14
     - TIME_CTRL
     - [0] START_AT, [1] STOP_AT
   * - 15
     - reserved
     - Read back as written
   * - 16
     - BLD_CTRL
     - [0] SIG_EN, [1] SIG_FROM_END, [3:2] PAYLOAD (0 incrementing, 1 PRBS,
       2 and 3 act as 0), [4] FCS_ERR
   * - 17
     - TPL_BASE
     - [10:0] in 64-byte units
   * - 18
     - TPL_LEN
     - [13:0] bytes
   * - 19
     - SIG_OFFSET
     - [13:0]
   * - 20
     - PRBS_SEED
     - [30:0]
   * - 21-31
     - builder header words
     - See the table below
   * - X0
     - START_SEC
     - Start time, seconds
   * - X1
     - START_NS
     - Start time, nanoseconds (below 10^9)
   * - X2
     - START_FRAC
     - Start time, 2^-32 ns
   * - X3
     - STOP_SEC
     - Stop time, seconds
   * - X4
     - STOP_NS
     - Stop time, nanoseconds (below 10^9)
   * - X5
     - ABS_PERIOD_SEC
     - Absolute-time period, seconds
   * - X6
     - ABS_PERIOD_NS
     - Absolute-time period, nanoseconds (below 10^9)
   * - X7
     - ABS_PERIOD_FRAC
     - Absolute-time period, 2^-32 ns
   * - X8-X15
     - reserved
     - Read back as written
   * - X16-X31
     - builder header words
     - See the table below

.. list-table:: Builder header words (modifier ``m`` is 0 to 3)
   :header-rows: 1

   * - Word
     - Name
     - Fields
   * - 21
     - IP_CTRL
     - [0] IP_EN (L3 correction), [1] IP_V6 (0 IPv4, 1 IPv6), [2] L4_EN
       (transport checksum correction), [13:8] IP_OFFSET
   * - 22 + m
     - MODm_CTRL
     - [1:0] MODE (0 off, 1 increment, 2 decrement, 3 random), [13:8] LAST,
       [20:16] WIDTH (field bits minus 1)
   * - 26 + m
     - MODm_MASK
     - Bits a random field may change
   * - 30-31
     - reserved
     - Read back as written
   * - X16 + 4m
     - MODm_START
     - First value, or the generator seed in random mode
   * - X17 + 4m
     - MODm_END
     - Wrap limit
   * - X18 + 4m
     - MODm_STEP
     -
   * - X19 + 4m
     - reserved
     - Read back as written

Template memory
~~~~~~~~~~~~~~~

The word at 0x20000 + 4i holds template bytes ``4i`` to ``4i+3``, byte ``4i``
in bits 7:0. A host access takes one builder cycle and is answered after 7
cycles.
A write is seen by builder reads that start after its response. A frame being
built while its template is written may hold bytes from before and after the
write.

Per-stream results
~~~~~~~~~~~~~~~~~~

Stream ``s`` occupies 0x40000 + 128s and is read-only. A 48-bit or longer
value is read as bits 31:0 then the rest. Every read returns the last
snapshot (see Per-stream snapshot). A read that follows a SNAPSHOT command's
response sees that snapshot. A read takes the state RAM in a cycle without a
record. A read of words 0 to 15 is answered after 15 to 19 cycles, and a read
of words 16 to 31 after 17 to 21 cycles.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
   * - 0
     - EXPECTED (``X``)
   * - 1, 2
     - WINDOW (``W``), bits 31:0 then 63:32
   * - 3
     - [6:0] ``A``
   * - 4, 5
     - IN_ORDER
   * - 6, 7
     - LOST
   * - 8, 9
     - REORDERED
   * - 10, 11
     - DUPLICATE
   * - 12, 13
     - LATE
   * - 14, 15
     - reserved, read 0
   * - 16, 17
     - COUNT in bits 31:0 and word 17 [15:0]; RANGE_ERR in word 17 [31:16]
   * - 18, 19
     - LAT_MIN
   * - 20, 21
     - LAT_MAX
   * - 22, 23
     - LAT_SUM
   * - 24, 25
     - LAT_LAST
   * - 26, 27
     - PDV_MIN
   * - 28, 29
     - PDV_MAX
   * - 30, 31
     - PDV_SUM

Latency histograms
~~~~~~~~~~~~~~~~~~

Bin ``b`` of stream ``s`` is read at 0x60000 + 128s + 8b (bits 31:0) and the
word after it ([7:0] bits 39:32, the rest 0), from the last snapshot with the
same rules as the per-stream results and the time of their words 16 to 31.

Capture registers
~~~~~~~~~~~~~~~~~

Configuration registers are read back and act at the next ARM.
Other offsets in 0x200-0x2FF are unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200
     - CAP_CMD
     - WO
     -
     - Write 1 to act: [0] ARM, [1] STOP, [2] TRIGGER
   * - 0x204
     - CAP_STATUS
     - RO
     - 0
     - [0] ARMED, [1] TRIGGERED, [2] STOPPED, [3] WRAPPED
   * - 0x208
     - CAP_SLICE
     - RW
     - 16383
     - [13:0] bytes stored per frame, 0 for the header alone
   * - 0x20C
     - CAP_PRE
     - RW
     - 0
     - [10:0] pre-trigger depth in records
   * - 0x210
     - CAP_POST
     - RW
     - 0
     - [11:0] post-trigger depth in records
   * - 0x214
     - CAP_TRIG_MASK
     - RW
     - 0
     - [9:0] trigger classes
   * - 0x218
     - CAP_MATCH_OFFSET
     - RW
     - 0
     - [13:0] frame byte of pattern byte 0
   * - 0x220-0x22C
     - CAP_MATCH_DATA
     - RW
     - 0
     - Pattern byte ``i`` in bits ``8(i mod 4)+7`` to ``8(i mod 4)`` of word
       ``floor(i / 4)``
   * - 0x230-0x23C
     - CAP_MATCH_MASK
     - RW
     - 0
     - Mask bytes, laid out as CAP_MATCH_DATA
   * - 0x240
     - CAP_TRIG_POS
     - RO
     - 0
     - [15:0] ring offset of the trigger record
   * - 0x244
     - CAP_FIRST_POS
     - RO
     - 0
     - [15:0] ring offset of the first record kept
   * - 0x248
     - CAP_WRITE_POS
     - RO
     - 0
     - [15:0] ring offset after the last record that completed
   * - 0x24C
     - CAP_RECORDS
     - RO
     - 0
     - Records written since ARM
   * - 0x250
     - CAP_TRIG_INDEX
     - RO
     - 0
     - Number of the trigger record since ARM
   * - 0x254
     - CAP_SKIP_WORD
     - RO
     - 0
     - Always 0
   * - 0x258
     - CAP_SKIP_BUSY
     - RO
     - 0
     - Frames not written because 28 records were held, since ARM

The counts wrap at 2^32. Every status and count register is cleared by ARM.

Capture ring
~~~~~~~~~~~~

The word at 0x80000 + 4i holds ring bytes ``4i`` to ``4i+3``. The window is
read-only, and a write answers SLVERR. The contents are undefined after the
whole-block reset and the receive-path reset until records are written.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - While held
     - After it ends
   * - Whole block (``i_rst_n``)
     - AXI ready and valid outputs low. Transmit port as given below.
       Receive port ignored.
     - Every register at its reset value, all streams idle, analyzer state
       cleared, schedule time and ToD from 0 (cycle numbering above). The
       AXI port accepts transfers from cycle 0, and an access reaches the
       paths no earlier than 4 cycles after its acceptance. The first word
       decoded is the one at the receive port in cycle 0.
   * - Transmit path (CTRL.TX_RESET)
     - Transmit port sends idle words. Template window and STREAM_CMD answer
       SLVERR. Other registers, the stream table, ToD and the receive path
       run on. A waiting SET or STEP takes effect (see time of day).
     - All streams idle, no frame pending, no previous frame for the port
       rule, ``D = 0``. Streams restart only on a start command.
   * - Receive path (CTRL.RX_RESET)
     - Receive port ignored, result, histogram and capture windows answer
       SLVERR. Other registers, the port counters, ToD and the transmit path
       run on.
     - Analyzer state as after RX_STATE_CLEAR, and the per-stream snapshot as
       before the first SNAPSHOT. The first word decoded is the one at the
       receive port in the cycle of the write response of the CTRL write
       that clears ``RX_RESET``, and a frame whose start came earlier is
       discarded and not counted. Frames that ended at the port within 16
       cycles before the reset asserted may be discarded too. The capture is
       idle with every status and count register at 0, its configuration
       registers keep their values, and the ring contents are undefined.

A reset of the transmit path begins in the first cycle in which the path
holds its reset values. For CTRL.TX_RESET this is the cycle after the write
response of the CTRL write that sets it, and for the whole-block reset the
cycle after the first edge at which ``i_rst_n`` is sampled low. If a frame is
being sent when a reset of the transmit path begins, the word in its first
cycle carries the error character in every byte (``ctrl`` all ones, every
data byte 0xFE), and idle words follow. From power-up the word in the first
cycle of the whole-block reset is idle or error characters, because the
frame-open state is not reset before it.

``STATUS.TX_IN_RESET`` and ``RX_IN_RESET`` show the path resets.

``i_rst_n`` must be sampled low at two or more rising edges. The path resets
always are, because each is set and cleared by its own register write.

References
----------

The framing rules with the deficit idle count, the timestamp of 32-bit
seconds and nanoseconds with its borrow on subtraction, the test signature at
the end of the frame and the frame-rate formula are taken from the thesis
*Ethernetový tester pro vysokorychlostní sítě* (Ethernet tester for high-speed
networks, Czech Technical University in Prague, 2012):

* sections 1.1.2 and 2.2.2 for the gap and the deficit idle count,
* section 2.1.3 for the signature and 2.1.4 for the latency subtraction,
* section 3.2.7, formula 3.1, for the frame rate. With the preamble and a gap
  of ``IPG`` bytes, a 100 Gb/s port carries ``100e9 / (8 * (L + 8 + IPG))``
  frames per second, 148,809,523.8 for 64-byte frames and a 12-byte gap,
* section 3.2.3 for the frame-size set 64, 128, 256, 512, 888, 1024, 1280 and
  1518 bytes,
* section 3.2.8 for the pipelined compare that delayed every programmed gap
  by one cycle (89 ns measured for 80), which the launch gate avoids by
  deciding against the time the word will have at the port.
