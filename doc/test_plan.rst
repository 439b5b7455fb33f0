Test plan
=========

Verification is class-based SystemVerilog with one transaction-level reference
model of the engine and a scoreboard, written from the specification
(*Vetch-TGA port engine interface*) without reading the RTL. The hardest units
have a testbench of their own, each with its own model written from the same
specification. Every test is self-checking, runs on a fixed seed with
assertions on, ends with a cycle watchdog, and passes only if it prints
``RESULT: PASS`` and exits cleanly. ``make test`` runs all of them and prints
one line per failure and a closing count.

Top-level environment
---------------------

The testbench in ``dv/tb`` drives the AXI4-Lite port with random valid delays
and ready stalls, decodes the transmit MII into frames with their start
position in schedule time, and loops the transmit port back to the receive
port through a channel model. The channel delays by a set number of columns
and drops, duplicates, reorders and corrupts frames at set rates, recording
what it did. The reference model plans every stream's keys, merges them in
key order, places each frame by the port rule with the DIC, builds its bytes
(template, payload, signature, FCS) and its transmit stamp from a model of the
time of day, and predicts the receive records, the sequence classes, the
latency statistics and the port counters. It also bins every latency and every
frame size and gap, and keeps a copy of the per-stream state at each snapshot.
Per-stream results are read from a snapshot, so every top-level test that
reads them writes SNAPSHOT first and compares the stream's 16 bins as well.
Its capture part takes each frame the channel delivered with the model's
verdicts, builds the record with its header and slice, and predicts the
trigger record, the status registers and the ring bytes, which the capture
tests read back through the window. The model applies the header modifiers
from each frame's number since its stream's start and the modifier state
carried across commits, then the IPv4 length fields and the incremental
checksum, in the order the specification gives. FCS and signature CRCs are
checked over DPI against zlib's ``crc32``. Templates are built by a scapy
script in ``dv/tests/cases``, and the frames of ``all_streams``,
``fbld_streams``, ``sched_mixed``, ``mix_traffic``, ``l4_stacks``,
``dr_c1_long_end`` and ``line_rate.7`` are written to pcap and dissected by
tshark.

The transport checksum is computed by the model over the frame as it leaves
the port, after the stamp and the signature CRC, from the pseudo-header and
the segment with the field taken as zero. The model also decides whether a
frame is left uncorrected and counted in ``TX_CSUM_SKIP``. Every frame whose
checksum the model holds valid is checked a second time by a receiver's sum
written in C (``tb_dpi.c``), which finds the segment from the frame's own
version, header length, protocol and length fields and must give 0xFFFF.
The pcap list marks these frames, and the dissection then requires tshark,
with UDP and TCP checksum validation on, to report the checksum as good. The
scapy script builds one template for each of the twelve stacks (IPv4 and
IPv6, no, one and two VLAN tags, UDP and TCP) from slot 8 on, with a zero
checksum field.

For the scheduler modes the model keeps each stream's generation state as the
scheduler commits it (key, rate remainder, burst position, length generator,
stepped value, last absolute-time key released or skipped), so a commit or a ToD step regenerates the expected frames from the
same state. An absolute-time frame, and frame 0 of a timed start, is expected
at the first column whose ToD is at or after its key, and its launch error is
measured in ToD. Where the specification leaves the order free (frames less
than two columns from an absolute-time frame), the scoreboard accepts either
order and no other. Every SET or STEP is expected to act within 2,616 cycles of
its write response, which is looser than the 2,600 cycles of the
specification. A test whose next absolute-time key after a SET or STEP would lie less
than 4 us ahead reports a setup error, because such a frame may be placed
behind the frames already released and start late by an amount the
specification leaves open. Frames of a stopped stream that were not yet released may
be missing, but only from the end of the stream. A ToD command is placed in its
cycle by the first transmit stamp that shows it.

The model derives the second ticks from its time of day, a SET or STEP that
changes the seconds included, and latches the last-second port counters at
each of them. A frame is counted in the cycle its start is at the transmit
port, and a record somewhere from the end of its frame at the receive port to
64 cycles later, because the specification bounds the analyzers' acceptance
only through the capture's completion time. A record that may fall on either
side of a tick therefore widens the expected value into a range, which the
final counter check of every test applies.

