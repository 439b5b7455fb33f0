Test plan
=========

Verification is class-based SystemVerilog with one transaction-level reference
model of the engine and a scoreboard, written from the specification
(``doc/interface.rst``) without reading the RTL. The hardest units have a
testbench of their own, each with its own model written from the same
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
latency statistics and the port counters. FCS and signature CRCs are checked
over DPI against zlib's ``crc32``. Templates are built by a scapy script in
``dv/tests/cases``, and the frames of ``all_streams`` and ``sched_mixed`` are
written to pcap and dissected by tshark.

For the scheduler modes the model keeps each stream's generation state as the
scheduler commits it (key, rate remainder, burst position, length generator,
key index), so a commit or a ToD step regenerates the expected frames from the
same state. An absolute-time frame, and frame 0 of a timed start, is expected
at the first column whose ToD is at or after its key, and its launch error is
measured in ToD. Where the specification leaves the order free (frames less
than two columns from an absolute-time frame), the scoreboard accepts either
order and no other. Frames of a stopped stream that were not yet released may
be missing, but only from the end of the stream. A ToD command is placed in its
cycle by the first transmit stamp that shows it.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``reg_smoke``
     - ID, VERSION, reset values, access types, every SLVERR case, the read
       latches, the result window after reset, path resets with an access in
       the first cycle after each ends
   * - ``line_rate``
     - One fixed-gap stream, 100,000 frames of 64 bytes at a 12-byte gap
       (seed 1): every start, byte and stamp against the model, the count of
       frames and idle bytes, the DIC bound, the measured frame rate. Seeds 2
       to 5 vary the port gap, the length, the loopback through the analyzers
       and the increment (a port clock 20 ppm fast)
   * - ``launch``
     - Rate streams at many phases and periods, keys inside the previous
       frame: first legal column at or after the key, never early, error under
       0.64 ns on a free port
   * - ``loopback``
     - Transmit through the channel into receive with drops, duplicates,
       reorders and corrupted frames: per-stream results and port counters
       against the model (seed 5 from a random start state)
   * - ``latency``
     - Fixed-delay channel, 2,048 frames over all 1,024 receive streams, a
       seconds rollover between the stamps: every latency equals the channel
       delay within 0.64 ns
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
     - The design-review cases at the top (see ``doc/design_review.rst``)
   * - ``reset_tx``, ``reset_rx``, ``reset_whole``
     - Each reset alone in mid-traffic, with an access in the first cycle
       after it ends
   * - ``all_streams``
     - All 256 streams with mixed rates and lengths from 64 to 9,216 bytes,
       FCS and signature CRCs against zlib, pcap dissected by tshark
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
       never earlier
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
     - Eight absolute-time streams started 10^6 and 3 x 10^6 periods after
       their start times, on the nominal increment and a port clock 20 ppm
       fast: every launch at the first column at or after its key, the
       largest error printed
   * - ``sched_mixed``
     - All 256 streams in the four modes with fixed, stepped, random and
       weighted lengths, timed starts and stops, looped back through the
       analyzers, pcap dissected by tshark. Seed 2 leaves out absolute-time
       mode

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Testbench
     - What it checks
   * - ``sched``
     - Launch queue order with ties, keys per mode, provisional generation
       across stop, restart and commit, the hold rule, one release per two
       cycles from one stream, a commit with 256 streams running
   * - ``tx_enc``
     - Port rule and DIC against a model, frame bytes, FCS, signature stamp
       and CRC, the 64-byte pattern, keys inside the previous frame, resets
       mid-frame
   * - ``fbld``
     - Builder and signature inserter: template, payload, PRBS31, signature
       placement and fit, the template window during traffic
   * - ``rx_dec``
     - Delineation at every start column, runts inside a word, five frame ends
       in one word, error characters, missing terminates, the length limit,
       signatures split across words, settings timing, reset mid-frame
   * - ``analyzer``
     - Sequence and latency pipelines at one record per cycle, forwarding,
       clears in the pipeline, sequence wrap, window reads during traffic
   * - ``regs``
     - AXI ordering and backpressure, every register, commit and bank copy,
       path resets
   * - ``tod``, ``pstat``, ``crc32``, ``fifo``, ``ram``, ``ram_macros``
     - Time of day and its views, port counters and snapshot, the CRC engine
       against zlib, the FIFO, the RAM wrappers in behavioural and
       macro-mapped form

Cases for parts not built yet
-----------------------------

These enter the suite with the features they test.

* Per-stream snapshot: snapshot, then RX_STATE_CLEAR and RX_COUNT_CLEAR, then
  reads of streams with and without traffic since the snapshot. Every read
  returns the snapshot.
* Latency histogram: a snapshot during traffic that hits several bins, and two
  snapshots with an idle stream between them.
* Capture: pre- and post-trigger depth, triggers on each error class and on a
  field match, the ring at full line rate.
