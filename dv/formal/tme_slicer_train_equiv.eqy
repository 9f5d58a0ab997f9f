[gold]
read_slang --keep-hierarchy -G P=4 --top tme_slicer_train_env {gold}/tme_pkg.sv {gold}/tme_train_if.sv {gold}/tme_slicer_prbs_first.sv {gold}/tme_slicer_sum_tree.sv {gold}/tme_slicer_train.sv {wrapper}
hierarchy -top tme_slicer_train_env
blackbox tme_slicer_prbs_first* tme_slicer_sum_tree*
hierarchy -top tme_slicer_train_env
prep -top tme_slicer_train_env
flatten

[gate]
read_slang --keep-hierarchy -G P=4 --top tme_slicer_train_env {gate}/tme_pkg.sv {gate}/tme_train_if.sv {gate}/tme_slicer_prbs_first.sv {gate}/tme_slicer_sum_tree.sv {gate}/tme_slicer_train.sv {wrapper}
hierarchy -top tme_slicer_train_env
blackbox tme_slicer_prbs_first* tme_slicer_sum_tree*
hierarchy -top tme_slicer_train_env
prep -top tme_slicer_train_env
flatten

# The restart of the word port and the DD_NOW copy stay inside their
# partitions, so that the induction sees the reset of the port.
[match *]
gold-nomatch *dd_now_q*
gate-nomatch *dd_now_q*
gold-nomatch restart
gate-nomatch restart
gold-nomatch u_train.restart
gate-nomatch u_train.restart

# The next-state form of the PRBS settings is too wide for the induction, and
# the SMT engine proves it instead.
[strategy sat]
use sat
depth 5
timeout 120

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
