rtl/mth_pkg.sv
rtl/mth_cordic_pkg.sv
rtl/mth_ddc_pkg.sv
rtl/mth_ram_sp.sv
rtl/mth_ram_1r1w.sv
rtl/mth_fifo.sv
rtl/mth_cordic_stage.sv
rtl/mth_cordic.sv
rtl/mth_regs_check.sv
rtl/mth_regs_tables.sv
rtl/mth_regs_thresholds.sv
rtl/mth_regs.sv
rtl/mth_timebase.sv
rtl/mth_ddc.sv
rtl/mth_carrier_fit.sv
rtl/mth_carrier_clip.sv
rtl/mth_carrier_segment.sv
rtl/mth_carrier_ted.sv
rtl/mth_carrier_average.sv
rtl/mth_timing.sv
rtl/mth_carrier.sv
rtl/mth_laser_shot.sv
rtl/mth_laser_vector.sv
rtl/mth_laser.sv
rtl/mth_derot.sv
rtl/mth_golay_stage.sv
rtl/mth_golay.sv
rtl/mth_pair_norm.sv
rtl/mth_pair_quant.sv
rtl/mth_pair_rules.sv
rtl/mth_pair_window.sv
rtl/mth_pair_store.sv
rtl/mth_pair_sum.sv
rtl/mth_pair_d.sv
rtl/mth_pair_s.sv
rtl/mth_pair.sv
rtl/mth_phase_vector.sv
rtl/mth_phase_product.sv
rtl/mth_phase_d.sv
rtl/mth_phase_s.sv
rtl/mth_phase.sv
rtl/mth_unwrap.sv
rtl/mth_dma_events.sv
rtl/mth_dma.sv
rtl/mth_top.sv
