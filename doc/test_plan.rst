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
latency statistics and the port counters. It also bins every latency and every
frame size and gap, and keeps a copy of the per-stream state at each snapshot.
Per-stream results are read from a snapshot, so every top-level test that
reads them writes SNAPSHOT first and compares the stream's 16 bins as well.
FCS and signature CRCs are checked over DPI against zlib's ``crc32``. Templates are built by a scapy script in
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
       frame counters: the 64-byte line-rate stream (every gap in one bin),
       stepped lengths from 64 to 9,216 bytes with runts, code errors and
       oversize frames, a channel backlog with gaps of 1 to 8 bytes, long
       idle periods, then PORT_CLEAR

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
* Timed start in time of day: one stream, and 256 streams with one start time.
  First launch error and stream order.
* Capture: pre- and post-trigger depth, triggers on each error class and on a
  field match, the ring at full line rate.
