[tasks]
prove
prove_p64
cover_p64

[options]
prove: mode prove
prove: depth 4
prove_p64: mode prove
prove_p64: depth 4
cover_p64: mode cover
cover_p64: depth 120

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -G P=8 --top tme_rsfec_buffer_formal tme_gf_pkg.sv tme_rsfec_pkg.sv tme_rsfec_cfg_if.sv tme_rsfec_word_if.sv tme_rsfec_result_if.sv tme_rsfec_lock_if.sv tme_rsfec_status_if.sv tme_ram_1r1w.sv tme_rsfec_correct.sv tme_rsfec_buffer_formal.sv
prove_p64: read_slang -G P=64 --top tme_rsfec_buffer_formal tme_gf_pkg.sv tme_rsfec_pkg.sv tme_rsfec_cfg_if.sv tme_rsfec_word_if.sv tme_rsfec_result_if.sv tme_rsfec_lock_if.sv tme_rsfec_status_if.sv tme_ram_1r1w.sv tme_rsfec_correct.sv tme_rsfec_buffer_formal.sv
cover_p64: read_slang -G P=64 --top tme_rsfec_buffer_formal tme_gf_pkg.sv tme_rsfec_pkg.sv tme_rsfec_cfg_if.sv tme_rsfec_word_if.sv tme_rsfec_result_if.sv tme_rsfec_lock_if.sv tme_rsfec_status_if.sv tme_ram_1r1w.sv tme_rsfec_correct.sv tme_rsfec_buffer_formal.sv
prep -top tme_rsfec_buffer_formal
flatten
cover_p64: chformal -assert -remove

[files]
../../rtl/tme_gf_pkg.sv
../../rtl/tme_rsfec_pkg.sv
../../rtl/tme_rsfec_cfg_if.sv
../../rtl/tme_rsfec_word_if.sv
../../rtl/tme_rsfec_result_if.sv
../../rtl/tme_rsfec_lock_if.sv
../../rtl/tme_rsfec_status_if.sv
../../rtl/tme_ram_1r1w.sv
../../rtl/tme_rsfec_correct.sv
tme_rsfec_buffer_formal.sv
