[tasks]
frame kind
cover

[options]
kind: mode prove
kind: depth 20
cover: mode cover
cover: depth 60
timeout 2400

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL mth_pkg.sv mth_ram_sp.sv mth_macro_ram.sv fakeram7_2048x39.sv mth_pair_norm.sv mth_pair_quant.sv mth_pair_rules.sv mth_pair_window.sv mth_pair_store.sv mth_pair_sum.sv mth_pair_d.sv mth_pair.sv mth_pair_stream_props.sv mth_pair_frame_props.sv mth_formal_start.sv mth_pair_frame_formal.sv --top mth_pair_frame_formal
prep -top mth_pair_frame_formal
flatten

[files]
rtl/mth_pkg.sv
rtl/mth_ram_sp.sv
dv/models/mth_macro_ram.sv
dv/models/fakeram7_2048x39.sv
rtl/mth_pair_norm.sv
rtl/mth_pair_quant.sv
rtl/mth_pair_rules.sv
rtl/mth_pair_window.sv
rtl/mth_pair_store.sv
rtl/mth_pair_sum.sv
rtl/mth_pair_d.sv
rtl/mth_pair.sv
formal/mth_pair_stream_props.sv
formal/mth_pair_frame_props.sv
formal/mth_formal_start.sv
formal/mth_pair_frame_formal.sv
