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
   | generator     |  | payload     |  | fields     |  |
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
                                             |         |
                                      +------+-------+ |
                                      |  vt_rx_dec   |<+
                                      | delineation, |
                                      | FCS, stamps  |
                                      +--+----+----+-+
                                         |    |    |
                              +----------+  +-+--+ +---------+
                              | vt_seq_an|  |vt_lat| vt_pstat |
                              +----------+  +------+---------+
```

## Features

Built and tested at the top level and in the unit testbenches:

- AXI4-Lite register port (20-bit address) with backpressure on every channel,
  one specified order for accesses that meet, SLVERR for illegal accesses, and
  a C header, `sw/vt_engine_regs.h`.
- Stream table of 256 streams in two banks per consumer with an atomic commit
  on a frame boundary, a bank tag on every released frame and a bounded bank
  copy. Analyzer configuration with its own commit.
- Time of day (seconds, nanoseconds, 32-bit fraction) with increment, set,
  step and slew, PPS capture and a second tick. Schedule time counts bytes on
  the wire, so steps and a non-nominal increment never move a stream.
- Scheduler with a sorted launch queue of 512 entries, provisional generation
  from a committed per-stream state, fixed-gap and rate modes, repeat counts,
  start and stop, fixed and stepped lengths, 32-bit sequence numbers.
- Frame builder with a 128 KiB template memory, incrementing or PRBS31 payload
  and 512-bit beats, and a signature inserter (stream, sequence, constant,
  partial CRC) at any offset from the start or the end.
- Transmit encoder with a 32 KiB store-and-forward FIFO, the port gap with the
  deficit idle count, a launch gate on the column grid with the
  pipeline latency compensated, the transmit stamp patched at launch, two
  pipelined FCS engines and FCS error injection.
- Receive decoder working on MII words without realignment: start stamps at
  column resolution, FCS check, runt, oversize and code errors, gap in bytes,
  signature extraction from the end across words.
- Sequence analyzer and latency unit for 1,024 streams with read-modify-write
  pipelines that take one record per cycle with forwarding: in order, lost,
  duplicate, reordered and late; latency minimum, maximum and sum, delay
  variation.
- Port counters (64 bits) with a snapshot as of one cycle and last-second
  counts.

The deficit idle count is bounded to 0 to 7, not the 0 to 3 of the
requirements. That range belongs to 10G XGMII, where a start may fall on any
4-byte boundary. Here a start falls only on an 8-byte column, and 64-byte
frames at a 12-byte gap need a deficit of 4, so a bound of 3 would force
16-byte gaps and miss line rate.

## Measured results

Each figure names the test or make target that measured it. `make test` runs
every test and leaves the logs in `build/logs/`.

| Target | Figure | Test |
|---|---|---|
| Line rate, 100,000 frames of 64 bytes at a 12-byte gap | 100,000 frames and 1,199,992 idle bytes, exactly the model's counts; largest DIC 4; 148,809,452.9 frames/s over the run against 148,809,523.8 by the formula (the first gap is 16 bytes because the first frame waits for its key) | `top_line_rate.1` |
| The same with the port clock 20 ppm fast (increment 2.5599488 ns) | 30,000 frames at the model's starts and gaps | `top_line_rate.5` |
| Launch accuracy | every frame at the first legal column at or after its key, none early; largest error on a free port 7 bytes (0.56 ns) | `top_launch.1`, `top_launch.2` |
| Latency accuracy, 640 ns channel, 1,024 receive streams | every latency within 0.64 ns of the channel delay, 68 frames across a seconds boundary | `top_latency.1` |
| Analyzer rate | 30,000 records in 30,000 cycles, every update matching the model | `unit_analyzer` |
| Every frame of a stream counted once | per-stream results and port counters equal the model with drops, duplicates, reorders and corruption | `top_loopback.*` |
| Clock, 390.625 MHz (2.56 ns) at the ASAP7 slow corner | whole engine +2.0 ps setup slack by the synthesis tool's layout estimate; 617,774 cells, 104,718 registers, 226 RAM macros | `make synth` |
| Logic depth per unit | shortest period of every unit between 435 ps and 1,957 ps (scheduler) | `make synth_units SYNTH_GOAL=speed` |

The synthesis figures are estimates before placement. The block has not been
placed and routed, and no equivalence check has been run.

## Known issues

- Not built yet: burst and absolute-time modes, timed start and stop in time
  of day, random and weighted lengths, header modifiers with the IPv4
  correction, the latency histogram, the frame-size and gap histograms, the
  per-stream snapshot and capture. Their address windows answer SLVERR.
- Per-stream results are read from the live state, so a read during traffic
  can tear between the words of one stream (the per-stream snapshot fixes
  this).
- The scheduler is still the largest unit (about 466,000 cells and 62,000
  flops): its launch queue, keys and per-stream flags stay in flip-flops
  because the hold rule and the commit read or write every stream at once.
- The engine meets 2.56 ns by only 2.0 ps in the synthesis estimate (`make
  synth`), far less than the estimate's own error, so the clock is not assured
  after layout. The worst paths are the scheduler's 256-stream pick (54 cells)
  and its insert compare into the launch queue. Splitting the pick over two
  cycles is the planned fix.
- Coverage, formal proofs and mutation runs are not set up yet. Place and
  route, the equivalence check and a gate-level run have not been done.

## Running the tests

`make all` runs lint, the elaboration check and every test. It needs
Verilator, slang, Python 3, zlib, tshark and scapy, and the simulator and
synthesis tools named in `tools/README.rst`. `.ci/run` installs the open
packages and runs it. `make synth` and `make synth_units` run synthesis at
the slow corner and stay outside the per-landing checks.

## Documents

- `doc/interface.rst`: ports, registers and behaviour, the specification.
- `doc/design_review.rst`: the review of the plan and of the RTL, and where
  each case is tested.
- `doc/test_plan.rst`: the testbench, the tests and the cases that wait for
  features not built yet.
- `sw/vt_engine_regs.h`: register header for software.
- `tools/README.rst`: the tools of the flow and their versions.
