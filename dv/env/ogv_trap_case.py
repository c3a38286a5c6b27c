"""One case of the top-level element-trap tests of a pipe class (DIV,
MISC): operand vectors with the trapping element at a chosen position, and
the command sequence that runs the operation once with the trap disabled and
once with it enabled, then younger commands that complete FLUSHED, the
flags, CLRTRAP and the flags of the committed work."""

from env.ogv_stim import pack
from model import encode as E


def place_operands(test, rng, n, addr, vlmax, width, fill, ea, eb, pos):
    """Writes operand vectors a (at addr) and b (at addr + 0x100) of vlmax
    elements of width bits, every element fill but element k, which is ea and
    eb. k is 0 for pos "first", vlmax - 1 for "last", else drawn from rng. An
    odd case n also places the pair at k + 3 (a second trapping element above
    k) where it fits. Returns k."""
    k = {"first": 0, "last": vlmax - 1}.get(pos, rng.randrange(vlmax))
    a = [fill] * vlmax
    b = [fill] * vlmax
    a[k], b[k] = ea, eb
    if n % 2 and k + 3 < vlmax:  # a second trapping element above k
        a[k + 3], b[k + 3] = ea, eb
    test.set_memory(addr, pack(a, width))
    test.set_memory(addr + 0x100, pack(b, width))
    return k


def trap_frames(op, enables, n, younger, tail):
    """Frames of case n: op() with the trap disabled (the same results and
    flags), op(htag=0x100 + n) with the trap enables, the younger commands
    (FLUSHED), GETFLAGS, CLRTRAP (htag 0x200 + n), GETFLAGS of the committed
    work (htag 0x300 + n), traps disabled again, then the tail commands."""
    return ([E.clrflags(), E.settrap(0),
             op(),                                     # same flags, trap disabled
             E.settrap(enables),
             op(htag=0x100 + n)]                       # traps at element k
            + list(younger)
            + [E.getflags(),
               E.clrtrap(htag=0x200 + n),
               E.getflags(htag=0x300 + n),             # committed work only
               E.settrap(0)]
            + list(tail))
