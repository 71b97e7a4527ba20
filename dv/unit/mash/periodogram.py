#!/usr/bin/env python3
"""Modulus spectrum check."""

import argparse
import sys

import numpy as np

F_PFD = 160.0e6
TARGET_SLOPE = 60.0
TOLERANCE_DB = 3.0


def read_stream(path):
    """Read the fixed input word and the modulus stream."""
    u_word = None
    values = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            line = line.strip()
            if not line:
                continue
            if line.startswith("#"):
                fields = line[1:].split()
                if len(fields) == 2 and fields[0] == "u":
                    u_word = int(fields[1])
                continue
            values.append(int(line))
    if u_word is None:
        raise ValueError(f"{path}: no '# u' header line")
    return u_word, np.array(values, dtype=np.float64)


def welch(signal, segment):
    """Average Kaiser-windowed periodograms over half-overlapping segments."""
    # Use a Kaiser window with very low sidelobes, because the shaped noise
    # spans about 170 dB between f_pfd/2000 and f_pfd/2.
    window = np.kaiser(segment, 20.0)
    scale = 1.0 / (F_PFD * np.sum(window ** 2))
    step = segment // 2
    count = 0
    total = np.zeros(segment // 2 + 1)
    for start in range(0, len(signal) - segment + 1, step):
        chunk = signal[start:start + segment]
        spectrum = np.fft.rfft((chunk - chunk.mean()) * window)
        total += np.abs(spectrum) ** 2
        count += 1
    if count == 0:
        raise ValueError("stream shorter than one segment")
    psd = 2.0 * scale * total / count
    freqs = np.fft.rfftfreq(segment, 1.0 / F_PFD)
    return freqs, psd, count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stream", help="modulus stream written by the MASH testbench")
    parser.add_argument("--segment", type=int, default=1 << 16)
    parser.add_argument("--bands-per-decade", type=int, default=10)
    args = parser.parse_args()

    # Read the stream and remove the input
    u_word, modulus = read_stream(args.stream)
    print(f"periodogram: {len(modulus)} moduli, input N = {u_word / 2**24:.9f}")
    if len(modulus) < (1 << 18):
        print("periodogram: FAILED, fewer than 2^18 moduli")
        return 1
    error = modulus - u_word / 2.0 ** 24

    # Estimate the spectrum
    freqs, psd, count = welch(error, args.segment)
    print(f"periodogram: {count} segments of {args.segment}, resolution {freqs[1]:.0f} Hz")

    # Average the bins in fractional-decade bands over the fit range
    low = F_PFD / 2000.0
    high = F_PFD / 20.0
    edges = np.logspace(np.log10(low), np.log10(high), 2 * args.bands_per_decade + 1)
    centres = []
    levels = []
    for lo_edge, hi_edge in zip(edges[:-1], edges[1:]):
        sel = (freqs >= lo_edge) & (freqs < hi_edge)
        if not np.any(sel):
            print(f"periodogram: FAILED, no bin between {lo_edge:.0f} and {hi_edge:.0f} Hz")
            return 1
        centres.append(np.sqrt(lo_edge * hi_edge))
        levels.append(10.0 * np.log10(np.mean(psd[sel])))
    log_f = np.log10(np.array(centres))
    levels = np.array(levels)

    # Fit a free slope, then check against the 60 dB/decade line
    slope, offset = np.polyfit(log_f, levels, 1)
    fixed_offset = np.mean(levels - TARGET_SLOPE * log_f)
    deviation = levels - (TARGET_SLOPE * log_f + fixed_offset)
    worst = float(np.max(np.abs(deviation)))
    for centre, level, dev in zip(centres, levels, deviation):
        print(f"  {centre / 1e3:10.1f} kHz  {level:8.2f} dB/Hz  {dev:+6.2f} dB")
    print(f"periodogram: fitted slope {slope:.2f} dB/decade, "
          f"worst deviation from {TARGET_SLOPE:.0f} dB/decade {worst:.2f} dB")

    ok = abs(slope - TARGET_SLOPE) * 2.0 <= TOLERANCE_DB and worst <= TOLERANCE_DB
    print("periodogram: PASSED" if ok else "periodogram: FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
