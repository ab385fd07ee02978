"""Symbol-cost decoding over 64-QAM, the qam part of accuracy.py."""

import numpy as np

from klmodel import channel, code, decoder, fft_spa, galois_ref, gf, qam

CODE = "n192_r12"
COSTS = "costs"
FLOAT = "float"
BITS = "bits"
FLOAT_COSTS = "float-costs"

# The qam points are seeded apart from every other part by this base plus the
# Eb/N0 in hundredths of a dB, so a point sees the same frames in every run and
# the three decoders share them.
POINT_BASE = 10000

DEFAULT_EBN0 = "6.25,6.5,6.75"
DEFAULT_FLOAT_EBN0 = "5.75,6.0,6.25"
DEFAULT_BITS_EBN0 = "6.5,6.75,7.0"
DEFAULT_OFFSETS = "1,2,3"
DEFAULT_BIT_OFFSETS = "1,2,3"


def add_arguments(parser):
    group = parser.add_argument_group("qam part", "symbol costs of 64-QAM against the float decoder and bit LLRs")
    group.add_argument("--qam-code", default=CODE)
    group.add_argument("--qam-frames", type=int, default=None, help="frames a point, default as --frames")
    group.add_argument("--qam-ebn0", default=DEFAULT_EBN0, help="points of the cost decoder")
    group.add_argument("--qam-float-ebn0", default=DEFAULT_FLOAT_EBN0, help="points of the float decoder")
    group.add_argument("--qam-bits-ebn0", default=DEFAULT_BITS_EBN0, help="points of the bit-LLR decoder")
    group.add_argument("--qam-scales", default=f"{qam.COST_SCALE:g}", help="cost steps per natural-log unit")
    group.add_argument("--qam-rounding", default=qam.COST_ROUNDING, help=f"of {', '.join(qam.ROUNDINGS)}")
    group.add_argument("--qam-offsets", default=DEFAULT_OFFSETS, help="offsets of the cost decoder")
    group.add_argument("--qam-bit-offsets", default=DEFAULT_BIT_OFFSETS, help="offsets of the bit-LLR decoder")
    group.add_argument("--qam-bit-scale", type=float, default=channel.SCALE, help="bit LLR steps per unit")
    group.add_argument("--qam-float-costs", action="store_true",
                       help="also feed the float decoder the quantized costs, at its points")


def _numbers(text, kind):
    return [kind(value) for value in text.split(",") if value]


class Settings:
    def __init__(self, args, parse_range):
        self.code = args.qam_code
        self.frames = args.qam_frames or args.frames
        self.iterations = args.iterations
        self.ebn0 = parse_range(args.qam_ebn0)
        self.float_ebn0 = parse_range(args.qam_float_ebn0)
        self.bits_ebn0 = parse_range(args.qam_bits_ebn0)
        self.quantizers = [(scale, rounding) for rounding in args.qam_rounding.split(",")
                           for scale in _numbers(args.qam_scales, float)]
        self.offsets = _numbers(args.qam_offsets, int)
        self.bit_offsets = _numbers(args.qam_bit_offsets, int)
        self.bit_scale = args.qam_bit_scale
        self.float_costs = args.qam_float_costs

    def check(self, parser):
        for _, rounding in self.quantizers:
            if rounding not in qam.ROUNDINGS:
                parser.error(f"--qam-rounding takes {', '.join(qam.ROUNDINGS)}")
        if any(scale <= 0 for scale, _ in self.quantizers):
            parser.error("--qam-scales must be positive")

    def columns(self):
        """(label, kind, offset) of every decoder in the tables, the float one first."""
        columns = [("float", (FLOAT,), None)] if self.float_ebn0 else []
        if self.float_costs and self.float_ebn0:
            columns += [(f"float costs {scale:g} {rounding}", (FLOAT_COSTS, scale, rounding), None)
                        for scale, rounding in self.quantizers]
        for scale, rounding in self.quantizers if self.ebn0 else []:
            columns += [(f"costs {scale:g} {rounding} o{offset}", (COSTS, scale, rounding), offset)
                        for offset in self.offsets]
        if self.bits_ebn0:
            columns += [(f"bits o{offset}", (BITS, self.bit_scale), offset) for offset in self.bit_offsets]
        return columns


