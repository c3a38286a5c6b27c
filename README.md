# Ogive-VFU

Ogive-VFU is a multi-format vector floating-point unit IP for industrial edge
SoCs: FMA pipes over a 64-bit-per-lane datapath, 32 vector registers with
SECDED, FP64/FP32/FP16/BF16 with subnormals in hardware, beat-level chaining,
precise exceptions, residue-checked arithmetic and a safety manager. Commands
arrive on an AXI4-Stream subordinate, responses leave on an AXI4-Stream
manager, data moves through an AXI4 manager and registers sit behind an
AXI4-Lite subordinate on a separate register clock.

## Test command

    make lint test elab

## Known issues

None recorded yet.
