# Checks of the mutation operators and of the line filter of the draw
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import draw  # noqa: E402
from operators import mutate  # noqa: E402

CASES = [
    ("assign load = in_ctl.valid && in_ctl.beat == '0;", "eq",
     "assign load = in_ctl.valid && in_ctl.beat != '0;"),
    ("count_q <= count_q < limit_q;", "lt", "count_q <= count_q <= limit_q;"),
    ("entry_q[a][seq_q[b]].err <= 1'b1;", "bit_const", "entry_q[a][seq_q[b]].err <= 1'b0;"),
    ("if (buf_release) busy_q[entry_q[x]] <= 1'b0;", "bit_const",
     "if (buf_release) busy_q[entry_q[x]] <= 1'b1;"),
    ("3'(RingBaseHi): base_q <= base_q & ~mask | data & mask;", "drop_not",
     "3'(RingBaseHi): base_q <= base_q & mask | data & mask;"),
    ("x_q <= y_q >= limit;", "gt", "x_q <= y_q > limit;"),
    ("a = b || c;", "and_or", "a = b && c;"),
    ("ptr_q <= ptr_q + 1'b1;", "plus_minus_one", "ptr_q <= ptr_q - 1'b1;"),
    ("out_q <= {out_q[MSG_LEN-1], out_q[MSG_LEN-1:1]};", "off_by_one",
     "out_q <= {out_q[MSG_LEN-2], out_q[MSG_LEN-1:1]};"),
    ("len_q <= (Bits + 1)'(count) + 4'd9;", "off_by_one", "len_q <= (Bits + 1)'(count) + 4'd10;"),
    ("mask_q <= 8'hFF;", "off_by_one", "mask_q <= 8'hFE;"),
    ("state_q <= '0;", "fill_const", "state_q <= '1;"),
    ("y = a | b;", "bit_and_or", "y = a & b;"),
    ("y = a ^ b;", "xor_or", "y = a | b;"),
    ("y = sel ? f(a, b) : c[1:0];  // pick", "ternary_swap", "y = sel ? c[1:0] : f(a, b);  // pick"),
]


@pytest.mark.parametrize("line, operator, expected", CASES)
def test_operator(line, operator, expected):
    assert mutate(line) == (operator, expected)


def test_no_operator():
    assert mutate("always_ff @(posedge clk) begin") is None
    assert mutate('$display("a == b");') is None


def test_filter(tmp_path):
    source = tmp_path / "kl_demo.sv"
    source.write_text(
        "module kl_demo (\n"
        "    input logic a,\n"
        "    output logic y\n"
        ");\n"
        "  logic b;\n"
        "  // a == b\n"
        "  assign y = a == b;\n"
        "`ifndef SYNTHESIS\n"
        "  assert property (@(posedge a) y == b);\n"
        "`endif\n"
        "endmodule\n"
    )
    assert [number for number, _ in draw.eligible_lines(source)] == [7]


def test_classes():
    assert draw.classify("if (take) begin") == "control"
    assert draw.classify("state_q <= IDLE;") == "control"
    assert draw.classify("sum_q <= a + b;") == "datapath"
    assert draw.classify("assign in_flight = op_valid_q && op_client_q == client;") == "control"