def jobs(settings, chunks):
    queued = []

    def queue(kind, ebn0, offset):
        point = POINT_BASE + round(ebn0 * 100)
        for chunk, count in chunks(settings.frames):
            queued.append(("qam", kind, settings.code, ebn0, point, chunk, count, settings.iterations, offset, None))

    for ebn0 in settings.ebn0:
        for scale, rounding in settings.quantizers:
            for offset in settings.offsets:
                queue((COSTS, scale, rounding), ebn0, offset)
    for ebn0 in settings.bits_ebn0:
        for offset in settings.bit_offsets:
            queue((BITS, settings.bit_scale), ebn0, offset)
    for ebn0 in settings.float_ebn0:
        queue((FLOAT,), ebn0, None)
        for scale, rounding in settings.quantizers if settings.float_costs else []:
            queue((FLOAT_COSTS, scale, rounding), ebn0, None)
    return queued


def frames_of(code_name, ebn0, point, chunk, count, seed):
    """Codewords and their received points, each VN sent once as one 64-QAM point.

    Label bit i of a VN is its symbol's bit i, which is what rate matching gives
    a frame sent whole from k0 = 0. Punctured and shortened VNs are not sent.
    """
    this = code.load(code_name)
    rng = np.random.default_rng([seed, point, chunk])
    words = galois_ref.random_codewords(this, count, rng)
    es_n0 = qam.es_n0_from_ebn0(ebn0, channel.rate(this))
    received = qam.awgn(qam.modulate(words), es_n0, rng)
    unsent = this.punctured_mask() | this.shortened_mask()
    return this, words, received, es_n0, unsent


def run(job, seed):
    part, kind, code_name, ebn0, point, chunk, count, iterations, offset, _ = job
    this, words, received, es_n0, unsent = frames_of(code_name, ebn0, point, chunk, count, seed)

    if kind[0] == FLOAT:
        likelihoods = qam.symbol_likelihoods(received, es_n0)
        likelihoods[:, unsent] = 1.0 / gf.SIZE
        decided, used, weight = fft_spa.decode_likelihoods(this, likelihoods, iterations)
    elif kind[0] == FLOAT_COSTS:
        # the quantized costs read back as likelihoods, which shows what the quantizer alone loses
        _, scale, rounding = kind
        costs = qam.symbol_costs(received, es_n0, scale, rounding)
        likelihoods = np.exp(-costs.astype(np.float64) / scale)
        likelihoods[:, unsent] = 1.0
        decided, used, weight = fft_spa.decode_likelihoods(this, likelihoods, iterations)
    elif kind[0] == COSTS:
        _, scale, rounding = kind
        costs = qam.symbol_costs(received, es_n0, scale, rounding)
        costs[:, unsent] = 0
        decided, used, weight = decoder.decode_costs(this, costs, iterations, offset)
    else:
        llr = qam.bit_llrs(received, es_n0, kind[1])
        llr[:, unsent] = 0
        decided, used, weight = decoder.decode(this, llr, iterations, offset)

    info = this.info_index()
    wrong = np.any(decided[:, info] != words[:, info], axis=1)
    undetected = int(np.count_nonzero(wrong & (weight == 0)))
    return part, code_name, kind, offset, ebn0, int(np.count_nonzero(wrong)), count, int(used.sum()), undetected


def _curve(totals, settings, kind, offset):
    return [(ebn0, errors / frames, frames) for (name, k, o, ebn0), (errors, frames, _, _) in totals.items()
            if (name, k, o) == (settings.code, kind, offset)]


def _db(value):
    return "not bracketed" if value is None else f"{value:.3f} dB"


