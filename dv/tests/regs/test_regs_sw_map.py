"""Software view against the registers chapter: the offsets and fields of
sw/ogv_regs.h are compared with the chapter's register map and field table
(doc/registers.rst), and the header's offsets are used on the design.

- Register map: every register of the chapter's map (base offset and, for an
  indexed register, the stride) has an ``OGV_REG_<NAME>`` macro with the same
  offset and stride, and every ``OGV_REG_`` macro of the header is in the
  chapter's map.
- Fields: every row of the chapter's field table whose meaning starts with a
  field name (``NAME:``, ``NAME (...)``, ``NAME enable`` or ``NAME`` alone)
  is looked up as ``OGV_<REG>_<NAME>`` or under the header's shorter prefix
  (SAF_INJECT ``OGV_INJ_``, IRQ_EN and IRQ_STATUS ``OGV_IRQ_``, LC_RESULT
  ``OGV_LC_RES_``); a macro
  found must give the chapter's bit position and width (a one-bit mask
  ``(1u << n)``, an extractor ``(((v) >> s) & m)`` or an inserter
  ``(((unsigned)(x) & m) << s)``). The named fields of the safety-manager
  and lane-compare registers (SAF_*, LC_*) must all have a macro; a named
  field of another register without one is listed, not failed.
- The driver (sw/ogv_driver.c with its headers) compiles without a warning
  (gcc, C99, -Wall -Wextra -pedantic -Werror, syntax only).
- On the design, through the header's offsets: ID and VERSION read the
  header's values, AXI_ATTR its reset value, CFG0 and CFG1 decoded with the
  header's field macros give the configuration (architecture chapter,
  configurations table), LC_STATUS, SAF_SYND and SAF_FIRST read 0 after
  reset, and every register of the chapter's map answers OKAY."""

import re
import shutil
import subprocess
from pathlib import Path

import cocotb

from regs_env import RegsEnv

REPO = Path(__file__).resolve().parents[3]
CHAPTER = REPO / "doc" / "registers.rst"
HEADER = REPO / "sw" / "ogv_regs.h"
DRIVER = REPO / "sw" / "ogv_driver.c"
# the header's prefixes of a register's field macros besides the register's
# name (shorter names the header uses)
FIELD_PREFIX = {"SAF_INJECT": ["INJ"], "IRQ_EN": ["IRQ"], "IRQ_STATUS": ["IRQ"],
                "LC_RESULT": ["LC_RES"]}
REQUIRED = ("SAF_", "LC_")  # named fields of these registers must have a macro


def chapter_map(text):
    """{name: (offset, stride or 0)} from the register map table."""
    sec = text.split("Register map\n------------", 1)[1].split("\nFields\n", 1)[0]
    out = {}
    row = re.compile(r"^(0x[0-9A-Fa-f]+)(?:\+(\d+)[a-z])?\s+([A-Z][A-Z0-9_]*)(?:\([a-z]\))?\s")
    for line in sec.splitlines():
        m = row.match(line)
        if m:
            out[m.group(3)] = (int(m.group(1), 16), int(m.group(2) or 0))
    return out


def chapter_fields(text):
    """[(register, lsb, width, field name)] of the field table rows that name
    their field."""
    sec = text.split("\nFields\n------", 1)[1].split("\nFault sources", 1)[0]
    row = re.compile(r"^([A-Z][A-Z0-9_]*)(?:\([a-z]\))?\s+\[(\d+)(?::(\d+))?\]\s+"
                     r"(?:RO, WC|RO|RW|W1C|W1S|WC)\s+([A-Z][A-Z0-9_]*)(?::|\s+\(|\s+enable|\s*$)")
    out = []
    for line in sec.splitlines():
        m = row.match(line)
        if m:
            hi = int(m.group(2))
            lo = int(m.group(3)) if m.group(3) is not None else hi
            out.append((m.group(1), lo, hi - lo + 1, m.group(4)))
    return out


def header_defines(text):
    """{macro name: (argument or None, body)} of the header's #defines."""
    out = {}
    for m in re.finditer(r"^#define\s+(OGV_\w+)(?:\((\w)\))?[ \t]+(.*?)\s*(?:/\*.*)?$",
                         text, re.M):
        out[m.group(1)] = (m.group(2), m.group(3).strip())
    return out


def header_offset(body):
    """(offset, stride) of an OGV_REG_ body, or None when not understood."""
    m = re.fullmatch(r"0x([0-9A-Fa-f]+)u", body)
    if m:
        return int(m.group(1), 16), 0
    m = re.fullmatch(r"\(0x([0-9A-Fa-f]+)u \+ (\d+)u \* \(unsigned\)\(\w\)\)", body)
    if m:
        return int(m.group(1), 16), int(m.group(2))
    return None


def header_field(body):
    """(lsb, width) of a field macro body (casts to unsigned and blanks
    ignored), or None when not understood."""
    b = body.replace("(unsigned)", "").replace(" ", "")
    m = re.fullmatch(r"\(1u<<(\d+)\)", b)
    if m:
        return int(m.group(1)), 1
    m = re.fullmatch(r"\(\(\(\w\)>>(\d+)\)&0x([0-9A-Fa-f]+)u\)", b)
    if m:
        return int(m.group(1)), int(m.group(2), 16).bit_length()
    m = re.fullmatch(r"\(\(\w\)&0x([0-9A-Fa-f]+)u\)", b)
    if m:
        return 0, int(m.group(1), 16).bit_length()
    m = re.fullmatch(r"\(\(\(\w\)&0x([0-9A-Fa-f]+)u\)<<(\d+)\)", b)
    if m:
        return int(m.group(2)), int(m.group(1), 16).bit_length()
    return None


