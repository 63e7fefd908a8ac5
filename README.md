# Hillstar-FH

Hillstar-FH is a CPRI-to-eCPRI fronthaul gateway for an access gateway ASIC.
It joins four CPRI ports (line-rate options 1 to 10 and 7A, up to 96 units of
491.52 Mbit/s in all) to one 50 Gb/s Ethernet port, with 64 antenna-carrier
flows each way and a shared 2 Mbit page buffer, on one 334.08 MHz clock.
Uplink, it cuts the flows' containers out of CPRI basic frames and sends them
as eCPRI messages. Downlink, it places every sample of late, early or
reordered messages back into its exact basic frame.

```
 CPRI RX x4 -> rx_framer x4 -------------------------------+ (IQ rows)
                                                           v
 MAC TX <- ul_packetizer <- ul_demapper (2 lanes) <- page_buffer (32 SRAM macros)
                 ^  tx_scheduler                      ^    |
 MAC RX -> rx_parser ---------------------(DL rows)---+    |
                                                           v
 CPRI TX x4 <- tx_mapper x4 <- dl_frame_buffer <- playout (2 lanes)
 APB <-> regs (formats, tables, counters)      timing <- radio frame pulse
```

## Contents

| Path | What |
|---|---|
| `rtl/` | SystemVerilog RTL, `hfh_minimal.f` file list, bound assertion checkers in `rtl/assert/` |
| `sw/hfh_regs.h` | register header for software |
| `doc/interface.rst` | ports, formats, timing, errors and resets, with the register map in `doc/registers.rst` |
| `doc/architecture.rst`, `doc/design_review.rst` | units, budgets and the ring protocol; review findings and their tests |
| `dv/` | unit testbenches (`dv/unit`), top-level class-based testbench (`dv/env`, `dv/top`, `dv/tests`), test runner, mutation table |
| `model/` | Murphi model of the downlink ring protocol |
| `formal/` | SymbiYosys proof of page conservation |
| `syn/` | lint waivers, elaboration checks, OpenROAD flow configuration and SDC |
| `scripts/` | tshark comparison, coverage, mutants |

## Features

- Every CPRI line-rate option with its control words (sync byte, HFN, BFN,
  subchannel 2), continuity and sync checks, and radio frame number
  prediction across the Z wrap.
- Containers of k whole samples of 8 to 20 bits per BF in packed or flexible
  positions, a documented subset of the CPRI AxC mapping, with A and B table
  copies checked in hardware and switched per port at radio frame boundaries.
- Uplink messages of 1 to 16 BFs, sent earliest deadline first, concatenated
  with the C bit, padded to 46 octets, with sequence numbers that never skip.
- Downlink messages checked for frame errors, chain overruns, format,
  sequence window, lateness, earliness and duplicates, stored byte-packed by
  target BF, committed atomically and played two BFs ahead, with zeros and a
  count for every lost message.
- Per-flow and global counters, sticky errors with an interrupt, uplink and
  downlink resets that keep the configuration.

## Measured results

| Item | Target | Result | Measured by |
|---|---|---|---|
| Self-checking tests | all pass | 179 unit tests and 61 top-level tests pass | `make test` |
| Uplink latency, last sample in to first beat out | 3 us | 2,244.8 ns maximum (64 flows, N = 8, four aligned option-9 ports, MAC draining at 50 Gb/s, test `ul_latency`) | `make test` |
| Downlink buffer | 32 us of delay variation at 96 units uncompressed, zero samples misplaced | 656 of the 888 pool pages at peak, all 2,560 messages accepted, no sample misplaced (test `dl_buffer`) | `make test` |
| Compression accuracy, 9-bit mantissas | EVM at most 1% | 0.377% on the stand-alone compressor and decompressor, w = 16 | `make bfp-evm` |
| Area, minimal build | cell area and SRAM bits | 209,382 um2 including macros, 752,140 cells, 2,860,288 SRAM bits (32 `fakeram7_256x256`, 91 `fakeregfile_128x64`, 12 `fakeregfile_32x46`) | `make synth` |
| Area, default build | cell area and SRAM bits | not available, the default build does not elaborate yet | `make synth` |
| Line and branch coverage | 90% | 99.6% of lines and 99.1% of branch arms over 240 test runs | `make coverage` |
| Page conservation, no double free, no page mapped twice | proved | proved by k-induction at 6 pages and 4 map entries, and by BMC to depth 20 | `make formal` |
| Downlink ring protocol | model-checked | 605,124 states without error, and the two rejected rules each give a counterexample | `make model` |
| Mutants | 30, at most two waived | 28 killed, 2 waived with reasons | `make mutants` |

