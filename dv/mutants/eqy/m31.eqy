# the submodules are the same on both sides and are kept as black boxes
[gold]
plugin -i slang
read_slang -D SYNTHESIS --blackboxed-module mth_carrier_cordic --blackboxed-module mth_carrier_fit --top mth_carrier gold/mth_pkg.sv gold/mth_cordic_pkg.sv gold/mth_cordic_stage.sv gold/mth_carrier_cordic.sv gold/mth_carrier_fit.sv gold/mth_carrier.sv
prep -flatten -top mth_carrier

[gate]
plugin -i slang
read_slang -D SYNTHESIS --blackboxed-module mth_carrier_cordic --blackboxed-module mth_carrier_fit --top mth_carrier gate/mth_pkg.sv gate/mth_cordic_pkg.sv gate/mth_cordic_stage.sv gate/mth_carrier_cordic.sv gate/mth_carrier_fit.sv gate/mth_carrier.sv
prep -flatten -top mth_carrier

[strategy sat]
use sat
depth 5
