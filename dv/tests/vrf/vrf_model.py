"""Reference model of the register contents and of stored ECC errors.

Written from the unit chapter: a write replaces the lane words whose lane
enable is set; a read returns the contents before the writes of its own cycle.
An injected flip mask stays with a stored lane word until the word is written
again. The SECDED outcome depends only on the number of flipped bits of the
72-bit word: one is corrected (CE), two are detected (UE).

The save mark of each lane word (the bank write interface's old_rep) is kept
here as a bit per lane and slot; the harness sets it from the reads that
report a lane word uncorrectable, every write of the lane word clears it and
a restore write puts back the marks of the save: rst_mark on the lanes
rst_mark_we, the other lanes keep theirs (as if not written).
"""

from model import secded


class VrfModel:
    """Register beats (slots) as lists of 64-bit lane words."""

    def __init__(self, geo):
        self.geo = geo
        self.reset()

    def reset(self):
        """State after the clear that follows reset: all zero, no errors."""
        self.mem = [[0] * self.geo.nlanes for _ in range(self.geo.nslot)]
        self.err = {}  # (slot, lane) -> flip mask of the stored word
        self.mark = [0] * self.geo.nslot  # per slot: lanes reported uncorrectable

    def read(self, slot):
        """Lane words and per-lane error class: None, 'ce' or 'ue'."""
        words = list(self.mem[slot])
        status = []
        for lane in range(self.geo.nlanes):
            flip = self.err.get((slot, lane), 0)
            nbits = bin(flip).count("1")
            if nbits == 0:
                status.append(None)
            elif nbits == 1:
                status.append("ce")
            elif nbits == 2:
                status.append("ue")
            else:
                raise ValueError("only single and double errors are modelled")
        return words, status

    def raw(self, slot):
        """Stored 72-bit lane words: the encoded data with its flip mask."""
        return [secded.encode(self.mem[slot][lane]) ^ self.err.get((slot, lane), 0)
                for lane in range(self.geo.nlanes)]

    def write_raw(self, slot, words, flips, mark_we, mark):
        """A restore: every lane word with the given data and flip mask; the
        marks of the lanes mark_we become mark, the others stay."""
        old = self.mark[slot]
        self.write(slot, words, (1 << self.geo.nlanes) - 1)
        for lane, flip in enumerate(flips):
            if flip:
                self.err[(slot, lane)] = flip
        self.mark[slot] = (old & ~mark_we) | (mark & mark_we)

    def write(self, slot, words, lane_we, flip_lane=None, flip=0):
        """Write the enabled lanes; flip_lane receives the injected mask."""
        self.mark[slot] &= ~lane_we
        for lane in range(self.geo.nlanes):
            if (lane_we >> lane) & 1:
                self.mem[slot][lane] = words[lane]
                if lane == flip_lane and flip:
                    self.err[(slot, lane)] = flip
                else:
                    self.err.pop((slot, lane), None)