The capture part follows the rule that a frame is skipped only when 28
records are held as it starts. A record is held from its frame's start until
its header is in the ring, which is in record order, one a cycle, 12 to 24
cycles after the frame's end, later by the frames being received and the ring
reads. The model keeps the earliest and latest cycle of each header and marks
each frame as surely kept, surely skipped or open. Where frames are open, the kept records
are walked from CAP_FIRST_POS and matched by their stamps, every surely kept
frame must be among them, and CAP_SKIP_BUSY must lie within the model's
bounds.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``reg_smoke``
     - ID, VERSION, reset values, access types, every SLVERR case, the read
       latches, the result window after reset, path resets with an access in
       the first cycle after each ends, and writes of 0, 1 and 3 to
       ``TOD_INC_NS``, which get SLVERR and leave it at 2
   * - ``reg_phase``
     - The testbench's register-port driver with requests raised at a rising
       edge, at a falling edge, a quarter cycle after each and at the time of
       an edge reached by a delay, without and then with random delays and
       ready stalls: a write, a read and both together at each point. A
       handshake count kept apart from the driver must show each request taken
       exactly once, in the cycle the driver reports, with the written value
       read back
   * - ``line_rate``
     - One fixed-gap stream, 100,000 frames of 64 bytes at a 12-byte gap
       (seed 1): every start, byte and stamp against the model, the count of
       frames and idle bytes, the DIC bound, the measured frame rate. Seeds 2
       to 5 vary the port gap, the length, the loopback through the analyzers
       and the increment (a port clock 20 ppm fast). Seeds 6 and 7 turn on the
       UDP checksum correction of the untagged IPv4 template and loop back
       through the analyzers: 10,000 frames of 64 bytes, whose end signature
       covers the field, so every frame is counted in ``TX_CSUM_SKIP`` and
       once by the analyzer, and 3,000 frames of 66 bytes, the shortest with
       both correct, every checksum valid by the receiver's sum and by tshark
   * - ``launch``
     - Rate streams at many phases and periods, keys inside the previous
       frame: first legal column at or after the key, never early, error under
       0.64 ns on a free port
   * - ``loopback``
     - Transmit through the channel into receive with drops, duplicates,
       reorders and corrupted frames: per-stream results and port counters
       against the model (seed 5 from a random start state, seed 9 with the
       RAM wrappers mapped to the macros)
   * - ``latency``
     - Fixed-delay channel, 2,048 frames over all 1,024 receive streams, a
       seconds rollover between the stamps: every latency equals the channel
       delay within 0.64 ns (seed 2 with the RAM wrappers mapped to the
       macros)
   * - ``rx_errors``, ``rx_clear``
     - Runts, code errors, FCS errors, oversize frames, latencies out of
       range, untracked streams; the counter clear that keeps the window
   * - ``tod``
     - SET, STEP, SLEW and increment changes, PPS capture, transmit stamps
   * - ``stream_ctrl``
     - ENABLE, reserved modes, repeat counts, stop, STREAM_RUNNING, ALL, a
       start key behind the lead
   * - ``dr1_gap_per_stream``, ``dr6_release_order``, ``dr_commit``,
       ``dr_state_clear``, ``dr_tod_step``
     - The design-review cases at the top (see *Design review*)
   * - ``reset_tx``, ``reset_rx``, ``reset_whole``
     - Each reset alone in mid-traffic, with an access in the first cycle
       after it ends
   * - ``reset_whole_frame``
     - Whole-block resets of 2 edges, and then of 3 to 5, whose first low
       edge begins each of the 15 words of a stream of 100-byte frames every
       120 bytes, and one of 8 edges inside a 1,518-byte frame. The word of
       the cycle that the first low edge begins must be the error word when
       a frame is open after the word before it and idle when none is, and
       every later word idle through cycle 0 and the 40 cycles after. The
       monitor's cut frame must hold the model's bytes up to the end of the
       word before the reset, and every frame that ended before it must
       have been sent. A loopback through the analyzers follows the last
       reset
   * - ``reset_whole_access``
     - A write and a read raised together in cycle 0, 1, 2 or 3 after a
       whole-block reset of 2 to 5 edges, both accepted in that cycle: a
       template word written and read (the read returns the written word),
       CAP_PRE written and read, CAP_CMD ARM beside STATUS (0, then
       CAP_STATUS ARMED), and a STREAM_CMD start of stream 7 beside result
       word A (OKAY and 64). A template word written in cycle 0 then reaches
       the bytes of 50 frames
   * - ``reset_whole_rx``
     - Frames on the receive wire around the end of whole-block resets of 2
       to 8 edges. Frames whose start lies in a word sampled while
       ``i_rst_n`` is low (64 bytes from column 0, 1,518 bytes from column 3,
       9,216 bytes from column 1 two cycles before cycle 0, a runt) are not
       decoded or counted, although they run on into cycle 0 and later.
       Frames from column 0 and column 3 of cycle 0 are decoded. A later
       frame of the same stream in each trial, the port counters, the port
       histograms and the stream's results against the model
   * - ``reset_ctrl_timing``
     - TX_RESET written eight times in a stream of 100-byte frames every 120
       bytes, the CTRL writes without random delays or stalls and each with
       a template read accepted in the same cycle (SLVERR). Every word up to
       the write response is the model's, the word of the cycle after it is
       the error word when a frame is open and idle when none is, and idle
       words follow while the reset is held. Some resets cut a frame and
       some find none open.
       The clearing write has a template read beside it (OKAY with the
       word), and a start raised in the cycle after its response is
       accepted in that cycle, after which the frames follow the model.
       RX_RESET twice, with a result read beside the setting write (SLVERR)
       and the clearing write (A of 64), which must be answered 4 cycles
       after its acceptance. A frame from column 3 of the cycle before that
       response is discarded, and one from column 0 of the response's cycle
       is decoded
   * - ``all_streams``
     - All 256 streams with mixed rates and lengths from 64 to 9,216 bytes,
       FCS and signature CRCs against zlib, pcap dissected by tshark
   * - ``fbld_streams``
     - All 256 streams with four header modifiers each (MAC addresses, IPv4
       addresses, UDP ports, some overlapping) and the IPv4 correction on
       untagged, single-tagged and double-tagged templates, fixed, stepped and
       9,216-byte lengths. Every frame's bytes against the model, and the pcap
       dissected by tshark with IPv4 checksum validation on, the header fields
       against the model and the IPv4 and UDP lengths against the frame length.
       Seed 2 draws another mix of widths, masks and lengths
   * - ``fbld_modes``
     - Increment and decrement across their wrap (8, 12, 16, 32 and 3-bit
       fields, plain counters, a start beyond the end), random fields that
       never change a bit outside their mask and reach every bit inside it,
       three overlapping modifiers, fields at and past ``L-4`` on 64-byte
       frames, a header with an option, a header of IHL 15 that reaches past
       byte 63 and leaves the UDP length alone, a checksum corrected to
       0x0000, a hand-made header that keeps 0xFFFF with and without a
       changed word,
       modifiers on the checksum and length fields that the correction
       overwrites, protocol and IHL taken from before the modifiers, an odd
       and an out-of-range header offset. The field sequences are also
       checked against lists written into the test
   * - ``fbld_commit``
     - Modifier settings written to the shadow bank without a commit, then
       committed, mode changes in mid-traffic that carry the state over,
       length-only commits, stop and restart from frame 0, a transmit path
       reset in mid-traffic: every frame is the next frame of its stream
       under its old or new configuration
   * - ``an_registers``
     - Latency edges (reset, shadow, commit), the reserved analyzer word, the
       histogram window and port histograms after reset, reserved histogram
       indices, the histogram window during a receive path reset
   * - ``an_snapshot_clear``
     - Snapshot, then RX_STATE_CLEAR and RX_COUNT_CLEAR, then reads of streams
       with and without traffic since; a snapshot written together with both
       clears; the initial state before the first snapshot and after a receive
       path reset
   * - ``an_two_snapshots``
     - Snapshots with a stream idle between two of them (design review DR-5),
       and with no traffic at all between them
   * - ``an_snapshot_traffic``
     - Snapshots during traffic with the delay stepped across the edges, first
       four streams at 90 % of line rate, then one stream at line rate with
       many snapshots: each snapshot's RX_FRAMES names one cut of the model's
       record order, and every result, latency bin and port histogram read
       during the traffic (one read right after the SNAPSHOT response) matches
       the model at that cut. Some snapshots are written with RX_STATE_CLEAR or
       RX_COUNT_CLEAR, and the model clears at the same cut
   * - ``an_commit_traffic``
     - Edges switched during traffic near line rate by SNAPSHOT written with
       AN_COMMIT: the snapshot at the cut named by RX_FRAMES binned with the old
       edges, every later record with the new ones
   * - ``an_port_clear_traffic``
     - SNAPSHOT written with and without PORT_CLEAR during traffic with runts,
       code errors, FCS errors and oversize frames: every port counter and
       histogram bin at each cut, the receive side cut by RX_FRAMES and the
       transmit side by TX_FRAMES, then restarted from the cut after a clear
   * - ``an_lat_edges``
     - Latencies of exactly each edge, one column below and above it and
       between edges, with the channel delay stepped through them (launches on
       every 25th column give whole nanoseconds); the bins against the edge
       rule and the model, then with edges out of order and repeated
   * - ``an_latency_hist``, ``an_loopback_all``
     - The latency run with edges around the channel delay, and a loopback of
       256 streams spread over all 1,024 receive streams with drops,
       duplicates, reorders, corruption, runts, stamps out of range and a
       stepped delay: every result word and bin of every stream against the
       model
   * - ``an_line_rate``
     - Back-to-back records of one stream at line rate whose latencies
       straddle an edge, every bin against the model
   * - ``an_port_hist``
     - Frame-size and gap histograms against the model and against their
       frame counters, then PORT_CLEAR. Seed 1 runs 2,000 line-rate frames
       of 64 bytes (every gap in one bin), stepped lengths from 64 to 9,216
       bytes with runts, code errors and oversize frames past an
       ``AN_MAX_LEN`` of 9,000, long idle periods, and a channel backlog of
       64- to 71-byte frames with gaps of 1 to 8 bytes. Seed 2 sets
       ``AN_MAX_LEN`` to 1,600 and runs 200 line-rate frames of 1,519 bytes,
       fixed lengths on both sides of every size edge (64 and 65 up to 1,518
       and 1,519, then 1,600, 1,601 and 9,216) with the same faults, where
       the transmit bins must take exactly the frames sent, a lone stream
       for each gap edge from 20 to 65,535 bytes with gaps on both sides of
       it, and the backlog with frames of 1,515 to 1,522 bytes
   * - ``cap_regs``
     - Capture register reset values and read-back, SLVERR for the ring and
       the unmapped offsets, commands while idle, ARM written with STOP and
       TRIGGER, the receive-path reset with an access in the first cycle after
   * - ``cap_classes``
     - Each trigger class alone (FCS, runt, oversize, code error, lost,
       duplicate, reordered, late, latency out of range) with faults of the
       other classes in the same traffic and one of its own ahead of ``PRE``
   * - ``cap_match``
     - Field match with partial masks at offsets whose pattern spans two
       receive words, a mask byte past the frame that never matches, and an
       all-zero mask that matches record ``PRE``
   * - ``cap_depth``
     - Exact pre- and post-trigger depths with host triggers, a trigger that
       waits for record ``PRE``, STOP without a trigger and during the
       post-trigger records (PRE 10, POST 100, trigger record 50, STOP after
       record 70 keeps records 40 to 70), TRIGGER after the trigger, commands
       after the stop, ARM while running, and ARM and TRIGGER while frames
       arrive at line rate against their acceptance windows (seed 3 from a
       random start state)
   * - ``cap_wrap``
     - Ring wrap with triggers on the record across the ring end, on the
       record that ends an exact fill and on the one at offset 0 after it
       (seed 2 with the RAM wrappers mapped to the macros)
   * - ``cap_slice``
     - Slices from the header alone to 16,383 bytes over frames of 64 to
       9,216 bytes, whole 9,216-byte frames, and the header alone at line
       rate with the largest PRE (2,047) and POST 1,500
   * - ``cap_line_rate``
     - 64-byte frames back to back at the 12-byte gap with the full slice,
       2,000 frames per run and the ring read during traffic: no record lost,
       a stop on the post-trigger depth while frames still arrive, short
       frames with code errors that end second in their receive word, and a
       STOP in traffic that keeps exactly the records its timing allows
   * - ``cap_burst``
     - 600 runts sent back to back from a backlog in the channel: every frame
       is written or counted once, CAP_SKIP_WORD reads 0, CAP_SKIP_BUSY lies
       within the model's bounds, and every kept record, walked from
       CAP_FIRST_POS and found in the model by its stamp, equals the model's
   * - ``cap_reset_rx``
     - The receive-path reset mid-capture between frames and inside a
       9,216-byte frame, SLVERR while it is held, an access in the first
       cycle after, and a new capture on the rest of the traffic
   * - ``sched_burst``
     - Burst streams with one to sixteen frames a burst, inter-burst gaps
       shorter and longer than the gap, repeat counts in bursts, with ToD steps
       and an increment change in mid-traffic that move no key
   * - ``sched_lengths``
     - Random and weighted lengths against the model's generator: the reset
       mix table, a reprogrammed one with zero weights and lengths outside 64
       to 9,216, all weights zero, ``LEN_B`` below ``LEN_A``, seed 0, and a
       restart that draws the same lengths again, mix table and stream table
       writes right behind a commit
   * - ``sched_abs``
     - Absolute-time streams with fractional periods, keys at every column
       phase and inside the previous frame, a schedule-time stream in the same
       order, a stop time, a start time in the past with its skip count
   * - ``sched_timed_start``
     - Timed starts of parked streams in three modes with a stop time and a
       stop time already passed, a commit of new start and stop times while
       parked, an immediate-start key later than the start time, then 256
       streams with one start time on a port clock 20 ppm fast: first launch
       error and stream order (DR-8)
   * - ``sched_timed_slew``
     - Timed starts while a slew of -1000 ppm runs across the sweep visit and
       the launch: frame 0 at the first column at or after its start time,
       never earlier. At this slew the column of START is not exact, so the
       later frames may follow ``key_0`` a whole number of columns off, which
       the scoreboard takes from the first of them (R1-3). Then timed starts
       under a slew of +50 ppm, which the prediction takes in, with every
       frame on its exact column (R3-5)
   * - ``sched_timed_tod``
     - A STEP back 1 ms and a SET forward 1 ms written 1.5 us before a timed
       START wait until the placed frame 0 has launched on the old time base
       (``STATUS.TOD_WAIT`` read back). A STEP back 100 us written 8 us before
       START acts at once and frame 0 starts on START on the new base. A STEP
       forward past START gives a ``key_0`` that the scoreboard takes from
       frame 0 (R1-3). A commit that moves START 1 s on while frame 0 is
       placed leaves frame 0 on the old START, and the next start parks the
       stream on the new one (R3-4). A STEP back 20 us before a stop time
       takes the stop key again, so the stream sends 20 us longer (R3-9)
   * - ``sched_abs_step``
     - A backward ToD step of 1 s with an absolute-time frame released and a
       fixed-gap stream running, then forward steps of 1 s and 1 ms: the step
       waits for the released frame, the fixed-gap stream keeps its spacing,
       skipped indices are counted (R2-1)
   * - ``sched_commit_launch``
     - STREAM_COMMIT written to act in the cycle of a launch, six times with
       new length modes, gaps, modes and builder settings: the launching frame
       keeps the old configuration, the next follows at the new spacing
   * - ``sched_commit_edges``
     - A commit that lowers REPEAT below the frames (bursts) already
       released makes the stream idle at once, a commit of another stream
       2,100 ns before a timed start leaves frame 0 on its start time, and a
       transmit reset makes a parked stream idle
   * - ``sched_abs_accuracy``
     - Eight absolute-time streams started 10^6, 3 x 10^6 and 10^12 periods
       after their start times, the last two on a port clock 20 ppm
       fast: every launch at the first column at or after its key, the
       largest error printed
   * - ``sched_abs_long_period``
     - Absolute-time periods of 4 h and of 2^48 bytes plus 5 us at the nominal
       rate, started two and one periods late: frame 0 launches, the far
       frame 1 holds nothing, a fixed-gap stream beside them keeps every
       start, and the skip counts read 2 and 1 (R1-2)
   * - ``sched_abs_set``
     - A SET 1 s back with an absolute-time frame released waits for its
       launch and applies within 2,616 cycles of its response, then a SET
       forward skips 19 indices, with ``STATUS.TOD_WAIT`` and
       ``ABS_SKIP_COUNT`` read back and a fixed-gap stream running (R2-1).
       A STEP back 600 ns with the next frame placed but not released acts
       within 16 cycles, and that frame goes out on the new base without
       holding the fixed-gap frames keyed before it
   * - ``sched_abs_commit``
     - A commit right after a launch changes ``ABS_PERIOD`` and ``START`` of a
       running stream started with ``START_AT`` (next key is the last one
       plus the new period), the same commit moves the ``START`` of a stream
       with no key yet into the past (3 indices skipped at the reload) and
       shortens the period of a third from 200 us to 10 us (the 5 keys passed
       before the reload skipped, no burst), stop times just after a key and
       exactly on one end two streams, and of two streams whose STOP has
       passed at the start, the one with START after STOP counts no skip and
       the other counts every index before the limit, and neither sends a
       frame (R1-5, R1-6, R1-8, R3-3, R3-15)
   * - ``sched_abs_tod_wait``
     - A SET waiting for a released frame and a STEP forward 1 ms written
       during the wait act together in write order, each with the values of
       its own write while the registers are written again (R1-14, R3-7),
       then a transmit reset during the wait
       of a STEP forward flushes the released frame, lets the STEP act within
       16 cycles of the CTRL write's response, clears the skip count, and a
       new start goes on from the stepped time (R1-15, R3-16)
   * - ``sched_abs_order``
     - Four absolute-time streams with periods near 3 us among 64-byte
       fixed-gap traffic, with the increment 90 ppm slow and fast and with
       slews of +50 and -50 ppm: every frame starts where the model puts it,
       the order free only within two columns of an absolute-time frame
       (R1-1)
   * - ``sched_abs_start_step``
     - A start about 10^12 periods late, whose skip takes some 250 cycles,
       with a STEP forward 1 ms written right behind it: the stream goes on
       from the first index keyed after the new time, with the skip count
       read back and no burst of passed keys (R3-17)
   * - ``sched_release_rate``
     - 20,000 frames of a fixed-gap stream of 64-byte frames at 2.875 cycles
       a frame, keyed one column off the word grid, beside a rate stream of
       PERIOD 3000 + 1/3 and a stepped stream of 64 to 1,518 bytes, 98 percent
       of the port in all: every start and byte against the model. ``+GAP``
       and ``+STEPPED_GAP`` set the gaps. It does not reproduce the pick
       fault that held one stream to a release every 4 cycles, which only
       unit ``sched_pick`` shows
   * - ``sched_cmd_order``
     - Starts queued behind stop commands (one to every stream), written just
       before or just after a STREAM_COMMIT that flips ``ENABLE``: each start
       reads the bank of its place in the write order (R1-13)
   * - ``sched_cmd_order_reset``
     - A start of stream 250 written right after ``TX_RESET`` clears, while
       the scheduler still reads the table, and a STREAM_COMMIT written
       behind it that clears ``ENABLE``: COMMIT_BUSY reads 1 before the
       commit, and the stream sends its 20 frames against the model
       (R3-19). On a copy of the RTL without the hold of the commit (a
       deliberate test bug, not kept) the start was dropped and the test
       failed
   * - ``sched_cmd_race``
     - 24 trials, each with a start and a STREAM_COMMIT written back to back
       with no idle cycle between the writes, behind up to five stops of
       idle streams (the first of them to every stream in every other group
       of trials), while the started stream runs and is being released, and
       ``ENABLE`` flipped by the commit: START then COMMIT, COMMIT then
       START, START of one stream, COMMIT, START of another, and STOP, START,
       COMMIT. A start written before the commit reads the old bank and the
       commit then applies to the restarted stream (new length, gap and
       FIRST_SEQ). ``STREAM_RUNNING`` is read 600 cycles after the writes.
       On a copy of the RTL whose queued commands no longer look at the bank
       active at the commit (a deliberate test bug, not kept), this test and
       ``sched_cmd_order`` both still passed, so neither is shown to reach
       that race
   * - ``sched_cmd_bank_race``
     - 48 trials of a start and a STREAM_COMMIT of one stream written back
       to back, with ENABLE flipped by the commit, while stream 0 is being
       released: an idle stream enabled only in the old bank starts at
       START_KEY with the new length, gap and FIRST_SEQ, one enabled only in
       the new bank stays idle, and a running stream enabled only in the old
       bank restarts with the new configuration. The raced stream steps
       through the table (1 to 255), so that the copy of its row into the new
       shadow falls at different times after the commit, 0 to 7 stops are
       queued ahead of the start (the first to every stream in every other
       round), and the pair moves over stream 0's releases cycle by cycle.
       A STOP is not raced, because its outcome does not depend on the bank
   * - ``sched_all_start_race``
     - 40 trials of a START of every stream (``ALL``), a START of a stream
       from 0 to 7 and a STREAM_COMMIT that flips that stream's ENABLE,
       written back to back with 0 to 8 idle cycles between the writes. A
       runner on a random stream from 8 to 255 keeps running with ENABLE
       clear, so the start of every stream walks past it, and up to five
       random streams with ENABLE set in both banks start at START_KEY. Both
       starts read the bank active before the commit: the low stream stays
       idle when the commit sets its ENABLE, and starts at START_KEY when the
       commit clears it. Every start against the model, and
       ``STREAM_RUNNING`` 300 cycles after the commit. It passes on the
       design. On a copy of the RTL whose starts read ENABLE, MODE and
       START_AT from the cached configuration instead of the snapshot taken
       at the commit (the planted fault of the ``order_race`` unit case, a
       deliberate test bug, not kept) it fails in its first trial with the
       low stream running, so it reaches the race
   * - ``sched_reset_start_race``
     - 28 trials of a START and a STREAM_COMMIT that flips the stream's
       ENABLE, written back to back 0 to 400 cycles after the write that
       clears TX_RESET, on streams from 0 to 255, with the reset in the
       traffic of another stream. The start reads the bank active before the
       commit: a stream enabled only in the old bank starts at START_KEY, one
       enabled only in the new bank stays idle. Before COMMIT_BUSY covered
       the scheduler's first table pass after a transmit reset, the starts
       written 3 to 80 cycles after the reset on streams 17 to 255 were
       dropped, as in the unit testbench ``sched_order_reset``. It passes
   * - ``line_rate_mix``
     - Two, four and eight fixed-gap streams of 64-byte frames share the port
       at the 12-byte gap, each keyed on its own column phase of the 84-byte
       frame grid: every start against the model, the idle bytes within 7 of
       12 per gap, the frame count and the port counters
   * - ``line_rate_pick``
     - Six (seed 1) or eight (seed 2) fixed-gap streams of 64-byte frames,
       each keyed every 84 N bytes, fill the port at the 12-byte gap. First
       keys lie off the 84-byte frame grid by 1 to 83 bytes, two streams start
       400 periods late, and a commit that changes only an idle stream
       regenerates every running stream in mid-traffic. Every start against
       the model, the frame count, and 12 idle bytes per gap within 7 while
       every stream runs. A period of 76 N bytes would overbook the port by a
       tenth, since each frame takes 84 bytes of wire
   * - ``sched_reload_other``
     - Streams 1 to 255 on absolute keys with periods of 51.2 us, packed 16 to
       each 200 ns window of the first 3.2 us of a period, beside stream 0,
       which keys a 64-byte frame every 200 ns at the start of each window
       (seed 1) or runs at line rate for 15 us around each event (seed 2). A
       STEP of +32 s (625,000 indices skipped, 20 bits), or of 2^30 s on seed
       3 (about 2 x 10^13 indices, 45 bits, so that the searches can outlast
       the lookahead), is followed by a commit that halves the period. Each
       event lies 9 us into a period, where no key lies within the load's
       skip limits up to B cycles later or at the commit's release limit. Every frame of stream 0 must start at the column of its model
       key, compared directly since the scoreboard's port rule would hide a
       late key on a busy port, and every absolute-time start and skip count
       is the model's. Periods of 1 us with 255 streams would overbook the
       port 1.7 times
   * - ``sched_abs_step_all``, ``sched_abs_set_all``,
       ``sched_abs_start_past``, ``sched_abs_commit_all``
     - 256 absolute-time streams at 1 us (seed 1) and 100 ns (seed 2), keyed
       evenly over one period, on a port they overbook: a STEP of +1 s, a SET
       back 1 s (nothing sent, nothing skipped) followed by a SET forward, a
       start of all 256 with START 10 s in the past, and a commit from 2 us to
       the shorter period. Frames are recorded rather than scored, since the
       launch order of an overbooked port is not predicted. Every stream's
       sequence runs on without a gap and no frame starts before its key. The
       first key after the event is given by the skip count read back. With
       no index skipped its candidate (START, or the last key plus the period)
       must lie at or after T(e) plus 2,400 ns at a start and 1,000 ns at a
       reload. A skip must have been due at some cycle up to T(e + B) and end
       at the first key at or after that cycle's time plus 2,400 ns (R3-2).
       After the commit a frame is new when it was not released before the
       commit: frames keyed within the lookahead at the commit's first
       possible cycle were, frames keyed past it at the last possible cycle
       were not, and for a frame in between the launches and the skip count
       decide. The launch of the last stream to run again is printed
   * - ``sched_abs_skip_sat``
     - Starts 10^10, 2^32 + 5 and 2^32 - 3 periods in the past: the first two
       skip counts read 2^32 - 1, the third is exact, every frame starts at
       its key, and a STEP that skips more leaves all three at 2^32 - 1
       (R3-14)
   * - ``sched_tod_wrap``
     - The time of day runs into the 2^32 s wrap with absolute-time keys on
       both sides, an absolute-time STOP after the wrap, and fixed-gap timed
       starts and stops on either side, every start against the model. Then
       a STEP of about +1 ms across the wrap skips and counts the passed keys
       (R3-8)
   * - ``sched_tod_overbooked``
     - A STEP and a SET forward with a fixed-gap stream keyed every 72 bytes
       overbooking the port beside eight absolute-time streams, at the
       nominal increment and then at 2 ns, the lowest increment that
       ``TOD_INC_NS`` takes: each takes effect no later than 2,600 cycles
       after its write response, and no frame starts before its time-of-day
       key, frames freed by the 2,560-cycle wait limit included (R3-6). At 2 ns
       the commands waited about 1,350 cycles, so the limit was not reached
       and no frame was freed by it
   * - ``sched_timed_near_step``
     - A STEP of +1 us, -10 us or -1 us, or a SET past START or 300 ns before
       it, written 2.2 or 3.6 us before a timed START, when frame 0 is placed
       and not yet released: ``STATUS.TOD_WAIT``, read back to back, clears
       before frame 0 starts and within 2,600 cycles, frame 0 never starts
       before START, starts at the first column at or after START when START
       lies 4,096 ns or more after T(m), and otherwise no later than T(m) +
       4,096 ns (R3-9). For a STEP, ``m`` is taken as the response of the
       first read of ``STATUS.TOD_WAIT`` that returns 0
   * - ``sched_timed_commit_visit``
     - The test finds the sweep visits of its rows from frames 0 placed by
       them, then gives eight high and two low rows a START 10 ns beyond
       4,096 ns at a visit and writes a commit that changes nothing (or an
       idle stream) from 520 cycles before to 80 cycles after the visit that
       places frame 0, in steps of 15 cycles. Frame 0 must start at the
       first legal column at or after START, and frames 0 must start in the
       order of their START columns. It failed with the pass after a commit
       at row 0 (frames 0 up to 56 columns late and out of order)
   * - ``sched_hold_walk``
     - Stream 5 runs fixed-gap 64-byte frames keyed 1,000 bytes apart with
       ENABLE cleared by a commit, and each round writes starts of every
       stream back to back (three in seed 1, eight with the command queue
       full in seed 2, five behind a STREAM_COMMIT in seed 3, eight behind a
       commit with 9,216-byte frames at about 60 % load in seed 4). Every
       frame of stream 5 must start at its key, and a second stream with
       ENABLE, restarted by each start, must lose exactly its frames not
       released by the last write's response and start again at its new first
       key. Seeds 5 and 6 restart a stream in each of the 16 groups with
       every start, the longest hold by commands, with 64-byte and with
       9,216-byte frames. Seeds 1 to 4 failed with the walk of 256 streams
       (frames up to 5,234 columns late)
   * - ``sched_timed_step_visit``
     - STEPs of +1 ns every 50 to 200 cycles, the last from 30 cycles before
       to 6 after the visit that places frame 0 of streams 255 and 1: frame 0
       starts at the first legal column at or after START on the time base
       in force
   * - ``sched_timed_stop_step``
     - A running fixed-gap stream whose STOP lies 80 ns inside 4,096 ns at
       the visit that takes its key, and a STEP of -1 ms from 36 cycles
       before to 4 after that visit: the stream still runs
       (``STREAM_RUNNING``) after the next visit. Seed 2 writes five STEPs
       200 cycles apart, and the old key must not act 768 cycles after the
       first
   * - ``sched_timed_stop_commit``
     - A commit that moves STOP 20 us on, or clears ``STOP_AT``, written from
       20 cycles before to 8 after the visit that takes the stop key: the
       new STOP, or none, applies from the next visit
   * - ``sched_abs_accuracy`` seed 2
     - 24 absolute-time streams at the reset increment with ``ABS_PERIOD``
       3,907 increments, so each keeps its keys on one column's time, one to
       three fraction units after it or one or two before it: the largest
       launch error must stay below ``INC - 3Q`` fraction units, the step from
       column 3 to the next column 0 (R3-13)
   * - ``sched_mixed``
     - All 256 streams in the four modes with fixed, stepped, random and
       weighted lengths, timed starts and stops, looped back through the
       analyzers, pcap dissected by tshark. Seed 2 leaves out absolute-time
       mode
   * - ``mix_traffic``
     - All 256 streams on the IPv4 templates with no, one and two VLAN tags
       and with an IPv4 option, four header modifiers each and the IPv4
       length and checksum correction, mostly random and weighted lengths up
       to 9,216 bytes, timed starts and stops, absolute-time keys at random
       column phases, looped back through the analyzers, every frame's bytes
       against the model and the pcap dissected by tshark with IPv4 checksum
       validation. A STREAM_COMMIT during traffic changes the lengths,
       spacing and payload of up to 24 streams and restarts the rate
       remainders. It is placed where no changed stream has a frame keyed
       within the release lead, so the model knows which frames kept the old
       configuration. Seed 1 mixes the four modes, seed 2 modes 0 to 2, and
       seeds 3 to 6 run each mode alone
   * - ``mix_commit_launch``
     - STREAM_COMMIT written to act within five cycles of a launch, six times
       each for a burst stream (burst length, gaps, length modes, payload,
       signature place) and an absolute-time stream (period, start time,
       length modes): the launching frame keeps the old configuration, the
       next follows it at the new spacing, an absolute-time stream at the
       launching frame's key plus the new period, and a switch from random
       into stepped lengths steps on from the stepped value. Seed 2 leaves
       out the absolute-time stream. Seed 3 (``+DENSE``) adds streams 3 to
       34, eight in each mode with 64 to 1,422-byte frames, each at about
       2 % of the port (the absolute-time ones at 0.3 to 2.6 %), whose
       configurations the commits leave alone, so the commits land in dense
       traffic and every frame of every stream is checked against the model.
       Eight more commits of stream 0 then act within five cycles of the
       cycle from which its next frame may be released, each with a new
       fixed length and new gaps. Either outcome is allowed, and the length
       of that frame, or another frame sent where it was due with the old
       configuration, shows which one the engine took. The frames after it
       must follow that outcome. Both outcomes occur, four times each
   * - ``l4_stacks``
     - All 256 streams over the twelve stacks with the L3 and transport
       correction, lengths from 64 to 9,216 bytes with odd ones (fixed,
       stepped by an odd step, random, the shortest correct length of the
       stack, 9,215 and 9,216), signatures from the start and from the end at
       even and odd offsets, modifiers on a MAC address, both IP addresses
       and a port, PRBS and incrementing payload. Every frame's bytes against
       the model, every valid checksum by the receiver's sum, each stack with
       written checksums, ``TX_CSUM_SKIP`` against the model, and the pcap
       dissected by tshark with UDP and TCP checksum validation. The model's
       sum is also checked against the receiver's sum on 96 random frames
       before the traffic
   * - ``l4_edges``
     - Side by side: each stack at its shortest length with an end signature
       (checksum valid) and one byte shorter (counted); untagged UDP and TCP
       over IPv4 moved to byte 2, which puts the field in the word after the
       start word from every start column; a template word that brings the
       sum to 0xFFFF, so UDP sends 0xFFFF and TCP 0x0000; signatures from the
       start over the IPv4 total length, the protocol, the addresses, one
       byte of the field, the UDP length behind an IHL 15 header and the
       IPv6 payload length, each counted, and odd starts across the TCP
       header that are not; L4_EN without IP_EN, with an offset past 44, with
       ICMP, and UDP over IPv6 with L4_EN clear, none counted; modifiers on
       the protocol, the UDP length and the checksum field; a 64-byte frame
       whose field lies past ``L-5``; two corrected frames in one word. Every
       event of the transport cover points must occur, counted by the
       scoreboard, so the coverage list runs this test for them
   * - ``dr_c1_long_end``
     - 1,518-byte frames and 9,215- or 9,216-byte frames of every stack
       with the signature at the end, the stacks spread over the four start
       columns, through the analyzers:
       every checksum valid by the receiver's sum and by tshark (design
       review DR-C1)
   * - ``dr_c2_line_rate``
     - Twelve streams of 64-byte frames, one a stack, with an end signature,
       keyed to fill the port at the 12-byte gap: every start against the
       model, the idle bytes within the DIC bound, every frame counted in
       ``TX_CSUM_SKIP`` and once in order by the analyzer (design review
       DR-C2)
   * - ``l4_commit_reset``
     - TX_RESET inside a 9,216-byte UDP over IPv6 frame, which counts in
       TX_FRAMES, and after the restart every frame correct. Then three
       commits while about 30 frames of one stream and 11 of the other are
       released: the correction off and on, the stack changed, IP_EN cleared
       under L4_EN. Every frame must be the next of its stream built whole
       from the old or the new bank, switching once a commit, and every valid
       checksum must hold
   * - ``l4_stamps``
     - Three stacks with signatures at the end, two bytes before it at an odd
       position, and from the start on the last byte of the TCP header, while
       the increment runs 90 ppm fast and 90 ppm slow, through two slews and
       two SETs that roll the seconds over at launch, once through the 32-bit
       wrap. Each command is placed by a PPS capture between two frames, so
       every stamp is known exactly, and every frame's bytes and checksum
       must follow it
   * - ``an_lone_commands``
     - AN_COMMIT, RX_COUNT_CLEAR and RX_STATE_CLEAR each written alone during
       traffic near line rate, each followed by a SNAPSHOT. The command's cut
       is the one record boundary whose replay gives the snapshot's counts
       and bins (edges that move every latency from bin 15 to bin 0 show the
       side of each record), and it must lie after every record that ended
       64 cycles before the write and before every record that ended after
       its response
   * - ``an_tx_reset_hist``
     - TX_RESET in the middle of a 1,500-byte, a 9,216-byte and a 64-byte
       frame at line rate: each frame cut by the error word counts in
       TX_FRAMES, its length in TX_BYTES and one transmit size bin, and every
       port counter and size bin equals the model afterwards
   * - ``cap_runt_second``
     - A runt trigger on runts of 0 to 15 bytes that start right after a
       64-byte frame and end in the same receive word, after frames ending in
       column 0 and column 1, ended by a terminate and by an error character:
       the trigger record is the first such runt at or after ``PRE``, with its
       TRIGGER bit at CAP_TRIG_POS, and the ring equals the model
   * - ``cap_runt_burst``
     - Bursts after quiet periods at the decoder's highest rate: empty frames
       cut by a start in every column, empty and 8-byte runts ended by an
       error character, and 64-byte frames at the least spacing. The first 28
       frames of the cut burst are kept and the next 20 skipped, no 64-byte
       frame is skipped, CAP_RECORDS and CAP_SKIP_BUSY add up to the frames
       sent within the model's bounds, the ring holds the kept records, and
       the port counters count every frame
   * - ``an_rx_reset_hist``
     - RX_RESET three times while frames of 64 to 9,216 bytes arrive: RX_FRAMES
       read while it is held names the last record counted, which must come
       after every record that ended 16 cycles before the reset and before
       every record that ended after it; the analyzers restart from their
       initial state, the first record after the reset takes the saturated
       gap, and every result, latency bin, port counter and histogram bin
       equals the model at the end
   * - ``rx_lone_clear``
     - PORT_CLEAR written with RX_COUNT_CLEAR or RX_STATE_CLEAR at random
       cycles of a line-rate stream. The port counts a record of the write's
       cycle after its clear and the analyzers before theirs, so RX_FRAMES
       read from the next snapshot is the analyzer's IN_ORDER or one more,
       and both cases must occur. The receive histograms sum to RX_FRAMES
       each time, and the engine then restarts from a quiet clear and matches
       the model
   * - ``tx_cut_hist``
     - TX_RESET in frames of 65, 127, 128, 1,518, 1,519 and 9,216 bytes: each
       cut frame counts in TX_FRAMES and with its full length in TX_BYTES and
       its size bin. A stop in a 9,216-byte and a 1,519-byte frame sends that
       frame whole and no frame that was not released
   * - ``rx_reset_hist``
     - RX_RESET between frames and inside a 9,216-byte frame after stepped
       lengths of 64 to 1,600 bytes: RX_FRAMES read from a snapshot while
       the reset is held, SLVERR from the result and histogram windows, latency
       bins of the initial snapshot in the first cycle after it, one more
       record in the saturated gap bin, and every port counter, port bin and
       result of the stream against the model
   * - ``pstat_last_second_tod``
     - The last-second counters across a SET to 8 us before a second, a SET
       within the same second (the latched values must not change), a STEP
       back and a STEP forward of whole seconds, and a PORT_CLEAR followed by
       a SET to 5 us before a second, with traffic running through each tick
   * - ``reg_access``
     - Writes to the read-only locations that ``reg_smoke`` leaves out (PPS_NS,
       PPS_FRAC, ABS_SKIP_COUNT, STREAM_RUNNING words 1 to 7, a counter's high
       word, the last words of the result and histogram windows), TOD_SLEW_FRAC
       at and just past -2^28 and 2^28, misaligned addresses and partial
       strobes in the stream table, its extension, the template window and
       three registers, each refused write leaving the old value. All 32 bits
       of every stream word and extension word read back, ACTIVE_BANK after
       three commits, and the shadow copied from the new active bank at each
       commit (a word written between two commits survives the third).
       STREAM_CMD with OP 0 and 3, alone and with ALL, starts nothing, and
       STREAM_CMD reads answer SLVERR while TX_RESET is held
   * - ``reset_values``
     - Every writable register set away from its reset value, a slew running,
       a PPS captured, two streams running (one of them absolute-time with a
       skip count), the analyzers holding results and the capture armed with
       records, then the whole-block reset in traffic. In the first cycle after
       it PORT_IPG reads 12, and then every register of the map reads its
       reset value, the results and bins of three streams read the initial
       state and the time of day runs from 0 at the reset increment. Traffic
       after it must run on the reset values of the active copies (3,000-byte
       frames are not oversize, the port gap is 12, the reset mix table and
       edges). A second whole-block reset while both path resets are held
       leaves CTRL and STATUS at 0
   * - ``tod_commands``
     - SET and STEP in one write (the SET acts and the STEP is dropped, also
       300 cycles later), a SLEW written while another runs restarts the count
       and keeps the values of its own write while the registers are written
       again, SLEW_ACTIVE where the first slew would have ended, a refused
       TOD_SLEW_FRAC before a SLEW, and a PPS held high across the whole-block
       reset, which must not be captured, before a pulse that must be
   * - ``pps_access``
     - PPS pulses high for 1, 2, 4 and 8 samples, each with a read or a write
       whose valid is first sampled from 4 edges before to 12 edges after the
       pulse's first high sample: every access completes, and every capture is
       T of the cycle that the first high sample starts
   * - ``an_first_seq``
     - AN_FIRST_SEQ committed after a state clear and before a stream's first
       record: streams without a record take the new value at their first
       record (no loss counted), a stream with records keeps its ``X``. Then
       both clears in one write without a snapshot, a new AN_FIRST_SEQ, and a
       stream that starts 16 below it (duplicates of the all-ones window) under
       reordering. The model's clear does not follow the rule, so the test
       moves ``X`` of untouched streams itself
   * - ``an_config_commit``
     - AN_MAX_LEN from 9,216 to 2,000 and then 1,200, and AN_SIG_OFFSET from 0
       to 8 and back, each committed where both wires have been idle for 8
       cycles, under frames of 1,000, 1,500 and 3,000 bytes with signatures at
       offsets 0 and 8: oversize flags, size bins, signature errors, tracked
       records and results of both streams against the model on each side of
       the commit
   * - ``seq_edges``
     - One stream renumbered to receive stream 1023 across the 32-bit sequence
       wrap, through a channel with planned edits: a frame reordered within the
       window, a duplicate, a loss of 70 frames, frames back at ``i`` = 60, 63
       and 64 and copies at 63 and 64 (reordered, duplicate, late), latencies
       of about 4.2 s (valid) and 4.3 s, and transmit stamps of 999,999,999 and
       10^9 ns. Results and bins against the model, with an edge at 4 s
   * - ``repeat_edges``
     - Follows eight streams frame by frame: a commit that raises REPEAT of an
       idle stream that has finished starts nothing, one that raises it during
       rate, burst and absolute-time traffic takes each stream to the new
       count exactly, STREAM_CMD with OP 0 and 3 leaves a running stream alone,
       a restart of a running stream begins again at FIRST_SEQ, REPEAT 1 sends
       one frame, and stops of a burst stream inside its bursts and of an
       absolute-time stream send nothing after the released frames. The
       stopped burst stream then restarts with all its bursts
   * - ``payload_lengths``
     - PAYLOAD 2 and 3 (incrementing bytes), stepped lengths from 8 bytes and
       up to 12,000 bytes (limited to 64 and 9,216 after stepping), templates
       that wrap at the end of the 128 KiB memory, PRBS from seed 0, and
       signatures at the fit limit from the end and from the start. Every
       frame's bytes against the model, 13 signatures that do not fit, and the
       port counters

