[tasks]
prove
cover
limit

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 48
limit: mode prove
limit: depth 2
timeout 2400

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
limit: smtbmc yices

[script]
~limit: read_slang -D FORMAL mth_pkg.sv mth_ram_sp.sv mth_macro_ram.sv fakeram7_256x32.sv mth_pair_norm.sv mth_pair_quant.sv mth_pair_rules.sv mth_pair_window.sv mth_pair_store.sv mth_pair_sum.sv mth_pair_d.sv mth_pair_s.sv mth_pair.sv mth_pair_stream_props.sv mth_pair_marks_props.sv mth_formal_start.sv mth_pair_marks_formal.sv --top mth_pair_marks_formal
limit: read_slang -D FORMAL mth_pkg.sv mth_ram_sp.sv mth_macro_ram.sv fakeram7_256x32.sv mth_pair_norm.sv mth_pair_quant.sv mth_pair_rules.sv mth_pair_window.sv mth_pair_store.sv mth_pair_sum.sv mth_pair_d.sv mth_pair_s.sv mth_pair.sv mth_pair_stream_props.sv mth_pair_marks_props.sv mth_formal_start.sv mth_pair_marks_formal.sv --top mth_pair_marks_formal -G LIMIT=1 -G MAX_BINS=1024
prep -top mth_pair_marks_formal
flatten
splitcells
opt_clean
limit: select -set keep n:*marks_limit
limit: chformal -assert -remove t:$check @keep %d
limit: chformal -cover -remove

[files]
rtl/mth_pkg.sv
rtl/mth_ram_sp.sv
dv/models/mth_macro_ram.sv
dv/models/fakeram7_256x32.sv
rtl/mth_pair_norm.sv
rtl/mth_pair_quant.sv
rtl/mth_pair_rules.sv
rtl/mth_pair_window.sv
rtl/mth_pair_store.sv
rtl/mth_pair_sum.sv
rtl/mth_pair_d.sv
rtl/mth_pair_s.sv
rtl/mth_pair.sv
formal/mth_pair_stream_props.sv
formal/mth_pair_marks_props.sv
formal/mth_formal_start.sv
formal/mth_pair_marks_formal.sv
