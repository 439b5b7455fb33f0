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
``dv/tests/tests.list``). A top-level test named without a seed stands for
all its seeds, and ``top_cap_*`` for every capture test.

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
       with the DIC, and each frame waits for its key
       (``vt_sched_gen``, ``vt_tx_enc_launch``).
     - ``top_dr1_gap_per_stream``, ``top_line_rate``
   * - DR-2
     - A commit removed two pending frames of a 1,000 fps stream whose
       sequence numbers were already taken, so the receiver counted two
       losses that never happened.
     - High
     - Generation is provisional. A committed per-stream state advances only
       at release, and removed frames are generated again from it
       (``vt_sched_com_state``, ``vt_sched_regen``).
     - ``unit_sched``, ``top_dr_commit``
   * - DR-3
     - With 256 streams the queue was full. A stream reconfigured while its
       stale entries lay seconds ahead stayed silent, or overflowed the queue.
     - High
     - A stream's entries are removed by a match on the stream number and
       their slots reused at once (``vt_sched_queue``).
     - ``unit_sched``
   * - DR-4
     - A frame released under configuration A waited behind a jumbo frame
       while the host committed B, and was built with B's template and
       signature offset. A second commit during the bank copy activated a
       half-copied bank.
     - High
     - The stream table is split by consumer, each released frame carries its
       bank, and the builder reads that bank. The copy, shadow writes and a
       further commit wait until no released frame holds the old bank
       (``vt_regs_stream``, ``vt_fbld_cfg``).
     - ``unit_regs``, ``top_dr_commit``
   * - DR-5
     - With one histogram bin per RAM row, the first record after a snapshot
       saved one bin and marked the stream copied, so other bins read stale.
       A toggling epoch bit aliased over two snapshots.
     - High
     - A stream's 16 bins form one row, and copied flags in flip-flops are
       cleared by every snapshot. Bins are 40 bits wide
       (``vt_an_snap``, ``vt_lat``).
     - ``unit_analyzer``, ``top_an_snapshot_traffic``,
       ``top_an_two_snapshots``
   * - DR-6
     - A 10 ns rate stream released two frames in two cycles, and a second
       stream's frame keyed between them was released first, so later frames
       launched up to 11.5 ns late.
     - High
     - Release holds while the head's key is later than the last released key
       of any stream whose next frame is being generated
       (``vt_sched_release``).
     - ``unit_sched``
   * - DR-7
     - With the stream state in RAM the loop from release to insert took six
       cycles, one frame every three cycles, so 100,000 64-byte frames took
       300,000 cycles instead of 262,500.
     - High
     - Each stream keeps its next key precomputed, so the loop is a state read
       and an insert of at most four cycles
       (``vt_sched_stream_state``, ``vt_sched_gen``).
     - ``unit_sched``, ``top_line_rate``
   * - DR-8
     - A sweep that revisits a parked stream every 256 to 512 cycles missed a
       start just beyond the window, so the first frame launched up to 900 ns
       late, and streams with one start time entered in sweep order.
     - High
     - A parked stream is picked up once its start lies within the window plus
       the sweep's revisit period plus the insert latency. The sweep reads
       every row at least once every 768 cycles and places frame 0 at the
       first visit with the start at most 4,096 ns ahead, on the exact column
       (``vt_sched_sweep``, ``vt_sched_timed``).
     - ``unit_sched`` (test ``timed``: eight streams at every column phase,
       256 streams with one start time), ``top_sched_timed_start.1``
   * - DR-9
     - After a clear, frame 1 arrived before frame 0. Frame 0 was classed
       reordered and the lost count went to -1. A dropped frame 0 was never
       counted lost.
     - High
     - A state clear sets the expected number to a programmed first sequence
       with the window below it marked received. A counter clear keeps the
       expected number and the window (``vt_seq_an``, ``vt_an_head``).
     - ``unit_analyzer``, ``top_dr_state_clear``
   * - DR-10
     - A -1 ms step of the time of day left fixed-gap and rate keys 1 ms ahead,
       so about 148,800 frames went missing. A +1 ms step released 10,000
       frames back to back.
     - Medium
     - Fixed-gap and rate streams are keyed on schedule time, which counts
       bytes on the wire and ignores every time-of-day change
       (``vt_tod``, ``vt_sched``).
     - ``top_dr_tod_step``
   * - R2-1
     - An absolute-time frame already released waits in the transmit FIFO when
       the host steps the time of day back by 1 s. The gate holds it for 1 s,
       and every frame behind it waits too.
     - High
     - A step first stops the release of absolute-time frames and waits until
       the released ones have launched (``vt_sched_timed``, ``vt_tod``).
     - ``top_sched_abs_step.1`` (backward 1 s, forward 1 ms),
       ``top_sched_abs_set.1``
   * - R2-2
     - With the bank copy at row 10 the host writes stream 200, and the copy
       overwrites it later. A second commit during the copy activates a bank
       whose upper rows still hold the configuration from before the first
       commit.
     - High
     - Shadow writes and a further commit wait until the copy has finished,
       and the copy has a guaranteed slot, so the wait is bounded
       (``vt_regs_stream``, ``vt_regs_tbl``).
     - ``unit_regs``
   * - R2-3
     - A snapshot, then a clear, then host reads: streams without traffic
       since the snapshot read zero, because the clear dropped the valid bits
       that covered their live rows.
     - High
     - The valid flags are copied with each snapshot and snapshot reads use
       the copy.
     - ``unit_analyzer``, ``top_an_snapshot_clear``
   * - R2-4
     - Frame 101 arrives before 100 (lost 1), the host clears the counters,
       then 100 arrives and is classed reordered, taking lost from 0 to all
       ones.
     - High
     - Each stream counts the window positions filled since the counter
       clear. A missing frame from an older position is counted late and
       leaves lost alone (``vt_seq_an_update``).
     - ``unit_analyzer``
   * - R2-5
     - With a 20 ppm fast clock the host sets the increment to 2.5599488 ns.
       Keys of a 64-byte, 12-byte-gap stream spaced 6.72 ns in time of day
       slip against the wire, about 168 extra idle bytes over 100,000 frames.
     - High
     - Schedule time counts bytes on the wire, 32 per cycle, whatever the
       increment. Keys of every schedule-time mode are in bytes (``vt_tod``).
     - ``top_line_rate.5`` (a port clock 20 ppm fast)
   * - R2-6
     - A commit with 256 active streams removes every pending frame. One
       insert per cycle takes 256 cycles (655 ns) to refill the queue, longer
       than a lookahead sized for the builder alone, so a frame due at 460 ns
       launches about 195 ns late.
     - High
     - The lookahead is 24,576 bytes (768 cycles), which covers the table
       reads of every stream (up to 341 cycles while the bank copy runs) and
       the catch-up of the frames that fell due meanwhile. The transmit FIFO
       holds 32 KiB (``vt_sched_release``, ``vt_tx_enc_fifo``).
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
     - ``unit_ram_macros``, ``top_latency.2`` (in ``make regress``)
   * - With the addresses a cycle early, a write in the first cycle after a
       reset went to bank 0 while its address had been set up on bank 1,
       because the write-bank register was reset and the bank address
       registers were not. The analyzers never write in that cycle, because
       reset clears every op in flight.
     - Low
     - The write-bank register is not reset, so it always names the bank
       that holds the write address.
     - ``ram_1r1w.macros_early`` (``make formal``)
   * - The scheduler's command queue showed ready while in reset.
     - Low
     - Ready is held low in reset.
     - ``unit_sched``
   * - The signature CRC checks of the receive decoder and the transmit
       encoder synthesized as serial XOR chains, near or past 2.56 ns.
     - High
     - Both are written as one balanced XOR tree per CRC bit.
     - ``make synth_units``
   * - Two streams released with one free slot each within two cycles. The
       pick's single refill register took the first, and the second fell back
       to the picker, whose request is lost in the hand-over, so that stream
       could settle at one release every four cycles, below line rate for
       64-byte frames. Found by reading.
     - Medium
     - The pick holds four refill slots, each for one stream and kept until its
       stream has no free slot left.
     - ``unit_sched_pick`` (shared line rate). That case passed before the fix
       as well, so it does not reproduce the fault.
   * - The scheduler alone synthesized to 741,746 cells and 112,478
       registers, about two thirds of the engine, because the absolute-time
       next keys (256 x 96 bits) sat in flip-flops behind 256-way
       multiplexers.
     - Medium
     - The next keys are kept in two RAM copies written only by the key
       pipeline, one read when an operation is issued and one when the
       generator picks the stream, each a cycle ahead of its use. After a
       reload or a skip the operation reads its base from the committed-key
       RAMs, also at the issue. The configuration cache, the committed keys
       and the skip counts were already in RAMs. What stays in flip-flops is
       what the operation pick and the outputs look at for all 256 streams in
       every cycle: the kind and key state of each stream, its busy, void,
       taken, used, load, limit, base and SET or STEP flags and its two
       configuration flags (16 bits a stream), and the flags that clear a skip count or mark the skipped key
       as the later one, which are set for many streams in one cycle by a
       start command.
     - ``make synth_units`` (the scheduler alone after this fix: 665,575
       cells, 97,540 registers, 128 macros)
   * - The scheduler alone missed the clock. Before the synthesis tool's
       repair, a 44-cell path from the stream command queue through the
       stale and startable lookups and the release decision into the address
       of the pending-frame RAM missed by 695.1 ps. After the repair, a
       50-cell path from the launch queue head through the release decision
       and the pick into the generation-state RAM missed by 18.1 ps beyond
       the allowance for placement and wires.
     - Medium
     - The pending-frame RAM is read for every live head rather than at the
       release, and it takes every insert, also one that a kill drops. The
       release is held on a commit, on a start or stop at the command queue
       head and on a due time stop or repark before the stale, startable and
       hold terms are applied, so it waits in the same cycles as before (an
       assertion compares the two). The pick gives out its four sources and
       the one it took, so the generation state looks up the live bank of
       each source beside the release decision, and a pick that a kill
       removes still reads.
     - ``make synth_units`` (figures in the README), ``unit_sched``,
       ``unit_sched_pick``
   * - The scheduler alone, before the synthesis tool's repair: a 55-cell
       path from the read pointer of the stream command queue through the
       stale and startable lookups and the kill of an insert into the launch
       queue's insert compare missed by 560.6 ps, and paths from the launch
       queue head through the live-value table of the pending-frame RAM into
       its address missed by 533.9 ps.
     - Medium
     - The command queue's head sits in a register of its own, filled
       straight from the arrival stage when nothing waits behind it, so a
       command reaches the head in the same cycle as before. An insert that a
       kill meets is placed, marked killed, and leaves by the compaction, so
       the kill drives only the kill marks. The pending-frame data sits in two
       one-port banks, and each queue entry carries the bank that holds its
       row, so the head's read takes its bank from a register. An assertion
       checks every released row against the one last written.
     - ``make synth_units`` (figures in the README), ``sched_queue``
       (``make formal``), ``unit_sched``, ``unit_sched_pick``
   * - The scheduler alone, before the synthesis tool's repair and after the
       cut above: paths from the generator's second stage into the write
       data of the generation-state RAM missed by 570.1 ps, because the 16
       steps of the length generator were built as a chain of three-input
       XORs.
     - Low
     - Each bit of the 16 steps is one XOR tree over a constant mask of the
       state before them, computed at elaboration.
     - ``unit_sched`` (random and mixed lengths against the model's own
       generator), ``top_mix_traffic.1``, ``make synth_units``
   * - The stop keys of timed stop (256 x 48 bits) sat in flip-flops behind
       a 256-way multiplexer, although only the head's stream reads them,
       because the stop is decided in the cycle a head appears.
     - Low
     - The stop keys are in RAM, read a cycle ahead. The launch queue names
       the stream that becomes the head if the head leaves (this cycle's
       insert if it goes before the second entry, otherwise the second
       entry), and that stream's key is read. The head's key is then held in
       a register while it stays the head, and a key written in the cycle of
       its read is forwarded. A head whose key was not read ahead, such as
       one that moves up when killed entries leave the top, waits one cycle
       for it, and only when its stream has a stop key taken. An assertion
       compares the key used with the one last written.
     - ``unit_sched`` (timed stop), ``top_sched_timed_start.1``, ``make
       synth_units`` (figures in the README)
   * - Per-stream values kept in flip-flops behind 256-way multiplexers,
       where a cycle reads them for one or two streams only.
     - Low
     - The configuration cache, the generation state, the committed state,
       the pending-frame data, the stop keys and the absolute-time next keys
       are in RAM. What stays in flip-flops is what a cycle compares or
       writes for every stream:

       - the next key and the last released key (256 x 48 bits each), which
         the release compares with the head for every stream with nothing
         queued, and which a start of every stream writes together;
       - the free and queued slot counts (256 x 2 bits each), which the pick
         and the release look at for every stream;
       - the running, stale, startable, done, fresh, parked, placed and
         released bits and the stop-key-taken and retake bits, which a
         commit, a SET or STEP, or a start or stop of every stream sets or
         clears together;
       - the start flags captured at a commit (startable, absolute, timed),
         taken for every stream in one cycle;
       - the streams that held the head in the last cycle, set by the
         release for every stream;
       - the absolute-time kind, key state and flags (16 bits a stream) and
         the flags that clear a skip count or mark the skipped key, which the
         operation pick looks at for every stream.

       Two small tables stay in flip-flops although no cycle compares them
       across all streams. The live-bank table of the generation state (256
       x 2 bits) has a lookup for each of the four pick sources and two
       writes in a cycle, which no RAM of the PDK offers, and the pick's four
       refill slots hold stream numbers. The sorted launch queue keeps its
       structure.
     - ``make synth_units``
   * - The scheduler alone, before the synthesis tool's repair: the
       absolute-time operation pick drove the read addresses of the key
       engine's configuration, next-key and committed-key RAMs, so a 42-cell
       path from the per-stream key state through the pick and the
       live-bank lookup of the configuration RAM missed by 715.0 ps. Behind
       it, paths from the same state through the generator's pick, whose
       refill slots are among its sources, and the live-bank lookup of the
       configuration cache missed by up to 521.1 ps.
     - Medium
     - The operation pick registers its choice and issues it in the next
       cycle only if the stream still has work, and the RAM reads start from
       that register. The stream chosen in the cycle before is left out of
       the choice, because it turns busy only after its issue. An operation
       still issues in the cycle after its work appears, so the key pipeline
       and the resolve bound keep their timing. The configuration cache looks
       up the live bank of each pick source while the pick settles, as the
       generation state does, and the refill source once for each of its four
       slots. Paths from the key state through the generator's pick into the
       cache's bank addresses still miss before repair (see the README).
     - ``make synth_units`` (figures in the README), ``unit_sched``,
       ``unit_sched_pick``, ``unit_sched_reload``, ``unit_abs_search``, the
       ``top_sched_abs_*`` and ``top_sched_timed_*`` tests
   * - A key operation issued in the cycle of a STREAM_COMMIT was not voided,
       because the commit voided only streams already busy. At stage 0 it
       read the stream's new state (waiting for its reload), and four cycles
       later its result overwrote the reload that the table sweep delivers
       first for row 0. Stream 0 then kept the key generated before the
       commit instead of its last key plus the new ABS_PERIOD, and the skip
       rule of the reload was not applied, so a frame could take a key
       already released. A start in the issue cycle left the operation
       live as well, where it happened to load START correctly, and a SET or
       STEP voided it a cycle later. Found by reading and confirmed on a
       module-level run.
     - High
     - A commit, start, SET or STEP voids the operation issued in its cycle
       as well as those in flight, and an assertion holds that a live
       operation never reads a stream waiting for its reload
       (``vt_sched_abs``).
     - ``unit_sched_commit_issue`` (fails with the fix reverted), the
       assertion in every scheduler run, ``unit_sched``,
       ``top_sched_abs_commit*``, ``top_mix_commit_launch.*``
   * - Every unit port had a fifth of the period on each side, on the
       premise that both neighbours are registered, but some boundaries were
       combinational: the encoder's FIFO ready passed vt_sig_ins into the
       builder's stage enables, the stream table granted a request in its own
       cycle, and the path resets and several scheduler and builder
       handshakes were gated with the unit's reset input. Such a path was
       allowed up to about 5.5 ns by the units it crossed, and the layout of
       each unit bounded none of it.
     - High
     - The two budgets of every boundary add up to one period (outputs within
       a fifth of the period, reset inputs at two fifths), so a path from an
       input straight to an output fails its unit's layout. vt_sig_ins takes
       its ready from a skid register, the stream table gives a ready per
       bank from its registers, unit outputs are no longer gated with their
       reset (the receiving unit qualifies what crosses between resets), the
       SET and STEP permission is registered in the scheduler, and vt_csum
       forms the taken beat itself, so vt_engine holds no logic between
       units.
     - ``make pnr`` (port columns), ``unit_fbld``, ``unit_regs``,
       ``unit_sched``, ``unit_tod``, ``unit_csum``, ``unit_tx_enc``,
       ``top_reset_whole_frame.1``, ``top_reset_ctrl_timing.1``, ``make test``
   * - The routed vt_cap was proved equal to a reference whose unknown values
       matched anything, for reads past the end of its 28-entry queues that
       the padded read multiplexers no longer make. Any other unknown of the
       reference would have gone unchecked as well.
     - Medium
     - vt_cap is proved with the reference's unknowns free, as every other
       unit.
     - ``make pnr``
   * - A visit of the table sweep takes effect ten cycles after its read. A
       STEP written 3 to 7 cycles after the visit that took a stop key let
       the visit write the key converted on the old time base after the
       STEP, and cleared the flag that asks for it again, so the stream
       stopped at the old STOP. A commit did the same with the old bank's
       STOP. A SET or STEP also sent the sweep back to row 0, so a high row
       waited up to 792 cycles for its next visit, and 40 STEPs of 0 ns
       every 50 cycles made frame 0 of a timed start 4,850 ns late.
     - High
     - A visit whose read was granted before a commit or a SET or STEP
       writes no stop key, keeps the flag and places no frame 0. The pass
       that a SET or STEP starts begins at the first row whose visit has not
       taken effect, so the dropped rows are read first
       (``vt_sched_timed``, ``vt_sched_sweep``).
     - ``top_sched_timed_step_visit.1``, ``top_sched_timed_stop_step.1``,
       ``.2``, ``top_sched_timed_stop_commit.1``, sweep assertions in every
       scheduler run
   * - The pass of the sweep after a commit began at row 0, so a row just
       ahead of the mark went up to 870 cycles without a visit, and frame 0
       of a timed start whose START came inside 4,096 ns during that gap was
       keyed at the late visit plus 24,640 bytes, up to 56 columns late.
       Beginning the pass at the mark instead let a low stream be read up to
       344 cycles after the commit, and its first frame was clamped at the
       schedule time of that read, so its key depended on where its row lay.
     - High
     - The pass after a commit begins at the mark, as after a SET or STEP
       (``vt_sched_sweep``), and the first frame that a stream generates
       after a commit is clamped at the schedule time of the commit
       (``vt_sched_gen``, ``vt_sched_stream_state``).
     - ``top_sched_timed_commit_visit.1`` (failed before),
       ``top_mix_commit_launch.3``
       (failed with the pass at the mark alone), the order race case of
       ``unit_sched``
   * - A timed start was issued through the absolute-time key pipeline with
       its limit flag set, so it took an epoch tag in the load bound, which
       only a placement or stop of that pipeline clears. The tag lifted the
       stream's release block until its next start or commit, so a frame 0
       placed by the sweep but not yet generated was passed by later keys of
       other streams, and frames left out of key order.
     - High
     - Only issues of absolute-time streams take an epoch tag
       (``vt_sched_abs``), and an assertion holds that the load bound is
       never lifted for a stream not on absolute-time keys.
     - ``unit_sched_timed_order`` (fails with the fix reverted), the frame 0
       order check of ``top_sched_timed_commit_visit.1``
   * - Every release waited while a start or stop command waited, and a start
       of every stream that could not act on all streams at once went
       through the 256 streams one per cycle. Three of them queued held the
       release past the lookahead, and eight after a commit held it for
       more than 2,000 cycles, so frames of a running stream that no command
       touched started up to 5,234 columns late.
     - High
     - A kill can name a set of streams within a group of 16, and a start of
       every stream takes one group per cycle, only the groups in which it
       starts a stream, each once its rows are read (``vt_sched_exec``,
       ``vt_sched_queue``, ``vt_sched_pick``, ``vt_sched_gen``). The release
       still waits for queued starts and stops, so the stop boundary is
       unchanged, and the longest hold by commands is 474 cycles after a
       commit's write response.
     - ``top_sched_hold_walk.1`` to ``.4`` (failed before), ``.5``, ``.6``,
       the walk case of ``unit_sched``, assertions in
       ``vt_sched_exec``

