#!/usr/bin/env python3
"""Accuracy of the fixed-point decoder against the floating-point sum-product decoder, EMS, T-EMS and 64-QAM costs."""

import argparse
import math
import os
import sys
import time
from multiprocessing import Pool
from pathlib import Path

# one BLAS thread per worker, since the workers already fill the cores
for _variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_variable, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))

from klmodel import channel, code, decoder, fft_spa, galois_ref  # noqa: E402
import qam_study  # noqa: E402

REPO = Path(__file__).resolve().parents[2]
TARGET_FER = 1e-2
SEED = 1152
CHUNK = 250
PARTS = ("release", "w3", "tems", "qam")
DEFAULT_PARTS = ("release", "w3", "tems")

# T-EMS comparisons: the T-EMS code, the code of its reference decoder (None for the float one) and
# the default points of T-EMS and of the reference. t_n192_r12 is n192_r12's matrix, so both
# decoders see the same frames there.
TEMS_CODES = {
    "t_n384_r56_w3": (None, "3.5:4.25:0.25", "3.0:3.75:0.25"),
    "t_n384_r56_ps": (None, "3.5:4.25:0.25", "2.5:3.25:0.25"),
    "t_n192_r12": ("n192_r12", "1.5:2.25:0.25", "1.5:2.25:0.25"),
}
# A T-EMS point is numbered from its code and its Eb/N0 in hundredths of a dB, which seeds its frames
# apart from the release parts and the same in every run that has the point.
TEMS_POINT_BASE = 1000


def parse_range(text):
    if not text:
        return []
    if ":" in text:
        start, stop, step = (float(part) for part in text.split(":"))
        count = int(round((stop - start) / step)) + 1
        return [round(start + step * i, 4) for i in range(count)]
    return [float(part) for part in text.split(",")]


def frames_of(code_name, ebn0, point, chunk, count):
    """The noisy frames of one chunk, the same for every decoder.

    The seed takes the point's index in the sorted list of all points, so the
    same command line always sees the same frames.
    """
    this = code.load(code_name)
    rng = np.random.default_rng([SEED, point, chunk])
    words = galois_ref.random_codewords(this, count, rng)
    llr = channel.transmit(words, ebn0, channel.rate(this), rng)
    return this, words, llr


def run(job):
    started = time.time()
    if job[0] == "qam":
        return (*qam_study.run(job, SEED), time.time() - started)

    part, kind, code_name, ebn0, point, chunk, count, iterations, offset, scale = job
    this, words, llr = frames_of(code_name, ebn0, point, chunk, count)
    if kind == "float":
        decided, used, weight = fft_spa.decode(this, llr, iterations)
    else:
        soft = channel.plain_soft(this, channel.quantize(llr, scale))
        decided, used, weight = decoder.decode(this, soft, iterations, offset)
    info = this.info_index()
    wrong = np.any(decided[:, info] != words[:, info], axis=1)
    undetected = int(np.count_nonzero(wrong & (weight == 0)))
    errors = int(np.count_nonzero(wrong))
    return part, code_name, kind, offset, ebn0, errors, count, int(used.sum()), undetected, time.time() - started


def crossing(points):
    """Eb/N0 where the FER falls through the target, interpolated in log FER, or None if no pair brackets it."""
    points = sorted(points)
    for (x0, f0, n0), (x1, f1, n1) in zip(points, points[1:]):
        if f0 >= TARGET_FER > f1:
            # a point without errors counts as half an error so the log stays finite
            y0 = math.log10(max(f0, 0.5 / n0))
            y1 = math.log10(max(f1, 0.5 / n1))
            return x0 + (x1 - x0) * (math.log10(TARGET_FER) - y0) / (y1 - y0)
    return None


