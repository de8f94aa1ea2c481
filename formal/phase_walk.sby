[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 60
timeout 2400

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL mth_pkg.sv mth_cordic_pkg.sv mth_ram_sp.sv mth_macro_ram.sv fakeram7_2048x39.sv mth_fifo.sv mth_cordic_stage.sv mth_cordic.sv mth_pair_norm.sv mth_phase_vector.sv mth_phase_product.sv mth_phase_d.sv mth_ram_1r1w.sv mth_phase_s.sv mth_phase.sv mth_phase_walk_props.sv mth_formal_start.sv mth_phase_walk_formal.sv --top mth_phase_walk_formal
prep -top mth_phase_walk_formal
flatten
splitcells
opt_clean

[files]
rtl/mth_pkg.sv
rtl/mth_cordic_pkg.sv
rtl/mth_ram_sp.sv
dv/models/mth_macro_ram.sv
dv/models/fakeram7_2048x39.sv
rtl/mth_fifo.sv
rtl/mth_cordic_stage.sv
rtl/mth_cordic.sv
rtl/mth_pair_norm.sv
rtl/mth_phase_vector.sv
rtl/mth_phase_product.sv
rtl/mth_phase_d.sv
rtl/mth_ram_1r1w.sv
rtl/mth_phase_s.sv
rtl/mth_phase.sv
formal/mth_phase_walk_props.sv
formal/mth_formal_start.sv
formal/mth_phase_walk_formal.sv