Unit testbenches
----------------

``sched_pick``, ``sched_reload``, ``sched_order_reset``,
``sched_commit_issue`` and ``sched_timed_order`` are cases of the ``sched``
testbench chosen by ``+test=`` (and ``+wrap_start_key=``) in
``dv/unit/selections.list``, so they share its build.

.. list-table::
   :header-rows: 1

   * - Testbench
     - What it checks
   * - ``sched``
     - Launch queue order with ties, keys per mode, provisional generation
       across stop, restart and commit, the hold rule, one release per two
       cycles from one stream, a commit with 256 streams running,
       absolute-time skips at a start and at the reloads after SET and STEP,
       a saturated skip count, 256 absolute-time starts against the
       resolution bound
   * - ``sched_pick``
     - The schedule-time wrap case of ``sched`` with stream 0 started one
       column off its 84-byte frame grid, beside a rate and a stepped stream,
       then 2, 3, 4 and 6 streams of 64-byte frames at a 12-byte gap that
       share the port at line rate, as rate streams and as burst streams of
       12 frames taking turns, each started a whole number of columns off its
       share of the grid: every key against the model, the least lead at
       release within eight words of the lookahead, and at most 2.7 cycles a
       release
   * - ``sched_reload``
     - 255 absolute-time streams reloaded by a STEP of +1 s and by a commit
       that halves their period, at 4 us beside stream 0 every 200 ns and at
       10 us beside stream 0 at line rate: the least lead of stream 0 at
       release over 12 us after each event against the builder lead of
       8,192 bytes, and every absolute-time key against the skip rule
   * - ``sched_order_reset``
     - A START written just after a transmit reset with a STREAM_COMMIT
       behind it acts on the bank active before the commit, with the commit
       held while the scheduler reads the table after the reset
   * - ``sched_commit_issue``
     - 32 absolute-time streams (every eighth row, 64-byte frames at 600 ns
       and 700.25 ns) and 90 trials of a STREAM_COMMIT that changes
       ``ABS_PERIOD`` of one of them between the two periods. Each trial
       takes the stream that the pick chooses while the sweep's mark is on
       its row, so the pass after the commit reads that row first. The commit
       is placed on the scheduler's commit input one cycle before, in and one
       cycle after the cycle in which the stream's absolute-time operation
       issues, as read from the registered choice of the pick. The row is
       reloaded four cycles after the commit, a cycle before the result of an
       operation issued with it, and the case fails if fewer than 15 reloads
       come before that result. Every key after the commit is checked against
       the model (the last key plus the new period, with the skip rule of a
       reload), no frame may take a key at or before one already sent, and
       the skip count of every stream is read back at the end. On a copy of
       the tree whose absolute-time engine does not void an operation issued
       in the cycle of the commit (a deliberate test bug, not kept), each of
       the 30 commits in the issue cycle left the first key after it off the
       new grid, 11 skip counts differed from the model and the run failed.
       The case passes on the design. The earlier form of the case (stream 0
       alone) passed on that copy once the pass after a commit began at the
       mark, because row 0 was no longer read inside the operation
   * - ``sched_timed_order``
     - Eight rounds of a timed start whose START has passed, placed by its
       row's visit one to eight cycles before its key enters the lookahead,
       while the first frames of 64 rate streams are keyed 8 bytes apart
       around that key (48 ahead of it and 16 after). The release runs once
       a cycle and hands every pick to the stream it released, so frame 0
       waits in the pick. The released keys must never decrease, and frame 0
       must leave at the ``START_KEY`` of its command. On a copy of the tree
       whose absolute-time engine gives a timed start an epoch tag in the
       load bound, as it did before, every round released 12 to 16 later
       frames ahead of frame 0 and the run failed, and on the design it
       passes
   * - ``abs_search``
     - The sixteen skip search units against a model in fraction units:
       periods from one fraction unit to days, distances up to 2^31 s, counts
       up to 92 bits and saturated ones, one search a cycle with stalled
       results, and the cycles of a lone search against ``2b + 3``
   * - ``tx_enc``
     - Port rule and DIC against a model, frame bytes, FCS, signature stamp
       and CRC, the 64-byte pattern, keys inside the previous frame, resets
       mid-frame. Gated frames keyed one to four fraction units after the
       column before, in every column, at the reset increment, with the
       largest lateness required to stay under 0.64 ns, and gated frames
       freed from the gate starting at their schedule-time key. Launch
       descriptors a random 1 to 7 cycles after each frame's last beat.
       UDP and TCP over IPv4 (IHL 5 to 15) and IPv6 at any even network
       offset up to 44, with the descriptor's fields and the expected
       checksum field computed by the testbench from the specification,
       and every corrected frame's sum checked again at the port by the C
       model. The run requires a field in the word after the start word for
       a start in each column, a field in the word where the next frame
       starts, two corrected frames in one word, signatures an odd number of
       bytes from the transport header, UDP sums sent as 0xFFFF, TCP fields
       of 0x0000, and skipped frames with their pulse. A frame of 9,216
       bytes behind 512 frames of 64 bytes, at the 12-byte gap and back to
       back at the 8-byte gap, starts on time
   * - ``fbld``
     - Builder and signature inserter: template, payload, PRBS31, signature
       placement and fit, the template window during traffic, the L3
       correction of IPv4 and IPv6 templates with up to two tags (a UDP
       length past byte 63 included) and each frame's transport notes, with
       a random table ready per bank and beats held in the inserter's skid
       register while the encoder stalls
   * - ``csum``
     - The checksum accumulator against a reference written from the
       specification: about 6,200 frames of every kind and length, beats with
       and without gaps and under random encoder backpressure, the partial
       sum and every descriptor field, the skip
       rule for every guarded field and for a field past ``L - 5``, and the
       launch step applied to random stamp and CRC bytes against the checksum
       of the frame as sent, with UDP results of 0xFFFF, TCP results of
       0x0000 and signatures at odd offsets and across the transport header,
       and a reset in mid-frame
   * - ``rx_dec``
     - Delineation at every start column, runts inside a word, five frame ends
       in one word, error characters, missing terminates, the length limit,
       signatures split across words, settings timing, reset mid-frame, and
       the word view for capture of every word four cycles after the port
   * - ``cap``
     - Capture behind the decoder against a model of the ring and of the 28
       held records: 64-byte frames at line rate, the field match at five
       offsets, wrap under a trigger, runts ending second in a word, one
       header-only record per word with PRE = 2047, STOP, ARM while running,
       receive-path reset, window reads, the runt trigger fired by a runt that
       ends second in its word, and bursts of 28 and 44 runts with a start in
       every column (all kept, then 28 kept and 16 counted in CAP_SKIP_BUSY)
   * - ``analyzer``
     - Sequence and latency pipelines at one record per cycle, forwarding,
       clears in the pipeline, sequence wrap, window reads during traffic
   * - ``regs``
     - AXI ordering and backpressure, every register, commit and bank copy,
       the table ready of each bank (low while CTRL holds the transmit path),
       path resets, a commit held during the scheduler's first table pass
       after a transmit reset and not after the block reset
   * - ``tod``, ``pstat``, ``crc32``, ``fifo``, ``ram``, ``ram_macros``
     - Time of day and its views, port counters and snapshot, the CRC engine
       against zlib, the FIFO, the RAM wrappers in behavioural and
       macro-mapped form

