[tasks]
ring bmc
order bmc
room bmc
progress bmc
shared bmc
prove
cover

[options]
bmc: mode bmc
ring: depth 24
order: depth 16
room: depth 24
progress: depth 40
shared: depth 16
prove: mode prove
cover: mode cover
cover: depth 40
cover: skip 32
timeout 2400

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc boolector

[script]
~shared: read_slang -D FORMAL mth_pkg.sv mth_fifo.sv mth_ram_sp.sv mth_macro_ram.sv fakeram7_128x64.sv mth_dma_events.sv mth_dma_frame.sv mth_dma_channels.sv mth_dma.sv mth_dma_events_props.sv mth_dma_ring_props.sv mth_formal_start.sv mth_dma_events_formal.sv --top mth_dma_events_formal
shared: read_slang -D FORMAL mth_pkg.sv mth_fifo.sv mth_ram_sp.sv mth_macro_ram.sv fakeram7_128x64.sv mth_dma_events.sv mth_dma_frame.sv mth_dma_channels.sv mth_dma.sv mth_dma_events_props.sv mth_dma_ring_props.sv mth_formal_start.sv mth_dma_events_formal.sv --top mth_dma_events_formal -G FRAMES=1
prep -top mth_dma_events_formal
flatten
cover: chformal -cover -remove n:*cover_wrap
ring: select -set keep n:*pointers_* n:*ring_free %u
order: select -set keep n:*burst_* n:*data_* n:*response_group n:*outcome_* %u %u %u
room: select -set keep n:*room_* n:*idle_group %u
progress: select -set keep n:*progress_group
ring: chformal -assert -remove t:$check @keep %d
order: chformal -assert -remove t:$check @keep %d
room: chformal -assert -remove t:$check @keep %d
progress: chformal -assert -remove t:$check @keep %d
shared: chformal -assert -remove n:*u_frames*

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
formal/mth_dma_events_props.sv
formal/mth_dma_ring_props.sv
formal/mth_formal_start.sv
formal/mth_dma_events_formal.sv
