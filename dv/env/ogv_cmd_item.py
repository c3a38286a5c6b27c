"""Command sequence item: one command frame (list of 64-bit words)."""

from pyuvm import uvm_sequence_item


class OgvCmdItem(uvm_sequence_item):
    def __init__(self, name="cmd", frame=None, note=""):
        super().__init__(name)
        self.frame = list(frame or [])
        self.note = note

    def __str__(self):
        return f"frame[{', '.join(f'0x{w:016x}' for w in self.frame)}] {self.note}"