def curve_lines(totals, code_name, offsets, points):
    """FER table (mean iterations) of one code, the float decoder first."""
    columns = ["float"] + [f"offset {offset}" for offset in offsets]
    header = f"{'Eb/N0 dB':>9} " + " ".join(f"{name:>16}" for name in columns)
    lines = [header, "-" * len(header)]
    for ebn0 in points:
        cells = []
        for kind, offset in [("float", None)] + [("fixed", offset) for offset in offsets]:
            entry = totals.get((code_name, kind, offset, ebn0))
            if entry is None:
                cells.append(f"{'':>16}")
            else:
                errors, count, used, _ = entry
                cells.append(f"{errors / count:>9.4f} ({used / count:4.1f})")
        lines.append(f"{ebn0:>9.2f} " + " ".join(cells))
    return lines


def table_lines(totals, columns, points):
    """FER table (mean iterations) with one column per (label, code, decoder, offset)."""
    header = f"{'Eb/N0 dB':>9} " + " ".join(f"{label:>16}" for label, *_ in columns)
    lines = [header, "-" * len(header)]
    for ebn0 in points:
        cells = []
        for _, code_name, kind, offset in columns:
            entry = totals.get((code_name, kind, offset, ebn0))
            if entry is None:
                cells.append(f"{'':>16}")
            else:
                errors, count, used, _ = entry
                cells.append(f"{errors / count:>9.4f} ({used / count:4.1f})")
        lines.append(f"{ebn0:>9.2f} " + " ".join(cells))
    return lines


def curve_of(totals, code_name, kind, offset):
    return [(ebn0, errors / count, count) for (name, k, o, ebn0), (errors, count, _, _) in totals.items()
            if (name, k, o) == (code_name, kind, offset)]


def best_of(totals, code_name, offsets):
    """The offset whose crossing is lowest, and every offset's crossing."""
    found = {offset: crossing(curve_of(totals, code_name, "fixed", offset)) for offset in offsets}
    usable = {offset: value for offset, value in found.items() if value is not None}
    return (min(usable, key=usable.get) if usable else None), found


def tems_lines(totals, name, reference, offsets, reference_offsets, points, frames, iterations):
    columns = [("float", name, "float", None)] if reference is None else []
    if reference is not None:
        columns += [(f"EMS offset {offset}", reference, "fixed", offset) for offset in reference_offsets]
    columns += [(f"T-EMS offset {offset}", name, "fixed", offset) for offset in offsets]
    against = "the float sum-product" if reference is None else f"EMS on {reference}"
    lines = [
        "",
        f"T-EMS: code {name} against {against}, {frames} frames a point, iteration limit {iterations}",
        "",
    ]
    lines += table_lines(totals, columns, points)
    lines += ["", f"Eb/N0 at FER {TARGET_FER:g}, interpolated in log FER", ""]

    best, found = best_of(totals, name, offsets)
    if reference is None:
        base = crossing(curve_of(totals, name, "float", None))
        lines.append(f"  float sum-product: {_db(base)}")
    else:
        base_offset, base_found = best_of(totals, reference, reference_offsets)
        base = None if base_offset is None else base_found[base_offset]
        for offset, value in base_found.items():
            lines.append(f"  EMS, offset {offset:>2}: {_db(value)}")
    for offset, value in found.items():
        gap = "" if value is None or base is None else f", gap {value - base:+.3f} dB"
        lines.append(f"  T-EMS, offset {offset:>2}: {_db(value)}{gap}")
    lines.append("")
    if best is None or base is None:
        lines.append("Some crossings are not bracketed, so there is no gap. Widen the points of this code.")
    else:
        chosen = "" if reference is None else f" against EMS at its best offset {base_offset}"
        lines.append(f"T-EMS at its best offset {best}: gap {found[best] - base:.3f} dB{chosen}. No target is set.")
    return lines


def crossings(totals, code_name, offsets):
    curves = {}
    for (name, kind, offset, ebn0), (errors, count, _, _) in totals.items():
        if name == code_name:
            curves.setdefault((kind, offset), []).append((ebn0, errors / count, count))
    reference = crossing(curves[("float", None)])
    return reference, {offset: crossing(curves[("fixed", offset)]) for offset in offsets}


