"""Geometry of the VRF test wrapper for one shipped configuration.

The figures are the configuration table of the specification (edge-inference
and safety-monitor); the wrapper's CONFIG parameter selects one of them.
"""

import os


class VrfGeometry:
    """Widths and counts of the VRF and writeback network under test."""

    SLOT_W = 7  # register beat index width (32 registers x up to 4 beats)
    TAG_W = 5  # completion-queue tag: wrap bit and 4 index bits
    MAX_CQ = 16  # save bits of the history buffer: one per tag index
    LANE_W = 64
    WORD_W = 72  # stored lane word: 64 data + 8 check bits
    NREAD_FMA = 3
    NSH = 4  # shared read clients: 0 store data, 1 load merge, 2 divide unit, 3 misc
    NBANK = 2
    # fault_info_t = {src[2:0], pipe[1:0], lane[2:0], block[3:0], sub}
    FAULT_W = 13
    FAULT_SRC_LSB = 10
    FAULT_LANE_LSB = 5
    FSRC_ECC_CE = 1
    FSRC_ECC_UE = 2

    def __init__(self, config):
        self.config = config
        if config == 0:  # edge-inference
            self.nlanes, self.nfma, self.vlen, self.cq_depth = 4, 2, 512, 16
        elif config == 1:  # safety-monitor
            self.nlanes, self.nfma, self.vlen, self.cq_depth = 1, 1, 128, 4
        else:
            raise ValueError(f"unknown configuration {config}")
        self.bpr = self.vlen // (self.LANE_W * self.nlanes)
        self.nslot = 32 * self.bpr
        self.depth = self.nslot // self.NBANK
        self.beat_w = self.LANE_W * self.nlanes
        self.nfp = self.nfma * self.NREAD_FMA

    @classmethod
    def from_env(cls):
        return cls(int(os.environ.get("OGV_CONFIG", "0")))

    @staticmethod
    def bank(slot):
        return slot & 1