The ``tod``, ``tx_enc`` and ``abs_search`` testbenches run on seeds 1, 2
and 3 in ``make test`` (``unit_tod.2``, ``unit_tod.3`` and so on, where a
unit named without a seed runs seed 1), and ``sched`` and ``sched_pick`` run
seeds 2 and 3 in ``make regress`` (see Run time), because their random
phases reach different cases on each seed. Seed 2 of ``tod`` found a fault of
its model: two increment writes less than 16 cycles apart kept only the
second, while the unit applies both in write order. The model now queues
them.

The ``order_race`` case of ``sched`` (``+test=order_race`` runs it alone)
checks that a start written before a commit reads the bank that was active
before it, even when the start is still queued after the commit. Stream 40
runs with ENABLE clear and stream 9 of every group of 16 with ENABLE set, so
a start of every stream walks the 16 groups, one per cycle. We write two such
starts, a start of a stream a few rows past the sweep's mark four cycles
later and a commit that sets ENABLE of that stream four cycles after that.
The pass after the commit reads that row within a few cycles, while the
start of the stream still waits behind the walks, and the stream must stay
idle. The case also checks that two commands or more are still queued when
the row is read. To show that it reached the race we ran the earlier form
of the case (one walk of 256 cycles, stream 2) on a copy of the tree whose starts read
ENABLE, MODE and START_AT from the cached configuration instead of the
snapshot taken at the commit. There the default run of ``sched`` on seed 1
failed with the running check of stream 2 and 129 frames that the model
counted as frames of an idle stream, and the case alone failed on seeds 2
and 3. On the design the default run passes. The host can reach the same
window, because neither COMMIT_BUSY nor the register unit holds a commit
behind queued stream commands.

