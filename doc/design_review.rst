Design review
=============

The plan was reviewed before any RTL was written. The reviewers had no part in
it and got only the requirements and the plan. They worked concrete cases
through it (operations meeting on the same state, full queues, errors and
resets in mid-operation) and recomputed its budgets. A second review of the
plan, made the same way, added cases R2-1 to R2-6. Every entry below was shown
by a failing case, and the fix is part of the specification.

The reviewers found these parts sound: the DIC bound of 0 to 7, 512-bit builder
beats against the wire, two 256-bit halves per output word, the transmit FIFO
size, the latency error bound of 0.5 + 2^-8 ns, the seconds borrow, a signature
spanning at most two receive words, the 1R1W memory built from two one-port
banks and a live-value table, two transmit FCS engines, and the signature CRC
completed by linearity.

Tests are named as the Makefile runs them: ``unit_<name>`` for a unit
testbench and ``top_<test>.<seed>`` for a top-level test (see
``dv/tests/tests.list``).

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Two fixed-gap streams of 64-byte frames with a 180-byte gap each ran at
       half rate, because the port placed every frame 180 bytes after the
       previous frame of any stream. A rate probe behind them launched up to
       3.9 us late.
     - High
     - A stream's gap lives in its keys. The port applies only the port gap
       with the DIC, and each frame waits for its key.
     - ``top_dr1_gap_per_stream``, ``top_line_rate``
   * - DR-2
     - A commit removed two pending frames of a 1,000 fps stream whose
       sequence numbers were already taken, so the receiver counted two
       losses that never happened.
     - High
     - Generation is provisional. A committed per-stream state advances only
       at release, and removed frames are generated again from it.
     - ``unit_sched``, ``top_dr_commit``
   * - DR-3
     - With 256 streams the queue was full. A stream reconfigured while its
       stale entries lay seconds ahead stayed silent, or overflowed the queue.
     - High
     - A stream's entries are removed by a match on the stream number and
       their slots reused at once.
     - ``unit_sched``
   * - DR-4
     - A frame released under configuration A waited behind a jumbo frame
       while the host committed B, and was built with B's template and
       signature offset. A second commit during the bank copy activated a
       half-copied bank.
     - High
     - The stream table is split by consumer, each released frame carries its
       bank, and the builder reads that bank. The copy, shadow writes and a
       further commit wait until no released frame holds the old bank.
     - ``unit_regs``, ``top_dr_commit``
   * - DR-5
     - With one histogram bin per RAM row, the first record after a snapshot
       saved one bin and marked the stream copied, so other bins read stale.
       A toggling epoch bit aliased over two snapshots.
     - High
     - A stream's 16 bins form one row, and copied flags in flip-flops are
       cleared by every snapshot. Bins are 40 bits wide.
     - Not built yet (histograms and the per-stream snapshot)
   * - DR-6
     - A 10 ns rate stream released two frames in two cycles, and a second
       stream's frame keyed between them was released first, so later frames
       launched up to 11.5 ns late.
     - High
     - Release holds while the head's key is later than the last released key
       of any stream whose next frame is being generated.
     - ``unit_sched``
   * - DR-7
     - With the stream state in RAM the loop from release to insert took six
       cycles, one frame every three cycles, so 100,000 64-byte frames took
       300,000 cycles instead of 262,500.
     - High
     - Each stream keeps its next key precomputed, so the loop is a state read
       and an insert of at most four cycles.
     - ``unit_sched``, ``top_line_rate``
   * - DR-8
     - A sweep that revisits a parked stream every 256 to 512 cycles missed a
       start just beyond the window, so the first frame launched up to 900 ns
       late, and streams with one start time entered in sweep order.
     - High
     - A parked stream is picked up once its start lies within the window plus
       the sweep's revisit period plus the insert latency. The sweep reads
       every row at least once every 768 cycles and places frame 0 at the
       first visit with the start at most 4,096 ns ahead, on the exact column.
     - ``unit_sched`` (test ``timed``: eight streams at every column phase,
       256 streams with one start time), ``top_sched_timed_start.1``
   * - DR-9
     - After a clear, frame 1 arrived before frame 0. Frame 0 was classed
       reordered and the lost count went to -1. A dropped frame 0 was never
       counted lost.
     - High
     - A state clear sets the expected number to a programmed first sequence
       with the window below it marked received. A counter clear keeps the
       expected number and the window.
     - ``unit_analyzer``, ``top_dr_state_clear``
   * - DR-10
     - A -1 ms step of the time of day left fixed-gap and rate keys 1 ms ahead,
       so about 148,800 frames went missing. A +1 ms step released 10,000
       frames back to back.
     - Medium
     - Fixed-gap and rate streams are keyed on schedule time, which counts
       bytes on the wire and ignores every time-of-day change.
     - ``top_dr_tod_step``
   * - R2-1
     - An absolute-time frame already released waits in the transmit FIFO when
       the host steps the time of day back by 1 s. The gate holds it for 1 s,
       and every frame behind it waits too.
     - High
     - A step first stops the release of absolute-time frames and waits until
       the released ones have launched.
     - Not built yet (absolute-time mode). The rule is in the specification,
       and ``top_sched_abs_step.1`` (backward 1 s, forward 1 ms) is a known
       failure until it lands.
   * - R2-2
     - With the bank copy at row 10 the host writes stream 200, and the copy
       overwrites it later. A second commit during the copy activates a bank
       whose upper rows still hold the configuration from before the first
       commit.
     - High
     - Shadow writes and a further commit wait until the copy has finished,
       and the copy has a guaranteed slot, so the wait is bounded.
     - ``unit_regs``
   * - R2-3
     - A snapshot, then a clear, then host reads: streams without traffic
       since the snapshot read zero, because the clear dropped the valid bits
       that covered their live rows.
     - High
     - The valid flags are copied with each snapshot and snapshot reads use
       the copy.
     - Not built yet (per-stream snapshot). The rule is in the specification.
   * - R2-4
     - Frame 101 arrives before 100 (lost 1), the host clears the counters,
       then 100 arrives and is classed reordered, taking lost from 0 to all
       ones.
     - High
     - Each stream counts the window positions filled since the counter
       clear. A missing frame from an older position is counted late and
       leaves lost alone.
     - ``unit_analyzer``
   * - R2-5
     - With a 20 ppm fast clock the host sets the increment to 2.5599488 ns.
       Keys of a 64-byte, 12-byte-gap stream spaced 6.72 ns in time of day
       slip against the wire, about 168 extra idle bytes over 100,000 frames.
     - High
     - Schedule time counts bytes on the wire, 32 per cycle, whatever the
       increment. Keys of every schedule-time mode are in bytes.
     - ``top_line_rate`` with a non-nominal increment
   * - R2-6
     - A commit with 256 active streams removes every pending frame. One
       insert per cycle takes 256 cycles (655 ns) to refill the queue, longer
       than a lookahead sized for the builder alone, so a frame due at 460 ns
       launches about 195 ns late.
     - High
     - The lookahead is 24,576 bytes (768 cycles), which covers the table
       reads of every stream (up to 341 cycles while the bank copy runs) and
       the catch-up of the frames that fell due meanwhile. The transmit FIFO
       holds 32 KiB.
     - ``unit_sched``

