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

## Use

The checks run with the tools of the rtl-flow machine (Verilator 5.052, slang,
Yosys with `read_slang`, SymbiYosys, rumur and tshark from Debian).

```
make lint      # Verilator -Wall and slang on the shipped build
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # unit and top-level tests
```

The CI command is `bash .ci/run`, which installs tshark and runs
`make lint elab test`.
