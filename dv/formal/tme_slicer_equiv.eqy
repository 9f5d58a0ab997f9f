[gold]
read_slang --keep-hierarchy -G P=4 --top tme_slicer_flat {gold}/tme_pkg.sv {gold}/tme_cfg_if.sv {gold}/tme_decision_if.sv {gold}/tme_level_if.sv {gold}/tme_error_if.sv {gold}/tme_thr_if.sv {gold}/tme_train_if.sv {gold}/tme_mon_if.sv {gold}/tme_hist_if.sv {gold}/tme_slicer_sum_tree.sv {gold}/tme_slicer_histogram.sv {gold}/tme_slicer_search.sv {gold}/tme_slicer_centre.sv {gold}/tme_slicer_atc.sv {gold}/tme_slicer_prbs_first.sv {gold}/tme_slicer_train.sv {gold}/tme_slicer_pseudo.sv {gold}/tme_slicer_start.sv {gold}/tme_slicer.sv {wrapper}
hierarchy -top tme_slicer_flat
blackbox tme_slicer_atc* tme_slicer_train* tme_slicer_start*
hierarchy -top tme_slicer_flat
prep -top tme_slicer_flat
flatten

[gate]
read_slang --keep-hierarchy -G P=4 --top tme_slicer_flat {gate}/tme_pkg.sv {gate}/tme_cfg_if.sv {gate}/tme_decision_if.sv {gate}/tme_level_if.sv {gate}/tme_error_if.sv {gate}/tme_thr_if.sv {gate}/tme_train_if.sv {gate}/tme_mon_if.sv {gate}/tme_hist_if.sv {gate}/tme_slicer_sum_tree.sv {gate}/tme_slicer_histogram.sv {gate}/tme_slicer_search.sv {gate}/tme_slicer_centre.sv {gate}/tme_slicer_atc.sv {gate}/tme_slicer_prbs_first.sv {gate}/tme_slicer_train.sv {gate}/tme_slicer_pseudo.sv {gate}/tme_slicer_start.sv {gate}/tme_slicer.sv {wrapper}
hierarchy -top tme_slicer_flat
blackbox tme_slicer_atc* tme_slicer_train* tme_slicer_start*
hierarchy -top tme_slicer_flat
prep -top tme_slicer_flat
flatten

[strategy sat]
use sat
depth 5
