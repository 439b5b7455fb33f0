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
latency statistics and the port counters. Its capture part takes each frame
the channel delivered with the model's verdicts, builds the record with its
header and slice, and predicts the trigger record, the status registers and
the ring bytes, which the capture tests read back through the window. FCS and signature CRCs are checked
over DPI against zlib's ``crc32``. Templates are built by a scapy script in
``dv/tests/cases``, and the frames of ``all_streams`` are written to pcap and
dissected by tshark.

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
       is written or counted once, with records that find the header queue
       full counted in CAP_SKIP_BUSY, and every kept record, walked from
       CAP_FIRST_POS and found in the model by its stamp, equals the model's
   * - ``cap_reset_rx``
     - The receive-path reset mid-capture between frames and inside a
       9,216-byte frame, SLVERR while it is held, an access in the first
       cycle after, and a new capture on the rest of the traffic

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

* Absolute-time mode: a backward step of 1 s with an absolute-time frame
  released and frames of a fixed-gap stream behind it. The fixed-gap stream
  keeps its spacing, and the step applies once the released absolute-time
  frame has launched.
* Per-stream snapshot: snapshot, then RX_STATE_CLEAR and RX_COUNT_CLEAR, then
  reads of streams with and without traffic since the snapshot. Every read
  returns the snapshot.
* Latency histogram: a snapshot during traffic that hits several bins, and two
  snapshots with an idle stream between them.
* Timed start in time of day: one stream, and 256 streams with one start time.
  First launch error and stream order.