The ``walk`` case of ``sched`` times a start of every stream that a running
stream without ENABLE keeps from acting at once: with a stream to start in
every group of 16 it must act in 16 cycles and keep the running stream's
frames, with nothing to start in one cycle, and after a commit it must end
within 16 cycles of the last row read.

The ``order_reset`` selection runs alone as ``unit_sched_order_reset``. A
start written in the first cycles after a transmit reset waits until the
sweep has read its row. A commit written behind it used to take its snapshot
from the reset state of that row instead of the active bank, so the start
was dropped, and runs alone on seeds 1 and 2 failed. COMMIT_BUSY now stays
set until that read ends, and the testbench holds its commit while the
scheduler reports the read, as the register unit does. The case passes when
the stream runs, or has already sent its six frames, 600 cycles after the
commit was asked for.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal`` in parallel, one
task each, through ``dv/formal/run_formal``. Each proof has a harness module
that instantiates the unit, drives its inputs freely within the stated
assumptions and checks the properties as immediate assertions, reaching
internal state by hierarchical names where an invariant needs it. The target
fails on any task that does not end in a pass, including a time-out (1,200 s
per task unless ``FORMAL_TIME_LIMIT`` says otherwise), an undecided
induction, a missing tool or a log without a result. Small builds use the
package defines ``VT_TX_STREAMS``, ``VT_RX_STREAMS`` and ``VT_CAP_HIST_W``
or the unit's own parameters, never a changed copy of the RTL.

Every proved property is also a concurrent assertion in the unit's assertion
section, so the unit and top-level tests check it in the simulator at full
size. The FIFO and RAM order properties use local variables there. The
analyzers' comparison of two copies has no form inside one module, so in the
simulator ``vt_seq_an`` asserts only that every record gives its verdict five
cycles later and ``vt_lat`` that every tracked record reaches write-back ten
cycles later, and the ``analyzer`` testbench compares back-to-back records of
one stream with its model.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit and size
     - Properties
     - Kind
   * - ``fifo.depth3``, ``fifo.depth4``
     - ``vt_fifo``, 4 bits wide, 3 and 4 deep
     - A tracked entry leaves after exactly the entries ahead of it, with its
       data; no push when full, no pop when empty; output held while stalled
     - k-induction
   * - ``tx_enc_fifo.fill``
     - ``vt_tx_enc_fifo`` at full size
     - Staging, row, half-queue, frame-detail and launch descriptor queues
       never overflow, with the pointer, credit and frame count invariants
       that close the induction
     - k-induction
   * - ``tx_enc_fifo.order``
     - ``vt_tx_enc_fifo`` at full size, two data bits per half
     - Both halves of a tracked beat reach the launch stage in order and
       intact, and its frame details come out in frame order
     - bounded, 10 cycles
   * - ``regs_axi.prove``
     - ``vt_regs_axi``, 4 address bits
     - No handshake, ready or response while the block is in reset; one
       outstanding request per channel, exactly one response to each, in
       order, with the engine's answer; the engine sees the accepted address
       and data; every request answered within 16 cycles when the master and
       the engine wait at most 3
     - k-induction
   * - ``sched_queue.streams2``
     - ``vt_sched_queue``, 4 entries, full 48-bit keys
     - Sorted with no holes; a tracked entry is held exactly once while live,
       is never released once killed, and is gone once released or removed
     - k-induction
   * - ``tx_enc_launch.gate``
     - ``vt_tx_enc_launch``, 64-byte frames, gap 12, no time-of-day gate
     - No start before the key; with the port free, a frame held since the
       word before starts in the word that holds its key, on the first column
       at or after it
     - bounded, 16 cycles
   * - ``ram_1r1w.macros``
     - ``vt_ram_1r1w`` mapped to macros (65 bits by 64), four addresses
     - A read returns the last word written since the reset, a read and a
       write in one cycle return the old word, and the two ports never meet
       on one bank
     - bounded, 10 cycles
   * - ``ram_1r1w.macros_early``
     - The same with ``EARLY_ADDR`` set, as the analyzers use it
     - The same properties, with the read enable and both addresses given a
       cycle ahead of the access
     - bounded, 10 cycles
   * - ``cap_ring.banks``
     - ``vt_cap_ring`` at full size
     - Frame bytes are always written and share their bank with nothing; a
       header never meets the host read; a host read is granted within two
       cycles
     - k-induction
   * - ``cap_rec.depths``
     - ``vt_cap_rec`` with a start history of 8 records
       (``-D VT_CAP_HIST_W=3``), PRE up to 7 and POST up to 3, one record
       number followed
     - The trigger record is at least PRE; no record is kept past ``T +
       POST``, and a run that stops after its trigger without a STOP holds
       exactly ``T + POST + 1`` records; CAP_TRIG_POS is ``P_T``;
       CAP_FIRST_POS is ``P_{T-PRE}``, or after a STOP without a trigger the
       start of the last ``min(PRE, N)`` records (CAP_WRITE_POS when there
       are none); from CAP_FIRST_POS to CAP_WRITE_POS the ring holds exactly
       the records from there on, at most PRE + POST + 1 of them and no longer
       than as many records of the longest slice, which the host's rule keeps
       within 61,440 bytes, so writes never reach the oldest record kept
     - bounded, 20 cycles
   * - ``an_seq.records2``
     - ``vt_seq_an`` with 2 receive streams, two copies
     - Two records of one stream in consecutive cycles give the same
       verdicts, in order, and the same state row as the same records 8
       cycles apart, which leaves nothing to forward; every record gives one
       verdict
     - bounded, 22 cycles
   * - ``lat_rmw.records2``
     - ``vt_lat`` with 2 receive streams, two copies, free stamps and
       histogram edges, receive seconds equal to the transmit seconds or one
       more
     - Two records of one stream in consecutive cycles leave the same state
       row (counts, minimum, maximum, sums, delay variation and bins) as the
       same records 8 cycles apart; every tracked record reaches write-back
       ten cycles after it arrives, and the count plus the range errors
       equals the records with a valid signature
     - bounded, 26 cycles

An earlier full run of ``make formal``, before ``cap_rec.depths``,
``ram_1r1w.macros_early`` and ``lat_rmw.records2`` were added, passed all ten
tasks it had. It took 320 s of wall-clock time on 8 cores that other jobs
were also using, with the longest tasks ``an_seq.records2`` (313 s),
``sched_queue.streams2`` (304 s) and ``ram_1r1w.macros`` (183 s).
``cap_rec.depths`` was run alone with ``sby``. It passed in 600 s on the same
shared machine, most of it in the last four cycles. The time of
``make formal`` in the 2-core CI run of release 1.1 is given under Run time.

The capture proof was checked against two planted faults, each in a copy of
the RTL: the first record looked up one place late (caught at cycle 13) and
the run stopped one record after POST (caught at cycle 11).

The harnesses assume what the units around them guarantee:

