#!/usr/bin/env python3
"""HARQ capacity check: two redundancy versions combined in a soft buffer against either one alone."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from klmodel import channel, decoder, job, ratematch  # noqa: E402
from klmodel import code as codes  # noqa: E402
from klmodel.encoder import encode  # noqa: E402
from klmodel.harq import Harq  # noqa: E402

CODE = "n192_r12"
FRAMES = 300
EBN0_DB = 1.5
E_BITS = 1152
VERSIONS = (0, 2)
ITER_LIMIT = job.DEF_ITER_RESET
OFFSET = job.CNP_OFFSET_RESET
SEED = 2024


def received(code, rv, e_bits, words, ebn0_db, rng):
    """Quantized LLR bytes of every frame on one redundancy version."""
    rate = channel.rate(code, e_bits)
    frames = []
    for word in words:
        bits = ratematch.unpack_bits(ratematch.tx(code, rv, e_bits, word), e_bits)
        llr = channel.quantize(channel.awgn_llr(bits, ebn0_db, rate, rng))
        frames.append(bytes((llr & 0x3F).astype(np.uint8)))
    return frames


def decoded_correctly(code, slots, words):
    soft = np.stack([ratematch.to_soft(code, slot) for slot in slots])
    decisions, _, _ = decoder.decode(code, soft, ITER_LIMIT, OFFSET)
    info = code.info_index()
    return np.all(decisions[:, info] == words[:, info], axis=1)


def study(frames=FRAMES, ebn0_db=EBN0_DB, e_bits=E_BITS, seed=SEED):
    code = codes.load(CODE)
    rng = np.random.default_rng(seed)
    words = np.stack([encode(code, rng.integers(0, 64, size=code.info_symbols)) for _ in range(frames)])
    first, second = VERSIONS
    llr_first = received(code, first, e_bits, words, ebn0_db, rng)
    llr_second = received(code, second, e_bits, words, ebn0_db, rng)

    alone_first, alone_second, combined = [], [], []
    for data_first, data_second in zip(llr_first, llr_second):
        harq = Harq()
        alone_first.append(harq.store(0, ratematch.rx(code, first, data_first), combine=False))
        alone_second.append(harq.store(1, ratematch.rx(code, second, data_second), combine=False))
        harq.store(2, ratematch.rx(code, first, data_first), combine=False)
        combined.append(harq.store(2, ratematch.rx(code, second, data_second), combine=True))

    return {
        f"rv{first} alone": int(decoded_correctly(code, alone_first, words).sum()),
        f"rv{second} alone": int(decoded_correctly(code, alone_second, words).sum()),
        f"rv{first} + rv{second} combined": int(decoded_correctly(code, combined, words).sum()),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=FRAMES)
    parser.add_argument("--ebn0", type=float, default=EBN0_DB)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()

    counts = study(args.frames, args.ebn0, E_BITS, args.seed)
    print(f"{CODE}, {args.frames} frames, Eb/N0 {args.ebn0} dB per version, E = {E_BITS}, "
          f"{ITER_LIMIT} iterations, offset {OFFSET}")
    for name, count in counts.items():
        print(f"  {name:<22} {count:>4} decoded")
    values = list(counts.values())
    passed = values[2] >= max(values[:2])
    print("PASS" if passed else "FAIL", "combined decodes at least as many frames as either version alone")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
