[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 100

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top tme_rsfec_offset_formal tme_gf_pkg.sv tme_rsfec_pkg.sv tme_rsfec_word_if.sv tme_rsfec_synd_if.sv tme_rsfec_key_if.sv tme_rsfec_result_if.sv tme_rsfec_syndrome.sv tme_rsfec_kes_solver.sv tme_rsfec_kes.sv tme_rsfec_inverse.sv tme_rsfec_chien_eval.sv tme_rsfec_chien_list.sv tme_rsfec_chien.sv tme_rsfec_offset_formal.sv
prep -top tme_rsfec_offset_formal
flatten
cover: chformal -assert -remove
opt_dff
splitcells t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce
splitnets
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean -purge

[files]
../../rtl/tme_gf_pkg.sv
../../rtl/tme_rsfec_pkg.sv
../../rtl/tme_rsfec_word_if.sv
../../rtl/tme_rsfec_synd_if.sv
../../rtl/tme_rsfec_key_if.sv
../../rtl/tme_rsfec_result_if.sv
../../rtl/tme_rsfec_syndrome.sv
../../rtl/tme_rsfec_kes_solver.sv
../../rtl/tme_rsfec_kes.sv
../../rtl/tme_rsfec_inverse.sv
../../rtl/tme_rsfec_chien_eval.sv
../../rtl/tme_rsfec_chien_list.sv
../../rtl/tme_rsfec_chien.sv
tme_rsfec_offset_formal.sv
