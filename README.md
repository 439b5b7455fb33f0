# Vetch-TGA port engine

Vetch-TGA is the port engine of a 100 Gb/s Ethernet traffic generator and
analyzer. It sends frames of up to 256 streams at exact times on the 0.64 ns
column grid of a 256-bit MII, and measures sequence, latency and delay
variation of received frames for up to 1,024 streams. It runs on one clock of
390.625 MHz (2.56 ns) and targets ASAP7.

```
              AXI4-Lite (20-bit)                  i_pps
                    |                               |
             +------+-------+                 +-----+-----+
             |   vt_regs    |<--------------->|  vt_tod   |  time of day,
             |  registers,  |                 | schedule  |  column times
             | stream table |                 |   time    |
             +--+--------+--+                 +--+-----+--+
                |        |                       |     |
   +------------+--+  +--+----------+  +---------+--+  |
   |   vt_sched    |->|  vt_fbld    |->| vt_sig_ins |  |
   | launch queue, |  | template,   |  | signature  |  |
   | modes, length |  | modifiers,  |  | fields     |  |
   | timed start   |  | IPv4        |  |            |  |
   +---------------+  +-------------+  +-----+------+  |
                                             |         |
                                      +------+-------+ |
                                      |  vt_tx_enc   |<+
                                      | FIFO, gate,  | |
                                      | DIC, FCS     | |
                                      +------+-------+ |
                                             |         |
                                   o_tx_mii (256 + 32) |
                                                       |
                                   i_rx_mii (256 + 32) |
                                          |            |
                              +-----------+--+         |
                              |              |         |
                       +------+-------+  +---+----+    |
                       |  vt_rx_dec   |<-+ vt_cap |<---+
                       | delineation, |  | ring,  |
                       | FCS, stamps  |  |triggers|
                       +--+----+----+-+  +---+----+
                          |    |    |        ^ records, verdicts
               +----------+  +-+--+ +--------+-+
               | vt_seq_an|  |vt_lat| vt_pstat |
               | snapshot |  |histo-| size and |
               |          |  |gram  | gap bins |
               +----------+  +------+----------+
```

## Features

Built and tested at the top level and in the unit testbenches:

- AXI4-Lite register port (20-bit address) with backpressure on every channel,
  one specified order for accesses that meet, SLVERR for illegal accesses, and
  a C header, `sw/vt_engine_regs.h`.
- Stream table of 256 streams (32 words and 32 extension words each) in two
  banks per consumer with an atomic commit on a frame boundary, a bank tag on
  every released frame and a bounded bank copy. Analyzer configuration with
  its own commit.
- Time of day (seconds, nanoseconds, 32-bit fraction) with increment, set,
  step and slew, PPS capture and a second tick. Schedule time counts bytes on
  the wire, so steps and a non-nominal increment never move a stream. SET and
  STEP wait while gated frames are released and not yet sent (STATUS.TOD_WAIT);
  a later SET replaces a waiting command and a later STEP adds to it.
- Scheduler with a sorted launch queue of 512 entries, provisional generation
  from a committed per-stream state, and a stream pick over two cycles.
  Fixed-gap, rate and burst modes (REPEAT counts bursts, the inter-burst gap
  is measured from end to start), repeat counts, immediate start and stop,
  and timed start and stop in time of day through a continuous table sweep.
  Absolute-time mode with keys kept exactly as START + k * ABS_PERIOD in time
  of day, placed in the one launch queue once within 4,096 ns and gated on
  the time of day at the port; passed keys after a start, a commit or a SET
  or STEP are skipped and counted per stream (ABS_SKIP_COUNT). Frame 0 of a
  timed start is gated on START as well. Stream commands and commits act in
  the order of their writes.
  Fixed, stepped, random and weighted lengths, drawn from a per-stream
  generator in the committed state so that a regenerated frame keeps its
  length, and a shadowed mix table that resets to the thesis's frame-size set.
  32-bit sequence numbers.
- Frame builder with a 128 KiB template memory, incrementing or PRBS31 payload
  and 512-bit beats. Four header modifiers per stream (increment, decrement,
  random within a mask) on fields of 1 to 32 bits in the first 64 bytes, with
  values set by the frame number since the start and seeded only by the first
  frame after a start. IPv4 total length, UDP
  length and an incremental header checksum for untagged, VLAN and
  stacked-VLAN templates.
