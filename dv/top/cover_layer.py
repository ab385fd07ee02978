"""Cover points counted from events inside the decoder's frame side."""

import cocotb
from cocotb.triggers import RisingEdge, ValueChange

# point and the registered one-bit event behind it, below the decoder's kl_layer
LAYER_POINTS = {
    "w3_message_read_two_halves": ("u_front", "msg_read2_q"),
    "w3_decision_read_two_halves": ("u_back", "msg_read2_q"),
    "w3_wait_on_half_c": ("u_sched", "cover_wait_half_c"),
    "w3_syndrome_guard_hold": ("u_sched", "cover_syn_guard"),
}

# point and the registered two-bit event behind it, bit s high while decoder slot s decodes a
# T-EMS frame and the other slot an EMS frame
SLOT_POINTS = {
    "tems_slot0_beside_ems": ("u_sched", "cover_tems_beside_ems", 0),
    "tems_slot1_beside_ems": ("u_sched", "cover_tems_beside_ems", 1),
}


class LayerCoverWatch:
    """Counts a point at every rising edge of its event. A netlist has no such signals, so
    there the points are left at 0 and the merged report shows them as not hit."""

    def __init__(self, dut, cover, logger):
        self.cover = cover
        layer = getattr(getattr(dut, "u_decoder", None), "u_layer", None)
        if layer is None:
            logger.warning("no decoder frame side in the design, the weight-3 and T-EMS cover points are not counted")
            return
        for point, (unit, name) in LAYER_POINTS.items():
            signal = getattr(getattr(layer, unit), name)
            cocotb.start_soon(self.count(point, signal))

        # A missing slot event is logged and its points stay at 0, so the merged report fails on
        # them while every test still runs.
        for point, (unit, name, bit) in SLOT_POINTS.items():
            signal = getattr(getattr(layer, unit), name, None)
            if signal is None:
                logger.warning(f"{unit}.{name} is not in the decoder, cover point {point} is not counted")
                continue
            cocotb.start_soon(self.count_bit(point, signal, bit))

    async def count(self, point, signal):
        while True:
            await RisingEdge(signal)
            self.cover.hit(point)

    async def count_bit(self, point, signal, bit):
        previous = 0
        while True:
            await ValueChange(signal)
            value = signal.value
            now = int(value[bit]) if value.is_resolvable else 0
            if now and not previous:
                self.cover.hit(point)
            previous = now