def report(totals, settings, crossing, table_lines, target_fer, target_gap):
    columns = settings.columns()
    points = sorted(set(settings.ebn0) | set(settings.float_ebn0) | set(settings.bits_ebn0))
    lines = [
        "",
        f"64-QAM with Gray labels over AWGN: code {settings.code}, {settings.frames} frames a point, "
        f"iteration limit {settings.iterations}, bit LLRs at {settings.bit_scale:g} steps per unit",
        "",
        "Frame error rate (mean iterations)",
        "",
    ]
    table = [(label, settings.code, kind, offset) for label, kind, offset in columns]
    lines += table_lines(totals, table, points)
    lines += ["", f"Eb/N0 at FER {target_fer:g}, interpolated in log FER", ""]

    found = {(kind, offset): crossing(_curve(totals, settings, kind, offset)) for _, kind, offset in columns}
    reference = found.get(((FLOAT,), None))
    for label, kind, offset in columns:
        value = found[(kind, offset)]
        gap = "" if value is None or reference is None or kind[0] == FLOAT else f", {value - reference:+.3f} dB"
        lines.append(f"  {label:<24} {_db(value)}{gap}")

    def best(name):
        usable = [(value, key) for key, value in found.items() if key[0][0] == name and value is not None]
        return min(usable) if usable else (None, (None, None))

    costs, (cost_kind, cost_offset) = best(COSTS)
    bits, (_, bit_offset) = best(BITS)
    lines.append("")
    if reference is None and settings.float_ebn0:
        lines.append("The float decoder's crossing is not bracketed. Widen --qam-float-ebn0.")
    if costs is None and settings.ebn0:
        lines.append("No cost decoder has its crossing bracketed. Widen --qam-ebn0.")
    if bits is None and settings.bits_ebn0:
        lines.append("No bit-LLR decoder has its crossing bracketed. Widen --qam-bits-ebn0.")
    if costs is not None:
        _, scale, rounding = cost_kind
        chosen = f"Costs at scale {scale:g}, rounding {rounding}, offset {cost_offset}"
        if reference is not None:
            gap = costs - reference
            verdict = "meets" if gap <= target_gap else "misses"
            lines.append(f"{chosen}: {gap:.3f} dB from the float decoder, which {verdict} the {target_gap:g} dB "
                         "target.")
        if bits is not None:
            margin = bits - costs
            side, verdict = ("below", "meets") if margin >= 0 else ("above", "misses")
            lines.append(f"{chosen}: {abs(margin):.3f} dB {side} bit LLRs at offset {bit_offset}, which {verdict} "
                         "the target of no more Eb/N0 than bit LLRs.")
    undetected = {name: 0 for name in (FLOAT, FLOAT_COSTS, COSTS, BITS)}
    kinds = {kind for _, kind, _ in columns}
    for (name, kind, _, _), entry in totals.items():
        if name == settings.code and kind in kinds:
            undetected[kind[0]] += entry[3]
    lines.append(f"Frame errors with a zero syndrome (a wrong codeword): float {undetected[FLOAT]}, "
                 f"costs {undetected[COSTS]}, bits {undetected[BITS]}"
                 + (f", float from costs {undetected[FLOAT_COSTS]}." if settings.float_costs else "."))
    return lines


def write_csv(path, totals, settings):
    kinds = {kind for _, kind, _ in settings.columns()}
    rows = [((kind, offset, ebn0), entry) for (name, kind, offset, ebn0), entry in totals.items()
            if name == settings.code and kind in kinds]
    rows.sort(key=lambda item: (item[0][0][0], item[0][0][1:], item[0][1] or 0, item[0][2]))
    with open(path, "w") as handle:
        handle.write("decoder,scale,rounding,offset,ebn0_db,frames,errors,undetected,fer,mean_iterations\n")
        for (kind, offset, ebn0), (errors, frames, used, undetected) in rows:
            scale = "" if kind[0] == FLOAT else f"{kind[1]:g}"
            rounding = kind[2] if kind[0] in (COSTS, FLOAT_COSTS) else ""
            handle.write(f"{kind[0]},{scale},{rounding},{'' if offset is None else offset},{ebn0},{frames},"
                         f"{errors},{undetected},{errors / frames:.6f},{used / frames:.3f}\n")