- Signature inserter (stream, sequence, constant, partial CRC) at any offset
  from the start or the end.
- Transmit encoder with a 32 KiB store-and-forward FIFO, the port gap with the
  deficit idle count, a launch gate on the column grid with the pipeline
  latency compensated and on the time of day for gated frames (compared
  exactly with the fraction and across the seconds wrap), the transmit stamp patched at launch, two pipelined FCS
  engines and FCS error injection.
- Receive decoder working on MII words without realignment: start stamps at
  column resolution, FCS check, runt, oversize and code errors, gap in bytes,
  signature extraction from the end across words.
- Sequence analyzer and latency unit for 1,024 streams with seven-stage
  read-modify-write pipelines that take one record per cycle with forwarding: in order, lost,
  duplicate, reordered and late; latency minimum, maximum and sum, delay
  variation, and a 16-bin latency histogram (40-bit bins, 15 shared edges).
- Per-stream snapshot by copy-on-write, cut at the same record as the port
  counters, so per-stream results and histograms never tear.
- Port counters (64 bits) with a snapshot, last-second counts, transmit and
  receive frame-size histograms and a receive gap histogram.
- Capture into a 64 KiB ring of records (16-byte header and a programmed
  slice of the frame), fed with the decoder's frame ends, with pre- and post-trigger depths in records, triggers
  on nine error classes, a masked 16-byte field match at any offset and the
  host, read through the window at 0x80000.

The deficit idle count is bounded to 0 to 7, not the 0 to 3 of the
requirements (see known issues).

## Measured results

Each figure names the test or make target that measured it. `make test` runs
every test and leaves the logs in `build/logs/`.

