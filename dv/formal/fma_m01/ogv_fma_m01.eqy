# eqy configuration of the mutant m01 (filled in by run_eqy.sh): gold is
# ogv_fma_align_eqv (the aligner with its inputs constrained as the formatter
# drives them and its extension as the residue path reads it) around the
# original ogv_fma_align, gate the same wrapper around the mutated copy.
# Matched: the wrapper's ports only. The aligner's registers are not matched,
# and the output partitions are merged into one, so that no register output
# is a cut point: the equivalence of the extension rests on what the
# registers were loaded with (a shift below WF unless far), which a cut
# point would forget. The partition is proved unbounded with ABC's PDR
# (sby; the gold design's registers start undefined, the gate's arbitrary).
[gold]
read_slang -G PREC=@PREC@ @GOLD@ @WRAP@ --top ogv_fma_align_eqv
prep -top ogv_fma_align_eqv

[gate]
read_slang -G PREC=@PREC@ @GATE@ @WRAP@ --top ogv_fma_align_eqv
prep -top ogv_fma_align_eqv

[match *]
nodefault
gold-match /[a-z0-9_]+_[io]/
gold-match clk

[partition *]
merge /[a-z0-9_]+_o/

[strategy sby]
use sby
engine abc pdr
