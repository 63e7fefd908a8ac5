# Hillstar-FH

Hillstar-FH is a CPRI-to-eCPRI fronthaul gateway for an access gateway ASIC.
It joins four CPRI ports (line-rate options 1 to 10 and 7A, up to 96 units of
491.52 Mbit/s in all) to one 50 Gb/s Ethernet port, with 64 antenna-carrier
flows each way and a shared 2 Mbit page buffer, on one 334.08 MHz clock.
Uplink, it cuts the flows' containers out of CPRI basic frames and sends them
as eCPRI messages. Downlink, it places every sample of late, early or
reordered messages back into its exact basic frame.

```
 CPRI RX x4 -> rx_framer x4 --------------------------------------------+ (IQ rows)
                  | (word 0)                                            v
                  +--> [cw_tunnel uplink] ---+                     page_buffer
                                             v                          |  (32 SRAM macros)
 MAC TX <- ul_packetizer <- [bfp_compress] <- ul_demapper (2 lanes) <---+
                 ^  tx_scheduler                                   ^    |
 MAC RX -> rx_parser ---------------------------------(DL rows)----+    |
              | (control-word messages)                                 v
              +--> [cw_tunnel downlink]    dl_frame_buffer <- playout (2 lanes, [decompress x2])
                          | (words)               |
 CPRI TX x4 <------- tx_mapper x4 <----------------+
 APB <-> regs (formats, tables, counters)                timing <- radio frame pulse
```

The parts in brackets are the options of the default build: compression
(`HFH_COMPRESSION`) and the control-word tunnel (`HFH_CW_TUNNEL`).

## Contents

| Path | What |
|---|---|
| `rtl/` | SystemVerilog RTL, `hfh_default.f` and `hfh_minimal.f` file lists, bound assertion checkers and the test-plan cover points in `rtl/assert/` |
| `sw/hfh_regs.h` | register header for software |
| `doc/interface.rst` | ports, formats, timing, errors and resets, with the register map in `doc/registers.rst` |
| `doc/architecture.rst`, `doc/design_review.rst` | units, budgets and the ring protocol; review findings and their tests |
| `doc/testplan.rst` | test-plan cover points and the tests meant to hit them |
| `dv/` | unit testbenches (`dv/unit`), top-level class-based testbench (`dv/env`, `dv/top`, `dv/tests`), test runner, mutation table |
| `model/` | Murphi model of the downlink ring protocol |
| `formal/` | SymbiYosys proof of page conservation |
| `syn/` | build parameters, lint waivers, elaboration checks, OpenROAD flow configuration, SDC and the timing script, and per-unit layout configuration in `syn/pnr/` |
| `scripts/` | tshark comparison, coverage, mutants, round-trip EVM |

## Features

- Every CPRI line-rate option with its control words (sync byte, HFN, BFN,
  subchannel 2), continuity and sync checks, and radio frame number
  prediction across the Z wrap.
- Containers of k whole samples of 8 to 20 bits per BF in packed or flexible
  positions, a documented subset of the CPRI AxC mapping, with A and B table
  copies checked in hardware and switched per port at radio frame boundaries.
- Uplink messages of 1 to 16 BFs, sent earliest deadline first, concatenated
  with the C bit, padded to 46 octets, with sequence numbers that never skip.
  A picked message protects its ring BFs from the cycle of its pick and
  carries the offset and format of that moment, and its deadline is judged
  when the MAC takes its first byte.
- Downlink messages checked for frame errors, chain overruns, format,
  sequence window, lateness, earliness and duplicates, stored byte-packed by
  target BF, committed atomically and played two BFs ahead, with zeros and a
  count for every lost message.
- Block floating point in the default build: 12-sample blocks with a shared
  4-bit exponent and 8- to 16-bit mantissas, compressed on the uplink by one
  block lane sized to the 50 Gb/s line and stored compressed and expanded in
  the playout on the downlink, per flow by register. The registers refuse a
  compressed format whose messages would be longer than uncompressed ones.
