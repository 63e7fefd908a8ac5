#!/usr/bin/env python3
"""Round-trip EVM of the block-floating-point compressor and decompressor on OFDM-like IQ."""
import argparse
import importlib.util
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent
UNIT = ROOT / "dv" / "unit" / "bfp"
LIMIT_PERCENT = 1.0


def ofdm_signal(rng, symbols, fft_size, used, cyclic_prefix):
    levels = np.arange(-7, 8, 2)
    chunks = []
    for _ in range(symbols):
        grid = np.zeros(fft_size, dtype=complex)
        data = rng.choice(levels, used) + 1j * rng.choice(levels, used)
        grid[1:used // 2 + 1] = data[:used // 2]
        grid[-(used // 2):] = data[used // 2:]
        symbol = np.fft.ifft(grid)
        chunks.append(np.concatenate([symbol[-cyclic_prefix:], symbol]))
    return np.concatenate(chunks)


def load_runner():
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/bfp-evm")
    parser.add_argument("--width", type=int, default=16)
    parser.add_argument("--mantissa", type=int, default=9)
    parser.add_argument("--message", type=int, default=200, help="samples per message")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--jobs", type=int, default=2)
    opts = parser.parse_args()

    out = (ROOT / opts.build).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # Signal scaled so that its largest I or Q value is the largest w-bit sample
    rng = np.random.default_rng(opts.seed)
    signal = ofdm_signal(rng, symbols=14, fft_size=2048, used=1200, cyclic_prefix=144)
    signal = signal[: len(signal) // opts.message * opts.message]
    full_scale = 2 ** (opts.width - 1) - 1
    reference = signal * full_scale / max(np.abs(signal.real).max(), np.abs(signal.imag).max())
    samples = np.stack([np.round(reference.real), np.round(reference.imag)], axis=1).astype(int)

    samples_path = out / "samples.txt"
    output_path = out / "roundtrip.txt"
    with samples_path.open("w") as handle:
        handle.write(f"{opts.width} {opts.mantissa} {opts.message} {len(samples)}\n")
        np.savetxt(handle, samples, fmt="%d")

    runner = load_runner()
    if not runner.build(UNIT, out, opts.jobs):
        print("bfp-evm: testbench build failed")
        return 1
    cmd = [str(out / "obj" / "sim"), "+TEST=evm", f"+SEED={opts.seed}",
           f"+verilator+seed+{opts.seed}", "+verilator+rand+reset+2",
           f"+SAMPLES={samples_path}", f"+OUTPUT={output_path}"]
    log = out / "evm.log"
    with log.open("w") as handle:
        result = subprocess.run(cmd, cwd=out, stdout=handle, stderr=subprocess.STDOUT, timeout=600)
    text = log.read_text()
    if result.returncode != 0 or "TEST PASSED" not in text:
        sys.stdout.write(text[-2000:])
        print("bfp-evm: simulation failed")
        return 1

    roundtrip = np.loadtxt(output_path, dtype=float, ndmin=2)
    if roundtrip.shape != samples.shape:
        print(f"bfp-evm: {roundtrip.shape[0]} samples returned, {samples.shape[0]} sent")
        return 1
    error = roundtrip[:, 0] + 1j * roundtrip[:, 1] - reference
    evm = 100.0 * np.sqrt(np.sum(np.abs(error) ** 2) / np.sum(np.abs(reference) ** 2))
    print(f"bfp-evm: w {opts.width}, M {opts.mantissa}, {len(samples)} samples, "
          f"{len(samples) // opts.message} messages")
    print(f"METRIC bfp_evm_percent={evm:.4f}")
    if evm > LIMIT_PERCENT:
        print(f"bfp-evm: EVM above {LIMIT_PERCENT}%")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
