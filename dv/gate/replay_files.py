"""Files of a recorded decode and of its replay, shared by the recorder and the check."""

import json
from pathlib import Path

# Every input port of the top but clk, first field in the top bits of a trace line. The replay
# testbench assigns its inputs from a line in exactly this order.
INPUTS = (
    ("rst_n", 1),
    ("s_axil_awaddr", 12),
    ("s_axil_awprot", 3),
    ("s_axil_awvalid", 1),
    ("s_axil_wdata", 32),
    ("s_axil_wstrb", 4),
    ("s_axil_wvalid", 1),
    ("s_axil_bready", 1),
    ("s_axil_araddr", 12),
    ("s_axil_arprot", 3),
    ("s_axil_arvalid", 1),
    ("s_axil_rready", 1),
    ("m_axi_awready", 1),
    ("m_axi_wready", 1),
    ("m_axi_bid", 4),
    ("m_axi_bresp", 2),
    ("m_axi_bvalid", 1),
    ("m_axi_arready", 1),
    ("m_axi_rid", 4),
    ("m_axi_rdata", 128),
    ("m_axi_rresp", 2),
    ("m_axi_rlast", 1),
    ("m_axi_rvalid", 1),
)
INPUT_BITS = sum(width for _, width in INPUTS)
LINE_DIGITS = (INPUT_BITS + 3) // 4

# Lines that the trace memory of the replay testbench holds (MaxCycles there)
MAX_CYCLES = 1 << 18

TRACE = "inputs.hex"
CYCLES = "cycles.txt"
EXPECTED = "expected.json"
WRITES = "writes.txt"


def trace_line(bit_strings):
    """One hex line from the bit strings of INPUTS (MSB first, 0 1 x z); a nibble with any
    unknown bit is written as x."""
    bits = "".join(bit_strings)
    bits = "0" * (4 * LINE_DIGITS - len(bits)) + bits
    digits = []
    for start in range(0, len(bits), 4):
        nibble = bits[start : start + 4]
        digits.append(format(int(nibble, 2), "x") if set(nibble) <= {"0", "1"} else "x")
    return "".join(digits)


def write_record(folder, lines, expected):
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / TRACE).write_text("".join(line + "\n" for line in lines))
    (folder / EXPECTED).write_text(json.dumps(expected, indent=1) + "\n")
    (folder / CYCLES).write_text(f"{len(lines)}\n")
