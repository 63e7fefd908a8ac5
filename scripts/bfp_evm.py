#!/usr/bin/env python3
"""Round-trip EVM of compressed flows through the whole block on OFDM-like IQ."""
import argparse
import importlib.util
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent
FOLDER = ROOT / "dv" / "top" / "comp"
LIMIT_PERCENT = 1.0
BLOCK = 12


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


# Block floating point written out again from the interface specification, so
# that the testbench's model is checked by a second implementation
def round_shift(values, exponent):
    if exponent == 0:
        return values.copy()
    magnitude = (np.abs(values) + (1 << (exponent - 1))) >> exponent
    return np.where(values < 0, -magnitude, magnitude)


def block_round_trip(values, width, mantissa):
    low, high = -(1 << (mantissa - 1)), (1 << (mantissa - 1)) - 1
    exponent = 0
    while True:
        scaled = round_shift(values, exponent)
        if scaled.min() >= low and scaled.max() <= high:
            break
        exponent += 1
    return np.clip(scaled << exponent, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def message_round_trip(samples, width, mantissa):
    out = np.empty_like(samples)
    for first in range(0, len(samples), BLOCK):
        block = samples[first:first + BLOCK]
        flat = block_round_trip(block.reshape(-1), width, mantissa)
        out[first:first + BLOCK] = flat.reshape(block.shape)
    return out


def read_rx(path):
    order = []
    position = {}
    for line in path.read_text().splitlines():
        rfn, z, x, first = (int(field) for field in line.split())
        order.append((rfn, z, x))
        position[(rfn, z, x)] = first
    return order, position


def read_tx(path, per_bf):
    played = {}
    for line in path.read_text().splitlines():
        fields = [int(field) for field in line.split()]
        played[tuple(fields[:3])] = np.array(fields[3:3 + 2 * per_bf]).reshape(per_bf, 2)
    return played


def evaluate(opts, width, reference, sent, out):
    per_bf = opts.samples
    n = 1 << opts.n_log2
    order, position = read_rx(out / f"rx_w{width}.txt")
    played = read_tx(out / f"tx_w{width}.txt", per_bf)

    # Span from the first to the last BF that came back with samples
    matched = [key for key in order if key in played]
    live = [i for i, key in enumerate(matched) if np.any(played[key] != 0)]
    if not live:
        return None, "no samples came back"
    span = matched[live[0]:live[-1] + 1]
    zero_bfs = sum(1 for key in span if not np.any(played[key] != 0))

    # Float model and the bit-exact round trip per message
    count = len(reference)
    got, wanted = [], []
    mismatches = 0
    messages = {}
    for key in span:
        rfn, z, x = key
        messages.setdefault((rfn, z, x - x % n), []).append(key)
    for keys in messages.values():
        index = np.concatenate([(position[key] + np.arange(per_bf)) % count for key in keys])
        values = sent[index]
        exact = values if opts.mantissa == 0 else message_round_trip(values, width, opts.mantissa)
        seen = np.concatenate([played[key] for key in keys])
        if len(keys) == n:
            mismatches += int(np.sum(np.any(seen != exact, axis=1)))
        got.append(seen[:, 0] + 1j * seen[:, 1])
        wanted.append(reference[index])
    got = np.concatenate(got)
    wanted = np.concatenate(wanted)
    evm = 100.0 * np.sqrt(np.sum(np.abs(got - wanted) ** 2) / np.sum(np.abs(wanted) ** 2))
    note = (f"{len(span)} of {len(order)} BFs sent compared, {zero_bfs} played zeros, "
            f"{mismatches} samples differ from the Python block model")
    if zero_bfs or mismatches or len(span) < count // per_bf:
        return evm, note + ", FAIL"
    return evm, note


# EVM of the Python block model alone over the file, in messages of N*k samples
def model_evm(opts, width, reference, sent):
    size = opts.samples << opts.n_log2
    exact = sent.copy()
    if opts.mantissa != 0:
        for first in range(0, len(sent), size):
            exact[first:first + size] = message_round_trip(sent[first:first + size], width,
                                                           opts.mantissa)
    error = exact[:, 0] + 1j * exact[:, 1] - reference
    return 100.0 * np.sqrt(np.sum(np.abs(error) ** 2) / np.sum(np.abs(reference) ** 2))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/bfp-evm")
    parser.add_argument("--widths", default="12,15,16,20")
    parser.add_argument("--mantissa", type=int, default=9, help="0 runs the flow uncompressed")
    parser.add_argument("--samples", type=int, default=16, help="samples per BF")
    parser.add_argument("--n-log2", type=int, default=2)
    parser.add_argument("--symbols", type=int, default=14)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--jobs", type=int, default=2)
    opts = parser.parse_args()

    out = (ROOT / opts.build).resolve()
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(opts.seed)
    signal = ofdm_signal(rng, symbols=opts.symbols, fft_size=512, used=300, cyclic_prefix=36)
    signal = signal[: len(signal) // opts.samples * opts.samples]

    runner = load_runner()
    if not runner.build(FOLDER, out, opts.jobs):
        sys.stdout.write((out / "build.log").read_text()[-3000:])
        print("bfp-evm: testbench build failed")
        return 1

    failed = False
    rows = []
    for width in (int(text) for text in opts.widths.split(",")):
        # Largest I or Q value at the largest w-bit sample
        full_scale = 2 ** (width - 1) - 1
        peak = max(np.abs(signal.real).max(), np.abs(signal.imag).max())
        reference = signal * full_scale / peak
        sent = np.stack([np.round(reference.real), np.round(reference.imag)], axis=1)
        sent = sent.astype(np.int64)
        samples_path = out / f"iq_w{width}.txt"
        with samples_path.open("w") as handle:
            handle.write(f"{width} {opts.mantissa} {opts.samples} {opts.n_log2} {len(sent)}\n")
            np.savetxt(handle, sent, fmt="%d")

        cmd = [str(out / "obj" / "sim"), "+TEST=comp_evm", f"+SEED={opts.seed}",
               f"+verilator+seed+{opts.seed}", "+verilator+rand+reset+2",
               f"+IQ_FILE={samples_path}", f"+TX_FILE={out / f'tx_w{width}.txt'}",
               f"+RX_FILE={out / f'rx_w{width}.txt'}"]
        log = out / f"evm_w{width}.log"
        with log.open("w") as handle:
            try:
                result = subprocess.run(cmd, cwd=out, stdout=handle, stderr=subprocess.STDOUT,
                                        timeout=1800)
                status = result.returncode
            except subprocess.TimeoutExpired:
                status = -1
        text = log.read_text()
        simulated = status == 0 and "TEST PASSED" in text
        if not simulated:
            failed = True
            print(f"bfp-evm: w {width}: simulation failed, see {log}")
            errors = [line for line in text.splitlines() if "ERROR" in line]
            print("\n".join(errors[:10]))
        try:
            evm, note = evaluate(opts, width, reference, sent, out)
        except (OSError, ValueError, KeyError) as error:
            evm, note = None, f"no result ({error})"
        if evm is None or evm > LIMIT_PERCENT or note.endswith("FAIL"):
            failed = True
        rows.append((width, evm, model_evm(opts, width, reference, sent), simulated, note))
        if evm is not None:
            print(f"METRIC bfp_evm_w{width}_percent={evm:.4f}")

    print(f"bfp-evm: M {opts.mantissa or 'none'}, k {opts.samples}, N {1 << opts.n_log2}, "
          f"{len(signal)} samples")
    print("| w | EVM (%) | Python model EVM (%) | simulation | notes |")
    print("|---|---|---|---|---|")
    for width, evm, expected, simulated, note in rows:
        value = "none" if evm is None else f"{evm:.4f}"
        print(f"| {width} | {value} | {expected:.4f} | {'passed' if simulated else 'failed'} "
              f"| {note} |")
    if failed:
        print(f"bfp-evm: FAILED (limit {LIMIT_PERCENT}%)")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