Header modifiers and IPv4 correction
------------------------------------

The builder's header modifiers and IPv4 correction were worked through these
cases by their designer before the RTL was written, and the fixes are part of
the specification. The modifiers were later part of the review of the second
feature set below (R1-10). The IPv4 correction has not had a review by someone
who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 38 8 36 18

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Two 64-byte frames of one stream reach the builder in consecutive
       cycles. The modifier state of the first is written back to its RAM two
       cycles after it is read, so the second reads the old state and carries
       the same value.
     - High
     - The state stage takes the state of the two frames ahead of it from
       their stage registers when the stream matches (``vt_fbld_mod``).
     - ``unit_fbld`` (phases with two and seven streams), ``top_fbld_modes``
   * - A commit removes two pending frames of a stream with an incrementing
       field. Had the value been kept in the scheduler's generation state, the
       regenerated frames would have carried the next two values and two
       values would be skipped.
     - High
     - The modifier state lives in the builder, which sees only released
       frames, in order and without gaps. Frame 0 after a start re-seeds it
       (``vt_fbld_mod``).
     - ``top_fbld_commit``
   * - A stream is stopped after frame 40 and started again. Without a
       restart rule its first frame carries the value of frame 41.
     - Medium
     - The frame number restarts at 0 with every start, and frame 0 takes
       ``START`` or the seed (``vt_fbld_mod``).
     - ``unit_fbld`` (restarts), ``top_fbld_commit``
   * - A header whose corrected sum is zero in one's complement. The older
       incremental update ``HC + m + ~m'`` writes 0xFFFF where a full
       computation gives 0x0000.
     - Medium
     - The update is ``~(~HC + ~m + m')`` over every changed word, with the
       sum kept as an integer and folded at the end, so 0xFFFF is written only
       when every operand is zero (``vt_fbld_hdr``).
     - ``unit_fbld`` (checksum corners 0x0000 and 0xFFFF)
   * - The checksum of a 60-byte header adds 61 operands of 16 bits. As one
       adder tree in one cycle it does not fit in 2.56 ns with the byte
       placement of the modifiers ahead of it.
     - High
     - The header work is eight stages: modifiers, UDP offset, length fields,
       checksum terms, eight-term groups, the group sum, the first fold, and
       the last fold with the write (``vt_fbld_hdr``).
     - ``make synth_units SYNTH_GOAL=speed``: the builder alone reaches a
       787 ps period, limited by the modifier state step
   * - An IPv4 offset of 46 puts the checksum at bytes 56 and 57 but the UDP
       length past the first beat, and an odd offset splits every header word
       across two frame words.
     - Low
     - Only even offsets up to 44 are corrected (``vt_fbld_mod``,
       ``vt_fbld_hdr``). The UDP length was first written only in bytes 0 to
       63. The L3 correction writes it wherever it lies, also in the second
       beat past byte 63.
     - ``unit_fbld`` (random offsets, two-tag IPv6 templates),
       ``top_fbld_modes.1`` (the UDP length of an IHL 15 header)

Capture
-------

Before the capture RTL was written, its plan was worked through concrete cases
in the same way: a line of 64-byte frames at the 12-byte gap, frames cut in
their preamble, commands meeting records in flight, and a ring that wraps
under a trigger. These faults were shown by a failing case, and each fix is
part of the specification.

.. list-table::
   :header-rows: 1
   :widths: 38 8 36 18

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A header written in line before the frame bytes needs the frame's
       length, flags and verdicts, which come up to 530 cycles after its first
       byte for a 16,383-byte frame. The whole frame would have to wait in a
       buffer.
     - High
     - Ring space is taken at the frame start, the bytes are written as they
       arrive, and the header goes into its two reserved columns when the
       record completes (``vt_cap_front``, ``vt_cap_rec``).
     - ``unit_cap``, ``top_cap_slice.1``
   * - With one 256-bit ring word per cycle, 64-byte frames fill 95% of the
       cycles with rows of frame bytes. A header written later into a row is a
       second write and found a free cycle only for one record in four, so
       the header queue grew without bound.
     - High
     - The ring is eight banks of 64-bit columns. Frame bytes use at most four
       consecutive columns a cycle, on four banks, and headers and host reads
       take banks left free (``vt_cap_ring``).
     - ``unit_cap`` (line rate), ``top_cap_line_rate.1``
   * - Runts cut by starts can end five frames in one receive word, which
       asked for five records and ten header columns in one cycle.
     - Medium
     - The decoder's word view (``vt_rx_dec``) gives every frame end of the
       word, each new frame takes ring space in the column of its start, and
       the records of a word wait in a queue of 28 and are judged one a cycle
       (``vt_cap``). A frame is skipped only when it starts while 28 records
       are held, and is counted in CAP_SKIP_BUSY. CAP_SKIP_WORD reads 0.
     - ``unit_cap`` (short frames, runt second in a word, runt bursts),
       ``unit_rx_dec`` (word view)
   * - An ARM while records of the previous run were in flight let their
       headers land in the new run's ring.
     - High
     - Every record and queued header carries the number of its run, and those
       of an earlier run are dropped (``vt_cap_front``, ``vt_cap_rec``).
     - ``unit_cap`` (ARM with a record in flight)
   * - After the ring wrapped, the host had no record start to walk from.
     - Medium
     - The start of each record is kept in a 2,048-entry history, and
       CAP_FIRST_POS gives the first record kept (``vt_cap_rec``).
     - ``unit_cap`` (wrap), ``top_cap_wrap.1``
   * - Records in flight at the stop were written past the last record kept
       and, with a full ring, over the oldest pre-trigger record.
     - Medium
     - The host keeps ``PRE + POST + 2`` records within 61,440 bytes. The last
       4 KiB holds what can be in flight (64 cycles of frame bytes and the
       headers of 28 held records).
     - By the programming rule
   * - STOPPED showed while headers were still queued, so a host read right
       after it could return an old header.
     - Medium
     - STOPPED shows only when the header queue is empty (``vt_cap_rec``).
     - ``unit_cap``, ``top_cap_depth.1``
   * - The capture front end registered the receive port a second time and
       delineated frames with its own copy of the decoder's rules. A change
       to the rules in one of the two would split the capture's frames from
       the decoder's records, and the copy cost area (42,224 cells for the
       capture unit alone in ``make synth_units``).
     - Medium
     - The decoder (``vt_rx_dec``) gives capture a view of each word four
       cycles after the receive port: the word, the first frame end with its
       first data byte and earlier length, the number of later ends, and the
       frame that runs into the next word. Capture (``vt_cap_front``) keeps
       only the slice, ring space, the field match and the records, 28,399
       cells in ``make synth_units``.
     - ``unit_rx_dec`` (word view), ``unit_cap``, ``top_cap_*``

