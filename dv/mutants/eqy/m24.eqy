[gold]
plugin -i slang
read_slang -D SYNTHESIS --top mth_pair_quant gold/mth_pkg.sv gold/mth_pair_norm.sv gold/mth_pair_quant.sv
prep -flatten -top mth_pair_quant

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top mth_pair_quant gate/mth_pkg.sv gate/mth_pair_norm.sv gate/mth_pair_quant.sv
prep -flatten -top mth_pair_quant

[strategy sat]
use sat
depth 5