def static_checks(log):
    """Chapter against header; returns (errors, the header's register offsets)."""
    errors = []
    text = CHAPTER.read_text(encoding="utf-8")
    regs = chapter_map(text)
    defs = header_defines(HEADER.read_text(encoding="utf-8"))
    if not regs:
        errors.append("no register map rows parsed from the registers chapter")
    hdr = {}
    for name, (_, body) in defs.items():
        if name.startswith("OGV_REG_"):
            off = header_offset(body)
            if off is None:
                errors.append(f"{name}: offset expression '{body}' not understood")
            else:
                hdr[name[len("OGV_REG_"):]] = off
    for name, (off, stride) in sorted(regs.items(), key=lambda kv: kv[1]):
        if name not in hdr:
            errors.append(f"{name} (0x{off:03x}) of the chapter has no OGV_REG_{name}")
        elif hdr[name] != (off, stride):
            errors.append(f"OGV_REG_{name}: offset 0x{hdr[name][0]:03x} stride {hdr[name][1]}, "
                          f"chapter 0x{off:03x} stride {stride}")
    for name in sorted(set(hdr) - set(regs)):
        errors.append(f"OGV_REG_{name} is not in the chapter's register map")
    fields = chapter_fields(text)
    if not fields:
        errors.append("no named fields parsed from the registers chapter")
    matched, unnamed = 0, []
    for reg, lsb, width, fname in fields:
        names = [f"OGV_{p}_{fname}" for p in [reg] + FIELD_PREFIX.get(reg, [])]
        macro = next((n for n in names if n in defs), names[0])
        if macro not in defs:
            if reg.startswith(REQUIRED):
                errors.append(f"{reg}.{fname} [{lsb + width - 1}:{lsb}]: no {macro}")
            else:
                unnamed.append(f"{reg}.{fname}")
            continue
        got = header_field(defs[macro][1])
        if got is None:
            errors.append(f"{macro}: field expression '{defs[macro][1]}' not understood")
        elif got != (lsb, width):
            errors.append(f"{macro}: bits [{got[0] + got[1] - 1}:{got[0]}], chapter "
                          f"{reg}.{fname} [{lsb + width - 1}:{lsb}]")
        else:
            matched += 1
    log.info("registers chapter: %d registers, %d named fields; header: %d register "
             "macros, %d field macros match; named fields without a macro (not "
             "required): %s", len(regs), len(fields), len(hdr), matched,
             ", ".join(unnamed) or "none")
    return errors, hdr, defs


def compile_driver():
    """gcc syntax check of the driver; returns an error text or None."""
    cc = shutil.which("gcc") or shutil.which("cc")
    if cc is None:
        return "cannot run: no C compiler (gcc or cc) on PATH"
    r = subprocess.run([cc, "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror",
                        "-fsyntax-only", "-I", str(REPO / "sw"), str(DRIVER)],
                       capture_output=True, text=True)
    if r.returncode != 0:
        return f"sw/ogv_driver.c does not compile cleanly: {(r.stderr or r.stdout)[:400]}"
    return None


def const(defs, name):
    return int(re.fullmatch(r"0x([0-9A-Fa-f]+)u", defs[name][1]).group(1), 16)


def field_of(defs, name, value):
    lsb, width = header_field(defs[name][1])
    return (value >> lsb) & ((1 << width) - 1)


@cocotb.test()
async def test_regs_sw_map(dut):
    log = dut._log
    errors, hdr, defs = static_checks(log)
    err = compile_driver()
    if err:
        errors.append(err)
    env = RegsEnv(dut)
    await env.start()
    c = env.cfg
    checks = {"ID": const(defs, "OGV_ID_VALUE"), "VERSION": const(defs, "OGV_VERSION_VALUE"),
              "AXI_ATTR": const(defs, "OGV_AXI_ATTR_RESET"), "LC_STATUS": 0,
              "SAF_SYND": 0, "SAF_FIRST": 0}
    for name, want in checks.items():
        if name not in hdr:
            errors.append(f"OGV_REG_{name} missing: cannot read {name}")
            continue
        got = await env.read(hdr[name][0])
        if got != want:
            errors.append(f"{name} at OGV_REG_{name} 0x{hdr[name][0]:03x} reads 0x{got:08x}, "
                          f"expected 0x{want:08x}")
    cfg0 = await env.read(hdr["CFG0"][0])
    cfg1 = await env.read(hdr["CFG1"][0])
    decoded = {"nlanes": field_of(defs, "OGV_CFG0_NLANES", cfg0),
               "nfma": field_of(defs, "OGV_CFG0_NFMA", cfg0),
               "vlen": 64 * field_of(defs, "OGV_CFG0_VLEN64", cfg0),
               "nmpu": field_of(defs, "OGV_CFG0_NMPU", cfg0),
               "cmdq": field_of(defs, "OGV_CFG1_CMDQ", cfg1),
               "cq": field_of(defs, "OGV_CFG1_CQ", cfg1),
               "nrd": field_of(defs, "OGV_CFG1_NRD", cfg1),
               "nwr": field_of(defs, "OGV_CFG1_NWR", cfg1)}
    bad = {k: (v, c[k]) for k, v in decoded.items() if v != c[k]}
    if bad:
        errors.append(f"CFG0/CFG1 decoded with the header's macros: (got, expected) {bad}")
    for name, (off, _) in sorted(hdr.items(), key=lambda kv: kv[1]):
        await env.read(off)  # asserts an OKAY response
    log.info("%d register offsets of the header read OKAY on the design (CONFIG %d)",
             len(hdr), env.config)
    for e in errors:
        log.error(e)
    assert not errors, f"{len(errors)} errors; first: {errors[0]}"
