`verilator_config
// top-level wires the harness reads: the bin stream and the phase stream for
// the accuracy cases, and the DMA input for frames that are dropped later
public_flat_rd -module "mth_top" -var "bin_*"
public_flat_rd -module "mth_top" -var "phase_*"
public_flat_rd -module "mth_top" -var "header*"
public_flat_rd -module "mth_top" -var "word*"