RTL review
----------

Each finished unit was read again against the specification by a designer who
had not written it, working concrete cases through the RTL and synthesizing
the unit alone at the slow corner. These faults were shown by a failing case
and fixed.

.. list-table::
   :header-rows: 1
   :widths: 38 8 36 18

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``PORT_IPG`` written while a 9,216-byte frame is sent, 250 cycles
       before the next start: the next frame still used the old gap.
     - Medium
     - The port-rule candidate is computed again every cycle from the current
       ``PORT_IPG``.
     - ``unit_tx_enc``
   * - ``i_pps`` held high across a whole-block reset gave a capture and set
       PPS_SEEN.
     - Medium
     - The PPS synchronizer keeps sampling through reset, and edges are taken
       only between samples after it.
     - ``unit_tod``
   * - A write beside a read of a never-written address of a macro-mapped
       1R1W memory was lost, because the live-value bit was unknown.
     - High
     - The live-value table is reset.
     - ``unit_ram_macros``, ``top_latency.2``
   * - The scheduler's command queue showed ready while in reset.
     - Low
     - Ready is held low in reset.
     - ``unit_sched``
   * - The signature CRC checks of the receive decoder and the transmit
       encoder synthesized as serial XOR chains, near or past 2.56 ns.
     - High
     - Both are written as one balanced XOR tree per CRC bit.
     - Synthesis of each unit alone
