`verilator_config
// top-level wires the harness reads: the bin stream, the phase stream and
// the DMA input
public_flat_rd -module "mth_top" -var "bin_*"
public_flat_rd -module "mth_top" -var "phase_*"
public_flat_rd -module "mth_top" -var "header*"
public_flat_rd -module "mth_top" -var "word*"
public_flat_rd -module "mth_top" -var "ref_*"
public_flat_rd -module "mth_top" -var "launch"
public_flat_rd -module "mth_top" -var "timing_locked"
public_flat_rd -module "mth_top" -var "shot"
