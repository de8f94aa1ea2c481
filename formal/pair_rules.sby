[tasks]
prove
cover
s_prove prove variant_s
s_cover cover variant_s

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 2400

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
~variant_s: read_slang -D FORMAL mth_pkg.sv mth_pair_rules.sv mth_pair_rules_props.sv mth_formal_start.sv mth_pair_rules_formal.sv --top mth_pair_rules_formal
variant_s: read_slang -D FORMAL mth_pkg.sv mth_pair_rules.sv mth_pair_rules_props.sv mth_formal_start.sv mth_pair_rules_formal.sv --top mth_pair_rules_formal -G VARIANT=mth_pkg::VARIANT_S
prep -top mth_pair_rules_formal
flatten

[files]
rtl/mth_pkg.sv
rtl/mth_pair_rules.sv
formal/mth_pair_rules_props.sv
formal/mth_formal_start.sv
formal/mth_pair_rules_formal.sv