* The launch queue gets no insert in the cycle after a reset or a kill of
  every entry, because its compare bits are then stale (the scheduler drops
  the candidate of that cycle), no insert that the same cycle's kill would
  hit, and keys within a quarter of the key space of each other, where the
  modular key order is an order. Entries in the queue are distinct.
* The launch gate sees schedule time move one 32-byte word a cycle, a head
  frame that stays until it is launched, and no head in the first cycle after
  a reset, because the frame FIFO is reset with it.
* The capture ring gets frame columns of one cycle on different banks and no
  bank written by frame bytes in three cycles in a row.
* The capture record stage gets at most one record a word, each record it
  keeps placed at the end of the one before, as the front end places them,
  and no more records in its queue than it has credits. Header fields that
  reach no pointer are held at zero.
* AXI masters hold a request until it is taken, as the protocol requires.

The same queue proof with 8 entries (``-D VT_TX_STREAMS=4``) also closes
by k-induction, but took about 11 minutes on a shared machine, so it is left
out of ``make formal`` and was run by hand.

An assertion inside a clocked block is checked a step after the values it
reads, so a check on the values of step n needs a depth of n + 2. The final
comparison of ``an_seq.records2`` reads step 20. Before release 1.0 the task
ran to a depth of 20, so only its verdict checks were proved. It now runs to a
depth of 22, and ``lat_rmw.records2``, whose comparison reads step 23, to 26.

The RAM, sequence analyzer and latency unit proofs were run again for this
release, each task alone with ``sby`` on a machine loaded by other jobs, and
all four pass: ``ram_1r1w.macros`` and ``ram_1r1w.macros_early`` in about 2
minutes each, ``an_seq.records2`` in 13 minutes and ``lat_rmw.records2`` in 3
minutes. A copy of the RTL whose forwarding match never hits fails
``lat_rmw.records2`` on the comparison of the two state rows.

Not proved formally: host reads, clears and snapshots in the analyzers, and
more than two back-to-back records of one stream, which forward from deeper
stages. These rely on the ``analyzer`` unit testbench. The capture proof
covers the record stage alone, with one record a word. Several records
ending in one word, and the frame bytes that the front end writes for
records still in flight after the stop (the last 4 KiB of the ring), are
left to the ``cap`` tests.

In the simulator, ``vt_cap_rec`` checks the first position against a shadow
of every record start since the ARM. Where PRE + POST + 2 records of the
longest slice fit in 61,440 bytes, it also checks that the kept records span
no more than that and that CAP_WRITE_POS has not come round to
CAP_FIRST_POS. Tests may break that rule on purpose, so the check is
skipped for them.

Mutation runs
-------------

``dv/mutants/table.tsv`` holds one-line faults, drawn once with ``shuf``
across the units by ``dv/bin/draw_mutants``, half in control logic, each with
the test that should catch it. They are deliberate test bugs. ``make mutants``
applies each to its own copy of the project and runs its test. A fault counts
as caught only when the test fails at run time, never on a build error or a
wall-clock time-out. The test of a row is stopped at the simulator's first
run-time error report, because that error already fails the test, so a
caught row costs only the cycles up to its first error. Of the 30 rows drawn,
one (a generate loop bound in ``vt_pstat``) did not build and left the table.

The first run caught 18 of the 29 rows. The 11 survivors were then settled:

* Rows 12 and 30 are caught by new ``unit_sched`` cases: a start driven onto
  the command port in the last cycle of a transmit reset, and 64 timed starts
  about 0.37 ns apart with the port clock 90 ppm slow, so that some first
  estimates land on column 0 of a word.
* Row 25 only exists in the macro-mapped form of the 1R1W wrapper, which
  ``unit_ram`` never compiles, so its test was changed to ``unit_ram_macros``.
  A check in that testbench flags a read and a write on one bank in one cycle
  and catches it.
* Rows 13, 15, 16, 18, 24, 26 and 27 change nothing that reaches an output and
  are proved equivalent (``dv/mutants/equivalent.tsv``). Row 13 changes the
  read-first flag of the AXI front end only while the engine is busy or the
  write is already answered, which a SymbiYosys proof of the whole register
  block shows (``dv/mutants/proofs/regs_read_order``). A receive word holds at
  most five frame ends, so the lane that row 15 would add never exists, and
  row 26 clears a flag that only an assertion reads
  (``dv/mutants/proofs/rx_dec_delin.sh``). Rows 16, 18, 24 and 27 let a loop
  run one pass past its array, whose writes are dropped
  (``dv/mutants/proofs/equiv``). Row 24 is proved on ``vt_fbld_hdr`` with
  every register cut, so that each register's next value and each output
  must match for any register values and inputs, which needs no induction
  (``dv/mutants/proofs/cut_equiv``).
* Row 17 was waived, as its extra pass also read one past an array. Its line
  left the table when the capture front end stopped delineating frames itself
  and took the decoder's frame ends instead.

Rows 29 and 30 left the table when the scheduler's time converter was
rewritten and their lines were gone, so with rows 17 and 22 four rows had
left. Four more were drawn with the same script and operator list (rows 31
to 34, two in control logic) and committed before their first run. Rows 31,
32 and 34 are caught by ``unit_analyzer``, ``unit_tx_enc`` and ``unit_cap``.
Row 33 survives ``unit_sched`` and is waived (``dv/mutants/waived.tsv``): it
moves the column before the first column of a word by the increment's
remainder, at most 3 units of 2^-32 ns, so the start column changes only for
a start time inside that sliver around a column edge.

Rows 35 to 50 were drawn with the same operator list by ``draw_mutants
--since``, which takes its candidates only from the RTL lines changed since
a revision, here the lines that transport checksums added or changed since
release 1.0. Eight are in control logic. Row 37 did not build, because it
turns the elaboration check of the stamp lead in ``vt_tod`` against the
shipped parameters, and left the table. The first run caught 11 of the 15
rows. The four survivors were settled as follows:

* Row 39 keeps a launch slot of the encoder tracking its checksum field
  after the field has passed. The offset only falls further, so the field
  is never patched again and the frame is unchanged. An assertion in
  ``vt_tx_enc_launch`` now holds every tracked field ahead of its last
  byte, and ``unit_tx_enc`` fails on it.
* Row 40 sets the port counters' registered clear during reset. After reset
  every counter, increment and last-second count is already zero, so the
  clear in the first cycle changes no state. A SymbiYosys proof of
  ``vt_pstat`` beside the mutant closes by induction, with every register
  equal except that clear in the first cycle after a reset, when the
  counters are zero (``dv/mutants/proofs/pstat_reset_clear``).
* Row 41 lets the header stage of ``vt_fbld`` load the position and value
  of a UDP length past byte 63 in every cycle of the pipeline, not only on a
  start of frame. A bubble can reach that stage between the first and the
  second beat of such a frame (a template window access or a pause in the
  frame queue), but the beat stage holds its outputs while it has no beat,
  so the bubble carries the first beat again and the mutant loads the same
  pair. Two SymbiYosys proofs close by induction: the beat stage repeats its
  last beat while no beat is valid, and with bubbles that repeat the last
  beat the mutant's pair equals the original's wherever it is read
  (``dv/mutants/proofs/fbld_late_pair``). The current ``unit_fbld`` run
  already sends 7 such bubbles.
* Row 44 lets a loop of ``vt_csum`` run one pass past the beat, whose read
  and write are dropped (``dv/mutants/proofs/equiv``).

``make mutants`` runs every proof and every row, and is part of ``make all``.
A row proved equivalent or waived is applied and built like any other, but
its test is not run, because the proof or the waiver decides its verdict
whatever the test does. Row 33 spent 275 s of CPU in ``unit_sched`` only to
survive, and the equivalent rows about 45 s.
Of the 45 rows, 34 are caught by their tests, 10 are proved equivalent (rows
13, 15, 16, 18, 24, 26, 27, 40, 41 and 44) and one is waived (row 33). An earlier run with
``JOBS=4`` took 23 minutes of wall-clock time on 8 cores that other jobs were also
using, with the time limit of one test raised to 1,800 s
(``MUTANT_TIME_LIMIT``), because rows 6 and 9 had passed the default 900 s in
``unit_sched`` under that load before their tests failed. The time of
``make mutants`` in the 2-core CI run of release 1.1 is given under Run time.

Requirements cases
------------------

Each invariant, corner case and target of the requirements, with the test that
checks it.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - No frame launches before its time
     - ``launch.1``, ``launch.2`` (every start against its key), and every
       top-level test through the transmit scoreboard, which counts early
       starts
   * - Deficit idle count within its bound, long-run gap equal to the
       programmed gap
     - ``line_rate.1``, ``line_rate.2`` and ``line_rate.5``, and
       ``line_rate.3`` and ``line_rate.4`` in ``make regress`` (the DIC bound
       and the exact count of idle bytes). The bound is 0 to 7, not the 0 to 3 of the
       requirements (README, known issues)
   * - Every transmitted frame of a stream counted exactly once
     - ``loopback.1``, ``loopback.5``, ``loopback.9``, ``loopback.7`` in
       ``make regress``, and
       ``an_loopback_all`` (conservation per stream with drops, duplicates,
       reorders and corruption). ``seq_edges`` checks the window's
       edges, where a frame back 64 or more sequence numbers late stays lost
   * - A launch time inside the previous frame
     - ``launch.1``, ``launch.2``, unit ``tx_enc``
   * - A seconds rollover between the transmit and receive stamps
     - ``latency.1``
   * - A signature split across words with one byte in the last word
     - ``loopback.1`` (such signatures are counted and must occur), units
       ``rx_dec`` and ``fbld``
   * - A 32-bit sequence wrap
     - ``loopback.1`` (first sequence 0xFFFFFFE0), ``seq_edges`` (losses,
       duplicates and late frames near the wrap), unit ``analyzer``
   * - A shadow-table commit in the same cycle as a launch
     - ``sched_commit_launch``, ``mix_commit_launch`` (a burst and an
       absolute-time stream)
   * - Line rate, 64-byte frames at a 12-byte gap over 100,000 frames
     - ``line_rate.1``
   * - Launch accuracy
     - ``launch.1``, ``launch.2`` on schedule-time keys; ``sched_timed_start``
       and ``sched_timed_slew`` on start times; ``sched_abs_accuracy`` and
       ``sched_abs_order`` on absolute-time keys
   * - Latency accuracy with all 1,024 receive streams active
     - ``latency.1``, ``an_latency_hist``, and ``latency.2`` in ``make
       regress``
   * - Each reset alone in mid-traffic, with an access in the first cycle
       after it ends
     - ``reset_tx``, ``reset_rx``, ``reset_whole``, ``reset_values`` (every
       register at its reset value after the whole-block reset in traffic)
   * - Analyzer rate, one record per cycle
     - unit ``analyzer`` (one stream back to back and all 1,024 streams),
       ``an_line_rate``

Random configurations
---------------------

Stream, template, modifier and channel settings are drawn from classes with
``rand`` fields and constraints (``dv/tb/tb_cfg_rand.svh``). A test sets the
limits of a class (lengths, periods, gaps, burst gaps, absolute-time periods,
modifier widths and masks, template slots, fault rates and delay) and calls its
``draw()``, which fails the test if no solution exists. Each stream takes a
few draws at most, so a test of 256 streams randomizes about a thousand
times, on the fixed seed of its line in ``dv/tests/tests.list``. Per-cycle and
per-byte stimulus (bus delays, start keys, channel rolls, payload bytes) stays
on ``$urandom``. The model and scoreboard take the drawn settings as before.

The settings of ``launch``, ``loopback``, ``all_streams``, ``fbld_streams``
and ``mix_traffic`` (with the new settings of its commit in traffic) are
drawn this way, and ``loopback`` also draws its channel's fault rates (up to 30 per mille
each) and delay (300 to 500 columns). ``latency`` draws nothing, because its
streams are fixed by the accuracy target.

Coverage
--------

``make coverage`` builds each testbench that it runs once with Verilator
(the top level and the unit testbenches, from the same sources and with the
same DPI code), runs the top-level tests of ``dv/coverage/tests.list`` and
the unit testbenches of ``dv/coverage/units.list``, merges the data and
counts line and branch coverage of the files under ``rtl/`` only. The simulator stays the test runner for ``make test``,
since it counts no line or branch coverage. A test that fails under Verilator
fails the target. A run is repeated only when its testbench is rebuilt or when
it did not pass, so a second ``make coverage`` on the same tree only merges
and reports. The target also fails if either figure is below 90 %, if a
cover point that is not waived was never hit, or if an exclusion matches
nothing. Lines and branches are counted as Verilator writes them with
``--write-info``, and ``build/coverage/annotated`` shows every source line
with its count.

