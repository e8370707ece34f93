`verilator_config

// The ten slices of the top are compiled once, as one hierarchical block
hier_block -module "mgd_engine_slice"
