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

| Item | Target | Result | Measured by |
|---|---|---|---|
| Self-checking tests | all pass | 346 unit tests and 123 top-level tests pass (50 uplink, 27 downlink and 7 in both directions on the minimal build, 15 compression and 24 control-word tests on the default build), with one listed known failure (`compressed_budget`) | `make test` |
| Uplink latency, last sample in to first beat out | 3 us | 2,259.7 ns maximum (64 flows, N = 8, four aligned option-9 ports, MAC draining at 50 Gb/s, test `ul_latency`), 2,349.5 ns with the downlink at full load at the same time (`duplex_full_load`), 2,268.7 ns with the tunnel also on every port selecting every free subchannel (`cw_design_review`, where 60 of 64 control-word messages are dropped and counted, no IQ message is dropped or late) | `make test` |
| Downlink buffer | 32 us of delay variation at 96 units uncompressed while the uplink stages 8-BF messages, zero samples misplaced | 680 of the 888 pool pages at peak with both directions at full load, all 2,560 messages accepted, no sample misplaced, no uplink sequence skip (`duplex_full_load`); 656 pages with the downlink alone (`dl_buffer`) | `make test` |
| Compression accuracy, 9-bit mantissas | EVM at most 1% | 0.389% (w = 12), 0.374% (w = 15), 0.374% (w = 16), 0.374% (w = 20), NumPy OFDM-like IQ through the whole block: CPRI receive, uplink, looped into the MAC receive port, CPRI transmit (not rerun in this release) | `make bfp-evm` |
| Compressor rate | one 256-bit beat per cycle | 1.000 input beats per cycle for every w from 8 to 20 with M below w; 0.955 to 0.983 with M = w, where the output stream is the limit (unit tests `rate_sweep`, `rate_equal`) | `make test` |
| Playout with 64 compressed flows at 96 units | every BF in time | in time at M = w = 9 (`compressed_budget_matched`); falls behind at M = 16 on w = 9 (`compressed_budget`, known failure) | `make test` |
| Control-word tunnel | every option class, both directions, drops counted | Tcw of 8, 16 and 128 bits uplink (options 1, 2, 8, 7A) with every message compared and decoded by tshark; downlink words in the right subchannels and BFs with reordering, late, early, duplicate and format faults; sync, HFN and BFN bytes checked in every BF; each reset alone in mid-traffic (`dv/top/cw`) | `make test` |
| Counter read after an event | 100 cycles | 74 cycles at most for per-flow counters and 73 for global and control-word counters, with every source at its worst rate, all 12 event channels of the tunnel build firing and back-to-back counter reads (`counters_worst`, two seeds) | `make test` |
| Area, minimal build | standard cells at most 65,000 um2, macro bits outside the pool at most 350 kbit | 71,454 um2 of standard cells (178,416 um2 with macros), 2,585,728 SRAM bits of which 488,576 outside the pool (32 `fakeram7_256x256`, 46 `fakeregfile_128x64`, 62 `fakeregfile_32x46`, 5 `fakeregfile_64x64`); both budgets missed. The previous release gave 74,314 um2 | `make synth` |
| Area, default build | reported | 95,744 um2 of standard cells (210,651 um2 with macros), 2,786,752 SRAM bits of which 689,600 outside the pool: the macros of the minimal build plus the tunnel's 16 `fakeram7_256x32`, 8 `fakeregfile_128x64` and 2 `fakeregfile_32x46`, and one `fakeregfile_32x46` more for the control-word counters | `make synth` |
| Setup timing at the slow corner, synthesized netlist | no failing path at 334.08 MHz | minimal build: worst slack +521.1 ps, no failing endpoint; default build: worst slack +232.9 ps, no failing endpoint (a run before the last change to the decompression stage failed by 31.4 ps on 27 endpoints there) | `make synth` |
| Line and branch coverage, test-plan cover points | 90%, every point hit | 99.5% of lines and 99.0% of branch arms over 469 of 470 test runs (the known failure `compressed_budget` writes no coverage data, and `rtl/hfh_pkg.sv` has none of its own); 43 of 49 cover points hit, so the target fails (unhit points in the known issues) | `make coverage` |
| Page conservation, no double free, no page mapped twice | proved | proved by k-induction at 6 pages and 4 map entries, and by BMC to depth 20, on the packed page map and free list | `make formal` |
| Downlink ring protocol | model-checked | 605,124 states without error, and the two rejected rules each give a counterexample (not rerun in this release; the ring protocol did not change) | `make model` |
| Mutants | 30, at most two waived | 34 rows (24 left of the first draw of 30, six of whose lines later rewrites removed, 6 for the compressor and decompressor, 4 for the control-word tunnel): 32 killed, 2 waived with written reasons (M24, M36) | `make mutants` |