Every exclusion and waiver is a line of ``dv/coverage/exclusions.txt`` with
its reason: a file and line range of the RTL, or ``cover`` and the name of a
cover point. Code that stimulus can reach gets a test instead.

Cover points
~~~~~~~~~~~~

The cover points are covergroups and ``cover property`` statements in
``dv/tb/tb_cover.sv``, in checker modules bound to the ports of the engine's
units. Those of the transport checksums sit in a module of the testbench's
top, fed by the transmit scoreboard with each frame's stack and outcome from
the model, since the top's ports alone do not show them. The cover points
are compiled into the top-level testbench for both tools and counted from
the Verilator data, because ``get_coverage()`` returns 0 there.

.. list-table::
   :header-rows: 1

   * - Point
     - Counted when
     - Bound to
   * - ``cg_sched_mode.x_mode_length`` (16 bins)
     - the generator takes a frame of each mode with each length kind,
       sampled at the falling edge
     - ``vt_sched_gen``
   * - ``c_timed_start``, ``c_timed_stop``
     - frame 0 of a timed start is generated, a stop time is reached
     - ``vt_sched_gen``, ``vt_sched_timed``
   * - ``c_rx_fcs_error``, ``c_rx_runt``, ``c_rx_oversize``,
       ``c_rx_code_error``, ``c_rx_bad_signature``
     - a receive record of each error class (runts on the port counter
       lanes, because the analyzers never see them)
     - ``vt_rx_dec``
   * - ``c_latency_out_of_range``
     - a tracked record with a latency out of range
     - ``vt_lat``
   * - ``c_seq_in_order``, ``c_seq_reordered``, ``c_seq_duplicate``,
       ``c_seq_late``, ``c_seq_untracked``, ``c_seq_lost``
     - a verdict in order, reordered, duplicate, late and untracked, and one
       that adds lost frames
     - ``vt_seq_an``
   * - ``c_trigger_*`` (11 points)
     - the capture trigger fires with only one class enabled, for each of the
       ten classes (field match included), and a host TRIGGER while armed
     - ``vt_cap_rec``
   * - ``c_key_inside_frame``
     - a schedule-time key lies after the previous frame's key and before that
       frame's end (its key plus preamble and length)
     - ``vt_sched`` (descriptor port)
   * - ``c_seconds_rollover``
     - a good signature whose transmit and receive stamps lie in different
       seconds
     - ``vt_lat``
   * - ``c_sig_one_byte_last_word``
     - a good signature whose last byte is byte 0 of the frame's last receive
       word
     - ``vt_rx_dec_sig``
   * - ``c_seq_wrap``
     - sequence 0 follows 0xFFFFFFFF on one stream
     - ``vt_seq_an``
   * - ``c_commit_at_release``, ``c_commit_at_launch``
     - STREAM_COMMIT acts in the cycle of a release, or in the cycle whose
       schedule-time word holds the column of a released frame's key
     - ``vt_sched``
   * - ``c_tx_reset_in_traffic``, ``c_rx_reset_in_traffic``,
       ``c_reset_in_traffic``
     - the transmit path, receive path or whole reset is asserted with a frame
       byte on the MII in the 64 cycles before
     - ``vt_engine``
   * - ``c_tx_reset_access_after``, ``c_rx_reset_access_after``,
       ``c_reset_access_after``
     - a bus request in the first cycle after each reset ends
     - ``vt_engine``
   * - ``cg_csum_stack.cp_stack`` (12 bins)
     - a transport checksum written for each stack
     - transmit scoreboard
   * - ``cg_csum_field_word.cp_column`` (4 bins)
     - a written checksum field in the word after the start word, for each
       start column
     - transmit scoreboard
   * - ``c_csum_odd_signature``
     - a written checksum over a signature that starts an odd number of bytes
       from the transport header
     - transmit scoreboard
   * - ``c_csum_udp_ffff``, ``c_csum_tcp_zero``
     - a UDP checksum computed as 0x0000 and sent as 0xFFFF, a TCP checksum
       sent as 0x0000
     - transmit scoreboard
   * - ``c_csum_skip_*`` (6 points)
     - a frame counted in ``TX_CSUM_SKIP`` for a field past ``L-5`` and for a
       signature over the field, the addresses, the protocol, the L3 length
       and the UDP length
     - transmit scoreboard
   * - ``c_csum_shared_word``
     - a corrected frame that starts in the word holding the last byte of
       the corrected frame before it
     - transmit scoreboard

Builds
~~~~~~

Each testbench is built once, and all its runs share the binary. The model
is built for one thread and without a trace, which are Verilator's defaults.
Nearly all the CPU of a build goes to the C++ compiler, and Verilator itself
took 30 s of the top-level build. When these settings were chosen, we timed
every compile of the top-level and analyzer builds and kept these:

* The per-cycle code is compiled at -O1, and the code that runs once at start
  is left unoptimized. At -O0 the top-level compile took 595 s of CPU
  instead of 858 s, but ``cap_wrap.1`` then ran 426 s instead of 64 s, and
  ``unit_analyzer`` more than five times as long as at -O1. The small unit
  testbenches gained under 15 s each from -O0, and ``unit_fbld`` ran 40 s
  longer, so every testbench stays at -O1.
* Verilator joins its small C++ files into 6 groups (``--output-groups``).
  Every compile of the top level first loads the precompiled header of the
  whole model (129 MB), which took over a second for each of its 200 files,
  and the testbench classes took about 140 s in one group against 288 s in
  44 files. Grouped, the top-level compile took 486 s instead of 858 s. Its
  runs executed the same number of instructions to 0.1 % (``reg_smoke.1``
  and ``an_registers.1`` counted by callgrind).
* Verilator's run-time library is the same for every testbench. It is
  compiled once, from the makefile of an empty model built with the same
  options, and every testbench links the archive. Before, each testbench
  compiled its own copy, at 25 to 40 s of CPU.
* The files in which every function is an initial process are compiled with
  the code that runs once (``dv/coverage/model.mk``). Verilator writes the
  stimulus and checks of a unit testbench as large coroutines, and eight
  files of the analyzer testbench and one of the builder's hold nothing else.
  Their compile took 43 s instead of 139 s, and ``unit_analyzer`` ran as
  fast, since those processes take about 1 % of its run.

At that time the coverage data of every run was the same, byte for byte, as
with the release settings. The table compares the CPU seconds of the
coverage builds and of ``make coverage`` with the release run. The release
figures come from ``make all`` from a clean clone with 8 jobs on 8 cores, on
the released tree. There the builds shared one job pool with the other
checks and were not timed one by one, and ``make coverage`` ran the list of
28 runs. The figures of this tree, with the transport checksums and the list
of 27 runs, come from each build target made alone with 3 jobs and then
``make coverage`` with 3 jobs, on its own build folder, while other work
loaded the machine. In an earlier pass under a heavier load the same
top-level build took 515 s, so these figures move by about 15 % with the
load.

.. list-table::
   :header-rows: 1

   * - Step
     - Release
     - Now
   * - Run-time library
     - (in each build)
     - 31
   * - Top-level build
     - not timed alone
     - 444
   * - Unit builds: ``analyzer``, ``fbld``, ``rx_dec``, ``abs_search``,
       ``tod``, ``ram_macros``, ``csum``
     - not timed alone (no ``csum``)
     - 164, 65, 66, 33, 29, 12, 37
   * - All builds
     - 1,523
     - 880
   * - ``make coverage`` (runs, merge and report)
     - 846 (28 runs)
     - 739 (27 runs)
   * - Total
     - 2,369
     - 1,619

Differences for Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench is the same for both tools except for the points below. None
of them removes a check.

* ``field_of`` in ``tb_tests_fbld.svh`` takes its frame as an input under
  ``ifdef VERILATOR``, because Verilator refuses a ``ref`` to an element of a
  queue of frames.
* ``tb_pkg.sv`` declares ``tb_an_checkpoint`` ahead of its use, and
  ``an_lone_commands`` picks its edge set with ``if`` instead of the
  conditional operator, which Verilator does not take on unpacked arrays.
  Both are plain SystemVerilog and run the same in the simulator.
* The unit testbench of the builder has module functions with ``ref``
  arguments that write module variables. Verilator reports them as IMPURE,
  which is waived on its command line.
* Tests with ``+RANDOM_INIT`` or ``+MACROS`` are left out of the coverage
  list, because their start state and the macro-mapped RAM wrappers are
  options of the simulator's build. The macro-mapped wrappers are counted
  through the unit testbench ``ram_macros``.
* Three RTL assertions with local variables in their sequences (FIFO order
  in ``vt_fifo``, halves in order in ``vt_tx_enc_fifo``, last write in the
  macro form of ``vt_ram_1r1w``) are left out of the Verilator build with
  ``ifndef VERILATOR``, because Verilator fires them on correct traffic.
  They run in every simulator test, and the FIFO properties are also proved
  by ``make formal``.
* The unit testbench of the checksum accumulator leaves the last beat of a
  frame valid, and its caller drops it before idle cycles. Verilator lost the
  first beat of a frame when the clear at the end of the previous frame fell
  in the same time step, and the accumulator's start-of-frame assertion
  fired. The simulator's log of ``unit_csum`` is the same with both forms.
* Verilator does not check the SVA operators ``or``, ``within`` and
  ``[->N]``. Neither the RTL nor the testbench uses them.

Figures
~~~~~~~

The last run of ``make coverage`` (with 3 jobs, on its own build folder, on
this tree with the transport checksums) ran 20 top-level runs and 7 unit
testbenches and merged the data of 27 runs. The runs took 734 s of CPU, and
the whole target 739 s.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
     - Target
   * - Lines of ``rtl/``
     - 5,531 of 5,569 (99.3 %)
     - 90 %
   * - Branches of ``rtl/``
     - 1,505 of 1,536 (98.0 %)
     - 90 %
   * - Cover points
     - 87 of 87 hit
     - all hit or listed

The release run merged 28 runs on the released tree and reached 5,212 of
5,247 lines, 1,407 of 1,438 branches and 61 of 61 cover points.
``l4_edges.1`` is the only run of the list that hits the 26 cover points of
the transport checksums, and it alone reaches 8 lines and 10 branches of
``vt_tx_enc`` and ``vt_tx_enc_sum``, for 17 s of CPU.

Every top-level run of the list hits a line, a branch or a cover point that
no other run of the list hits. We merged the data of the 28 runs of the
release list and, taking the runs from the longest down, left out each one
whose points were all hit by the runs kept. That left out
``sched_commit_launch.1``, ``reset_rx.1`` and ``dr_state_clear.1``. On
this tree each of them still hits nothing that the list of 27 misses (20, 7
and 3 s of CPU under Verilator). Their cover points ``c_commit_at_launch``
and ``c_rx_reset_in_traffic`` are also hit by ``fbld_commit.1`` and
``cap_reset_rx.1``, and the three tests stay in ``make test``.

Each unit testbench of the list hits points of its own, so
it keeps its build, although the build costs more than its run:
``ram_macros`` 59 (the macro-mapped forms of ``vt_ram_1p`` and
``vt_ram_1r1w``), ``analyzer`` 25 (window, snapshot and update logic of the
analyzers), ``rx_dec`` 10, ``fbld`` 6, ``tod`` 5 and ``abs_search`` 4.
``unit_csum`` hit no line, branch or cover point that the top-level runs
miss, so we took it out of the list after this run. Its build took 37 s of
CPU and its run 1 s. The 26 runs left reach the same figures, because the
run taken out hit nothing that they miss. ``unit_csum`` stays in ``make
test``.

The release list was chosen from the data of an earlier list on the tree before
the last scheduler changes, where it ran 33 top-level tests and all 17 unit
testbenches (49 runs, 99.5 % of lines and 98.9 % of branches) and the new
list reached 5,201 of 5,234 lines and 1,375 of 1,402 branches. In the last
CI run its builds took 4,630 s of CPU and its runs 3,176 s (the closing
table of ``make all``). We took runs in the order of the lines, branches and
cover points that each adds for its CPU time, counting a unit testbench's
build, and stopped where a run added a few lines for minutes of CPU. The
runs left out reach 9 lines and 12 branches that the list misses. Of these,
``unit_sched`` alone reaches 7 lines and 8 branches of ``vt_sched_exec``,
``vt_sched_tconv`` and ``vt_sched_abs_count``. Its run took 467 s of CPU and
its build 770 s of wall-clock time on one job (``make coverage`` on the
earlier list). The others are 2 lines and 2 branches of ``unit_cap``, one
branch each of ``unit_tx_enc`` and ``sched_timed_start.1``, and 2 lines of
``sched_abs_set.1`` that ``unit_sched`` also reaches. Every cover point
stays hit. The scheduler's unit runs no longer run under Verilator, so
``dv/coverage/known_failures.list`` is empty.