Review of the second feature set
--------------------------------

The specification of burst and absolute-time modes, timed start and stop,
random and weighted lengths, the header modifiers, the latency histogram, the
per-stream snapshot, the port histograms and capture was reviewed the same
way, by a reviewer who had no part in it and read only the requirements and
the specification (*Vetch-TGA port engine interface*). Each row below was
shown by a failing case, and every row still open is in the README's known
issues.

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1-1
     - An absolute-time frame placed in the launch order by a prediction at
       the nominal 12.5 bytes/ns can sit far from its real launch point under
       a slew or a non-nominal increment, so a schedule-time frame queued
       behind it starts up to 104 bytes late on a free port.
     - High
     - A frame is placed only once its key is at most 4,096 ns ahead, one
       column before the column predicted with the increment in force and a
       speeding slew, and its launch is gated on the time of day
       (``vt_sched_abs``, ``vt_sched_tconv``, ``vt_tx_enc_launch``).
     - ``unit_sched`` (absolute), ``top_sched_abs.1``, ``top_sched_abs_order.1``
   * - R1-2
     - An absolute-time period of 4 h puts frame 1 more than 2^47 bytes
       ahead, so the modular key compare sees it in the past and it blocks
       the port.
     - High
     - Fixed by R1-1: a key further ahead than 4,096 ns is not placed and
       holds nothing.
     - ``top_sched_abs_long_period.1``
   * - R1-3
     - Frame 0 of a timed start is placed on a column predicted from the
       increment at the sweep visit. A slew that slows the time of day, or a
       SET or STEP before START, makes it start before START.
     - High
     - Frame 0 is released gated on the time of day with START as its
       time-of-day key, and the encoder starts it at the first legal column
       whose time is at or after START, compared exactly. A SET or STEP waits
       until a released frame 0 has launched. A slowing slew is still taken
       into the prediction, so frame 0 keeps its column within 100 ppm of
       2.56 ns (``vt_sched_timed``, ``vt_tx_enc_launch``).
     - ``unit_tx_enc`` (gated frames), ``unit_tod`` (the wait),
       ``top_sched_timed_slew.1``, ``top_sched_timed_tod.1``
   * - R1-4
     - A commit of an unrelated stream shortly before a timed START could
       re-park a placed frame 0 and make it late.
     - High
     - A commit keeps the key of a frame 0 that is already placed
       (``vt_sched``).
     - ``top_sched_commit_edges.1``
   * - R1-5 to R1-8
     - Absolute-time keys after a commit that changes the period or START,
       a start in mode 3 with START_AT, the skip count over 10^12 periods
       and its latency, and a stop compared in schedule time instead of time
       of day.
     - Medium
     - Settled: after a commit the next key is the last key (released or
       skipped) plus the new period, and a stream with no key yet takes the
       new START. START_AT has no effect in mode 3. Skips are found in
       time-of-day units (by the search units of R3-2) and are committed
       state. STOP is compared with the time-of-day key
       (``vt_sched_abs_keys``, ``vt_sched_abs_com``).
     - ``unit_sched`` (absolute), ``top_sched_abs_commit.1``,
       ``top_sched_abs_accuracy.1``
   * - R1-9
     - A commit that lowers REPEAT below the frames (or bursts) already
       released never makes the stream idle.
     - Medium
     - The stream becomes idle once its released count reaches or passes
       REPEAT, also after such a commit (``vt_sched_gen``, ``vt_sched_regen``).
     - ``top_sched_commit_edges.1``
   * - R1-10
     - A stream of 64-byte frames at line rate reaches frame 2^32 after
       28.9 s. The builder restarts its modifiers on frame number 0, so the
       frame number's wrap re-seeds them.
     - Medium
     - The descriptor carries a first-frame flag, set by the scheduler on
       frame 0 of each start, and the builder re-seeds the modifiers only on
       it. The frame number wraps without effect
       (``vt_sched_gen``, ``vt_fbld_mod``).
     - ``unit_fbld`` (streams whose frame numbers run through the wrap)
   * - R1-11
     - An AN_COMMIT that changes an edge was applied to the histogram three
       cycles after the other analyzer settings.
     - Medium
     - The edges are delayed with the records, so every setting applies from
       the record accepted after the commit (``vt_lat``).
     - ``unit_analyzer``, ``top_an_commit_traffic.1``
   * - R1-12
     - The cycle in which RX_FRAMES counts a record was not stated, so a
       SNAPSHOT written with a clear could count one record twice.
     - Medium
     - One counting point per record for the port counters, the histograms
       and the analyzers, and one cut for SNAPSHOT, PORT_CLEAR and the clears
       (``vt_seq_an``, ``vt_lat``, ``vt_pstat``).
     - ``top_an_snapshot_traffic.1``, ``top_an_port_clear_traffic.1``
   * - R1-13
     - A start queued behind other stream commands and a STREAM_COMMIT
       written after it can act in either order, so ENABLE is read from
       either bank.
     - Medium
     - Commands and commits act in the order of their writes. A command
       written before a commit uses the start flags of the bank that was
       active then (``vt_sched_exec``).
     - ``unit_sched`` (order), ``top_sched_cmd_order.1``
   * - R1-14, R1-15
     - A second SET or STEP written while the first waits for released
       absolute-time frames, and a transmit reset during that wait.
     - Medium
     - The scheduler allows a waiting command once no gated frame is
       between release and launch and no placed frame 0 is still to come,
       and always in reset, so a transmit reset ends the wait
       (``vt_sched_timed``).
     - ``unit_sched`` (absolute), ``top_sched_abs_tod_wait.1``
   * - R1-16
     - A write to the mix table during the bank copy after a commit could be
       lost.
     - Medium
     - None needed. The mix table is held in flip-flops and a commit copies
       its shadow into the active copy without copying back, so a write
       during the bank copy stays in the shadow (``vt_regs_sched``).
     - ``top_sched_lengths.1`` (a write right behind a commit, read back)
   * - R1-17
     - A STOP written during the post-trigger depth left CAP_FIRST_POS and
       CAP_WRITE_POS undefined.
     - Medium
     - After a trigger, STOP keeps the records from the trigger record minus
       PRE to the last completed record, and the positions follow them
       (``vt_cap_rec``).
     - ``top_cap_depth.1``

