# eqy configuration of the mutant m01 (filled in by run_eqy.sh): gold is the
# lane's addend path (ogv_fma_addend_eqv) with the original ogv_fma_align,
# gate the same path with the mutated copy. Matched: the path's ports and the
# registers outside the chain the equivalence rests on (each is then a cut
# point, proved equal on its own). Not matched: the valid bits and the
# per-stage 32-bit-format bits (the narrow path's check enables), the S1/S2
# shift, far and addend registers, the aligner's registers and the residue
# path's second-stage extension and far registers, so that the partition of
# the aligner's second-stage residue check holds the formatter, both
# pipeline registers and the aligner and assumes no invariant of the
# formatter's outputs. Each partition is proved by k-induction (sby, smtbmc
# with yices) from the gold design's unknown initial state.
[gold]
read_slang -G PREC=@PREC@ @FILES@ @GOLD@ --top ogv_fma_addend_eqv
prep -top ogv_fma_addend_eqv

[gate]
read_slang -G PREC=@PREC@ @FILES@ @GATE@ --top ogv_fma_addend_eqv
prep -top ogv_fma_addend_eqv

[match *]
nodefault
gold-match /[a-z0-9_]+_[io]/
gold-match clk
gold-match rst_ni
gold-match add_s4
gold-match sticky_s4
gold-match /u_res\.(pred_[a-z_0-9]+|prod_res_s5|add_res_s5|lza_err_q)/
gold-match /u_res\.u_chk_(fmt_a|fmt_b|fmt_c|align|mul|add|norm)\.err_o/

[strategy sby]
use sby
depth 5
engine smtbmc yices
