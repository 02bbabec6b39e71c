#!/usr/bin/env python3
import sys

import numpy as np

POINTS = 4096
SHIFTS = {0: 9, 1: 6}
# RMS and largest error in output LSB, for blocks that do not saturate
BOUNDS = {0: (2.0, 12.0), 1: (3.0, 12.0)}
NAMES = {0: "fft", 1: "ifft"}


def main():
    if len(sys.argv) != 2:
        print("FAIL usage: fft_check.py DUMP")
        return 1
    words = np.fromfile(sys.argv[1], dtype=np.int32)
    record = 4 + 5 * POINTS
    if words.size == 0 or words.size % record != 0:
        print(f"FAIL dump {sys.argv[1]} holds {words.size} words, not whole blocks")
        return 1

    worst = {0: [0.0, 0.0, 0], 1: [0.0, 0.0, 0]}
    saturated = 0
    for block in words.reshape(-1, record):
        inverse, _, expect_sat, ident = (int(v) for v in block[:4])
        inputs = block[4:4 + 2 * POINTS].reshape(2, POINTS).astype(np.float64)
        outputs = block[4 + 2 * POINTS:4 + 4 * POINTS].reshape(2, POINTS).astype(np.float64)
        sat = block[4 + 4 * POINTS:]
        if expect_sat:
            if not sat.any():
                print(f"FAIL block {ident}: a saturating input set no saturation flag")
                return 1
            saturated += 1
            continue
        if sat.any():
            print(f"FAIL block {ident}: saturation flag set on {int(np.count_nonzero(sat))} bins")
            return 1
        x = inputs[0] + 1j * inputs[1]
        exact = np.fft.ifft(x) * POINTS if inverse else np.fft.fft(x)
        exact /= 2.0 ** SHIFTS[inverse]
        error = np.abs(outputs[0] + 1j * outputs[1] - exact)
        rms = float(np.sqrt(np.mean(error ** 2)))
        peak = float(error.max())
        rms_bound, peak_bound = BOUNDS[inverse]
        if rms > rms_bound or peak > peak_bound:
            print(f"FAIL block {ident} ({NAMES[inverse]}): error RMS {rms:.3f} (bound {rms_bound}), "
                  f"largest {peak:.3f} (bound {peak_bound}) at bin {int(error.argmax())}")
            return 1
        entry = worst[inverse]
        entry[0] = max(entry[0], rms)
        entry[1] = max(entry[1], peak)
        entry[2] += 1

    summary = " ".join(f"{NAMES[d]}_blocks={worst[d][2]} {NAMES[d]}_rms={worst[d][0]:.3f} "
                       f"{NAMES[d]}_max={worst[d][1]:.3f}" for d in (0, 1))
    if worst[0][2] + worst[1][2] == 0:
        print("FAIL no block without saturation to compare")
        return 1
    print(f"OK {summary} saturating_blocks={saturated}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
