[tasks]
pointers kind lean
start kind lean
burst kind lean
alone kind
count kind
address kind
data kind
outcome kind
advance kind
progress kind
drop kind
cover

[options]
kind: mode prove
kind: depth 8
cover: mode cover
cover: depth 80
cover: skip 72
timeout 2400

[engines]
kind: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL mth_pkg.sv mth_fifo.sv mth_ram_sp.sv mth_macro_ram.sv fakeram7_128x64.sv mth_dma_events.sv mth_dma_frame.sv mth_dma_channels.sv mth_dma.sv mth_dma_ring_props.sv mth_formal_start.sv mth_dma_ring_formal.sv --top mth_dma_ring_formal
prep -top mth_dma_ring_formal
flatten
pointers: select -set keep n:*pointers_fill n:*pointers_reset n:*pointers_restart n:*pointers_hold %u %u %u
start: select -set keep n:*start_decision n:*start_no_header n:*start_idle %u %u
burst: select -set keep n:*burst_free n:*burst_shape n:*burst_outstanding n:*burst_response n:*burst_held %u %u %u %u
alone: select -set keep n:*start_alone
count: select -set keep n:*burst_count
address: select -set keep n:*burst_address
data: select -set keep n:*data_*
outcome: select -set keep n:*outcome_*
advance: select -set keep n:*pointers_advance
progress: select -set keep n:*progress_bound
drop: select -set keep n:*progress_no_drop
kind: select -set keep @keep n:*lemma_* n:*pointers_fill %u %u
lean: select -set keep @keep n:*lemma_w_* n:*lemma_f_* n:*lemma_a_* n:*lemma_p_* %u %u %u %d
kind: chformal -assert -remove t:$check @keep %d
lean: chformal -assume -remove n:*env_header n:*env_body_* n:*env_response %u %u

[files]
rtl/mth_pkg.sv
rtl/mth_fifo.sv
rtl/mth_ram_sp.sv
dv/models/mth_macro_ram.sv
dv/models/fakeram7_128x64.sv
rtl/mth_dma_events.sv
rtl/mth_dma_frame.sv
rtl/mth_dma_channels.sv
rtl/mth_dma.sv
formal/mth_dma_ring_props.sv
formal/mth_formal_start.sv
formal/mth_dma_ring_formal.sv
