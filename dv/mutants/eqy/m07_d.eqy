[gold]
plugin -i slang
read_slang -D SYNTHESIS --top mth_regs -G VARIANT=mth_pkg::VARIANT_D gold/mth_pkg.sv gold/mth_regs_check.sv gold/mth_regs.sv
prep -flatten -top mth_regs

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top mth_regs -G VARIANT=mth_pkg::VARIANT_D gate/mth_pkg.sv gate/mth_regs_check.sv gate/mth_regs.sv
prep -flatten -top mth_regs

[strategy sat]
use sat
depth 5
