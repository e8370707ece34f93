`verilator_config

// The slices share one module, so it is compiled once for all of them
no_inline -module "mgd_engine_slice"