Review of the scheduler and time-of-day rules
---------------------------------------------

The specification of absolute-time mode, timed start and stop and the
time-of-day commands was reviewed again in the same way, after absolute-time
mode and the launch gate were built, by a reviewer who read only the
requirements and the specification. Each row below was shown by a failing
case worked out from the text. The open rows are in the README's known
issues.

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - START_KEY resets to 0 and schedule times compare modulo 2^48, so
       2^47 bytes (3 h 7 min) after reset every start took 0 as the later
       key and sent nothing for hours.
     - High
     - START_KEY 0 asks for no key of its own. A nonzero START_KEY must lie
       within 2^47 bytes of the command's time (``vt_sched_cmd``).
     - ``unit_sched``
   * - R3-2
     - Skipped key indices are found one stream at a time by a sequential
       divider, so after a start or a step of many absolute-time streams
       with short periods the last streams' frames go out late in a burst
       (about 85 frames up to 86 us late for 256 streams at 1 us and a STEP
       of +1 s).
     - High
     - Sixteen search units side by side take the streams as they come, each
       in at most 2b + 3 cycles for a count of b bits, and loads and searches
       go ahead of ordinary key work. The skip limit is taken when a stream's
       search begins, so a key that passed while the stream waited is skipped
       and counted. Every stream of one event is resolved within
       512 + 17 (2b + 24) cycles, never more than 4,096
       (``vt_sched_abs_search``, ``vt_sched_abs_pick``).
     - ``unit_abs_search`` (results and cycles of the units), ``unit_sched``
       (256 starts against the bound, SET and STEP reloads),
       ``top_sched_abs_step.1``, ``top_sched_abs_commit.1``,
       ``top_sched_abs_step_all``, ``top_sched_abs_set_all``,
       ``top_sched_abs_start_past`` and ``top_sched_abs_commit_all`` (256
       streams at 1 us and 100 ns, seeds 1 and 2)
   * - R3-3
     - A commit that shortened ABS_PERIOD sent every key that had already
       passed as soon as the port allowed, a late burst.
     - High
     - At a commit's reload an absolute-time stream skips and counts the
       indices keyed before the time of the reload (``vt_sched_abs_keys``).
     - ``top_sched_abs_commit.1``
   * - R3-4
     - A commit before a placed frame 0 of a timed start was released had
       three readings, one of which held the port until the new START.
     - High
     - A placed frame 0 keeps its key and its START across a commit. A new
       START or START_AT acts at the next start, and a stream still parked
       is placed by a visit with the new bank (``vt_sched``).
     - ``unit_sched``, ``top_sched_timed_tod.1``
   * - R3-5
     - The timed start prediction left a speeding slew out and the
       absolute-time text said the opposite, so frame 0 could start a column
       late.
     - High
     - One rule for start and stop times and absolute-time keys: a speeding
       slew is taken into the increment and a slowing one left out, so the
       predicted column is never late, and the gate keeps the frame from
       being early (``vt_sched_tconv``).
     - ``top_sched_timed_slew.1`` (slews of -1000 and +50 ppm), ``top_sched_abs_order.1``
   * - R3-6
     - SET and STEP wait for a placed frame 0 of a timed start that is not
       yet released, so the 2,600-cycle bound fails on an overbooked port or
       with a slow increment, and a backward step can skip about 2 us of
       absolute-time frames.
     - Medium
     - A placed frame 0 not yet released is removed when the command starts
       to wait and its stream parked again, to be placed on the new time
       base, so the wait covers only gated frames already released. The wait
       is limited to 2,560 cycles, after which the frames still waiting lose
       their gate and start at their schedule-time key, so a SET or STEP
       takes effect within 2,600 cycles of its write response at any port
       load and increment. TOD_INC_NS accepts only 2 and TOD_SLEW_FRAC only
       -2^28 to 2^28, so the increment stays at or above 1.9375 ns and a
       freed frame never starts before its time-of-day key, which lies at
       most about 4,100 ns after the command
       (``vt_regs``, ``vt_sched_timed``, ``vt_tx_enc_launch``).
     - ``unit_regs`` (both register limits), ``unit_tx_enc`` (freed gated
       frames), ``top_sched_tod_overbooked`` (lowest accepted increment),
       ``top_sched_timed_tod.1``
   * - R3-7
     - A second SET or STEP written during a wait replaced the first or
       followed it, depending on a cycle the host cannot see, so two STEPs
       of +1 s gave +1 s or +2 s.
     - Medium
     - A later SET or STEP always acts after the earlier one. A command that
       still waits absorbs it (a SET replaces, a STEP adds), and one already
       allowed acts first. TOD_WAIT shows until the last has taken effect
       (``vt_tod``).
     - ``unit_tod``, ``top_sched_abs_tod_wait.1``
   * - R3-8
     - The wrap of the 32-bit seconds was not specified, and an unsigned
       compare at the gate starts a key just past the wrap at once.
     - Medium
     - The seconds wrap modulo 2^32, and the gate compares them by the sign
       of their difference over 2^31 s (``vt_tx_enc_launch``).
     - ``unit_tx_enc`` (gated frames across the wrap), ``top_sched_tod_wrap.1``
       (absolute-time keys, skips, timed start and STOP across the wrap)
   * - R3-9
     - A stop key taken in schedule time was not taken again after a SET or
       STEP, so a STEP of -1 s stopped the stream 1 s early. No frame 0 is
       placed while a SET or STEP waits, so a small forward STEP can make a
       timed start 1 to 3 us late.
     - Medium
     - Stop keys are dropped by a SET or STEP and taken again at the next
       visit. A frame 0 removed by a SET or STEP is placed again by the
       sweep, which restarts at the command. Frame 0
       then starts at START when START lies at least 4,096 ns after the
       command takes effect, and otherwise no later than 4,096 ns after it
       (``vt_sched_timed``, ``vt_sched_sweep``).
     - ``unit_sched``, ``top_sched_timed_tod.1``, ``top_sched_timed_near_step``
   * - R3-10
     - The column prediction holds within 100 ppm of 2.56 ns, less than a
       port clock 100 ppm off with a servo slew on top.
     - Medium
     - The envelope is not widened. The specification states the outcome
       outside it: a gated frame is never early, a late prediction delays it
       by the prediction's error, and an early one holds the frames behind
       it.
     - By the rule; ``unit_tx_enc`` for the gate
   * - R3-11
     - After a commit a stepped length could fall outside the new LEN_A to
       LEN_B.
     - Medium
     - The stepped value advances only while it stays from LEN_A to LEN_B,
       and otherwise restarts at LEN_A (``vt_sched_pkg``).
     - ``unit_sched``, ``top_mix_commit_launch.1``
   * - R3-12
     - A rate PERIOD of 2^47 bytes or more compares as in the past, so frame 1
       was sent at once.
     - Medium
     - PERIOD must be below 2^47 bytes (PERIOD_HI bit 15 clear).
     - By the rule
   * - R3-13
     - At the reset increment a gated frame can start 0.640000000130 ns after
       its key, above 0.64 ns.
     - Low
     - The reset increment (``vt_pkg``) is 2 ns + 0x8F5C28F4, rounded down
       to a multiple of 4, so ``INC = 4Q`` and every column is ``Q`` =
       2,748,779,069 fraction units long. The largest error is then
       2,748,779,068 units (0.6399999997 ns).
     - ``unit_tx_enc`` (keys on every fraction phase next to a column edge,
       largest lateness 2,748,779,068 units)
   * - R3-14
     - The 32-bit ABS_SKIP_COUNT wraps in an ordinary set-up, for example a
       START of 0 with the time of day on PTP time.
     - Low
     - ABS_SKIP_COUNT saturates at 2^32 - 1 until a start command or a
       transmit reset clears it (``vt_sched_abs_div``, ``vt_sched_abs_count``).
     - ``unit_abs_search`` (saturated counts of the units), ``unit_sched``
       (a start that skips more than 2^32 indices),
       ``top_sched_abs_skip_sat.1`` (START 10^10 periods in the past)
   * - R3-15
     - Whether indices at or after STOP count as skipped was open.
     - Low
     - Indices before the limit are counted, and a START at or after STOP
       counts none (``vt_sched_abs_keys``).
     - ``top_sched_abs_commit.1``
   * - R3-16
     - The interface text did not say when a waiting SET or STEP takes
       effect during a transmit reset.
     - Low
     - It takes effect within 16 cycles of the CTRL write response that sets
       TX_RESET, and TOD_WAIT clears then (``vt_sched_timed``).
     - ``top_sched_abs_tod_wait.1``
   * - R3-17
     - The outcome of a SET or STEP that applies while a start's skip search
       still runs was not stated.
     - Medium
     - The stream is generated again from START (or its last key) with the
       indices before T(m) skipped (``vt_sched_abs``).
     - ``top_sched_abs_start_step.1``
   * - R3-18
     - While an absolute-time stream was loaded after a start or a commit,
       every frame keyed after its last released key waited, whatever its
       stream, for up to the resolve bound of 4,096 cycles. With 255
       absolute-time streams reloaded by a commit that halves their period,
       a fixed-gap stream beside them at 200 ns or at line rate was released
       too late to start at its key on a free port.
     - High
     - A loaded stream bounds its next key by its skip rule, T(c) plus
       1,000 ns (2,400 ns at a start or with a skip), taken to schedule time
       below the 100 ppm envelope and sampled no later than the issue of its
       compare. A stream that follows a frame placed at its own column by a
       period of 512 ns or more bounds its next key 6,144 bytes after it,
       and any stream with a period of 4,096 ns or more 24,576 bytes. A
       frame placed behind the released frames does not hold a head of the
       same key, and the key work of a stream that holds the head goes ahead
       of loads. The release holds for a placement only while the head is
       keyed at or before ``C - 8``. Beside a stream at 200 ns its frame had
       waited behind 53 absolute-time frames placed behind the last released
       key within 150 cycles of the commit, which then left at one in three
       cycles because every placement held the release.
     - ``unit_sched_reload`` (255 streams reloaded beside a stream at 200 ns
       and beside one at line rate, least lead at release 10,452 and
       11,556 bytes against the testbench's builder lead of 8,192 bytes,
       which the specification does not state), ``top_sched_reload_other.1``,
       ``.2``
   * - R3-19
     - A START written in the first 250 cycles after a transmit reset, with
       a STREAM_COMMIT behind it, waits for the sweep after the reset to read
       its row, and the commit's snapshot of the queued start takes the
       reset flags of that row instead of ENABLE of the active bank, so the
       start is dropped.
     - Medium
     - ``COMMIT_BUSY`` stays set after a transmit reset until the scheduler
       has read every row of the active bank, so the commit waits behind the
       start. The pass after the whole-block reset is not waited for, since
       the active bank holds no defined row until the first commit.
     - ``unit_sched_order_reset`` (its testbench holds the commit as the
       register unit does), ``unit_regs`` (the commit held and COMMIT_BUSY
       set in the pass after a transmit reset, neither after the block
       reset), ``top_sched_cmd_order_reset.1``