The cover point of an absolute-time stream with stepped lengths was not hit
while the cover group sampled at the rising edge, although the lengths do
step (in the simulator the generator takes 30 such frames in
``mix_traffic.1``, and every length on the wire equals the model's). The
cover group now samples at the falling edge, where the order of the
generator's inputs at the rising edge is no longer the simulator's choice,
and the point is hit.

``cap_match`` on seed 1 draws too few patterns across a receive word for its
own check under Verilator, so the coverage list runs it on seed 2.


Run time
--------

Every check of ``make all`` prints its wall-clock and CPU seconds when it
ends, and ``make all`` closes with a table of them. It fails when a check
failed or left no row. CPU seconds are user and system time of every process
the check waited for, so they depend little on what else runs on the
machine. ``make test`` and ``make coverage`` also name their five longest
runs and the CPU seconds of all runs, and each run leaves its own figures
beside its result (``build/results/<run>.time``).

Make runs ``JOBS`` jobs at a time, one per core by default. Each simulator
run simulates on one thread and compiles its code in the background on one
more, or on two where the cores are at least twice the jobs, because the
simulator's default thread count spent about a fifth more CPU on the same
run. The background thread takes whatever CPU it finds and stays busy until
the run ends. We tried runs without it on two cores
with the other six cores of the machine loaded. Held to a core each, these
took less CPU than with the build thread:

.. list-table::
   :header-rows: 1

   * - Runs
     - With a background build thread
     - Without
   * - Two ``tod.1`` side by side on two cores
     - 97 s wall, 87 and 85 s of CPU
     - 66 s wall, 66 and 65 s of CPU
   * - Two ``line_rate.5`` side by side on two cores
     - 124 s wall, 119 and 123 s of CPU
     - 106 s wall, 105 and 92 s of CPU
   * - ``sched_timed_start.1`` on one core
     - 268 s of CPU (in ``make all`` on two cores)
     - 140 s of CPU
   * - ``unit_sched`` on one core
     - 358 s of CPU (in ``make all`` on two cores)
     - 258 s of CPU
   * - ``an_loopback_all.1`` on one core
     - 312 s of CPU (in ``make all`` on two cores), 259 s with both
       threads held to one core
     - 294 s of CPU

In ``make all`` on two cores without the build thread, started while the
other cores were loaded more heavily, the analyzer runs took more than
twice the CPU instead (``an_loopback_all.1`` 599 s, ``an_latency_hist.1``
586 s), as did ``line_rate.1`` (446 s) and ``sched_lengths.1`` (538 s),
while ``unit_sched`` took 257 s. We stopped that run, and the build thread
stays. Three runs side by side on two cores with the build thread
(``JOBS=3``) took 32 s a run for ``tod.1`` but 64 s a run for
``line_rate.5``, so make keeps one job per core.

Runs start longest first in the order of ``dv/tests/run_seconds.list``, which holds the
CPU seconds of each run. ``make run_seconds`` rewrites the rows of the runs
in ``build/results`` and keeps the others, so single runs can refresh it
too. A run that has no figure there is placed as if it took the average of
the others. The coverage runs and the mutation rows take the same order.

In ``make all`` every check shares the ``JOBS`` slots of one make. A check
holds one slot while it runs, and the test runs, the C++ compiles of the
coverage builds and the coverage runs take the slots that are free. At most
``JOBS`` jobs therefore run at once on any number of cores, and no core
waits while work is left. The formal proofs and the mutation rows run one
task at a time in their own slot there, and start with the coverage builds
ahead of the tests, so that they end before the tests do. The coverage runs
start once their testbenches are built. The wall-clock times of checks that
overlap add up to more than the whole run.

The simulator compiles the engine and the testbench for every run, about
8 s of CPU for the top level with the start of a test. It keeps a compiled
image between runs only for a testbench without DPI code, and the top-level
testbench checks its CRCs over DPI, so this cost stays. A kept image would
save only this front end, because the background build is done again in
every run.

A test that turns the loop off drains the transmit port before its final
checks. The channel keeps collecting frames while it does not drive the
receive port, so before release 1.1 such a drain waited out its whole cycle
limit. ``sched_burst.1`` spent 200,000 of its 209,000 cycles there and took
118 s of CPU, and 31 s once the drain stopped with the last expected frame.
About 50 top-level tests turn the loop off.

Nearly all the CPU of a top-level run goes to the simulator's background
build and to simulating the engine. With two build threads the build took
62 % of the CPU of ``loopback`` seed 1. We timed the per-cycle work of the
testbench (transmit monitor, channel, model feed and scoreboard) with the
processor's time-stamp counter on a copy of the testbench, and in that run
it took about 1.5 % of the wall time. A CRC over DPI with its copy into the
fixed buffer took about 2 µs, and an expected 128-byte frame 9 to 17 µs to
build. The rest is the engine, in traffic and in the register reads that
check the results. After its traffic ``an_loopback_all`` reads about 45,000
result and bin words of the 1,024 streams, one read at a time.

The transport checksum tests add eight simulator runs and three pcap checks,
which took 744 s of CPU together, measured by their result targets of ``make
test`` on the tree with the transport checksum RTL while other jobs loaded
the machine: ``l4_stacks`` 210, ``dr_c1_long_end`` 94, ``dr_c2_line_rate``
88, ``l4_stamps`` 76, ``l4_commit_reset`` 75, ``line_rate.6`` 70,
``l4_edges`` 64, ``line_rate.7`` 52 and the pcap checks 14.

Make test and make regress
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test``, and so ``make all``, runs one run of every test, every run
behind a figure of the README's results and every case that the design
review names. ``dv/tests/tests.list`` holds its top-level runs. The further
seeds and variants are in ``dv/tests/regress.list``, and ``make regress``
runs them together with everything in ``make test`` and seeds 2 and 3 of
the ``sched`` and ``sched_pick`` unit testbenches. ``make regress`` runs
before each release, and ``make all`` stays within two cores in CI. The
runs of ``make regress`` alone, and what checks their cases in ``make
test``:

.. list-table::
   :header-rows: 1

   * - Run
     - Case
     - In ``make test``
   * - ``line_rate.3``
     - 1,518-byte frames at a port gap of 21 bytes
     - The DIC bound and the idle count in ``line_rate.1``, ``.2`` and
       ``.5``
   * - ``line_rate.4``
     - 20,000 frames looped through the analyzers
     - ``an_line_rate.1``
   * - ``loopback.7``
     - Another seed of the random configuration
     - ``loopback.1``, ``.5`` and ``.9``
   * - ``latency.2``
     - Latency with the RAM wrappers mapped to the macros
     - Its design review case (a write beside a read of a never-written
       address) in ``unit_ram_macros``, and the macro-mapped engine in
       ``loopback.9``
   * - ``cap_wrap.2``
     - Ring wrap with the macros
     - ``cap_wrap.1``, and the macros in ``loopback.9``
   * - ``cap_depth.3``
     - Capture depths from a random start state
     - ``cap_depth.1``, and a random start state in ``loopback.5``
   * - ``sched_mixed.2`` and its pcap check
     - The mixed modes without absolute-time mode
     - ``sched_mixed.1`` with all four modes
   * - ``sched_reload_other.3``
     - A STEP of 2^30 s
     - ``sched_reload_other.1`` and ``.2``, which the design review names
   * - ``line_rate_pick.2``
     - Eight streams at line rate
     - ``line_rate_pick.1`` (six streams) and ``line_rate_mix.1`` to ``.3``
   * - ``unit_sched.2``, ``.3``, ``unit_sched_pick.2``, ``.3``
     - The same checks on other random phases
     - Seed 1 of each

Seeds 2 and 3 of ``tod``, ``tx_enc`` and ``abs_search`` take about 40 s
together and stay in ``make test``.

Nearly all the CPU of a scheduler unit run is spent by the simulator on
``vt_sched`` itself, in evaluating it every cycle and in compiling it while
the run goes on. Copies of the testbench with the model or its loops over
the 256 streams cut out took about the same CPU. The largest
case is ``lengths``, whose two streams of random lengths up to 9,216 bytes
at a 2,000-byte gap need about 200,000 cycles for their 1,000 frames, once
with the reset mix table and once with a written one. In a run of seed 1
that took 234 s of CPU, ``lengths`` took 467,000 of the 830,000 cycles.

With the transport checksum tests we looked for simulated cycles in
``make test`` that check nothing, and found too few to matter. A run's CPU
is set by the simulator's own start and by the engine's register
latencies:

* A run of a test name that does not exist ends before the first cycle and
  took 8.6 s of CPU. ``reg_phase.1`` simulates 374 cycles and took 12.7 s.
* The first 10,000 to 30,000 cycles cost more than later ones, because the
  simulator is still compiling the engine. ``tod.1`` (9,324 cycles) took
  26 s and ``loopback.1`` (33,895 cycles) 46 s.
* Later cycles cost 0.2 to 0.8 ms each, more with traffic than without.
  ``an_loopback_all.1`` simulates 930,920 cycles in 250 s, and 806,000 of
  them are its 45,000 reads of results and bins after the traffic.
* With the random bus timing off, a read of the result or histogram window
  takes 16 cycles, a read of STATUS 5 and a stream table write 6. The
  random timing adds 1.7 cycles to a write and 1.4 to a result read. The
  256-stream tests therefore spend most of their cycles in programming and
  reading back, which are their checks. ``mix_traffic.6`` spends 143,888
  of its 304,397 cycles in programming before its first frame.
* The drains end with the last expected frame, and the fixed waits that we
  read are windows in which frames are checked or in which no frame may
  appear.

We also compared runs side by side with other simulator settings. Without
the background build thread, ``loopback.1`` took 38 s instead of 46 and
``tod.1`` 25.5 s instead of 26.6, but ``line_rate.5`` took 93 s instead of
86, and ``an_loopback_all.1`` was stopped at 332 s against 250 with the
thread, so the thread stays. Runs without the cover statements took no less
CPU. These figures come from single runs of the result targets of ``make
test``, or of their commands, on 8 cores while other jobs loaded the
machine. Two runs of ``line_rate.5`` with the same settings took 79 and
86 s.

Figures
~~~~~~~

``.ci/run`` from a clean clone of the release 1.1 tree, with an empty HOME
and held to two cores of the machine (``taskset -c 0,1``, so ``JOBS`` is 2),
passed in 3,320 s (55 minutes) with the package installs, against the
target of 100 minutes. Its checks took:

.. list-table::
   :header-rows: 1

   * - Check
     - CPU seconds
     - Wall seconds
   * - ``make lint``, ``make elab``
     - 16
     - 16
   * - ``make test`` (153 simulator runs, 13 pcap checks, templates)
     - 5,118
     - 2,886
   * - Coverage builds (top level and 6 unit testbenches)
     - 463
     - 424
   * - ``make coverage`` runs (26)
     - 318
     - 446
   * - ``make formal``
     - 277
     - 277
   * - ``make mutants`` (45 rows and the proofs)
     - 364
     - 408
   * - Total
     - 6,556
     - 55 minutes for the whole ``.ci/run``

The wall-clock times of checks that overlap add up to more than the whole
run. The same command on the tree before the proofs of mutation rows 40
and 41 took 3,200 s and failed only on those two rows, with 4,758 s of CPU
in ``make test``.

The release 1.0 tree took 18,141 s of CPU in ``.ci/run`` on 8 cores with 8
jobs (39 minutes): ``make test`` 14,118 with every seed, the coverage
builds 1,523 and their 28 runs 846, the mutation rows 1,025, the proofs
596, lint and elaboration 33. That would have taken at least 151 minutes
on two cores. Since then the further seeds and variants run only in
``make regress``, a test with the loop off ends its drain with the last
expected frame, the coverage builds are grouped and share one run-time
library, the coverage runs that hit nothing of their own left the list, and
a mutation row decided by a proof or a waiver is no longer simulated.

``make regress`` (181 runs: everything in ``make test``, the runs of
``dv/tests/regress.list`` and seeds 2 and 3 of the ``sched`` and
``sched_pick`` unit testbenches) passed on the release 1.1 RTL and
testbench with 4 jobs on 4 cores, in 1,504 s of wall-clock time and 5,986 s
of CPU. Its longest runs were ``latency.2`` with the RAM macro models
(300 s of CPU), ``unit_sched.2`` (162), ``unit_sched`` (154),
``an_latency_hist.1`` (148) and ``an_loopback_all.1`` (148).