Area per unit from `make synth` (unit boundaries kept, standard cells and
macros in um2):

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
```

Outside CI:

```
make formal    # SymbiYosys proof of the page pool
make mutants   # the mutation table in dv/mutants/mutants.tsv
make coverage  # every test with line and branch coverage (90% required) and every test-plan cover point
make model     # Murphi model of the downlink ring protocol (rumur)
make bfp-evm   # NumPy OFDM-like IQ through the whole block and back, EVM per sample width
make synth     # OpenROAD flow synthesis on ASAP7 and slow-corner timing of the netlist, both builds
```

The CI command is `bash .ci/run`. It installs tshark and runs `make lint`,
`make elab`, `make test`, `make formal` and `make mutants`. Every unit now
runs at the top level in both builds, but `make coverage` stays outside CI
while its target fails on the unhit cover points listed below; it is run as a
make target and recorded here. The test command is `make test`.

`make pnr` does not exist yet. The synthesized design is far beyond what the
OpenROAD flow places and routes within the time available here, so no layout,
hold figure or gate-level run of the netlist is reported. `make synth` times
the netlist before placement, with ideal clocks and data pins only.

## Known issues

- No place and route, no hold figure and no gate-level simulation of the netlist; no layout was started in this release either. Setup timing comes from the synthesized netlist only, with ideal clocks, no wires and data pins only.
- The minimal build misses both area budgets of `make synth`: 71,454 um2 of standard cells against 65,000, and 488,576 macro bits outside the pool against 358,400. This release was the second attempt at them (from 74,314 um2; the macro bits did not change), so they stay listed as missed with these best figures. The default build meets setup at the slow corner before placement by 232.9 ps, with its worst path still in the decompression stage (`hfh_playout_expand`).
- Flow formats (about 7,550 flops), the resolved downlink table (2,432 flops) and the uplink flow offsets (1,664 flops) are still held in flops in the register block and read by flow ID in several units. `doc/architecture.rst` ("Area") gives which reader needs which field at which rate and what would move them into register files.
- The compression option is large: the compressor (9,901 um2, two block lanes and a 768-bit buffer for one beat per cycle at w = 8) and the playout's decompression stage (about 10,200 um2 more in `hfh_dl_transmit`, one 16-sample decompressor per lane and a per-flow exponent table in flops) add about 20,000 um2 of standard cells to the default build. The tunnel adds 2,807 um2 of standard cells and 7,869 um2 of macros (195 kbit).
- With M above w the compressed data can reach twice the uncompressed size. At M = 16 on w = 9 flows at the full 96 units the playout falls a BF behind (unit test `compressed_budget`, listed in `dv/known_failures.txt`). With M at most w it keeps up (`compressed_budget_matched`). The compressor takes one input beat per cycle while M < w, and with M ≥ w its one output beat per cycle is the limit (0.955 input beats per cycle at w = M = 8, unit test `rate_equal`).
- The hardware does not refuse overlapping uplink rings, a ring of fewer than 20 BFs or one with R·m not a multiple of 32. These stay software rules, and a checker asserts that enabled rings do not overlap.
- After a port is re-enabled with another option, its first two transmitted BFs may carry IQ prepared for the old option (other ports are not affected). The uplink cannot do this: messages picked before the disable keep the option and ring of their pick, and the framer starts only once they have been read.
- In the default build the packetizer's `cp_pk_held_beats` input is tied to zero in `hfh_top` until the compressor drives it, so beats waiting in the compressor still do not count for the control-word line room there.
- The scheduler's bound on how far a flow can fall behind in its break RAM relies on the counter block taking drop events at up to one per flow per BF. The scheduler's unit tests throttle the counter queue at random and in a worst case of 19 busy cycles per BF (`evt_random`, `evt_worst`, `drops_evt_random`, `drops_evt_worst`); the top level does not.
- `dv/unit/playout/port_toggle` with seed 19 (not in the list) counts one `LOST` fewer than its model, because the playout cancels a job of a port that is switched off after the model has counted it.
- Test gaps: the top-level renumbering tests keep the link quiet for 400 cycles before and 4 BFs after the event (the playout unit test `offset_write` runs an offset write under continuous traffic), compressed flows are tested at one port option per test, and no top-level test writes `COMPRESSED` on the minimal build (the register unit testbench does).
- `make coverage` fails on six test-plan cover points that no test hits (`doc/testplan.rst`): `cp_ul_rfn_wrap` (`ul_wrap` starts its ports after the BFN byte of the last hyperframe, so the framers never hold radio frame 4,095), `cp_dl_jumbo_frame` (no downlink test sets `MAX_DATA_FIELD` above 1,500), `cp_port2_sync_loss`, `cp_port3_sync_loss` and `cp_port3_discontinuity` (only `ul_random` could reach them, and its seeds do not), and `cp_cw_ul_concat` (since a control-word message is picked only when the line is almost idle, no test sends one behind an IQ message in the same frame). Coverage therefore stays out of CI.
- The redesigned page buffer, scheduler, demapper, playout and the compression datapath were not put through a design review of the kind recorded in `doc/design_review.rst`. The control-word tunnel was (section "Control-word tunnel review").
- At the full 96 units with every subchannel tunneled on four option-9 ports, 60 of 64 control-word messages are dropped (`cw_design_review`), because a control-word message is picked only where the line is almost idle. That is the intended rule, and every drop is counted, but little control-word traffic gets through at full IQ load.
- The uplink tunnel reads one staged word per cycle, so a message takes up to 64 cycles to hand over (63 words at t = 1, about 0.19 us) while the uplink stream waits behind it. Packing faster would cost about 500 flops.
- The downlink tunnel writes one word per cycle and holds the parser meanwhile, so a long burst of control-word messages at line rate slows the receive stream through `hfh_mac_rx_tready`. This is not tested at the top level.
- Test gaps of the tunnel: the top-level tests keep `SEQ_WINDOW` at 0 (the window and its restart are tested in the downlink tunnel's unit tests), and no top-level test renumbers a port while the tunnel runs or drops a frame with `tuser` that carries control-word messages. The uplink unit's random tests do not turn ports off around picks; only `held_toggle` does.
- A renumbering empties a port's stored control words without counting them, while stored IQ messages discarded by a renumbering count `LOST`.
- The two waived mutants (M24, M36) rest on written arguments, not on eqy or mcy proofs.
