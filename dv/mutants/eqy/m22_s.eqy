[gold]
plugin -i slang
read_slang -D SYNTHESIS --top mth_regs -G VARIANT=mth_pkg::VARIANT_S gold/mth_pkg.sv gold/mth_regs_check.sv gold/mth_regs.sv
prep -flatten -top mth_regs

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top mth_regs -G VARIANT=mth_pkg::VARIANT_S gate/mth_pkg.sv gate/mth_regs_check.sv gate/mth_regs.sv
prep -flatten -top mth_regs

# the check pipeline differs inside, so it is proved by induction as one partition
[match *]
gold-nomatch u_check.*
gate-nomatch u_check.*

[strategy sat]
use sat
depth 5