| Target | Figure | Test |
|---|---|---|
| Line rate, 100,000 frames of 64 bytes at a 12-byte gap | 100,000 frames and 1,199,992 idle bytes, exactly the model's counts; largest DIC 4; 148,809,452.9 frames/s over the run against 148,809,523.8 by the formula (the first gap is 16 bytes because the first frame waits for its key) | `top_line_rate.1` |
| The same with the port clock 20 ppm fast (increment 2.5599488 ns) | 30,000 frames at the model's starts and gaps | `top_line_rate.5` |
| Launch accuracy, schedule-time keys | every frame at the first legal column at or after its key, none early; largest error on a free port 7 bytes (0.56 ns) | `top_launch.1`, `top_launch.2` |
| Launch accuracy, absolute-time keys | 600 frames keyed START + k * ABS_PERIOD with k past 10^6, 3 * 10^6 and 10^12 and the skip counts read back, at the nominal increment and with the port clock 20 ppm fast: none early, 585 on a free port, largest error 0.639 ns | `top_sched_abs_accuracy.1` |
| Absolute-time frames among 64-byte fixed-gap traffic | 480 frames with the increment at +-90 ppm and slews of +-50 ppm, every start at the model's column, none early; largest error 0.640 ns, because a column spans more than 0.64 ns of time of day when the increment is 90 ppm high | `top_sched_abs_order.1` |
| Time-of-day steps with absolute-time frames running | a step back 1 s waits for the released frame and acts within 2,616 cycles of its write response; forward steps skip and count the passed keys, and a fixed-gap stream beside them keeps every start | `top_sched_abs_step.1`, `top_sched_abs_set.1`, `top_sched_abs_tod_wait.1` |
| Launch gate on the time of day | 8,253 gated frames under six increments, across seconds rollovers and the 2^32 s wrap, none early, each at the first legal column at or after both keys | `unit_tx_enc` |
| Launch accuracy, timed starts | frame 0 of a parked stream starts at most 0.461 ns after START on a free port, none early, and 256 streams with one start time go out in stream order; frame 0 never early under slews of -1000 and +50 ppm | `top_sched_timed_start.1`, `top_sched_timed_slew.1` |
| Latency accuracy, 640 ns channel, 1,024 receive streams | every latency within 0.64 ns of the channel delay, 68 frames across a seconds boundary | `top_latency.1` |
| Latency histogram, 1,024 receive streams | every bin of every stream equal to the model, latencies on each edge in the bin the edge rule gives | `top_an_latency_hist.1`, `top_an_loopback_all.1`, `top_an_lat_edges.1` |
| Analyzer rate with the histogram and snapshot | 3,000 records in 3,000 cycles on one stream back to back and 30,000 in 30,000 over all 1,024 streams, every update matching the model | `unit_analyzer` |
| Snapshot as of one record | every word and bin read during traffic equals the model at the snapshot's RX_FRAMES, also with clears, AN_COMMIT and PORT_CLEAR in the same write | `top_an_snapshot_traffic.1`, `.2`, `top_an_commit_traffic.1`, `top_an_port_clear_traffic.1` |
| Every frame of a stream counted once | per-stream results and port counters equal the model with drops, duplicates, reorders and corruption | `top_loopback.*`, `top_an_loopback_all.1` |
| Header modifiers and IPv4 correction | 256 streams, 1,024 frames per seed, every byte equal to the model, dissected by tshark with IPv4 checksum validation | `top_fbld_streams.1`, `.2`, `pcap_fbld_streams.*` |
| Mixed traffic, 256 streams on IPv4 templates with random and weighted lengths | each mode alone and all four mixed, about 1,000 frames a seed, every start, byte and stamp equal to the model, a STREAM_COMMIT during traffic, every frame dissected by tshark with a valid IPv4 checksum and IPv4 and UDP lengths equal to the frame's | `top_mix_traffic.1` to `.6`, `pcap_mix_traffic.*` |
| Commit in the cycle of a launch | the launching frame keeps the old configuration and the next follows at the new spacing, for fixed-gap, burst and absolute-time streams | `top_sched_commit_launch.1`, `top_mix_commit_launch.1`, `.2` |
| Capture at line rate | 2,000 frames of 64 bytes at the 12-byte gap with the full slice, all written and read back equal to the channel's bytes | `top_cap_line_rate.1`, `unit_cap` |
| Mutation runs | of the 26 rows left in the table, 19 caught by their tests and 7 proved equivalent (row 24's proof is run by hand), none waived; of the 30 lines drawn, one did not build and three lines are gone with design changes | `make mutants` |
| Clock, 390.625 MHz (2.56 ns) at the ASAP7 slow corner, with 256 ps held back for placement and wires | whole engine met with +10.1 ps beyond the allowance by the synthesis tool's layout estimate; 1,099,244 cells, 209,028 registers, 589 RAM macros; worst path from the stream table's read register into the builder's modifier stage (41 cells); before the tool's repair a 19-cell path from the decoder into the sequence analyzer's state RAM address missed by 2,968 ps | `make synth` |
| Every unit alone, with the same allowance | all meet the clock; beyond the allowance vt_cap +6.4, vt_fbld +76.1, vt_lat +46.9, vt_pstat +34.1, vt_regs +472.2, vt_rx_dec +34.7, vt_sched +50.5 (741,746 cells), vt_seq_an +76.7, vt_sig_ins +134.7, vt_tod +2.1, vt_tx_enc +61.3 ps | `make synth_units` |

The synthesis figures are estimates before placement, and the tool trades
spare slack for area, so a figure near zero beyond the allowance is the
normal result of a path that meets it. The block has not been
placed and routed, and no equivalence check has been run.

## Known issues

- The scheduler's pick holds one refill register for a stream released with
  one frame in flight. If two streams need a refill at the same moment, the
  second falls back to the slow path and could again settle at one release
  every four cycles. This was found by reading the pick and is not tested.
- Skipped absolute-time indices are found one stream at a time by a
  sequential divider (up to about 600 cycles a stream), so after a start or a
  SET or STEP of many absolute-time streams with short periods the frames of
  the last streams go out late in a burst (review row R3-2). One stream keeps
  up with periods down to about 100 ns, and the time against which a start
  skips is taken up to 300 cycles after the start command.
- SET and STEP also wait for a placed frame 0 of a timed start that is not
  yet released, so the 2,600-cycle bound on the wait holds only while the
  port is not overbooked and the increment is nominal, and a backward step
  can skip about 2 us of absolute-time frames (R3-6). No frame 0 is placed
  while a SET or STEP waits, so a small forward STEP can start a timed start
  1 to 3 us late (R3-9).
- ABS_SKIP_COUNT is 32 bits and wraps, which a START far in the past can
  reach (R3-14). The scheduler's keys, skips and STOP across the 2^32 s wrap
  of the seconds are not tested (R3-8).
- The column prediction for start and stop times and absolute-time keys
  holds within 100 ppm of 2.56 ns. Outside it a gated frame is still never
  early, but it is late by the prediction's error or holds the frames behind
  it (R3-10). At the reset increment a gated frame can start Q plus one
  fraction unit (0.640000000130 ns) after its key, just over the 0.64 ns of
  the requirements (R3-13).
- The scheduler has grown with absolute-time mode to 741,746 cells and
  112,478 registers alone (`make synth_units`), from about 520,000 and
  77,000. The sorted queue is about a third of its area, the absolute-time
  key engine holds 24,576 key bits in flip-flops and the stop keys 12,288.
  vt_sched.sv and vt_sched_abs.sv are about 800 lines each, over the
  600-line guide.
- The deficit idle count is bounded to 0 to 7, not the 0 to 3 of the
  requirements. That range belongs to 10G XGMII, where a start may fall on any
  4-byte boundary. Here a start falls only on an 8-byte column, and 64-byte
  frames at a 12-byte gap need a deficit of 4, so a bound of 3 would force
  16-byte gaps and miss line rate.
- Synthesis holds 256 ps of every period back for placement and wires
  (setup uncertainty 40 + 256 ps), and every unit and the whole engine meet
  the clock with it (`make synth_units`, `make synth`). Some margins beyond
  the allowance are small: the whole engine +10.1 ps, vt_tod +2.1 ps (its
  master counter's add-and-wrap loop) and vt_cap +6.4 ps. Before the tool's
  repair, a 19-cell path from the decoder's record valid into the sequence
  analyzer's state RAM address missed by 2,968 ps in the whole engine, so the
  engine's figure rests on the repair's buffering and sizing. These are
  estimates before layout.
- The per-stream snapshot doubles the analyzers' RAM.
- Capture takes only the first frame that ends in a receive word, so a runt
  of 23 bytes or less that ends second is counted in CAP_SKIP_WORD. Runts
  back to back can fill the 28-record header queue (78 of 600 counted in
  CAP_SKIP_BUSY in `top_cap_burst.1`). Frames of 64 bytes or more are never
  skipped. The pre-trigger depth is kept whole only if PRE + POST + 2 records
  fit in 61,440 bytes, which the host must ensure.
- Transport checksums are not corrected, so templates carry a zero UDP
  checksum. A signature placed over the IPv4 header leaves its checksum
  invalid.
- The reference model does not model the last-second port counters, so the
  tests that move the seconds of the time of day leave them out of their
  final check. A SET or STEP written 2 to 4 us before a timed START, when it
  is not known whether frame 0 is placed yet, is not tested.
- The top-level scoreboard checks each start against the port rule, so a
  frame whose key is late while the port is busy starts at the rule's
  candidate and is not seen as late; only the frames' order shows it. A
  commit that lands at the release of a stream it changes is tested for one
  stream at a time, not in dense mixed traffic. The test of stream commands
  and commits acting in write order (`top_sched_cmd_order.1`) also passed
  before that order was built, so it may not reach the race.
- Coverage and the formal property proofs are not set up, and the top-level
  testbench runs only in the simulator. Place and route, the equivalence
  check and a gate-level run have not been done.

## Running the tests

`make all` runs lint, the elaboration check, every test and the mutation
runs. It needs Verilator, slang, Yosys with SymbiYosys, Python 3, zlib,
tshark and scapy, and the simulator and synthesis tools named in
`tools/README.rst`. `.ci/run` installs the open packages and runs it. `make
synth` and `make synth_units` run synthesis at the slow corner and stay
outside the per-landing checks.

## Documents

- `doc/interface.rst`: ports, registers and behaviour, the specification.
- `doc/design_review.rst`: the review of the plan and of the RTL, and where
  each case is tested.
- `doc/test_plan.rst`: the testbench, the tests, the requirements' cases
  with the tests that check them, and the cases that wait for features not
  built yet.
- `sw/vt_engine_regs.h`: register header for software.
- `tools/README.rst`: the tools of the flow and their versions.
