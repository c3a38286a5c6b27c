"""Instruction-accurate reference model of Ogive-VFU (programming model chapter)."""
