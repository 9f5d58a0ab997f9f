[gold]
read_slang --keep-hierarchy -G WORD_POINT=0 --top tme_slicer_start {gold}/tme_pkg.sv {gold}/tme_slicer_start.sv
hierarchy -top tme_slicer_start
prep -top tme_slicer_start
flatten

[gate]
read_slang --keep-hierarchy -G WORD_POINT=0 --top tme_slicer_start {gate}/tme_pkg.sv {gate}/tme_slicer_start.sv
hierarchy -top tme_slicer_start
prep -top tme_slicer_start
flatten

# The DFE form never reads the match flag, so it is proved at the outputs only.
[match *]
gold-nomatch match
gate-nomatch match

[strategy sat]
use sat
depth 5
