[gold]
read_slang --keep-hierarchy -G P=8 --top tme_adapt_precond {gold}/tme_pkg.sv {gold}/tme_adapt_precond_divide.sv {gold}/tme_adapt_precond_solve.sv {gold}/tme_adapt_precond.sv
hierarchy -top tme_adapt_precond
prep -top tme_adapt_precond
flatten

[gate]
read_slang --keep-hierarchy -G P=8 --top tme_adapt_precond {gate}/tme_pkg.sv {gate}/tme_adapt_precond_divide.sv {gate}/tme_adapt_precond_solve.sv {gate}/tme_adapt_precond.sv
hierarchy -top tme_adapt_precond
prep -top tme_adapt_precond
flatten

[strategy sat]
use sat
depth 5
