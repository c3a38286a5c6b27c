"""Sequence that sends a list of command frames in order."""

from pyuvm import uvm_sequence

from .ogv_cmd_item import OgvCmdItem


class OgvFrameSeq(uvm_sequence):
    def __init__(self, name="frames", frames=()):
        super().__init__(name)
        self.frames = list(frames)

    async def body(self):
        for f in self.frames:
            item = OgvCmdItem("cmd", f)
            await self.start_item(item)
            await self.finish_item(item)
