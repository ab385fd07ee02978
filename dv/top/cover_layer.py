"""Cover points of codes with column weight 3, counted from events inside the decoder's frame side."""

import cocotb
from cocotb.triggers import RisingEdge

# point and the registered one-bit event behind it, below the decoder's kl_layer
LAYER_POINTS = {
    "w3_message_read_two_halves": ("u_front", "msg_read2_q"),
    "w3_decision_read_two_halves": ("u_back", "msg_read2_q"),
    "w3_wait_on_half_c": ("u_sched", "cover_wait_half_c"),
    "w3_syndrome_guard_hold": ("u_sched", "cover_syn_guard"),
}


class LayerCoverWatch:
    """Counts a point at every rising edge of its event. A netlist has no such signals, so
    there the points are left at 0 and the merged report shows them as not hit."""

    def __init__(self, dut, cover, logger):
        self.cover = cover
        layer = getattr(getattr(dut, "u_decoder", None), "u_layer", None)
        if layer is None:
            logger.warning("no decoder frame side in the design, the weight-3 cover points are not counted")
            return
        for point, (unit, name) in LAYER_POINTS.items():
            signal = getattr(getattr(layer, unit), name)
            cocotb.start_soon(self.count(point, signal))

    async def count(self, point, signal):
        while True:
            await RisingEdge(signal)
            self.cover.hit(point)