def gap_lines(reference, results):
    lines = [f"  float sum-product: {_db(reference)}"]
    for offset, value in results.items():
        gap = "" if value is None or reference is None else f", gap {value - reference:+.3f} dB"
        lines.append(f"  fixed, offset {offset:>2}: {_db(value)}{gap}")
    return lines


def write_csv(path, totals, code_name):
    with open(path, "w") as handle:
        handle.write("decoder,offset,ebn0_db,frames,errors,undetected,fer,mean_iterations\n")
        rows = [(key[1:], entry) for key, entry in totals.items() if key[0] == code_name]
        for (kind, offset, ebn0), (errors, count, used, undetected) in sorted(
            rows, key=lambda item: (item[0][0], item[0][1] or 0, item[0][2])
        ):
            handle.write(f"{kind},{'' if offset is None else offset},{ebn0},{count},{errors},{undetected},"
                         f"{errors / count:.6f},{used / count:.3f}\n")


def release_lines(args, totals, offsets, points):
    """The release study on the main code, with its verdict against the target gap."""
    reference, results = crossings(totals, args.code, offsets)
    usable = {offset: value for offset, value in results.items() if value is not None}
    best = min(usable, key=usable.get) if usable else None
    lines = [
        f"Code {args.code}, BPSK over AWGN, {args.frames} frames a point, iteration limit {args.iterations}, "
        f"N_OP 16, input scale {args.scale:g} per LLR unit",
        "",
        "Frame error rate (mean iterations)",
        "",
    ]
    lines += curve_lines(totals, args.code, offsets, points)
    lines += ["", f"Eb/N0 at FER {TARGET_FER:g}, interpolated in log FER", ""]
    lines += gap_lines(reference, results)
    lines.append("")
    if reference is None:
        lines.append("The float decoder's crossing is not bracketed, so there is no gap. Widen --float-ebn0.")
    elif best is None:
        lines.append("No offset has its crossing bracketed, so there is no gap. Widen --ebn0.")
    else:
        gap = usable[best] - reference
        verdict = "meets" if gap <= args.target_gap else "misses"
        lines.append(
            f"Chosen offset {best}: gap {gap:.3f} dB, which {verdict} the {args.target_gap:g} dB target."
        )
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--code", default="n192_r12")
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--iterations", type=int, default=30)
    parser.add_argument("--offsets", default="0,1,2,3,4,5,6,8,12")
    parser.add_argument("--ebn0", default="1.5:3.0:0.25", help="start:stop:step or a list, in dB")
    parser.add_argument("--float-ebn0", default=None, help="points of the float decoder, default as --ebn0")
    parser.add_argument("--scale", type=float, default=channel.SCALE)
    parser.add_argument("--target-gap", type=float, default=0.25)
    parser.add_argument("--w3-code", default="w3_n192_r12", help="code of column weight 3 to report, none to skip")
    parser.add_argument("--w3-frames", type=int, default=None, help="frames a point on it, default as --frames")
    parser.add_argument("--w3-offsets", default="0,1,2,3")
    parser.add_argument("--w3-ebn0", default="1.25:3.0:0.25", help="points on it for both decoders")
    parser.add_argument("--parts", default=",".join(DEFAULT_PARTS),
                        help=f"parts to run, of {', '.join(PARTS)}, default {','.join(DEFAULT_PARTS)}")
    parser.add_argument("--tems-codes", default=",".join(TEMS_CODES), help="T-EMS codes to compare")
    parser.add_argument("--tems-frames", type=int, default=None, help="frames a point on them, default as --frames")
    parser.add_argument("--tems-offsets", default="1,2,3,4", help="offsets of T-EMS")
    parser.add_argument("--tems-reference-offsets", default=None, help="offsets of EMS where it is the reference, "
                        "default as --tems-offsets")
    parser.add_argument("--tems-ebn0", action="append", default=[], metavar="CODE=RANGE",
                        help="T-EMS points of one code, as start:stop:step or a list")
    parser.add_argument("--tems-reference-ebn0", action="append", default=[], metavar="CODE=RANGE",
                        help="points of the reference decoder on one T-EMS code")
    qam_study.add_arguments(parser)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--out", default=str(REPO / "build" / "model" / "accuracy"))
    args = parser.parse_args()
    parts = args.parts.split(",")
    if not set(parts) <= set(PARTS):
        parser.error(f"--parts takes {', '.join(PARTS)}")
    release = "release" in parts
    qam_settings = qam_study.Settings(args, parse_range) if "qam" in parts else None
    if qam_settings:
        qam_settings.check(parser)

    fixed_points = parse_range(args.ebn0)
    float_points = parse_range(args.float_ebn0) if args.float_ebn0 else fixed_points
    offsets = [int(value) for value in args.offsets.split(",")]
    all_points = sorted(set(fixed_points) | set(float_points))
    index = {ebn0: i for i, ebn0 in enumerate(all_points)}

    def chunks(frames):
        return [(c, min(CHUNK, frames - c * CHUNK)) for c in range(math.ceil(frames / CHUNK))]

    # T-EMS decodes are the slowest, so they are queued first
    jobs = []
    tems_parts = []
    if "tems" in parts:
        tems_frames = args.tems_frames or args.frames
        tems_offsets = [int(value) for value in args.tems_offsets.split(",")]
        reference_offsets = [int(value) for value in (args.tems_reference_offsets or args.tems_offsets).split(",")]
        overrides = dict(item.split("=", 1) for item in args.tems_ebn0)
        reference_overrides = dict(item.split("=", 1) for item in args.tems_reference_ebn0)
        for name in args.tems_codes.split(","):
            if name not in TEMS_CODES:
                parser.error(f"no T-EMS comparison for {name}, only {', '.join(TEMS_CODES)}")
            reference, default, reference_default = TEMS_CODES[name]
            points = parse_range(overrides.get(name, default))
            reference_points = parse_range(reference_overrides.get(name, reference_default))
            tems_parts.append((name, reference, sorted(set(points) | set(reference_points))))
            number = list(TEMS_CODES).index(name) + 1

            def queue(code_name, kind, ebn0, offset, scale):
                point = TEMS_POINT_BASE * number + round(ebn0 * 100)
                for chunk, count in chunks(tems_frames):
                    jobs.append((name, kind, code_name, ebn0, point, chunk, count, args.iterations, offset, scale))

            for ebn0 in points:
                for offset in tems_offsets:
                    queue(name, "fixed", ebn0, offset, args.scale)
            for ebn0 in reference_points:
                if reference is None:
                    queue(name, "float", ebn0, None, None)
                for offset in reference_offsets if reference else []:
                    queue(reference, "fixed", ebn0, offset, args.scale)

    if qam_settings:
        jobs += qam_study.jobs(qam_settings, chunks)

    for ebn0 in float_points if release else []:
        for chunk, count in chunks(args.frames):
            jobs.append(("release", "float", args.code, ebn0, index[ebn0], chunk, count, args.iterations, None, None))
    for offset in offsets if release else []:
        for ebn0 in fixed_points:
            for chunk, count in chunks(args.frames):
                jobs.append(("release", "fixed", args.code, ebn0, index[ebn0], chunk, count, args.iterations, offset,
                             args.scale))

    # the weight-3 code has its own points, so its frames are seeded apart from the main code's
    heavy = args.w3_code if args.w3_code.lower() != "none" and "w3" in parts else None
    heavy_frames = args.w3_frames or args.frames
    heavy_offsets = [int(value) for value in args.w3_offsets.split(",")]
    heavy_points = parse_range(args.w3_ebn0)
    if heavy:
        for i, ebn0 in enumerate(heavy_points):
            point = len(all_points) + i
            for chunk, count in chunks(heavy_frames):
                jobs.append(("w3", "float", heavy, ebn0, point, chunk, count, args.iterations, None, None))
                for offset in heavy_offsets:
                    jobs.append(("w3", "fixed", heavy, ebn0, point, chunk, count, args.iterations, offset, args.scale))

    started = time.time()
    totals = {}
    worker_time = {}
    with Pool(args.jobs) as pool:
        for done, (part, code_name, kind, offset, ebn0, errors, count, used, undetected, seconds) in enumerate(
            pool.imap_unordered(run, jobs)
        ):
            worker_time[part] = worker_time.get(part, 0.0) + seconds
            if (done + 1) % 20 == 0:
                print(f"{done + 1} of {len(jobs)} chunks, {time.time() - started:.0f} s", file=sys.stderr, flush=True)
            entry = totals.setdefault((code_name, kind, offset, ebn0), [0, 0, 0, 0])
            entry[0] += errors
            entry[1] += count
            entry[2] += used
            entry[3] += undetected
    elapsed = time.time() - started

    lines = []
    if release:
        lines += release_lines(args, totals, offsets, all_points)

    if heavy:
        heavy_reference, heavy_results = crossings(totals, heavy, heavy_offsets)
        lines += [
            "",
            f"Column weight 3: code {heavy}, {heavy_frames} frames a point, same channel, limit and scale",
            "",
        ]
        lines += curve_lines(totals, heavy, heavy_offsets, heavy_points)
        lines += ["", f"Eb/N0 at FER {TARGET_FER:g}, interpolated in log FER", ""]
        lines += gap_lines(heavy_reference, heavy_results)
        lines += ["", "No target is set for codes of column weight 3, so these gaps are reported only."]
        if heavy_reference is None or any(value is None for value in heavy_results.values()):
            lines.append("Some crossings are not bracketed. Widen --w3-ebn0.")

    for name, reference, points in tems_parts:
        lines += tems_lines(totals, name, reference, tems_offsets, reference_offsets, points, tems_frames,
                            args.iterations)

    if qam_settings:
        lines += qam_study.report(totals, qam_settings, crossing, table_lines, TARGET_FER, args.target_gap)

    if set(parts) - {"qam"}:
        undetected = {kind: sum(entry[3] for key, entry in totals.items() if key[1] == kind)
                      for kind in ("float", "fixed")}
        lines.append("")
        lines.append(
            f"Frame errors with a zero syndrome (a wrong codeword): float {undetected['float']}, "
            f"fixed {undetected['fixed']} over all codes and offsets."
        )
    lines.append(f"Run time {elapsed:.0f} s on {args.jobs} processes. make accuracy runs this study.")
    spent = ", ".join(f"{part} {seconds:.0f} s" for part, seconds in worker_time.items())
    lines.append(f"Worker time by part: {spent}")
    text = "\n".join(lines)

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.with_suffix(".txt").write_text(text + "\n")
    written = [out.with_suffix(".txt")]
    if release:
        write_csv(out.with_suffix(".csv"), totals, args.code)
        written.append(out.with_suffix(".csv"))
    if heavy:
        heavy_csv = out.with_name(f"{out.name}_{heavy}.csv")
        write_csv(heavy_csv, totals, heavy)
        written.append(heavy_csv)
    for name, reference, _ in tems_parts:
        for code_name in [name] + ([reference] if reference else []):
            path = out.with_name(f"{out.name}_{name}{'' if code_name == name else '_ems'}.csv")
            write_csv(path, totals, code_name)
            written.append(path)
    if qam_settings:
        path = out.with_name(f"{out.name}_qam_{qam_settings.code}.csv")
        qam_study.write_csv(path, totals, qam_settings)
        written.append(path)
    print(text)
    print("Written to " + ", ".join(str(path) for path in written))
    return 0


def _db(value):
    return "not bracketed" if value is None else f"{value:.3f} dB"


if __name__ == "__main__":
    sys.exit(main())
