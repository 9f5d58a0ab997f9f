[tasks]
prove
prove_p64
cover
cover_p128

[options]
prove: mode prove
prove: depth 4
prove_p64: mode prove
prove_p64: depth 4
cover: mode cover
cover: depth 45
cover_p128: mode cover
cover_p128: depth 50

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -G P=8 --top tme_rsfec_align_formal tme_gf_pkg.sv tme_rsfec_pkg.sv tme_rsfec_lock_if.sv tme_rsfec_word_if.sv tme_rsfec_align.sv tme_rsfec_align_formal.sv
prove_p64: read_slang -G P=64 --top tme_rsfec_align_formal tme_gf_pkg.sv tme_rsfec_pkg.sv tme_rsfec_lock_if.sv tme_rsfec_word_if.sv tme_rsfec_align.sv tme_rsfec_align_formal.sv
cover: read_slang -G P=8 -G CODEWORD_COVERS=0 --top tme_rsfec_align_formal tme_gf_pkg.sv tme_rsfec_pkg.sv tme_rsfec_lock_if.sv tme_rsfec_word_if.sv tme_rsfec_align.sv tme_rsfec_align_formal.sv
cover_p128: read_slang -G P=128 --top tme_rsfec_align_formal tme_gf_pkg.sv tme_rsfec_pkg.sv tme_rsfec_lock_if.sv tme_rsfec_word_if.sv tme_rsfec_align.sv tme_rsfec_align_formal.sv
prep -top tme_rsfec_align_formal
flatten

[files]
../../rtl/tme_gf_pkg.sv
../../rtl/tme_rsfec_pkg.sv
../../rtl/tme_rsfec_lock_if.sv
../../rtl/tme_rsfec_word_if.sv
../../rtl/tme_rsfec_align.sv
tme_rsfec_align_formal.sv