Review of the transport checksums
---------------------------------

The plan for transport checksums and one-step PTP was reviewed by one reviewer
who had no part in it and got only the requirements and the plan. These parts
were found sound: the byte swap for a signature at an odd offset (the transport
header always starts at an even byte), the pad byte of an odd segment, a UDP
result of 0 sent as 0xFFFF, the seconds carry in the rounding and in the PTP
departure time, two frames in one word with the FCS taken after the patch, the
rate of the builder and of the accumulator, and four stages from the launch
decision to the field.

Each row below was shown by a failing case, and each fix is part of the
specification. The last row was found by the encoder testbench while the
launch descriptor queue was sized, and its second case by
``top_sched_abs_commit_all``. The PTP correction is not built yet, so
DR-C3 is covered only where it touches the transport checksum, DR-C4 has no
test, and the README lists both under known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-C1
     - A 1,518-byte untagged UDP over IPv4 frame with an end signature starts
       in column 0 and needs its checksum in the word after the start word.
       The known-field CRC and the signature position came with the last beat,
       about 46 words later (287 at 9,216 bytes), so the encoder had to write
       the field without the CRC term or hold the launch.
     - High
     - The partial sum, the known-field CRC, the signature position and
       present flag, and the checksum and PTP field positions travel in a
       launch descriptor per frame. A frame is eligible for launch only once
       its descriptor is in the encoder (``vt_csum``, ``vt_tx_enc_desc``,
       ``vt_tx_enc_sum``).
     - ``top_dr_c1_long_end.1`` and ``pcap_dr_c1_long_end.1`` (1,518 bytes
       and 9,215 or 9,216 bytes for every stack, the stacks spread over the
       four start columns), ``top_l4_stacks.1``,
       ``unit_tx_enc`` (the field in the word after the start word)
   * - DR-C2
     - An untagged 64-byte UDP over IPv4 frame has 18 payload bytes. An end
       signature covers the checksum field, and an earlier one covers the
       addresses. Whichever writer won, either the analyzer lost the frame or
       the device under test dropped it for a bad checksum.
     - Medium
     - The signature wins, such a frame is counted in ``TX_CSUM_SKIP``, and
       the specification gives the shortest frame of each stack with both
       correct (66 bytes for untagged UDP over IPv4).
     - ``top_dr_c2_line_rate.1``, ``top_line_rate.6``, ``top_line_rate.7``
       and ``pcap_line_rate.7`` (66 bytes), ``top_l4_edges.1``
   * - DR-C3
     - A 128-byte PTP Sync over untagged UDP over IPv6 with an end signature
       shares bytes 104 and 105 between the originTimestamp and the stamp's
       seconds, and the sum added both values.
     - Medium
     - A fixed priority (signature, then the PTP fields, then the checksum
       field) with per-byte masks, so each byte is written and summed once,
       and the cut is counted. The descriptor holds the PTP field position,
       which stays unused until the PTP correction is built.
     - Signature over the checksum field: ``unit_tx_enc``,
       ``top_l4_edges.1``. The PTP fields: not built, no test yet
   * - DR-C4
     - PTP over UDP with the transport correction off sent the template's
       nonzero checksum after the PTP fields were written, so a receiver
       would drop every Sync.
     - Low
     - PTP over UDP turns the transport correction on.
     - Not built, no test yet
   * - DR-C5
     - A 9,216-byte frame at line rate behind 64 frames of 64 bytes had to
       wait for room in a launch descriptor queue of 64 entries and started
       9 cycles after its time. With 32 entries it started 76 cycles late.
       A queue of 128 entries was still short of the lookahead, which holds
       up to 341 frames of 64 bytes. With 256 absolute-time streams moved by
       one commit from a 2 us to a 1 us period, the full queue held back the
       release of frames keyed inside the lookahead at the commit, and three
       frames started before the keys that the release rule gives them.
     - High
     - The queue holds one descriptor for each of the 512 rows of the
       transmit FIFO, a RAM behind a head of four in flip-flops, and a frame
       is begun only while its descriptor will fit. Every frame takes at
       least one row, so the count never holds back the builder before the
       rows do (``vt_tx_enc_desc``, ``vt_tx_enc_fifo``).
     - ``unit_tx_enc`` (the 9,216-byte frame behind 512 frames of 64 bytes,
       at the 12-byte and the 8-byte gap), ``top_sched_abs_commit_all.1``,
       ``.2``, ``tx_enc_fifo.fill``