The synthesis figures come from a run on the RTL before the last changes to
the counter block, the parser and the page buffer, and were not repeated on
the final tree. CI repeats the coverage run on every landing.

## Use

The checks run with the tools of the rtl-flow machine (Verilator 5.052, slang,
Yosys with `read_slang`, SymbiYosys, rumur and tshark from Debian).

```
make lint      # Verilator -Wall and slang on the shipped build
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # unit and top-level tests
```

Outside CI:

```
make formal    # SymbiYosys proof of the page pool
make mutants   # the mutation table in dv/mutants/mutants.tsv
make coverage  # every test with line and branch coverage, 90% required
make model     # Murphi model of the downlink ring protocol (rumur)
make bfp-evm   # compressor round trip on NumPy OFDM-like signals
make synth     # OpenROAD flow synthesis on ASAP7, area and SRAM bits
```

The CI command is `bash .ci/run`. It installs tshark and runs `make lint`,
`make elab`, `make test`, `make formal`, `make mutants` and `make coverage`.
The test command is `make test`.

`make pnr` does not exist yet. The synthesized design has about 750,000
cells, far beyond what the OpenROAD flow places and routes within the time
available here, so no layout, setup or hold figure and no gate-level run of
the netlist is reported.

## Known issues

- The compressor and decompressor are built and tested on their own but are not connected into `hfh_top`, and the control-word tunnel is not built. A build with `HFH_COMPRESSION` or `HFH_CW_TUNNEL` set stops at elaboration, so the minimal build is the only one and CI lints and tests only that one.
- No place and route, no timing report and no gate-level simulation of the netlist, because the design is too large for the flow here (see above). Critical paths are unknown.
- The uplink packetizer stores every frame whole before sending it, in a 134,656-bit FIFO, to keep `tvalid` free of bubbles. This costs area.
- After an X or Z jump on a CPRI receive port, a flow that still has a message waiting restarts at the first aligned group after that message is decided. Groups completed in between are neither sent nor counted as dropped.
- The registers do not refuse an uplink ring that reaches the downlink pool (page 136 and up), a total over 96 units, or an option change on a port while ports above it run. A checker assertion flags the first; the second and third are software rules, and the third sends up to two BFs of wrong IQ on the ports above.
- Counter events of the scheduler, parser and page buffer are throttled so that none is lost, but under a full playout LOST load with back-to-back APB counter reads, an event of a throttled source can wait longer than the 100 cycles the register map gives for a counter read to reflect it.
- The playout detects a transmit renumbering from a break in the BF numbering, because `tim_tx_renumber` does not reach it.
- The BFP units take one sample per cycle, about a quarter of the full 96-unit rate.
- Test gaps: no downlink table switch under traffic at the top level, no compressed or control-word flows at the top level, no counter clear under traffic and no timing resynchronization on the uplink, an upper bound only on `DEADLINE`, and the renumbering tests keep the link quiet for 400 cycles before and 4 BFs after the event.
- The downlink reference model counts the four-message window restart from the state before the frame, while the specification counts it in message order within the frame. No test reaches the difference.
- A probe that changed only the random traffic of the page buffer test `reset_traffic:1` saw a demapper lane read a stale value after a reset in mid-traffic. The committed test passes and the case was not reduced, so it may be a real fault.
- The checkers are disabled by the synchronized reset only, so they can fire on the first clock edge when simulation starts with `rst_n` already low. The testbenches drop `rst_n` after time zero.
- The six register counter tests listed in `dv/known_failures.txt` pass in `make test` but fail in `make coverage`, where the testbench is built with line and user coverage and counters read up to 5 above the model. The cause, a testbench race or an evaluation-order dependence in the counter banks, has not been found, so the counter banks may hide a fault.
- Only three cover properties exist and there is no list of test-plan cover points, so that part of the coverage requirement is not met.
- The two waived mutants rest on written arguments, not on eqy or mcy proofs.
