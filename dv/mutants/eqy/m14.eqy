# the submodules are the same on both sides and are kept as black boxes
[gold]
plugin -i slang
read_slang -D SYNTHESIS --blackboxed-module mth_cordic_stage --blackboxed-module mth_pair_norm --top mth_phase_vector gold/mth_pkg.sv gold/mth_cordic_pkg.sv gold/mth_cordic_stage.sv gold/mth_pair_norm.sv gold/mth_phase_vector.sv
prep -flatten -top mth_phase_vector

[gate]
plugin -i slang
read_slang -D SYNTHESIS --blackboxed-module mth_cordic_stage --blackboxed-module mth_pair_norm --top mth_phase_vector gate/mth_pkg.sv gate/mth_cordic_pkg.sv gate/mth_cordic_stage.sv gate/mth_pair_norm.sv gate/mth_phase_vector.sv
prep -flatten -top mth_phase_vector

[strategy sat]
use sat
depth 5