- Control-word tunnel in the default build: per port, the subchannels
  selected by Ns and Xs (never the sync byte, HFN or BFN) travel uplink in one
  control-word message per hyperframe quarter, sent only where the line has
  room and otherwise dropped and counted, and downlink messages are checked
  like IQ messages and their words inserted into the right BFs, with zero
  and a count for every lost quarter.
- Per-flow and global counters, sticky errors with an interrupt, uplink and
  downlink resets that keep the configuration, and hardware refusal of port
  settings that would overlap the downlink pool or exceed 96 units.
- Flow configuration in register files read through per-unit read ports,
  with only enable, port, log2 N and the downlink map base broadcast in flops.
- A stated receive rate, with the backlog that a 50 Gb/s MAC must hold for
  each kind of traffic (`doc/interface.rst`, "Receive rate").

## Measured results

Figures come from the run of this release's tree named in each row; `make
synth`, `make coverage`, `make model` and `make bfp-evm` were not rerun to
the end for this release unless a row says so.

| Item | Target | Result | Measured by |
|---|---|---|---|
| Self-checking tests | all pass | 535 tests pass, unit and top level on both builds; two new tests are listed known failures: `cw_ul_concat` (no frame with a control-word message behind an IQ message) and `ul_rfn_wrap_frame`, which hits the runner's 900 s wall-clock limit | `make test` |
| Uplink latency, last sample in to first beat out | 3 us | 2,259.7 ns maximum (64 flows, N = 8, four aligned option-9 ports, MAC at 50 Gb/s, `ul_latency`), 2,346.5 ns with the downlink at full load (`duplex_full_load`), 2,268.7 ns with the tunnel on every port (`cw_design_review`, 60 of 64 control-word messages dropped and counted). Every flow compressed: 2,140.0 ns at w = 17, M = 16 and 1,532.4 ns at w = 20, M = 8 (`comp_ul_latency_*`), 2,253.7 ns and 1,643.2 ns with the tunnel (`comp_cw_design_review_*`, 64 of 64 control-word messages sent) | `make test` |
| Downlink buffer | 32 us of delay variation at 96 units uncompressed while the uplink stages 8-BF messages, zero samples misplaced | 678 of the 888 pool pages at peak with both directions at full load, no sample misplaced, no uplink sequence skip (`duplex_full_load`); 657 pages with the downlink alone (`dl_buffer`) | `make test` |
| Receive backlog of a 50 Gb/s MAC | at most 4 KB for traffic at the flows' nominal rates | 266 bytes for the control-word messages of four ports at Tcw = 128 (`rx_rate_cw`), 64 bytes for the full 96-unit IQ load with the tunnel on every port (`rx_rate_full_load`). Not at nominal rates: 11,040 bytes for bursts of minimum frames 60 BFs apart (`rx_rate_min_frames`) and 4,538 bytes for 1,500-octet frames of 62 messages of 24 bytes (`rx_rate_short_messages`) | `make test` |
| Ring protection | no message sent with another BF's IQ | `mac_hfh_tx_tready` low for more than R BFs at options 1 and 10, R from 20 (32 at option 1) to the largest ring, IQ different in every BF: every message compared bit for bit, no sequence skip, every drop counted (`ul_ring_protect_*`); a bound checker ties every ring read to the BF count written there | `make test` |
| Compression accuracy, 9-bit mantissas | EVM at most 1% | 0.389% (w = 12), 0.374% (w = 15, 16 and 20) in the previous release; not rerun | `make bfp-evm` |
| Compressor rate | what a 50 Gb/s line needs (18.7 output bytes per cycle) | at least the line's need at every legal (w, M) with M at most w - 1, for example 0.850 input beats per cycle at w = 9, M = 8 where the line needs 0.631, and every offered beat from w = 11 up (`rate_top`, `rate_w20m8`, `rate_sweep`) | `make test` |
| Playout with 64 compressed flows at 96 units | every BF in time | in time at the largest legal load, w = 17 with M = 16, for N = 8 (two seeds) and N = 1 (`compressed_budget_w17`, `compressed_budget_w17_n1`) | `make test` |
| Counter read after an event | 100 cycles | 74 cycles at most for per-flow counters and 73 for global and control-word counters (`counters_worst`, two seeds) | `make test` |
| Area, minimal build | standard cells plus macros outside the pool at most 78,000 um2 | at commit 213b2d2, where the register block still drove the full flow arrays that the final tree removes (its 17,131 flops include them), 68,173 um2 of standard cells plus 22,430 um2 of macros outside the pool, 90,603 um2 in all, so the budget is missed there; 561,656 cells. The final tree was not synthesized. The previous release gave 89,016 um2 | `make synth` |
| Area, default build | reported | 96,275 um2 of standard cells and 26,865 um2 of macros outside the pool, 814,954 cells (commit 295d5b2, before this release's RTL changes) | `make synth` |
| Setup timing at the slow corner, synthesized netlist | no failing path, and 449 ps (15% of the period) of margin | minimal build +489.4 ps, no failing endpoint, at commit 213b2d2, so the margin is met there; default build +88.4 ps, no failing endpoint, at commit 295d5b2, so the margin is missed there | `make synth` |
| Layout per unit, slow-corner setup and fast-corner hold after routing, no DRC | closed | `hfh_cpri_rx_framer` setup +1,006.6 ps, hold +25.9 ps, 1,942.7 um2, 44.6% utilization, 0 DRC; `hfh_cpri_tx_mapper` setup +281.6 ps, hold +8.9 ps, 532.4 um2, 45.8%, 0 DRC (both at commit 295d5b2). Not closed: `hfh_ul_packetizer` stopped at clock-tree synthesis twice, `hfh_tx_scheduler` did not finish, `hfh_playout_expand` and `hfh_page_buffer` were not laid out (see known issues) | `make pnr UNIT=<unit>` |
| Line and branch coverage, test-plan cover points | 90%, every point hit | not run for this release. Four more cover points are now hit by directed tests (`cp_dl_jumbo_frame`, `cp_port2_sync_loss`, `cp_port3_sync_loss`, `cp_port3_discontinuity`), read from coverage data of single runs; `cp_ul_rfn_wrap` and `cp_cw_ul_concat` are still unhit | `make test COVERAGE=1`, `make coverage` |
| Page conservation, no double free, no page mapped twice | proved | proved by k-induction and by BMC to depth 20 on the packed page map and free list | `make formal` |
| Downlink ring protocol | model-checked | 605,124 states without error in an earlier release; not rerun (the ring protocol did not change) | `make model` |
| Mutants | 30, at most two waived | 33 rows: 32 killed, 1 waived with a written reason (M36). M24 left the table because the walker's rewrite removed its line | `make mutants` |
| CI time on two cores | 90 minutes | `taskset -c 0,1 bash .ci/run` with an empty HOME: lint 35 s, elab 46 s, tests 31.5 min (33.3 min to the end of the tests), then `make formal` and `make mutants` 12.2 min, about 46 minutes in all. The run was made at an earlier commit of this release whose compression tests still wrote refused formats, so its test step failed and formal and mutants were timed in a second run. Tests added after that commit are not in the figure, among them `ul_rfn_wrap_frame`, which runs into the 900 s wall-clock limit on one job | `bash .ci/run` |

Area per unit from `make synth` of the previous release (unit boundaries
kept, standard cells and macros in um2). This release moved the flow
configuration into register files and cut the compressor to one lane, so the
register block, the compressor and their readers have changed since:

| Unit | Minimal: cells | Minimal: flops | Minimal: macros | Default: cells | Default: flops | Default: macros |
|---|---|---|---|---|---|---|
| `hfh_regs` | 12,852 | 15,262 | 2,062 | 13,973 | 16,148 | 2,144 |
| `hfh_timing` | 682 | 648 | 0 | 682 | 648 | 0 |
| `hfh_cpri_rx_framer` (4) | 7,063 | 7,934 | 0 | 7,045 | 7,934 | 0 |
| `hfh_tx_scheduler` | 5,695 | 4,045 | 1,053 | 5,725 | 4,045 | 1,053 |
| `hfh_ul_demapper` | 7,768 | 5,706 | 1,320 | 7,838 | 5,706 | 1,320 |
| `hfh_bfp_compress` | | | | 9,901 | 5,575 | 0 |
| `hfh_cw_tunnel` | | | | 2,807 | 2,021 | 7,869 |
| `hfh_ul_packetizer` | 2,797 | 2,632 | 3,382 | 2,835 | 2,632 | 3,382 |
| `hfh_page_buffer` | 15,287 | 7,433 | 92,212 | 15,307 | 7,433 | 92,212 |
| `hfh_rx_parser` | 10,262 | 10,339 | 1,595 | 10,409 | 10,501 | 1,595 |
| `hfh_dl_transmit` | 9,045 | 7,097 | 5,389 | 19,222 | 9,768 | 5,389 |

The timing figures are before placement, with ideal clocks and no wires.

## Use

The checks run with the tools of the rtl-flow machine (Verilator 5.052, slang,
Yosys with `read_slang`, SymbiYosys, OpenROAD and OpenSTA, rumur and tshark
from Debian). Two builds are shipped: the default build (`rtl/hfh_default.f`,
`syn/params_default.txt`) with compression and the control-word tunnel, and
the minimal build (`rtl/hfh_minimal.f`, `syn/params_minimal.txt`) with
neither.

```
make lint      # Verilator -Wall and slang on both builds
make elab      # Yosys: no latch, loop, undriven or multiply driven net, both builds
make test      # unit and top-level tests, the top level on both builds
make formal    # SymbiYosys proof of the page pool
make mutants   # the mutation table in dv/mutants/mutants.tsv
```

Outside CI:

```
make test COVERAGE=1   # the same run built with line and branch coverage
make coverage          # report from that run: 90% of lines and branches, every test-plan cover point
make model             # Murphi model of the downlink ring protocol (rumur)
make bfp-evm           # NumPy OFDM-like IQ through the whole block and back, EVM per sample width
make synth             # OpenROAD flow synthesis on ASAP7 and slow-corner timing of the netlist, both builds
make pnr UNIT=hfh_cpri_tx_mapper   # stock OpenROAD flow on one unit, with its report
```

The CI command is `bash .ci/run`. It installs tshark and ccache and runs
`make lint`, `make elab`, `make test`, `make formal` and `make mutants`,
printing the time of each step. The test runner builds one binary per
build for the top-level folders and shares compiled objects between
testbenches and mutant builds through ccache. `make coverage` stays outside CI
while two cover points are unhit. The test command is `make test`.

The whole block is not placed and routed, because its synthesized netlist
(814,954 cells in the default build) is far beyond what the OpenROAD flow
routes here (about 30,000 cells in an hour, and 60,000 cells take 18 GB).
`make pnr UNIT=<unit>` lays out one unit from `syn/pnr/config.mk` and the
unit's SDC in `syn/pnr/`, with input and output delays drawn from how
`hfh_top` drives the unit's ports, and `syn/pnr/pnr_report.py` prints slow-
corner setup, fast-corner hold, area, utilization and DRC count. `make synth`
times the whole netlist before placement, with ideal clocks and data pins
only.

## Known issues

- Layout: only `hfh_cpri_rx_framer` and `hfh_cpri_tx_mapper` are laid out and closed, both at commit 295d5b2, before this release's RTL changes. `hfh_ul_packetizer` stopped at clock-tree synthesis on both attempts (a dummy clock load that could not be placed between its macros, then `RSZ-0060` at the buffer limit), so it is listed as missed. The `hfh_tx_scheduler` run (49,731 cells) was still routing when this release was cut. `hfh_playout_expand` (98,069 cells synthesized alone) and `hfh_page_buffer` (146,217 cells) are beyond what the machine routes. No gate-level simulation of a netlist was run.
- The default build's synthesized netlist kept +88.4 ps of setup slack at the slow corner (commit 295d5b2), below the 449 ps margin that stands in for the wires. The decompression stage got an extra register in this release, but `make synth` of the default build was not run again to the end, so whether the margin is now met is not known.
- The minimal build misses the 78,000 um2 budget (standard cells plus macros outside the pool) at the last synthesized commit, 213b2d2, with 90,603 um2 (68,173 + 22,430). That commit still carried the register block's full flow arrays, which the final tree removes, and the final tree was not synthesized, so its figure is not known. The register files added 4,868 um2 of macros outside the pool.
- The compression option is still large. The compressor has one block lane now, but the playout's decompression stage was not narrowed and its per-flow exponent table stays in flops, because two containers can end in one cycle and a register file would need a second copy and a newest-copy bit per flow, which costs more than the 256 flops. The option's area after this release's changes was not measured.
- Receive rate: back-to-back minimum frames (one every 4.5 cycles on the line) pass at one per 10.6 to 12.1 cycles, because each frame waits for the commits of the frame two before it, so a long burst of minimum frames has no bounded backlog (11,040 bytes for bursts 60 BFs apart, `rx_rate_min_frames`). Frames packed with the shortest messages leave 4,538 bytes (`rx_rate_short_messages`). Both are stated in `doc/interface.rst` ("Receive rate"). By calculation, not tested, control-word messages of one-byte words (option 1) hold the parser about 264 cycles for four messages, about 4.7 KB of backlog if IQ fills the line behind them.
- `cw_ul_concat` (known failure): no test makes a frame with a control-word message behind an IQ message, so `cp_cw_ul_concat` stays unhit. Whether the packetizer can build such a frame at all, given that a control-word pick needs an empty demapper, has not been established.
- `ul_rfn_wrap_frame` (known failure) runs all of radio frame 4,095 and does not finish within the runner's 900 s wall-clock limit, and `ul_rfn_wrap`, which starts the ports inside that radio frame, does not hit `cp_ul_rfn_wrap`, so that point stays unhit.
- The hardware does not refuse overlapping uplink rings, a ring of fewer than 20 BFs or one with R·m not a multiple of 32. These stay software rules, and a checker asserts that enabled rings do not overlap.
- At the full 96 units with every subchannel tunneled on four option-9 ports and uncompressed IQ, 60 of 64 control-word messages are dropped (`cw_design_review`), because a control-word message is picked only where the line is almost idle. Every drop is counted. With every flow compressed, all 64 are sent.
- The uplink tunnel reads one staged word per cycle, so a message takes up to 64 cycles to hand over while the uplink stream waits behind it.
- Test gaps: the top-level renumbering tests keep the link quiet for 400 cycles before and 4 BFs after the event (the playout unit test `offset_write` runs an offset write under continuous traffic), compressed flows are tested at one port option per test, the tunnel's top-level tests keep `SEQ_WINDOW` at 0 and no top-level test renumbers a port while the tunnel runs or drops a `tuser` frame that carries control-word messages. The scheduler's counter-queue throttling is tested at its unit level only.
- The page buffer, scheduler, demapper, playout and compression datapath were not put through a unit review of the kind recorded in `doc/design_review.rst`. The review of the first release there covers the faults listed in it.
- Not every unit has three mutant rows yet (`hfh_tx_scheduler` has none, and the mapper, timing unit and packetizer have one each). M36 stays waived on a written argument, not an eqy or mcy proof.
- `hfh_tx_scheduler.sv` has about 1,090 lines, past the size at which a module is split.
- The `rx_parser` and `regs` unit testbenches compile to very large C++ files (the parser's build takes about 18 minutes on a loaded machine even at `-O0`), which dominates the test build time.
